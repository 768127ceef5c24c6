#include "ref.h"

#include <algorithm>
#include <cinttypes>

#include "atomic.h"

namespace tb {

static int coherent(int op) { return op <= SREQ_EVICT; }

int Ref::home_state(u64 granule) const {
  auto it = granules_.find(granule);
  return it == granules_.end() ? GS_I : it->second.home_state;
}

int Ref::slice_req_for(u64 granule, int slice) const {
  for (const auto& [key, req] : slice_reqs_)
    if (req.slice == slice && req.granule == granule && coherent(req.op)) return key;
  return -1;
}

bool Ref::refused_repeat_for(u64 granule, int slice) const {
  for (const auto& [key, refused] : refused_repeats_)
    if (key / 256 == slice && refused == granule) return true;
  return false;
}

// SLICE PORT
void Ref::sreq(int slice, const SReq& flit) {
  env_.note("slice %d req %s txn %d addr %" PRIx64 " beat %d stream %d", slice, sreq_name(flit.op), flit.txn, flit.addr,
            flit.beat, flit.stream);
  int key = slice * 256 + flit.txn;

  if (wb_first_beat_.count(slice)) {
    const SReq& first = wb_first_beat_[slice];
    if (flit.op != SREQ_WRITEBACK || flit.beat != 1 || flit.txn != first.txn || flit.addr != first.addr)
      env_.error("ref: slice %d writeback beat 1 broken by %s txn %d", slice, sreq_name(flit.op), flit.txn);
    wb_first_beat_.erase(slice);
    if (!error_expected_.count(key)) slice_reqs_[key].beats_in = 2;
    return;
  }

  if (!coherent(flit.op)) {
    if (!cfg.atomics)
      env_.error("ref: slice %d sent %s, not used by this test", slice, sreq_name(flit.op));
    else
      sreq_other(slice, flit);
    return;
  }
  u64 granule = granule_of(flit.addr);
  // A coherent request on a port that does not own its granule changes
  // nothing. A writeback is refused after its beat 1 and is no write of its
  // stream, so no release waits for it.
  if (owner_slice(granule) != slice) {
    error_expected_[key] = env_.cycle;
    if (flit.op == SREQ_WRITEBACK && flit.beat == 0) wb_first_beat_[slice] = flit;
    return;
  }
  if (slice_reqs_.count(key)) env_.error("ref: slice %d reused txn %d while outstanding", slice, flit.txn);
  // A repeat refused with code 6 still counts as an earlier request until the
  // slice takes its SRSP_ERROR, unlike the refusals of codes 1 to 5.
  if (slice_req_for(granule, slice) >= 0 || refused_repeat_for(granule, slice)) {
    if (cfg.repeat_requests) {
      error_expected_[key] = env_.cycle;
      refused_repeats_[key] = granule;
      if (flit.op == SREQ_WRITEBACK && flit.beat == 0) wb_first_beat_[slice] = flit;
      return;
    }
    env_.error("ref: slice %d has two requests for granule %" PRIx64, slice, granule);
  }

  SliceReq req;
  req.op = flit.op;
  req.txn = flit.txn;
  req.slice = slice;
  req.granule = granule;
  req.accepted = env_.cycle;
  req.beats_in = 1;
  Granule& state = g(granule);
  if (flit.op == SREQ_WRITEBACK) {
    if (flit.beat != 0) env_.error("ref: slice %d writeback starts with beat 1", slice);
    wb_first_beat_[slice] = flit;
    req.had_data = state.dirty_pending;
    Write write;
    write.stream = flit.stream;
    write.accepted = env_.cycle;
    write.granule = granule;
    write.performed = !req.had_data;
    if (write.performed) {
      write.performed_cycle = env_.cycle;
      write.performed_by = BY_ACCEPTANCE;
    }
    writes_.push_back(write);
    if (req.had_data) wb_claims_[granule]++;
    state.wb_pending = true;
  }
  state.dir_kept = false;
  if (flit.op == SREQ_EVICT) state.evict_pending = true;
  if (flit.op == SREQ_EVICT || flit.op == SREQ_WRITEBACK) state.dropped = env_.cycle;
  if (flit.op == SREQ_CLEAN_UNIQUE)
    for (const auto& [message_key, message] : messages_)
      if (message_key / 1024 == slice && message.granule == granule && message.op == SSNP_RECALL) {
        req.copy_lost = true;
        req.lost_cycle = env_.cycle;
      }
  slice_reqs_[key] = req;
}

void Ref::srsp(int slice, const SRsp& flit) {
  env_.note("slice %d rsp %s txn %d state %s beat %d", slice, srsp_name(flit.op), flit.txn, gstate_name(flit.state), flit.beat);
  if (srsp_first_beat_.count(slice)) {
    const SRsp& first = srsp_first_beat_[slice];
    if (flit.op != SRSP_DATA || flit.txn != first.txn || flit.state != first.state || flit.beat != 1 || !flit.last)
      env_.error("ref: slice %d SRSP_DATA txn %d beat 1 missing, got %s txn %d beat %d", slice, first.txn,
                 srsp_name(flit.op), flit.txn, flit.beat);
    srsp_first_beat_.erase(slice);
  } else if (flit.op == SRSP_DATA) {
    if (flit.beat != 0 || flit.last) env_.error("ref: slice %d SRSP_DATA starts with beat %d last %d", slice, flit.beat, flit.last);
    srsp_first_beat_[slice] = flit;
  } else {
    bool atomic = flit.op == SRSP_ATOMIC;
    bool clean = flit.beat == 0 && flit.last == 1 && (flit.poison & (atomic ? 14 : 15)) == 0;
    for (int w = atomic ? 1 : 0; w < BEAT_WORDS; w++) clean = clean && flit.data[w] == 0;
    if (!clean) env_.error("ref: slice %d one-flit %s txn %d has beat, last or data wrong", slice, srsp_name(flit.op), flit.txn);
  }

  if (srsp_other(slice, flit)) return;
  int key = slice * 256 + flit.txn;
  auto found = slice_reqs_.find(key);
  if (found == slice_reqs_.end()) {
    env_.error("ref: slice %d got %s for txn %d with no request outstanding", slice, srsp_name(flit.op), flit.txn);
    return;
  }
  SliceReq& req = found->second;
  Granule& state = g(req.granule);
  if (req.beats_in < (req.op == SREQ_WRITEBACK ? 2 : 1))
    env_.error("ref: slice %d response before the whole request was received", slice);

  // A tracker timeout completes a read or upgrade with state I and every word poisoned.
  if (cfg.timeouts && flit.op == SRSP_DATA && flit.state == GS_I && (req.op <= SREQ_CLEAN_UNIQUE)) {
    bool zero = flit.poison == 15;
    for (int w = 0; w < BEAT_WORDS; w++) zero = zero && flit.data[w] == 0;
    if (!zero) env_.error("ref: timeout SRSP_DATA for slice %d txn %d not fully poisoned", slice, flit.txn);
    if (!flit.last) return;
    timeout_fills++;
    auto home = home_txns_.find(req.home_txn);
    if (home != home_txns_.end()) home->second.ack_allowed = true;
    state.slice_state = GS_I;
    if (req.op == SREQ_CLEAN_UNIQUE) state.dir_kept = true;
    slice_reqs_.erase(found);
    return;
  }

  // Opcode and state against the request
  bool ok = false;
  switch (req.op) {
    case SREQ_READ_SHARED: ok = flit.op == SRSP_DATA && (flit.state == GS_S || flit.state == GS_U); break;
    case SREQ_READ_UNIQUE: ok = flit.op == SRSP_DATA && flit.state == GS_U; break;
    case SREQ_CLEAN_UNIQUE: ok = (flit.op == SRSP_DATA || flit.op == SRSP_COMP) && flit.state == GS_U; break;
    case SREQ_WRITEBACK: ok = flit.op == SRSP_WB_COMP && flit.state == GS_I; break;
    case SREQ_EVICT: ok = flit.op == SRSP_COMP && flit.state == GS_I; break;
  }
  if (!ok) {
    env_.error("ref: slice %d %s txn %d granule %" PRIx64 " answered %s state %s", slice, sreq_name(req.op), req.txn,
               req.granule, srsp_name(flit.op), gstate_name(flit.state));
    slice_reqs_.erase(found);
    return;
  }

  // Fill data against the CompData the agent received
  if (flit.op == SRSP_DATA) {
    if (req.home_txn < 0) bind_acquisition(key);
    const HomeTxn* fill = fill_of(key, req);
    if (!fill || fill->compdata_mask != 3) {
      env_.error("ref: slice %d SRSP_DATA for granule %" PRIx64 " before both CompData beats", slice, req.granule);
    } else {
      const HomeTxn& txn = *fill;
      for (int w = 0; w < BEAT_WORDS; w++) {
        int word = 4 * flit.beat + w;
        bool poisoned = (txn.fill.poison >> word) & 1;
        if (((flit.poison >> w) & 1) != poisoned || (!poisoned && flit.data[w] != txn.fill.word[word])) {
          env_.error("ref: slice %d fill granule %" PRIx64 " beat %d word %d is %016" PRIx64 " poison %d, expected %016" PRIx64
                     " poison %d",
                     slice, req.granule, flit.beat, w, flit.data[w], (flit.poison >> w) & 1, txn.fill.word[word], poisoned);
          break;
        }
      }
      if (flit.state > txn.compdata_state)
        env_.error("ref: slice %d granted %s but the home granted %s", slice, gstate_name(flit.state),
                   gstate_name(txn.compdata_state));
    }
    if (!flit.last) return;
    srsp_data_count++;
  }

  if (req.op == SREQ_CLEAN_UNIQUE && flit.op == SRSP_COMP && req.copy_lost)
    env_.error("ref: slice %d CleanUnique granule %" PRIx64 " completed without data after its copy was taken", slice,
               req.granule);

  // Single unique holder
  if ((flit.op == SRSP_DATA || flit.op == SRSP_COMP) && flit.state == GS_U && state.home_state != GS_U)
    env_.error("ref: slice %d granted U for granule %" PRIx64 " while the agent holds %s at the home", slice, req.granule,
               gstate_name(state.home_state));
  if (flit.op == SRSP_DATA && flit.state == GS_S && state.home_state == GS_I)
    env_.error("ref: slice %d granted S for granule %" PRIx64 " while the agent holds I at the home", slice, req.granule);

  // Shadow of the slice
  if (flit.op == SRSP_DATA || (flit.op == SRSP_COMP && req.op == SREQ_CLEAN_UNIQUE)) {
    state.slice_state = flit.state;
    auto home = home_txns_.find(req.home_txn);
    if (home != home_txns_.end()) home->second.ack_allowed = true;
  } else {
    state.slice_state = GS_I;
    if (req.op == SREQ_WRITEBACK) state.wb_pending = false;
    if (req.op == SREQ_EVICT) state.evict_pending = false;
  }
  acked_fills_.erase(key);
  slice_reqs_.erase(found);
}

// CompAck may leave before the slice takes its fill, and the tracker entry can
// then be reused, so the fill is kept apart until the slice has it.
const Ref::HomeTxn* Ref::fill_of(int req_key, const SliceReq& req) {
  auto home = home_txns_.find(req.home_txn);
  if (home != home_txns_.end() && home->second.slice_req == req_key) return &home->second;
  auto acked = acked_fills_.find(req_key);
  return acked == acked_fills_.end() ? nullptr : &acked->second;
}

void Ref::srsp_offered(int slice, const SRsp* flit) {
  offered_granule_[slice] = -1;
  if (!flit) return;
  auto fence = fence_open_.find(slice * 256 + flit->txn);
  if (fence != fence_open_.end() && flit->op == SRSP_FENCE && !fences_[fence->second].offered)
    fence_offered(fences_[fence->second]);
  bool holds = flit->op == SRSP_DATA || flit->op == SRSP_COMP || flit->op == SRSP_WB_COMP;
  auto found = slice_reqs_.find(slice * 256 + flit->txn);
  if (holds && found != slice_reqs_.end()) offered_granule_[slice] = long(found->second.granule);
}

void Ref::ssnp(int slice, const SSnp& flit) {
  env_.note("slice %d msg %s id %d granule %" PRIx64, slice, ssnp_name(flit.op), flit.id, flit.granule);
  if (owner_slice(flit.granule) != slice)
    env_.error("ref: %s for granule %" PRIx64 " sent to slice %d, owner is %d", ssnp_name(flit.op), flit.granule, slice,
               owner_slice(flit.granule));
  bool fill_half = srsp_first_beat_.count(slice) && slice_reqs_.count(slice * 256 + srsp_first_beat_[slice].txn) &&
                   slice_reqs_[slice * 256 + srsp_first_beat_[slice].txn].granule == flit.granule;
  bool held = flit.op == SSNP_RECALL || cfg.snoop_hold;
  if (held && (offered_granule_[slice] == long(flit.granule) || fill_half))
    env_.error("ref: %s for granule %" PRIx64 " sent to slice %d while a response for it waits at the port",
               flit.op == SSNP_RECALL ? "recall" : "snoop", flit.granule, slice);
  if (flit.op == SSNP_RECALL) {
    if (flit.id < 512 || (flit.id & 31) != gidx_of(flit.granule))
      env_.error("ref: recall id %d does not name granule index %d", flit.id, gidx_of(flit.granule));
  } else if (flit.id >= 32) {
    env_.error("ref: snoop message id %d is not a snoop tracker", flit.id);
  }
  int key = slice * 1024 + flit.id;
  if (messages_.count(key)) env_.error("ref: slice %d message id %d reused while outstanding", slice, flit.id);
  for (const auto& [other, message] : messages_)
    if (other / 1024 == slice && message.granule == flit.granule)
      env_.error("ref: slice %d has two messages for granule %" PRIx64, slice, flit.granule);

  Message message;
  message.op = flit.op;
  message.granule = flit.granule;
  message.cycle = env_.cycle;
  messages_[key] = message;

  // A CleanUnique whose flit has not left by now must go as ReadUnique.
  int req_key = slice_req_for(flit.granule, slice);
  if (flit.op == SSNP_RECALL && req_key >= 0 && slice_reqs_[req_key].op == SREQ_CLEAN_UNIQUE) {
    SliceReq& upgrade = slice_reqs_[req_key];
    bool held = home_txns_.count(upgrade.home_txn) && home_txns_[upgrade.home_txn].held;
    if (!upgrade.sent_home || held) {
      upgrade.copy_lost = true;
      upgrade.lost_cycle = env_.cycle;
    }
  }

  Granule& state = g(flit.granule);
  state.dir_kept = false;
  if (state.snoop >= 0 && flit.op != SSNP_RECALL) {
    HomeSnoop& snoop = snoops_[state.snoop];
    snoop.forwarded = true;
    if ((snoop.op == FSNP_SHARED) != (flit.op == SSNP_SHARED))
      env_.error("ref: %s forwarded as %s", fsnp_name(snoop.op), ssnp_name(flit.op));
  }
}

void Ref::ssnp_rsp(int slice, const SSnpRsp& flit) {
  env_.note("slice %d answer id %d state %s dirty %d beat %d", slice, flit.id, gstate_name(flit.state), flit.dirty, flit.beat);
  int key = slice * 1024 + flit.id;
  auto found = messages_.find(key);
  if (found == messages_.end()) {
    env_.error("ref: slice %d answered id %d with no message outstanding", slice, flit.id);
    return;
  }
  Message& message = found->second;
  if (flit.dirty) {
    for (int w = 0; w < BEAT_WORDS; w++) message.data.word[4 * flit.beat + w] = flit.data[w];
    message.data.poison |= (flit.poison & 15) << (4 * flit.beat);
    if (++message.beats < 2) return;
  }

  u64 granule = message.granule;
  Granule& state = g(granule);
  // The state kept was decided when the message was taken. An Evict or
  // writeback the slice sent after that has dropped the copy since.
  if (state.dropped <= message.cycle || flit.state == GS_I) state.slice_state = flit.state;
  if (flit.dirty && message.op == SSNP_RECALL) wb_claims_[granule]++;


  if (state.snoop >= 0) {
    HomeSnoop& snoop = snoops_[state.snoop];
    snoop.answer_states.push_back(flit.state);
    snoop.answer_dirty.push_back(flit.dirty);
    snoop.answer_recall.push_back(message.op == SSNP_RECALL);
    snoop.answer_data.push_back(message.data);
  }
  messages_.erase(found);
}

// FABRIC, AGENT TO HOME
void Ref::txreq(const FReq& flit) {
  env_.note("TXREQ %s txn %d addr %" PRIx64 " allow_retry %d", freq_name(flit.op), flit.txn, flit.addr, flit.allow_retry);
  if (!flit.parity_ok()) env_.error("ref: TXREQ parity wrong, txn %d", flit.txn);
  if (flit.txn >= NUM_TRACKERS) env_.error("ref: TXREQ txn %d above the tracker range", flit.txn);
  if (flit.op != FREQ_ATOMIC) {
    if (flit.addr & 63) env_.error("ref: TXREQ %s address %" PRIx64 " not granule aligned", freq_name(flit.op), flit.addr);
    if (flit.aop || flit.asize || flit.operand || flit.compare)
      env_.error("ref: TXREQ %s has nonzero atomic fields", freq_name(flit.op));
  }
  if (flit.op > FREQ_ATOMIC || (flit.op == FREQ_ATOMIC && !cfg.allow_far_atomics)) {
    env_.error("ref: TXREQ opcode %s not expected", freq_name(flit.op));
    return;
  }
  u64 granule = granule_of(flit.addr);
  int type = pcrd_type_of(flit.op);

  // Reissue after a grant
  auto existing = home_txns_.find(flit.txn);
  if (existing != home_txns_.end() && existing->second.held) {
    HomeTxn& txn = existing->second;
    if (flit.allow_retry) env_.error("ref: reissue of txn %d carries AllowRetry 1", flit.txn);
    int expected_op = txn.op;
    if (txn.op == FREQ_CLEAN_UNIQUE && flit.op == FREQ_READ_UNIQUE) expected_op = FREQ_READ_UNIQUE;
    if (flit.op != expected_op || granule != txn.granule)
      env_.error("ref: reissue of txn %d is %s %" PRIx64 ", held %s %" PRIx64, flit.txn, freq_name(flit.op), granule,
                 freq_name(txn.op), txn.granule);
    if (txn.op == FREQ_CLEAN_UNIQUE && flit.op == FREQ_CLEAN_UNIQUE && txn.slice_req >= 0 &&
        slice_reqs_.count(txn.slice_req) && slice_reqs_[txn.slice_req].copy_lost &&
        slice_reqs_[txn.slice_req].lost_cycle < env_.cycle)
      env_.error("ref: held CleanUnique txn %d reissued as CleanUnique after losing its copy", flit.txn);
    if (grants_[type] <= 0) env_.error("ref: txn %d reissued without a PCrdGrant", flit.txn);
    // Reissues of granted requests may leave in any order, but the grants must go to the oldest held ones.
    int position = 0;
    for (int held : held_[type]) {
      if (held == flit.txn) break;
      position++;
    }
    if (position >= grants_[type])
      env_.error("ref: reissue of txn %d, held at position %d of its type, with only %d grants unspent", flit.txn, position,
                 grants_[type]);
    grants_[type]--;
    for (auto it = held_[type].begin(); it != held_[type].end(); ++it)
      if (*it == flit.txn) {
        held_[type].erase(it);
        break;
      }
    txn.held = false;
    txn.op = flit.op;
    return;
  }

  // New transaction
  if (existing != home_txns_.end() && !existing->second.failed)
    env_.error("ref: TXREQ txn %d reused before its transaction ended", flit.txn);
  Granule& state = g(granule);
  if (state.home_active >= 0 && state.home_active != flit.txn)
    env_.error("ref: second transaction for granule %" PRIx64 " at the home (txn %d and %d)", granule,
               state.home_active, flit.txn);
  if (!flit.allow_retry) {
    if (grants_[type] <= 0) env_.error("ref: %s txn %d sent with AllowRetry 0 and no banked grant", freq_name(flit.op), flit.txn);
    grants_[type]--;
  }

  HomeTxn txn;
  txn.op = flit.op;
  txn.granule = granule;
  txn.addr = flit.addr;
  int owner = owner_slice(granule);
  int req_key = slice_req_for(granule, owner);
  if (existing != home_txns_.end()) txn.slice_req = existing->second.slice_req;

  // A read or atomic waits until dirty data the agent claimed has been written
  // back. Data on its way out in a snoop answer does not count, because the home
  // ordered that snoop first. Timeout give-backs carry no slice data.
  bool read_class = flit.op == FREQ_READ_SHARED || flit.op == FREQ_READ_UNIQUE || flit.op == FREQ_ATOMIC;
  if (read_class && state.dirty_pending && state.snoop < 0 && !cfg.timeouts)
    env_.error("ref: %s txn %d for granule %" PRIx64 " sent to the home before the GPU dirty data of the granule left",
               freq_name(flit.op), flit.txn, granule);
  if (flit.op <= FREQ_CLEAN_UNIQUE && atomic_line_held(granule) && state.snoop < 0)
    env_.error("ref: %s txn %d for granule %" PRIx64 " sent while the atomic unit holds the line", freq_name(flit.op),
               flit.txn, granule);

  switch (flit.op) {
    case FREQ_READ_SHARED:
    case FREQ_READ_UNIQUE:
    case FREQ_CLEAN_UNIQUE: {
      bool ok = req_key >= 0 && (existing == home_txns_.end() ? !slice_reqs_[req_key].sent_home : true);
      if (ok) {
        int op = slice_reqs_[req_key].op;
        if (flit.op == FREQ_READ_SHARED) ok = op == SREQ_READ_SHARED;
        if (flit.op == FREQ_READ_UNIQUE) ok = op == SREQ_READ_UNIQUE || op == SREQ_CLEAN_UNIQUE;
        if (flit.op == FREQ_CLEAN_UNIQUE) ok = op == SREQ_CLEAN_UNIQUE;
        const SliceReq& upgrade = slice_reqs_[req_key];
        auto earlier = home_txns_.find(upgrade.home_txn);
        if (upgrade.op == SREQ_CLEAN_UNIQUE && upgrade.home_txn >= 0 && upgrade.home_txn != flit.txn &&
            earlier != home_txns_.end() && earlier->second.failed)
          env_.error("ref: upgrade of granule %" PRIx64 " failed on txn %d and went again on txn %d, not the same entry",
                     granule, upgrade.home_txn, flit.txn);
        if (flit.op == FREQ_CLEAN_UNIQUE && upgrade.copy_lost && upgrade.lost_cycle < env_.cycle)
          env_.error("ref: CleanUnique for granule %" PRIx64 " sent in cycle %" PRIu64 " after its copy was lost in cycle %" PRIu64,
                     granule, env_.cycle, upgrade.lost_cycle);
      }
      if (!ok && flit.op == FREQ_READ_UNIQUE && atomic_pending_[granule] > 0) {
        ok = true;
        req_key = -1;
        txn.acquisition = true;
        if (state.slice_state != GS_I)
          env_.error("ref: atomic acquisition of granule %" PRIx64 " sent while slice %d holds it %s", granule, owner,
                     gstate_name(state.slice_state));
      } else if (ok && flit.op == FREQ_READ_UNIQUE && existing == home_txns_.end() && atomic_pending_[granule] > 0) {
        // Either the slice's request or an acquisition. The slice's fill or the
        // CompAck without one tells them apart later.
        txn.maybe_slice_req = req_key;
        txn.owner_state = state.slice_state;
        req_key = -1;
      }
      if (!ok) {
        env_.error("ref: TXREQ %s granule %" PRIx64 " matches no slice request", freq_name(flit.op), granule);
      } else if (req_key >= 0) {
        slice_reqs_[req_key].sent_home = true;
        slice_reqs_[req_key].home_txn = flit.txn;
        txn.slice_req = req_key;
      }
      break;
    }
    case FREQ_WRITEBACK:
      if (wb_claims_[granule] <= 0 && (atomic_granules_.count(granule) || cfg.timeouts)) break;
      if (wb_claims_[granule] <= 0)
        env_.error("ref: WriteBackFull for granule %" PRIx64 " without dirty data given up by a slice", granule);
      else
        wb_claims_[granule]--;
      break;
    case FREQ_ATOMIC: {
      far_atomics_sent++;
      if (state.slice_state != GS_I)
        env_.error("ref: far atomic to %" PRIx64 " sent while slice %d holds the granule %s", flit.addr, owner,
                   gstate_name(state.slice_state));
      if (atomic_line_held(granule) && state.snoop < 0)
        env_.error("ref: far atomic to %" PRIx64 " sent while the atomic unit holds the line", flit.addr);
      // Admission interleaves the ports freely, so the flit may carry the
      // oldest waiting atomic of any port. Atomics with a poisoned operand
      // never go far and are passed over.
      auto carries = [&](const Atomic& atomic) {
        u64 mask = atomic.asize ? ~0ull : 0xFFFFFFFFull;
        u64 compare = atomic.aop == AOP_CAS ? atomic.compare & mask : 0;
        return atomic.addr == flit.addr && flit.aop == atomic.aop && flit.asize == atomic.asize &&
               flit.operand == (atomic.operand & mask) && flit.compare == compare;
      };
      std::vector<int> matches;
      bool waiting = false, poisoned = false;
      auto history = histories_.find(granule);
      for (int port = 0; port < NUM_SLICES && history != histories_.end(); port++)
        for (int index : history->second.ports[port]) {
          const Atomic& atomic = atomics_[index];
          if (atomic.answered || atomic.far || atomic.error) continue;
          if (atomic.poison & 3) {
            poisoned = poisoned || carries(atomic);
            continue;
          }
          waiting = true;
          if (carries(atomic)) matches.push_back(index);
          break;
        }
      if (matches.empty()) {
        if (poisoned)
          env_.error("ref: atomic with a poisoned operand sent far");
        else if (!waiting)
          env_.error("ref: far atomic to %" PRIx64 " matches no outstanding atomic", flit.addr);
        else
          env_.error("ref: far atomic to %" PRIx64 " does not carry the fields of the oldest atomic of any port", flit.addr);
        break;
      }
      int match = matches[0];
      for (int index : matches)
        if (atomics_[index].accepted < atomics_[match].accepted) match = index;
      Atomic& atomic = atomics_[match];
      atomic.far = true;
      atomic.far_twins = matches;
      far_open_[flit.txn] = match;
      break;
    }
    case FREQ_EVICT:
      if (!cfg.evict_to_home && !cfg.timeouts) env_.error("ref: Evict sent to the home for granule %" PRIx64 " without EVICT_TO_HOME", granule);
      break;
  }

  int reads = 0;
  for (const auto& [id, other] : home_txns_)
    if (!other.failed && (other.op <= FREQ_CLEAN_UNIQUE || other.op == FREQ_ATOMIC)) reads++;
  if ((flit.op <= FREQ_CLEAN_UNIQUE || flit.op == FREQ_ATOMIC) && reads >= 60)
    env_.error("ref: more than 60 read-class transactions at the home");

  home_txns_[flit.txn] = txn;
  state.home_active = flit.txn;
}

void Ref::txrsp(const FTxRsp& flit) {
  env_.note("TXRSP %s txn %d state %s", flit.op ? "CompAck" : "SnpResp", flit.txn, gstate_name(flit.state));
  if (!flit.parity_ok()) env_.error("ref: TXRSP parity wrong, txn %d", flit.txn);
  if (flit.op == FTXRSP_SNP_RESP) {
    check_snoop_answer(flit.txn, false, flit.state, nullptr);
    return;
  }
  if (flit.state != GS_I) env_.error("ref: CompAck with state %s", gstate_name(flit.state));
  auto found = dbid_to_txn_.find(flit.txn);
  if (found == dbid_to_txn_.end()) {
    env_.error("ref: CompAck for dbid %d that no CompData or Comp named", flit.txn);
    return;
  }
  int id = found->second;
  dbid_to_txn_.erase(found);
  auto txn = home_txns_.find(id);
  if (txn == home_txns_.end()) return;
  // A ReadUnique that was either the slice's read or an acquisition is taken
  // for the acquisition, until the slice's fill or the end of the line shows
  // which it was.
  int maybe = txn->second.maybe_slice_req;
  if (txn->second.acquisition || maybe >= 0) atomic_line_start(id);
  if (txn->second.slice_req >= 0 && slice_reqs_.count(txn->second.slice_req))
    acked_fills_[txn->second.slice_req] = txn->second;
  if (maybe >= 0 && slice_reqs_.count(maybe)) {
    HomeTxn fill = txn->second;
    fill.slice_req = maybe;
    fill.acquisition = false;
    acked_fills_[maybe] = fill;
  } else if (maybe >= 0 && txn->second.owner_state != GS_I) {
    env_.error("ref: atomic acquisition of granule %" PRIx64 " sent while slice %d holds it %s", txn->second.granule,
               owner_slice(txn->second.granule), gstate_name(txn->second.owner_state));
  }
  if (g(txn->second.granule).home_active == id) g(txn->second.granule).home_active = -1;
  home_txns_.erase(txn);
}

void Ref::txdat(const FDat& flit) {
  env_.note("TXDAT op %d txn %d state %s valid %d beat %d", flit.op, flit.txn, gstate_name(flit.state), flit.data_valid, flit.beat);
  if (!flit.hdr_parity_ok()) env_.error("ref: TXDAT header parity wrong, txn %d", flit.txn);
  if (flit.bad_data_words()) env_.error("ref: TXDAT data parity wrong, words %x", flit.bad_data_words());
  if (flit.dbid != 0) env_.error("ref: TXDAT dbid %d not zero", flit.dbid);

  int tag = flit.op * 256 + flit.txn;
  if (dat_beat_next_ == 1) {
    if (flit.beat != 1 || tag != (dat_snoop_ >= 0 ? dat_snoop_ : dat_wdata_))
      env_.error("ref: TXDAT beat 1 of op %d txn %d missing", (dat_snoop_ >= 0 ? dat_snoop_ : dat_wdata_) / 256,
                 (dat_snoop_ >= 0 ? dat_snoop_ : dat_wdata_) % 256);
  } else if (flit.beat != 0) {
    env_.error("ref: TXDAT starts a granule with beat 1 (op %d txn %d)", flit.op, flit.txn);
  }

  if (flit.op == FDAT_SNP_RESP_DATA) {
    auto found = snoops_.find(flit.txn);
    if (found == snoops_.end()) {
      env_.error("ref: SnpRespData for snoop txn %d not outstanding", flit.txn);
      dat_beat_next_ = 0;
      return;
    }
    HomeSnoop& snoop = found->second;
    if (!flit.data_valid) env_.error("ref: SnpRespData marked invalid");
    if (snoop.dat_beats == 0) snoop.dat_state = flit.state;
    for (int w = 0; w < BEAT_WORDS; w++) snoop.dat.word[4 * flit.beat + w] = flit.data[w];
    snoop.dat.poison |= (flit.poison & 15) << (4 * flit.beat);
    snoop.dat_beats++;
    if (flit.beat == 0) {
      dat_snoop_ = tag;
      dat_wdata_ = -1;
      dat_beat_next_ = 1;
      if (snoop_latency.size() < 1000000) {
        snoop_latency.push_back(int(env_.cycle - snoop.cycle));
        snoop_forwarded.push_back(snoop.forwarded);
        snoop_granule.push_back(snoop.granule);
      }
      return;
    }
    dat_beat_next_ = 0;
    dat_snoop_ = -1;
    Data data = snoop.dat;
    check_snoop_answer(flit.txn, true, snoop.dat_state, &data);
    return;
  }

  if (flit.op != FDAT_WRITE_DATA) {
    env_.error("ref: TXDAT opcode %d", flit.op);
    return;
  }
  auto found = wdata_dbid_to_txn_.find(flit.txn);
  if (found == wdata_dbid_to_txn_.end()) {
    env_.error("ref: WriteData for dbid %d with no DBIDResp outstanding", flit.txn);
    dat_beat_next_ = 0;
    return;
  }
  HomeTxn& txn = home_txns_[found->second];
  if (flit.state != GS_I) env_.error("ref: WriteData state %s", gstate_name(flit.state));
  if (txn.wdata_beats == 0) txn.wdata_valid = flit.data_valid;
  if (flit.data_valid != txn.wdata_valid) env_.error("ref: WriteData beats disagree on data_valid");
  if (!flit.data_valid) {
    bool zero = flit.poison == 0;
    for (int w = 0; w < BEAT_WORDS; w++) zero = zero && flit.data[w] == 0;
    if (!zero) env_.error("ref: WriteData marked invalid carries data or poison");
  }
  for (int w = 0; w < BEAT_WORDS; w++) txn.wdata.word[4 * flit.beat + w] = flit.data[w];
  txn.wdata.poison |= (flit.poison & 15) << (4 * flit.beat);
  txn.wdata_beats++;
  if (flit.beat == 0) {
    dat_wdata_ = tag;
    dat_snoop_ = -1;
    dat_beat_next_ = 1;
    return;
  }
  dat_beat_next_ = 0;
  dat_wdata_ = -1;
  wdata_dbid_to_txn_.erase(found);
  if (txn.wdata_valid && cfg.timeouts && txn.wdata.poison == 0xFF) {
    // A recall timeout gives the possibly dirty granule back fully poisoned.
    latest_[txn.granule] = txn.wdata;
    g(txn.granule).dirty_pending = false;
  } else if (txn.wdata_valid) {
    data_sent(txn.granule, txn.wdata, "WriteData");
  } else if (g(txn.granule).dirty_pending && !cfg.timeouts) {
    env_.error("ref: WriteData for granule %" PRIx64 " marked invalid before the snoop took its data", txn.granule);
  }
}

void Ref::check_snoop_answer(int id, bool with_data, int state, const Data* data) {
  auto found = snoops_.find(id);
  if (found == snoops_.end()) {
    env_.error("ref: answer for snoop txn %d not outstanding", id);
    return;
  }
  HomeSnoop& snoop = found->second;
  u64 granule = snoop.granule;
  Granule& shadow = g(granule);
  if (!with_data && snoop_latency.size() < 1000000) {
    snoop_latency.push_back(int(env_.cycle - snoop.cycle));
    snoop_forwarded.push_back(snoop.forwarded);
    snoop_granule.push_back(granule);
  }
  if (snoop.dropped) env_.error("ref: snoop txn %d answered although its flit had bad parity", id);

  int allowed = snoop.op == FSNP_SHARED ? GS_S : GS_I;
  if (state > allowed)
    env_.error("ref: %s granule %" PRIx64 " answered keeping %s", fsnp_name(snoop.op), granule, gstate_name(state));

  if (cfg.timeouts && with_data && data->poison == 0xFF) {
    // timeout answers are checked below
  } else if (!snoop.answer_states.empty()) {
    // A forwarded snoop is answered from its own outcome, even when a recall
    // message followed it. Without one, the recall's outcome decides (I).
    int forwarded = -1;
    for (size_t index = 0; index < snoop.answer_states.size(); index++)
      if (!snoop.answer_recall[index]) forwarded = int(index);
    if (forwarded >= 0) {
      int slice_state = snoop.answer_states[forwarded];
      if (state != std::min(slice_state, allowed))
        env_.error("ref: %s granule %" PRIx64 " answered %s, the slice kept %s", fsnp_name(snoop.op), granule,
                   gstate_name(state), gstate_name(slice_state));
      if (snoop.answer_dirty[forwarded] && !with_data)
        env_.error("ref: %s granule %" PRIx64 " answered without the dirty data the slice returned", fsnp_name(snoop.op),
                   granule);
    } else if (state != GS_I) {
      env_.error("ref: snoop granule %" PRIx64 " answered %s from a recall outcome", granule, gstate_name(state));
    }
  } else if (!with_data) {
    if (state != GS_I) env_.error("ref: directory answer for granule %" PRIx64 " keeps %s", granule, gstate_name(state));
    if (shadow.dir_kept)
      env_.error("ref: snoop granule %" PRIx64 " answered from the directory, which keeps S after the timed-out CleanUnique",
                 granule);
    bool leaving = shadow.evict_pending || shadow.wb_pending;
    if (shadow.slice_state != GS_I && !leaving)
      env_.error("ref: inclusion, snoop granule %" PRIx64 " answered I from the directory while slice %d holds %s", granule,
                 owner_slice(granule), gstate_name(shadow.slice_state));
  } else if (state != GS_I) {
    env_.error("ref: SnpRespData from a claim for granule %" PRIx64 " keeps %s", granule, gstate_name(state));
  }

  bool timed_out = false;
  if (cfg.timeouts && with_data && data->poison == 0xFF && state == GS_I) {
    timed_out = true;
    for (int w = 0; w < WORDS; w++) timed_out = timed_out && data->word[w] == 0;
  }
  if (!with_data && shadow.dirty_pending)
    env_.error("ref: snoop granule %" PRIx64 " answered without data while GPU dirty data has not left", granule);
  if (!with_data) atomic_line_end(granule, nullptr);
  if (timed_out) {
    // The home now holds poisoned data and the GPU copy no longer counts.
    timeout_snoops++;
    latest_[granule] = *data;
    shadow.dirty_pending = false;
  } else if (with_data) {
    data_sent(granule, *data, "SnpRespData");
    performed(granule, env_.cycle + 1, BY_SNOOP);
  }

  if (cfg.snoop_bound && env_.cycle - snoop.cycle > u64(cfg.snoop_bound))
    env_.error("ref: snoop granule %" PRIx64 " answered after %" PRIu64 " cycles, bound %d", granule,
               env_.cycle - snoop.cycle, cfg.snoop_bound);
  shadow.home_state = state;
  shadow.snoop = -1;
  snoops_.erase(found);

  // The outcome is in the directory once the answer leaves, so an upgrade
  // not yet sent must now go as ReadUnique.
  int req_key = slice_req_for(granule, owner_slice(granule));
  if (state == GS_I && req_key >= 0 && slice_reqs_[req_key].op == SREQ_CLEAN_UNIQUE &&
      shadow.slice_state == GS_I && !slice_reqs_[req_key].copy_lost) {
    slice_reqs_[req_key].copy_lost = true;
    slice_reqs_[req_key].lost_cycle = env_.cycle;
  }
}

void Ref::data_sent(u64 granule, const Data& data, const char* what) {
  Granule& state = g(granule);
  atomic_line_end(granule, &data);
  if (!has_latest(granule))
    env_.error("ref: %s for granule %" PRIx64 " that was never written", what, granule);
  else if (settled(granule) && data != latest_[granule])
    env_.error("ref: %s granule %" PRIx64 " data %s, latest write %s", what, granule, data.str().c_str(),
               latest_[granule].str().c_str());
  state.valid_sends++;
  if (state.valid_sends > 1)
    env_.error("ref: %s sends granule %" PRIx64 " data a second time since the last U grant", what, granule);
  state.dirty_pending = false;
}

// FABRIC, HOME TO AGENT
void Ref::rxsnp(const FSnp& flit) {
  HomeSnoop snoop;
  snoop.op = flit.op;
  snoop.granule = flit.granule;
  snoop.cycle = env_.cycle;
  snoop.dropped = !flit.parity_ok();
  if (snoop.dropped) return;
  if (snoops_.count(flit.txn)) env_.error("ref: home reused snoop txn %d", flit.txn);
  snoops_[flit.txn] = snoop;
  g(flit.granule).snoop = flit.txn;
}

void Ref::rxrsp(const FRxRsp& flit) {
  env_.note("RXRSP %s txn %d dbid %d type %d", frxrsp_name(flit.op), flit.txn, flit.dbid, flit.pcrd_type);
  if (!flit.parity_ok()) return;
  // Reserved opcodes and credit type 3 are unexpected, and the agent drops them.
  if (flit.op > FRXRSP_PCRD_GRANT) return;
  if ((flit.op == FRXRSP_RETRY_ACK || flit.op == FRXRSP_PCRD_GRANT) && flit.pcrd_type > PCRD_ATOMIC) return;
  if (flit.op == FRXRSP_PCRD_GRANT) {
    grants_[flit.pcrd_type]++;
    return;
  }
  auto found = home_txns_.find(flit.txn);
  if (found == home_txns_.end()) return;
  HomeTxn& txn = found->second;
  Granule& state = g(txn.granule);
  switch (flit.op) {
    case FRXRSP_RETRY_ACK:
      txn.held = true;
      txn.held_type = flit.pcrd_type;
      held_[flit.pcrd_type].push_back(flit.txn);
      break;
    case FRXRSP_COMP:
      if (txn.op == FREQ_CLEAN_UNIQUE) {
        state.home_state = GS_U;
        close_epoch(txn.granule, "CleanUnique Comp");
        txn.dbid = flit.dbid;
        dbid_to_txn_[flit.dbid] = flit.txn;
      } else {
        if (txn.op == FREQ_ATOMIC && far_open_.count(flit.txn)) {
          Atomic& atomic = atomics_[far_open_[flit.txn]];
          atomic.far_done = true;
          atomic.far_result = flit.result;
          atomic.far_poison = flit.result_poison;
          far_open_.erase(flit.txn);
        }
        if (txn.op == FREQ_WRITEBACK) performed(txn.granule, env_.cycle, BY_COMP);
        if (txn.op == FREQ_WRITEBACK || txn.op == FREQ_EVICT) state.home_state = GS_I;
        if (state.home_active == flit.txn) state.home_active = -1;
        home_txns_.erase(found);
      }
      break;
    case FRXRSP_COMP_FAILED:
      txn.failed = true;
      if (state.home_active == flit.txn) state.home_active = -1;
      if (txn.slice_req >= 0 && slice_reqs_.count(txn.slice_req)) {
        slice_reqs_[txn.slice_req].copy_lost = true;
        slice_reqs_[txn.slice_req].lost_cycle = env_.cycle;
      }
      break;
    case FRXRSP_DBID_RESP:
      txn.dbid = flit.dbid;
      wdata_dbid_to_txn_[flit.dbid] = flit.txn;
      break;
  }
}

void Ref::rxdat(const FDat& flit) {
  env_.note("RXDAT %s txn %d dbid %d state %s beat %d", flit.op == FDAT_COMP_DATA ? "CompData" : "other opcode", flit.txn,
            flit.dbid, gstate_name(flit.state), flit.beat);
  if (!flit.hdr_parity_ok() || flit.op != FDAT_COMP_DATA) return;
  compdata_beats++;
  auto found = home_txns_.find(flit.txn);
  if (found == home_txns_.end()) return;
  HomeTxn& txn = found->second;
  int bad = flit.bad_data_words();
  for (int w = 0; w < BEAT_WORDS; w++) txn.fill.word[4 * flit.beat + w] = flit.data[w];
  txn.fill.poison |= ((flit.poison | bad) & 15) << (4 * flit.beat);
  txn.compdata_mask |= 1 << flit.beat;
  if (txn.compdata_mask == 3) {
    txn.compdata_state = flit.state;
    Granule& state = g(txn.granule);
    state.home_state = flit.state;
    if (flit.state == GS_U) close_epoch(txn.granule, "CompData U");
    txn.dbid = flit.dbid;
    dbid_to_txn_[flit.dbid] = flit.txn;
  }
}

// MODEL EVENTS
void Ref::gpu_write(u64 granule, const Data& data) {
  env_.note("GPU write granule %" PRIx64 " %s", granule, data.str().c_str());
  Granule& state = g(granule);
  if (state.home_state != GS_U)
    env_.error("ref: GPU writes granule %" PRIx64 " while the agent holds %s at the home", granule,
               gstate_name(state.home_state));
  if (atomic_line_held(granule)) env_.error("ref: GPU writes granule %" PRIx64 " while the atomic unit holds it", granule);
  latest_[granule] = data;
  atomic_write(granule, data);
  state.dirty_pending = true;
  state.dirtied = true;
}

void Ref::cpu_write(u64 granule, const Data& data) {
  env_.note("CPU write granule %" PRIx64 " %s", granule, data.str().c_str());
  Granule& state = g(granule);
  if (state.home_state != GS_I)
    env_.error("ref: CPU writes granule %" PRIx64 " while the agent holds %s", granule, gstate_name(state.home_state));
  latest_[granule] = data;
  atomic_write(granule, data);
}

void Ref::cpu_read(u64 granule, const Data& data, const char* what) {
  if (!has_latest(granule) || !settled(granule)) return;
  if (data != latest_[granule])
    env_.error("ref: %s granule %" PRIx64 " read %s, latest write %s", what, granule, data.str().c_str(),
               latest_[granule].str().c_str());
}

void Ref::close_epoch(u64 granule, const char* why) {
  Granule& state = g(granule);
  if (state.dirtied && state.valid_sends == 0)
    env_.error("ref: %s for granule %" PRIx64 " while earlier GPU dirty data never left", why, granule);
  state.dirtied = false;
  state.valid_sends = 0;
}

// ATOMICS AND FENCES
void Ref::sreq_other(int slice, const SReq& flit) {
  int key = slice * 256 + flit.txn;
  if (flit.op == SREQ_FENCE) {
    int open = 0;
    for (const Fence& fence : fences_) open += !fence.offered && !fence.done && fence.stream == flit.stream;
    if (open >= 4) env_.error("ref: fifth fence of stream %d accepted", flit.stream);
    Fence fence;
    fence.slice = slice;
    fence.txn = flit.txn;
    fence.stream = flit.stream;
    fence.kind = flit.fence_kind;
    fence.scope = flit.fence_scope;
    fence.accepted = env_.cycle;
    fence_open_[key] = int(fences_.size());
    fences_.push_back(fence);
    fence_stats.accepted++;
    return;
  }
  if (flit.op != SREQ_ATOMIC) {
    error_expected_[key] = env_.cycle;
    return;
  }
  Atomic atomic;
  atomic.slice = slice;
  atomic.txn = flit.txn;
  atomic.addr = flit.addr;
  atomic.aop = flit.aop;
  atomic.asize = flit.asize;
  atomic.poison = flit.poison & 3;
  atomic.stream = flit.stream;
  atomic.operand = flit.data[0];
  atomic.compare = flit.data[1];
  atomic.accepted = env_.cycle;
  int outstanding = 0;
  for (const auto& [open_key, index] : atomic_open_) outstanding += open_key / 256 == slice;
  bool aligned = flit.asize ? (flit.addr & 7) == 0 : (flit.addr & 3) == 0;
  atomic.error = !aligned || flit.aop > AOP_LAST || outstanding >= 4;
  if (atomic.error) {
    error_expected_[key] = env_.cycle;
    return;
  }
  if (atomic.aop >= AOP_FADD && !float_host_checked_) {
    float_host_checked_ = true;
    int row = atomic_float_self_check();
    if (row >= 0)
      env_.error("ref: host floating-point arithmetic gets self-check row %d wrong, so no float result can be predicted", row);
  }
  u64 granule = granule_of(flit.addr);
  u64 word_addr = flit.addr & ~7ull;
  if (!has_latest(granule) && initial_value) latest_[granule] = initial_value(granule);
  if (!words_.count(word_addr)) {
    const Data& data = latest_[granule];
    u64 word = data.word[(flit.addr >> 3) & 7];
    words_[word_addr] = {word, (data.poison >> ((flit.addr >> 3) & 7)) & 1, word};
  }
  atomic_pending_[granule]++;
  atomic_granules_.insert(granule);
  if (!histories_.count(granule)) {
    histories_[granule];
    atomic_write(granule, latest_[granule]);
  }
  histories_[granule].ports[slice].push_back(int(atomics_.size()));
  atomic_open_[key] = int(atomics_.size());
  Write write;
  write.stream = flit.stream;
  write.accepted = env_.cycle;
  write.granule = granule;
  write.atomic = int(atomics_.size());
  writes_.push_back(write);
  atomics_.push_back(atomic);
}

bool Ref::srsp_other(int slice, const SRsp& flit) {
  int key = slice * 256 + flit.txn;
  bool one_flit = flit.beat == 0 && flit.last == 1;
  if (error_expected_.count(key)) {
    if (flit.op != SRSP_ERROR) env_.error("ref: slice %d protocol error txn %d answered %s", slice, flit.txn, srsp_name(flit.op));
    error_expected_.erase(key);
    refused_repeats_.erase(key);
    atomic_open_.erase(key);
    return true;
  }
  auto fence_it = fence_open_.find(key);
  if (fence_it != fence_open_.end()) {
    Fence& fence = fences_[fence_it->second];
    if (flit.op != SRSP_FENCE || !one_flit) env_.error("ref: fence txn %d answered %s", flit.txn, srsp_name(flit.op));
    if (!fence.offered) fence_offered(fence);
    fence.done = true;
    fence.done_cycle = env_.cycle;
    fence_open_.erase(fence_it);
    return true;
  }
  auto atomic_it = atomic_open_.find(key);
  if (atomic_it == atomic_open_.end()) return false;
  Atomic& atomic = atomics_[atomic_it->second];
  atomic_open_.erase(atomic_it);
  if (flit.op != SRSP_ATOMIC || !one_flit || (flit.poison & 14)) {
    env_.error("ref: atomic txn %d answered %s beat %d last %d poison %x", flit.txn, srsp_name(flit.op), flit.beat,
               flit.last, flit.poison);
    return true;
  }
  for (int w = 1; w < BEAT_WORDS; w++)
    if (flit.data[w]) env_.error("ref: SRSP_ATOMIC carries data above bit 63");
  u64 result = flit.data[0];
  if (!atomic.asize && (result >> 32)) env_.error("ref: 32-bit atomic result %016" PRIx64 " not zero extended", result);
  rebind_far(atomic_it->second, result, flit.poison & 1);
  atomic.answered = true;
  atomic.result = result;
  atomic.result_poison = flit.poison & 1;
  // A tracker timeout answers zero and poisoned before the home's Comp, or
  // before the acquisition's CompData, in which case nothing executed.
  atomic.timed_out = cfg.timeouts && result == 0 && (flit.poison & 1) && !(atomic.far && atomic.far_done);
  if (atomic.timed_out && !atomic.far) {
    atomic_pending_[granule_of(atomic.addr)]--;
    return true;
  }
  if (atomic.far && !atomic.timed_out &&
      (!atomic.far_done || atomic.far_result != result || atomic.far_poison != (flit.poison & 1)))
    env_.error("ref: far atomic result %016" PRIx64 " differs from the home's Comp", result);

  u64 granule = granule_of(atomic.addr);
  WordValue& word = words_[atomic.addr & ~7ull];
  u64 old = atomic_field(word.value, atomic.addr, atomic.asize);
  // A poisoned operand at the head of a far-mode queue is answered zero and
  // poisoned without executing, which the ports cannot tell from near mode.
  bool skipped = (atomic.poison & 3) && result == 0 && (flit.poison & 1);
  if (cfg.atomic_exact && !skipped && !atomic.timed_out && (old != result || word.poison != (flit.poison & 1)))
    env_.error("ref: atomic %s result %016" PRIx64 " poison %d, expected %016" PRIx64 " poison %d", "in port order", result,
               flit.poison & 1, old, word.poison);
  // Apply in answer order, which is the order when atomics are serialised or commute.
  u64 value = atomic_apply(atomic.aop, atomic.asize, old, atomic.operand, atomic.compare);
  if (!skipped) {
    word.value = atomic_merge(word.value, atomic.addr, atomic.asize, value);
    word.poison |= (atomic.poison & 1) | (atomic.aop == AOP_CAS ? (atomic.poison >> 1) & 1 : 0);
  }
  atomic_pending_[granule]--;
  for (Write& write : writes_)
    if (write.atomic == int(&atomic - &atomics_[0]) && !write.performed) {
      write.performed = true;
      write.performed_cycle = env_.cycle;
      write.performed_by = BY_ATOMIC;
    }
  if (atomic.far && atomic.behind_release)
    env_.error("ref: atomic to %" PRIx64 " went to the home after a release covering it had completed", atomic.addr);
  return true;
}

// Two port heads with the same fields cannot be told apart by the far flit,
// so the first answer whose result only the other's Comp explains swaps them.
void Ref::rebind_far(int index, u64 result, int poison) {
  Atomic& atomic = atomics_[index];
  if (atomic.far && atomic.far_done && atomic.far_result == result && atomic.far_poison == poison) return;
  for (size_t other_index = 0; other_index < atomics_.size(); other_index++) {
    Atomic& other = atomics_[other_index];
    if (int(other_index) == index || !other.far || !other.far_done || other.answered) continue;
    if (other.far_result != result || other.far_poison != poison) continue;
    if (std::find(other.far_twins.begin(), other.far_twins.end(), index) == other.far_twins.end()) continue;

    std::swap(atomic.far, other.far);
    std::swap(atomic.far_done, other.far_done);
    std::swap(atomic.far_result, other.far_result);
    std::swap(atomic.far_poison, other.far_poison);
    std::swap(atomic.far_twins, other.far_twins);
    for (auto& [txn, bound] : far_open_)
      if (bound == index || bound == int(other_index)) bound = bound == index ? int(other_index) : index;
    auto history = histories_.find(granule_of(atomic.addr));
    if (history != histories_.end())
      for (AtomicEvent& event : history->second.events)
        if (event.kind == EV_FAR && (event.atomic == index || event.atomic == int(other_index)))
          event.atomic = event.atomic == index ? int(other_index) : index;
    return;
  }
}

// Writes to a granule accepted before the given cycle count as performed. The
// home keeps one transaction per granule, so a Comp or SnpRespData of the
// granule carries the data of every such write.
void Ref::performed(u64 granule, u64 before, int by) {
  for (Write& write : writes_)
    if (write.granule == granule && write.accepted < before && write.atomic < 0 && !write.performed) {
      write.performed = true;
      write.performed_cycle = env_.cycle;
      write.performed_by = by;
    }
}

void Ref::writes_timed_out(u64 granule) { performed(granule, env_.cycle + 1, BY_TIMEOUT); }

// The first cycle SRSP_FENCE is valid counts as the completion. Anything that
// performs a write in that cycle comes too late, because outputs are registered.
void Ref::fence_offered(Fence& fence) {
  fence.offered = true;
  fence.offered_cycle = env_.cycle;
  fence_stats.completed++;
  auto before = [](const Fence& first, const Fence& second) {
    return first.accepted < second.accepted || (first.accepted == second.accepted && first.slice < second.slice);
  };
  // A completion may wait at its port behind other responses, so the order of
  // SRSP_FENCE flits across ports is only counted. What must hold is that no
  // fence completes before the writes covered by an earlier release of its
  // stream have been performed.
  for (const Fence& earlier : fences_) {
    if (&earlier == &fence || earlier.stream != fence.stream || !before(earlier, fence) || earlier.done) continue;
    fence_stats.order_inversions += !earlier.offered;
    if (earlier.kind != 1 || earlier.scope != 1 || earlier.offered) continue;
    for (const Write& write : writes_)
      if (write.stream == fence.stream && write.accepted <= earlier.accepted && write.atomic < 0 && !write.performed)
        env_.error("ref: fence of stream %d from slice %d completed before the earlier release from slice %d, whose write "
                   "to granule %" PRIx64 " is not performed",
                   fence.stream, fence.slice, earlier.slice, write.granule);
  }
  if (fence.kind != 1 || fence.scope != 1) return;

  bool waited = false, same_cycle = false;
  u64 last = 0;
  int last_by = BY_NONE;
  for (const Write& write : writes_) {
    if (write.stream != fence.stream) continue;
    if (write.accepted > fence.accepted) {
      fence_stats.later_write_open += !write.performed && write.atomic < 0;
      continue;
    }
    if (write.atomic >= 0) {
      // A reset drops an atomic still open, far ones at the home included.
      if (write.performed_by == BY_RESET) continue;
      // A near atomic is performed at its execution, which the ports do not
      // show, so only the far path is held to the release.
      Atomic& atomic = atomics_[write.atomic];
      if (atomic.far && !atomic.far_done && !atomic.answered)
        env_.error("ref: release on stream %d completed before the Comp of a far atomic to %" PRIx64, fence.stream, atomic.addr);
      else if (!atomic.far && !atomic.answered)
        atomic.behind_release = true;
      continue;
    }
    if (!write.performed) {
      env_.error("ref: release on stream %d completed before the write to granule %" PRIx64 " accepted in cycle %" PRIu64
                 " was performed",
                 fence.stream, write.granule, write.accepted);
      continue;
    }
    if (write.performed_cycle >= fence.accepted && write.performed_by != BY_ACCEPTANCE) {
      waited = true;
      if (write.performed_cycle >= last) {
        last = write.performed_cycle;
        last_by = write.performed_by;
      }
      same_cycle = same_cycle || write.accepted == fence.accepted;
    }
  }
  fence_stats.releases_waiting += waited;
  fence_stats.waited_comp += waited && last_by == BY_COMP;
  fence_stats.waited_snoop += waited && last_by == BY_SNOOP;
  fence_stats.same_cycle_cover += same_cycle;
}

// HOME ORDER OF ATOMICS
// A granule's value in home order changes by writes, by far atomics at the
// home, and by the atomic unit between the CompData of an acquisition and the
// data leaving again. The near atomics of each such line must chain from the
// data that came in to the data that left, keeping each port's order.
bool Ref::atomic_line_held(u64 granule) const {
  auto found = histories_.find(granule);
  return found != histories_.end() && found->second.line_held;
}

void Ref::atomic_write(u64 granule, const Data& data) {
  auto found = histories_.find(granule);
  if (found == histories_.end()) return;
  AtomicEvent event;
  event.kind = EV_WRITE;
  event.data = data;
  event.cycle = env_.cycle;
  found->second.events.push_back(event);
}

void Ref::bind_acquisition(int req_key) {
  for (auto& [id, txn] : home_txns_)
    if (txn.maybe_slice_req == req_key) {
      txn.maybe_slice_req = -1;
      txn.slice_req = req_key;
      slice_reqs_[req_key].sent_home = true;
      slice_reqs_[req_key].home_txn = id;
      return;
    }

  // The fill shows that an acknowledged ReadUnique was the slice's read, so the line it started is taken back
  auto acked = acked_fills_.find(req_key);
  if (acked == acked_fills_.end() || acked->second.line_event < 0) return;
  HomeTxn& fill = acked->second;
  auto history = histories_.find(fill.granule);
  if (history != histories_.end() && history->second.line_held && size_t(fill.line_event) < history->second.events.size() &&
      history->second.events[fill.line_event].kind == EV_START) {
    history->second.events.erase(history->second.events.begin() + fill.line_event);
    history->second.line_held = false;
    unsettled_.erase(fill.granule);
  } else {
    env_.error("ref: slice %d filled granule %" PRIx64 " from a ReadUnique whose line was already given up", req_key / 256,
               fill.granule);
  }
  fill.line_event = -1;
  slice_reqs_[req_key].sent_home = true;
}

void Ref::atomic_line_start(int txn_id) {
  HomeTxn& txn = home_txns_[txn_id];
  bool maybe = txn.maybe_slice_req >= 0;
  txn.acquisition = true;
  txn.maybe_slice_req = -1;
  txn.ack_allowed = true;
  if (txn.compdata_mask != 3) return;
  AtomicHistory& history = histories_[txn.granule];
  if (history.line_held) env_.error("ref: second acquisition of granule %" PRIx64 " while its line is held", txn.granule);
  history.line_held = true;
  if (maybe) txn.line_event = int(history.events.size());
  AtomicEvent event;
  event.kind = EV_START;
  event.data = txn.fill;
  event.has_data = true;
  event.cycle = env_.cycle;
  history.events.push_back(event);
  unsettled_.insert(txn.granule);
}

bool Ref::atomic_line_end(u64 granule, const Data* data) {
  auto found = histories_.find(granule);
  if (found == histories_.end() || !found->second.line_held) return false;
  AtomicHistory& history = found->second;
  history.line_held = false;

  // A line given up before the slice's fill was an acquisition after all, and
  // must not have left while the owning slice held the granule
  for (auto acked = acked_fills_.begin(); acked != acked_fills_.end();) {
    if (acked->second.granule != granule || acked->second.line_event < 0) {
      ++acked;
      continue;
    }
    if (acked->second.owner_state != GS_I)
      env_.error("ref: atomic acquisition of granule %" PRIx64 " sent while slice %d holds it %s", granule,
                 owner_slice(granule), gstate_name(acked->second.owner_state));
    acked = acked_fills_.erase(acked);
  }

  AtomicEvent event;
  event.kind = EV_END;
  if (data) {
    event.data = *data;
    event.has_data = true;
    latest_[granule] = *data;
  }
  event.cycle = env_.cycle;
  history.events.push_back(event);
  unsettled_.erase(granule);
  return true;
}

void Ref::far_executed(int txn, u64 result, int poison) {
  auto found = far_open_.find(txn);
  if (found == far_open_.end()) {
    env_.error("ref: the home performed far atomic txn %d that matches no atomic", txn);
    return;
  }
  const Atomic& atomic = atomics_[found->second];
  u64 granule = granule_of(atomic.addr);
  AtomicHistory& history = histories_[granule];
  if (history.line_held) env_.error("ref: far atomic to %" PRIx64 " performed while the atomic unit holds the line", atomic.addr);
  AtomicEvent event;
  event.kind = EV_FAR;
  event.atomic = found->second;
  event.result = result;
  event.poison = poison;
  event.cycle = env_.cycle;
  history.events.push_back(event);

  // Memory in home order moves on at once, so later reads are checked.
  latest(granule);
  Data& data = latest_[granule];
  int word = int((atomic.addr >> 3) & 7);
  u64 old = atomic_field(data.word[word], atomic.addr, atomic.asize);
  int old_poison = (data.poison >> word) & 1;
  if (old != result || old_poison != poison)
    env_.error("ref: far atomic to %" PRIx64 " found %016" PRIx64 " poison %d at the home, latest write has %016" PRIx64
               " poison %d",
               atomic.addr, result, poison, old, old_poison);
  u64 value = atomic_apply(atomic.aop, atomic.asize, old, atomic.operand, atomic.compare);
  data.word[word] = atomic_merge(data.word[word], atomic.addr, atomic.asize, value);
  int add = (atomic.poison & 1) | (atomic.aop == AOP_CAS ? (atomic.poison >> 1) & 1 : 0);
  data.poison |= add << word;
}

void Ref::replay_atomics(u64 granule, AtomicHistory& history) {
  struct State {
    size_t heads[NUM_SLICES] = {};
    Data value;
  };
  auto matches = [&](const Atomic& atomic, const Data& value) {
    int word = int((atomic.addr >> 3) & 7);
    return atomic_field(value.word[word], atomic.addr, atomic.asize) == atomic.result &&
           ((value.poison >> word) & 1) == atomic.result_poison;
  };
  auto apply = [&](const Atomic& atomic, Data value) {
    int word = int((atomic.addr >> 3) & 7);
    u64 old = atomic_field(value.word[word], atomic.addr, atomic.asize);
    value.word[word] = atomic_merge(value.word[word], atomic.addr, atomic.asize,
                                    atomic_apply(atomic.aop, atomic.asize, old, atomic.operand, atomic.compare));
    value.poison |= ((atomic.poison & 1) | (atomic.aop == AOP_CAS ? (atomic.poison >> 1) & 1 : 0)) << word;
    return value;
  };
  auto same = [](const Data& a, const Data& b) {
    if (a.poison != b.poison) return false;
    for (int w = 0; w < WORDS; w++)
      if (a.word[w] != b.word[w]) return false;
    return true;
  };
  // A poisoned operand answered zero and poisoned may have been skipped at the head of a far queue.
  auto skippable = [](const Atomic& atomic) {
    return ((atomic.poison & 3) || atomic.timed_out) && atomic.result == 0 && atomic.result_poison == 1 && !atomic.far;
  };
  auto head = [&](const State& state, int port) -> const Atomic* {
    if (state.heads[port] >= history.ports[port].size()) return nullptr;
    return &atomics_[history.ports[port][state.heads[port]]];
  };
  auto near_head = [&](const State& state, int port) -> const Atomic* {
    const Atomic* atomic = head(state, port);
    return atomic && !atomic->far && atomic->answered ? atomic : nullptr;
  };
  // Near atomics that leave the value as it is, and timed-out ones, take their
  // earliest place, which never narrows the choices of the atomics behind them.
  // A poisoned atomic answered zero may instead have run near later, on a word
  // that was zero and poisoned by then, so its skip is a branch of the search.
  auto settle_heads = [&](State& state) {
    for (bool moved = true; moved;) {
      moved = false;
      for (int port = 0; port < NUM_SLICES; port++) {
        const Atomic* atomic = near_head(state, port);
        if (!atomic) continue;
        bool fits = matches(*atomic, state.value);
        if ((fits && same(apply(*atomic, state.value), state.value)) ||
            (!fits && atomic->timed_out && skippable(*atomic))) {
          state.heads[port]++;
          moved = true;
        }
      }
    }
  };
  // Where a port has to move on, its skippable heads were skipped
  auto skip_heads = [&](State& state, int port) {
    bool moved = false;
    for (const Atomic* atomic = near_head(state, port); atomic && skippable(*atomic);
         atomic = near_head(state, port)) {
      state.heads[port]++;
      moved = true;
    }
    if (moved) settle_heads(state);
    return moved;
  };

  // Depth-first search over the events and, within a line, over the port
  // heads. It branches only where two ports could both have seen one value
  // and changed it, and a dead end later takes it back to the last branch.
  // The values of poisoned words are compared where a chain allows it,
  // because atomics operate on them and later results show them.
  bool exact = true;
  long budget = 0;
  size_t furthest = 0;
  State stuck;
  // Orders of atomics on different words lead to the same state, so a state
  // that has failed once is not searched again.
  std::set<std::string> failed;
  auto key_of = [&](size_t index, const State& state) {
    std::string key(reinterpret_cast<const char*>(&index), sizeof index);
    key.append(reinterpret_cast<const char*>(state.heads), sizeof state.heads);
    key.append(reinterpret_cast<const char*>(state.value.word), sizeof state.value.word);
    key.push_back(char(state.value.poison));
    return key;
  };
  std::function<bool(size_t, State)> replay;
  std::function<bool(size_t, State&, const Data&)> chain = [&](size_t index, State& state, const Data& target) -> bool {
    if (--budget < 0) return false;
    settle_heads(state);
    std::string key = key_of(index, state);
    if (failed.count(key)) return false;
    if (exact ? same(state.value, target) : state.value == target) {
      State after = state;
      after.value = target;
      if (replay(index + 1, after)) return true;
    }
    for (int port = 0; port < NUM_SLICES; port++) {
      const Atomic* atomic = near_head(state, port);
      if (!atomic) continue;
      for (int skip = 0; skip < 2; skip++) {
        if (skip ? !skippable(*atomic) : !matches(*atomic, state.value)) continue;
        State next = state;
        next.heads[port]++;
        if (!skip) next.value = apply(*atomic, state.value);
        if (chain(index, next, target)) return true;
        if (budget < 0) return false;
      }
    }
    failed.insert(key);
    return false;
  };
  replay = [&](size_t index, State state) -> bool {
    if (index >= furthest) {
      furthest = index;
      stuck = state;
    }
    if (index == history.events.size()) {
      settle_heads(state);
      for (bool moved = true; moved;) {
        moved = false;
        for (int port = 0; port < NUM_SLICES; port++) moved |= skip_heads(state, port);
      }
      for (int port = 0; port < NUM_SLICES; port++)
        if (near_head(state, port)) return false;
      return true;
    }
    const AtomicEvent& event = history.events[index];
    switch (event.kind) {
      case EV_WRITE:
        state.value = event.data;
        return replay(index + 1, state);
      case EV_START:
        if (index > 0 && state.value != event.data) return false;
        state.value = event.data;
        return replay(index + 1, state);
      case EV_END:
        return chain(index, state, event.has_data ? event.data : state.value);
      case EV_FAR: {
        const Atomic& atomic = atomics_[event.atomic];
        settle_heads(state);
        if (head(state, atomic.slice) != &atomic) skip_heads(state, atomic.slice);
        if (head(state, atomic.slice) != &atomic) return false;
        int word = int((atomic.addr >> 3) & 7);
        if (atomic_field(state.value.word[word], atomic.addr, atomic.asize) != event.result ||
            int((state.value.poison >> word) & 1) != event.poison)
          return false;
        state.heads[atomic.slice]++;
        state.value = apply(atomic, state.value);
        return replay(index + 1, state);
      }
    }
    return false;
  };

  if (history.line_held) {
    env_.error("ref: atomic line of granule %" PRIx64 " still held at the end, so its results were not checked", granule);
    return;
  }
  bool found = false;
  for (int pass = 0; pass < 2 && !found; pass++) {
    exact = pass == 0;
    budget = 1000000;
    failed.clear();
    furthest = 0;
    found = replay(0, State());
  }
  if (found) return;

  // Report where the home order could go no further
  const AtomicEvent* event = furthest < history.events.size() ? &history.events[furthest] : nullptr;
  static const char* kinds[] = {"write", "acquisition CompData", "line given up", "far atomic at the home"};
  env_.error("ref: atomic results to granule %" PRIx64 " fit no sequential order of the home's%s. It stops at the %s in cycle "
             "%" PRIu64 " with the granule at %s",
             granule, budget < 0 ? " (search undecided)" : "", event ? kinds[event->kind] : "end of the test",
             event ? event->cycle : env_.cycle, stuck.value.str().c_str());
  if (event && event->has_data) printf("  the event carries %s\n", event->data.str().c_str());
  for (int port = 0; port < NUM_SLICES; port++)
    for (size_t at = stuck.heads[port]; at < history.ports[port].size() && at < stuck.heads[port] + 3; at++) {
      const Atomic& atomic = atomics_[history.ports[port][at]];
      printf("  waiting: slice %d txn %d addr %" PRIx64 " aop %d size %d operand %016" PRIx64 " compare %016" PRIx64
             " poison %d result %016" PRIx64 " poison %d%s\n",
             port, atomic.txn, atomic.addr, atomic.aop, atomic.asize, atomic.operand, atomic.compare, atomic.poison,
             atomic.result, atomic.result_poison, atomic.far ? " far" : "");
    }
}

void Ref::check_atomic_order() {
  for (auto& [granule, history] : histories_) replay_atomics(granule, history);

  // Only words that saw nothing but 64-bit ADDs of distinct one-bit operands
  std::map<u64, std::vector<const Atomic*>> by_word;
  std::map<u64, u64> bits;
  std::set<u64> excluded;
  for (const Atomic& atomic : atomics_) {
    if (atomic.error) continue;
    u64 addr = atomic.addr & ~7ull;
    bool single = atomic.aop == AOP_ADD && atomic.asize && __builtin_popcountll(atomic.operand) == 1;
    if (!single || (bits[addr] & atomic.operand) || !atomic.answered) excluded.insert(addr);
    bits[addr] |= atomic.operand;
    by_word[addr].push_back(&atomic);
  }
  for (auto& [addr, list] : by_word) {
    if (excluded.count(addr)) continue;
    // Operands are distinct single bits, so each result minus the value before
    // the first atomic is the set of operands that ran before it.
    u64 base = words_.count(addr) ? words_[addr].initial : 0;
    std::vector<std::pair<int, const Atomic*>> order;
    for (const Atomic* atomic : list) order.push_back({__builtin_popcountll(atomic->result - base), atomic});
    std::sort(order.begin(), order.end(), [](const auto& a, const auto& b) { return a.first < b.first; });
    u64 seen = 0;
    for (size_t position = 0; position < order.size(); position++) {
      const Atomic* atomic = order[position].second;
      if (atomic->result - base != seen) {
        env_.error("ref: atomic results to %" PRIx64 " fit no sequential order (result %016" PRIx64 ")", addr, atomic->result);
        break;
      }
      seen += atomic->operand;
    }
    // Each port's order is kept
    for (const Atomic* first : list)
      for (const Atomic* second : list)
        if (first->slice == second->slice && first->accepted < second->accepted && second->result - base < first->result - base + first->operand)
          env_.error("ref: atomics from slice %d to %" PRIx64 " executed out of port order", first->slice, addr);
  }
}

// LIFECYCLE
void Ref::reset() {
  granules_.clear();
  slice_reqs_.clear();
  wb_first_beat_.clear();
  home_txns_.clear();
  acked_fills_.clear();
  dbid_to_txn_.clear();
  wdata_dbid_to_txn_.clear();
  snoops_.clear();
  messages_.clear();
  srsp_first_beat_.clear();
  for (int type = 0; type < 3; type++) {
    held_[type].clear();
    grants_[type] = 0;
  }
  dat_snoop_ = dat_wdata_ = -1;
  dat_beat_next_ = 0;
  wb_claims_.clear();
  atomic_open_.clear();
  far_open_.clear();
  atomic_pending_.clear();
  unsettled_.clear();
  words_.clear();
  histories_.clear();
  for (auto& [key, index] : fence_open_) {
    fences_[index].done = true;
    fence_stats.dropped++;
  }
  fence_open_.clear();
  error_expected_.clear();
  refused_repeats_.clear();
  for (Write& write : writes_)
    if (!write.performed) {
      write.performed = true;
      write.performed_cycle = env_.cycle;
      write.performed_by = BY_RESET;
    }
}

void Ref::end_of_cycle() {
  if (!cfg.snoop_bound) return;
  for (auto& [id, snoop] : snoops_)
    if (!snoop.dropped && env_.cycle - snoop.cycle == u64(cfg.snoop_bound) + 1)
      env_.error("ref: snoop txn %d granule %" PRIx64 " not answered within %d cycles", id, snoop.granule, cfg.snoop_bound);
}

bool Ref::quiet() const {
  for (const auto& [id, snoop] : snoops_)
    if (!snoop.dropped) return false;
  for (const auto& [id, txn] : home_txns_)
    if (!txn.failed) return false;
  // Dirty data the slice gave up is owed to the home.
  for (const auto& [granule, state] : granules_)
    if (state.dirty_pending && state.slice_state == GS_I && !state.wb_pending) return false;
  return slice_reqs_.empty() && messages_.empty() && dbid_to_txn_.empty() && atomic_open_.empty() && fence_open_.empty() &&
         error_expected_.empty();
}

std::string Ref::pending_summary() const {
  std::string text;
  char line[200];
  for (const auto& [key, req] : slice_reqs_) {
    snprintf(line, sizeof line, "  slice %d %s txn %d granule %" PRIx64 " since %" PRIu64 " sent_home %d\n", req.slice,
             sreq_name(req.op), req.txn, req.granule, req.accepted, req.sent_home);
    text += line;
  }
  for (const auto& [id, txn] : home_txns_) {
    snprintf(line, sizeof line, "  home txn %d %s granule %" PRIx64 " held %d compdata %d failed %d\n", id,
             freq_name(txn.op), txn.granule, txn.held, txn.compdata_mask, txn.failed);
    text += line;
  }
  for (const auto& [id, snoop] : snoops_) {
    snprintf(line, sizeof line, "  snoop txn %d %s granule %" PRIx64 " since %" PRIu64 " forwarded %d dropped %d\n", id,
             fsnp_name(snoop.op), snoop.granule, snoop.cycle, snoop.forwarded, snoop.dropped);
    text += line;
  }
  for (const auto& [granule, state] : granules_)
    if (state.dirty_pending && state.slice_state == GS_I && !state.wb_pending) {
      snprintf(line, sizeof line, "  dirty data of granule %" PRIx64 " held by the agent, not yet sent\n", granule);
      text += line;
    }
  for (const auto& [key, message] : messages_) {
    snprintf(line, sizeof line, "  slice %d message id %d %s granule %" PRIx64 " since %" PRIu64 "\n", key / 1024,
             key % 1024, ssnp_name(message.op), message.granule, message.cycle);
    text += line;
  }
  for (const auto& [key, index] : fence_open_) {
    const Fence& fence = fences_[index];
    snprintf(line, sizeof line, "  slice %d fence txn %d stream %d %s %s since %" PRIu64 "%s\n", fence.slice, fence.txn,
             fence.stream, fence.kind ? "release" : "acquire", fence.scope ? "system" : "device", fence.accepted,
             fence.offered ? ", SRSP_FENCE offered" : "");
    text += line;
  }
  for (const Write& write : writes_)
    if (!write.performed && write.atomic < 0) {
      snprintf(line, sizeof line, "  write of stream %d granule %" PRIx64 " accepted %" PRIu64 " not performed\n", write.stream,
               write.granule, write.accepted);
      text += line;
    }
  for (const auto& [key, index] : atomic_open_) {
    snprintf(line, sizeof line, "  slice %d atomic txn %d addr %" PRIx64 " since %" PRIu64 "\n", key / 256, key % 256,
             atomics_[index].addr, atomics_[index].accepted);
    text += line;
  }
  return text;
}

void Ref::final_checks() {
  check_atomic_order();
  for (const Fence& fence : fences_)
    if (!fence.done) env_.error("ref: fence of stream %d from slice %d never completed", fence.stream, fence.slice);
  if (!quiet()) env_.error("ref: transactions still outstanding at the end:\n%s", pending_summary().c_str());
  for (const auto& [granule, state] : granules_)
    if (state.dirty_pending)
      env_.error("ref: GPU dirty data for granule %" PRIx64 " never left the agent", granule);
}

}  // namespace tb
