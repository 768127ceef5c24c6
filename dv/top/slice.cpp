#include "slice.h"

#include <cinttypes>

namespace tb {

// RECALL AUDIT
int RecallAudit::reached(const std::vector<Sent>& sent) {
  std::set<int> indices;
  for (const Sent& message : sent) indices.insert(gidx_of(message.granule));
  return int(indices.size());
}

void RecallAudit::message(int slice, const SSnp& flit, bool unexpected) {
  int entry = flit.id >= 512 ? (flit.id - 512) / 32 : -1;
  u64 region = region_of(flit.granule);
  auto found = recalls_.find(entry);
  if (found != recalls_.end()) {
    if (found->second.region != region) {
      close(found->second);
      recalls_.erase(found);
    } else {
      split(found->second, gidx_of(flit.granule));
    }
  }
  Recall& recall = recalls_[entry];
  recall.region = region;
  Sent sent{slice, flit.id, flit.granule, env_.cycle, 0, unexpected && recovery_possible};
  recall.sent.push_back(sent);

  if (unexpected && !recovery_possible)
    env_.error("slice %d: recall message id %d for granule %" PRIx64 ", which it holds I with nothing in flight", slice,
               flit.id, flit.granule);
  if (!recall.recovery && reached(recall.sent) >= RECOVERY_MESSAGES) {
    recall.recovery = true;
    env_.note("recall entry %d reached region %" PRIx64 " in full, its messages to granules held I are recovery messages",
              entry, region);
  }
}

// A repeated granule means that the entry's next recall has begun. It began
// after every message of the one before was answered, so the messages from the
// earliest such point on, without a repeat, form the new recall.
void RecallAudit::split(Recall& recall, int index) {
  std::vector<Sent>& sent = recall.sent;
  size_t count = sent.size();
  size_t start = count;
  for (size_t first = 0; first <= count; first++) {
    u64 begin = first < count ? sent[first].cycle : env_.cycle;
    bool answered = true;
    for (size_t older = 0; older < first && answered; older++)
      answered = sent[older].answered && sent[older].answered < begin;
    std::set<int> indices{index};
    bool distinct = true;
    for (size_t later = first; later < count && distinct; later++)
      distinct = indices.insert(gidx_of(sent[later].granule)).second;
    if (answered && distinct) {
      start = first;
      break;
    }
  }
  if (start == 0) return;
  Recall ended;
  ended.region = recall.region;
  ended.sent.assign(sent.begin(), sent.begin() + long(start));
  ended.recovery = recall.recovery && reached(ended.sent) >= RECOVERY_MESSAGES;
  close(ended);
  sent.erase(sent.begin(), sent.begin() + long(start));
  recall.recovery = reached(sent) >= RECOVERY_MESSAGES;
}

void RecallAudit::answered(int slice, int id) {
  auto found = recalls_.find(id >= 512 ? (id - 512) / 32 : -1);
  if (found == recalls_.end()) return;
  for (auto message = found->second.sent.rbegin(); message != found->second.sent.rend(); ++message)
    if (message->slice == slice && message->id == id && !message->answered) {
      message->answered = env_.cycle;
      return;
    }
}

void RecallAudit::close(const Recall& recall) {
  if (recall.recovery) return;
  for (const Sent& message : recall.sent)
    if (message.suspect)
      env_.error("slice %d: recall message id %d for granule %" PRIx64 " in cycle %" PRIu64
                 ", which it held I with nothing in flight, and its recall reached only %d granules of the region",
                 message.slice, message.id, message.granule, message.cycle, reached(recall.sent));
}

void RecallAudit::finish() {
  for (auto& [entry, recall] : recalls_) close(recall);
  recalls_.clear();
}

// A reset cuts recalls short, so their count no longer tells a recovery apart.
void RecallAudit::reset() {
  int undecided = 0;
  for (const auto& [entry, recall] : recalls_)
    for (const Sent& message : recall.sent) undecided += message.suspect && !recall.recovery;
  if (undecided)
    printf("recall audit: %d messages to granules held I left undecided by a reset in cycle %" PRIu64 "\n", undecided,
           env_.cycle);
  recalls_.clear();
  recovery_possible = false;
}

// SLICE STATE
int Slice::state(u64 granule) const {
  auto found = cache_.find(granule);
  return found == cache_.end() ? GS_I : found->second.state;
}

bool Slice::dirty(u64 granule) const {
  auto found = cache_.find(granule);
  return found != cache_.end() && found->second.dirty;
}

bool Slice::idle() const {
  return pending_.empty() && txn_other_.empty() && sreq_q_.empty() && answers_.empty() && !fill_half_;
}

void Slice::reset() {
  cache_.clear();
  wb_buffer_.clear();
  wb_given_.clear();
  late_recall_.clear();
  pending_.clear();
  txn_granule_.clear();
  txn_other_.clear();
  atomic_granule_.clear();
  atomics_out_ = fences_out_ = 0;
  sreq_q_.clear();
  sreq_presented_ = false;
  answers_.clear();
  answer_beat_ = 0;
  fill_half_ = false;
  dirty_once.armed = false;
}

int Slice::alloc_txn() {
  for (int tries = 0; tries < 256; tries++) {
    int txn = next_txn_;
    next_txn_ = (next_txn_ + 1) & 255;
    if (!txn_granule_.count(txn) && !txn_other_.count(txn)) return txn;
  }
  return -1;
}

int Slice::fills_in_flight() const {
  int count = 0;
  for (const auto& [granule, pending] : pending_)
    if (pending.op == SREQ_READ_SHARED || (pending.op == SREQ_READ_UNIQUE && !cache_.count(granule))) count++;
  return count;
}

// REQUESTS
bool Slice::atomic_pending(u64 granule) const {
  for (const auto& [txn, target] : atomic_granule_)
    if (target == granule) return true;
  return false;
}

bool Slice::issue(int op, u64 granule) {
  if (pending_.count(granule) || int(pending_.size()) >= cfg.max_outstanding) return false;
  if (atomic_pending(granule)) return false;
  int txn = alloc_txn();
  if (txn < 0) return false;
  SReq flit;
  flit.op = op;
  flit.txn = txn;
  flit.addr = granule << 6;
  if (op == SREQ_WRITEBACK) {
    const Data& data = wb_buffer_[granule];
    flit.stream = cfg.write_stream;
    for (int beat = 0; beat < 2; beat++) {
      flit.beat = beat;
      flit.poison = (data.poison >> (4 * beat)) & 15;
      for (int w = 0; w < BEAT_WORDS; w++) flit.data[w] = data.word[4 * beat + w];
      sreq_q_.push_back(flit);
    }
  } else {
    sreq_q_.push_back(flit);
  }
  pending_[granule] = {op, txn, granule};
  txn_granule_[txn] = granule;
  return true;
}

bool Slice::read_shared(u64 granule) {
  if (cache_.count(granule) || wb_buffer_.count(granule)) return false;
  return issue(SREQ_READ_SHARED, granule);
}

bool Slice::read_unique(u64 granule) {
  if (state(granule) == GS_U || wb_buffer_.count(granule)) return false;
  return issue(SREQ_READ_UNIQUE, granule);
}

bool Slice::clean_unique(u64 granule) {
  if (state(granule) != GS_S) return false;
  return issue(SREQ_CLEAN_UNIQUE, granule);
}

bool Slice::writeback(u64 granule) {
  auto found = cache_.find(granule);
  if (found == cache_.end() || !found->second.dirty || pending_.count(granule) || atomic_pending(granule)) return false;
  if (int(pending_.size()) >= cfg.max_outstanding) return false;
  wb_buffer_[granule] = found->second.data;
  wb_given_[granule] = false;
  late_recall_.insert(granule);
  cache_.erase(found);
  return issue(SREQ_WRITEBACK, granule);
}

bool Slice::evict(u64 granule) {
  auto found = cache_.find(granule);
  if (found == cache_.end() || found->second.dirty || pending_.count(granule) || atomic_pending(granule)) return false;
  if (int(pending_.size()) >= cfg.max_outstanding) return false;
  late_recall_.insert(granule);
  cache_.erase(found);
  return issue(SREQ_EVICT, granule);
}

bool Slice::store(u64 granule) {
  auto found = cache_.find(granule);
  if (found == cache_.end() || found->second.state != GS_U || pending_.count(granule)) return false;
  Data data;
  serial_++;
  for (int w = 0; w < WORDS; w++)
    data.word[w] = (u64(0xA0 + id_) << 56) ^ (serial_ << 24) ^ (granule << 4) ^ u64(w) ^ (env_.cycle << 40);
  for (int w = 0; w < WORDS; w++)
    if (env_.rng.chance(cfg.poison_prob)) data.poison |= 1 << w;
  found->second.data = data;
  found->second.dirty = true;
  found->second.used = env_.cycle;
  ref_.gpu_write(granule, data);
  return true;
}

void Slice::answer_dirty_once(u64 granule, const Data& data) {
  dirty_once = DirtyOnce();
  dirty_once.armed = true;
  dirty_once.granule = granule;
  dirty_once.data = data;
}

bool Slice::raw_request(const SReq& flit, bool two_beats) {
  sreq_q_.push_back(flit);
  if (two_beats) {
    SReq second = flit;
    second.beat = 1;
    sreq_q_.push_back(second);
  }
  return true;
}

bool Slice::atomic(u64 addr, int aop, int asize, u64 operand, u64 compare, int poison, int stream) {
  if (pending_.count(granule_of(addr))) return false;
  int txn = alloc_txn();
  if (txn < 0 || atomics_out_ >= 4) return false;
  SReq flit;
  flit.op = SREQ_ATOMIC;
  flit.txn = txn;
  flit.addr = addr;
  flit.aop = aop;
  flit.asize = asize;
  flit.stream = stream;
  flit.poison = poison & 3;
  flit.data[0] = operand;
  flit.data[1] = compare;
  sreq_q_.push_back(flit);
  txn_other_[txn] = SREQ_ATOMIC;
  atomic_granule_[txn] = granule_of(addr);
  atomics_out_++;
  return true;
}

bool Slice::fence(int stream, int kind, int scope) {
  int txn = alloc_txn();
  if (txn < 0) return false;
  SReq flit;
  flit.op = SREQ_FENCE;
  flit.txn = txn;
  flit.stream = stream;
  flit.fence_kind = kind;
  flit.fence_scope = scope;
  sreq_q_.push_back(flit);
  txn_other_[txn] = SREQ_FENCE;
  fences_out_++;
  return true;
}

void Slice::flush() {
  std::vector<u64> granules;
  for (const auto& [granule, line] : cache_) granules.push_back(granule);
  for (u64 granule : granules) {
    if (pending_.count(granule)) continue;
    if (dirty(granule))
      writeback(granule);
    else
      evict(granule);
  }
}

bool Slice::make_room() {
  if (int(cache_.size()) + fills_in_flight() < cfg.capacity) return true;
  u64 victim = 0;
  u64 oldest = ~0ull;
  bool found = false;
  for (const auto& [granule, line] : cache_)
    if (!pending_.count(granule) && line.used < oldest && (!cfg.evict_oldest || !line.dirty)) {
      oldest = line.used;
      victim = granule;
      found = true;
    }
  if (!found) return false;
  if (dirty(victim))
    writeback(victim);
  else
    evict(victim);
  return false;
}

void Slice::random_request() {
  if (cfg.pool.empty()) return;
  if (cfg.sequential) {
    u64 granule = cfg.pool[next_pool_ % cfg.pool.size()];
    if (pending_.count(granule) || cache_.count(granule) || wb_buffer_.count(granule)) {
      next_pool_++;
      return;
    }
    if (make_room() && read_shared(granule)) next_pool_++;
    return;
  }
  u64 granule = cfg.pool[env_.rng.range(0, int(cfg.pool.size()) - 1)];
  if (pending_.count(granule)) return;
  int held = state(granule);
  if (held != GS_I && env_.rng.chance(cfg.drop_prob)) {
    if (dirty(granule))
      writeback(granule);
    else
      evict(granule);
    return;
  }
  if (held == GS_S) {
    if (env_.rng.chance(cfg.upgrade_prob)) env_.rng.chance(0.7) ? clean_unique(granule) : read_unique(granule);
    return;
  }
  if (held == GS_U || wb_buffer_.count(granule)) return;
  if (!make_room()) return;
  if (env_.rng.chance(cfg.unique_prob))
    read_unique(granule);
  else
    read_shared(granule);
}

void Slice::step() {
  if (env_.rng.chance(cfg.request_prob) && sreq_q_.size() < 4) random_request();
  if (env_.rng.chance(cfg.store_prob)) {
    std::vector<u64> unique;
    for (const auto& [granule, line] : cache_)
      if (line.state == GS_U && !pending_.count(granule)) unique.push_back(granule);
    if (!unique.empty()) store(unique[env_.rng.range(0, int(unique.size()) - 1)]);
  }
}

// PORT
void Slice::drive(AgentIn& in) {
  if (!sreq_q_.empty() && (sreq_presented_ || !cfg.hold_requests || sreq_q_.front().beat == 1)) {
    // Beat 1 of a writeback follows its beat 0 at once, so it is never delayed.
    if (!sreq_presented_ && (sreq_q_.front().beat == 1 || env_.rng.chance(cfg.sreq_valid_prob))) sreq_presented_ = true;
    if (sreq_presented_) {
      in.sreq_valid[id_] = true;
      in.sreq[id_] = sreq_q_.front();
    }
  }
  srsp_ready_ = env_.rng.chance(cfg.srsp_ready_prob);
  ssnp_ready_ = env_.rng.chance(cfg.ssnp_ready_prob);
  in.srsp_ready[id_] = srsp_ready_;
  in.ssnp_ready[id_] = ssnp_ready_;
  if (!answers_.empty() && (answer_beat_ == 1 || answers_.front().at <= env_.cycle)) {
    in.ssnp_rsp_valid[id_] = true;
    in.ssnp_rsp[id_] = answers_.front().flit[answer_beat_];
  }
}

void Slice::observe(const AgentIn& in, const AgentOut& out) {
  if (in.sreq_valid[id_] && out.sreq_ready[id_]) {
    ref_.sreq(id_, in.sreq[id_]);
    sreq_q_.pop_front();
    sreq_presented_ = false;
  }
  if (out.srsp_valid[id_] && in.srsp_ready[id_]) {
    ref_.srsp(id_, out.srsp[id_]);
    complete(out.srsp[id_]);
  }
  if (out.ssnp_valid[id_] && in.ssnp_ready[id_]) {
    const SSnp& message = out.ssnp[id_];
    ref_.ssnp(id_, message);
    if (message.op == SSNP_RECALL) {
      bool unexpected = !cache_.count(message.granule) && !late_recall_.count(message.granule);
      if (audit)
        audit->message(id_, message, unexpected);
      else if (unexpected)
        env_.error("slice %d: recall message id %d for granule %" PRIx64 ", which it holds I with nothing in flight", id_,
                   message.id, message.granule);
    }
    late_recall_.erase(message.granule);
    answer(message);
  }
  if (in.ssnp_rsp_valid[id_] && out.ssnp_rsp_ready[id_]) {
    if (!answers_.front().broken) {
      ref_.ssnp_rsp(id_, in.ssnp_rsp[id_]);
    } else if (answer_beat_ == 1) {
      SSnpRsp clean;
      clean.id = in.ssnp_rsp[id_].id;
      clean.state = in.ssnp_rsp[id_].state;
      ref_.ssnp_rsp(id_, clean);
      dirty_once.taken = env_.cycle;
    }
    if (audit && in.ssnp_rsp[id_].id >= 512) audit->answered(id_, in.ssnp_rsp[id_].id);
    if (++answer_beat_ >= answers_.front().beats) {
      answers_.pop_front();
      answer_beat_ = 0;
    }
  }
}

// Answers are taken from the state at the message's transfer.
void Slice::answer(const SSnp& message) {
  u64 granule = message.granule;
  Answer reply;
  reply.at = env_.cycle + 1 + u64(env_.rng.range(cfg.answer_delay_min, cfg.answer_delay_max));
  SSnpRsp& flit = reply.flit[0];
  flit.id = message.id;
  flit.state = GS_I;
  Data data;
  bool dirty_data = false;

  auto found = cache_.find(granule);
  if (dirty_once.armed && granule == dirty_once.granule && found != cache_.end() && found->second.state == GS_S) {
    dirty_once.armed = false;
    dirty_once.message_op = message.op;
    dirty_once.message_id = message.id;
    reply.broken = true;
    dirty_data = true;
    data = dirty_once.data;
    cache_.erase(found);
  } else if (found != cache_.end()) {
    Line& line = found->second;
    dirty_data = line.dirty;
    data = line.data;
    if (message.op == SSNP_SHARED && env_.rng.chance(cfg.keep_shared_prob)) {
      flit.state = GS_S;
      line.state = GS_S;
      line.dirty = false;
    } else {
      cache_.erase(found);
    }
  } else if (wb_buffer_.count(granule) && !wb_given_[granule]) {
    dirty_data = true;
    data = wb_buffer_[granule];
    wb_given_[granule] = true;
  }

  if (dirty_data) {
    flit.dirty = 1;
    reply.flit[1] = flit;
    reply.flit[1].beat = 1;
    reply.beats = 2;
    for (int beat = 0; beat < 2; beat++) {
      reply.flit[beat].poison = (data.poison >> (4 * beat)) & 15;
      for (int w = 0; w < BEAT_WORDS; w++) reply.flit[beat].data[w] = data.word[4 * beat + w];
    }
  }
  answers_.push_back(reply);
}

void Slice::complete(const SRsp& flit) {
  if (flit.op == SRSP_DATA && !flit.last) {
    fill_first_ = flit;
    fill_half_ = true;
    return;
  }
  auto other = txn_other_.find(flit.txn);
  if (other != txn_other_.end()) {
    if (other->second == SREQ_ATOMIC) {
      atomic_granule_.erase(flit.txn);
      atomics_out_--;
      atomic_results++;
      result_cycles.push_back(env_.cycle);
    } else {
      fences_out_--;
    }
    txn_other_.erase(other);
    return;
  }
  auto txn = txn_granule_.find(flit.txn);
  if (txn == txn_granule_.end()) return;
  u64 granule = txn->second;
  Pending pending = pending_[granule];
  txn_granule_.erase(txn);
  pending_.erase(granule);

  switch (flit.op) {
    case SRSP_DATA: {
      fill_half_ = false;
      late_recall_.erase(granule);
      if (flit.state == GS_I) {
        // After a timeout the directory still shows the copy an upgrade started from.
        if (cache_.count(granule)) late_recall_.insert(granule);
        cache_.erase(granule);
        break;
      }
      Line& line = cache_[granule];
      line.state = flit.state;
      line.dirty = false;
      line.used = env_.cycle;
      for (int w = 0; w < BEAT_WORDS; w++) {
        line.data.word[w] = fill_first_.data[w];
        line.data.word[4 + w] = flit.data[w];
      }
      line.data.poison = (fill_first_.poison & 15) | ((flit.poison & 15) << 4);
      fills++;
      last_fill_cycle = env_.cycle;
      break;
    }
    case SRSP_COMP:
      if (pending.op == SREQ_CLEAN_UNIQUE) {
        late_recall_.erase(granule);
        auto found = cache_.find(granule);
        if (found != cache_.end()) found->second.state = GS_U;
      }
      break;
    case SRSP_WB_COMP:
      wb_buffer_.erase(granule);
      wb_given_.erase(granule);
      break;
    case SRSP_ERROR:
      errors_seen++;
      if (pending.op == SREQ_WRITEBACK) {
        wb_buffer_.erase(granule);
        wb_given_.erase(granule);
      }
      break;
  }
}

}  // namespace tb
