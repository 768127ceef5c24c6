#include <cinttypes>
#include <memory>
#include <set>

#include "atomic.h"
#include "tests.h"

namespace tb {
namespace {

constexpr int RELEASE = 1, SYSTEM = 1;

// GRANULE WATCH
// What the ports show of one granule's recall, snoop and writeback
struct GranuleWatch {
  u64 granule = 0;
  int recall_id = -1;
  u64 recall_cycle = 0;
  u64 answer_cycle = 0;    // last beat of the slice's answer to the recall
  bool answer_dirty = false;
  int snoop_txn = -1;
  u64 snoop_cycle = 0;     // RXSNP flit
  u64 answered_cycle = 0;
  bool answer_data = false;
  int answer_state = -1;
  int wb_txn = -1;
  int wb_dbid = -1;
  int writebacks = 0;      // WriteBackFull flits
  u64 wb_cycle = 0;        // first WriteBackFull flit
  u64 dbid_cycle = 0;
  u64 comp_cycle = 0;
  int valid_beats = 0;     // SnpRespData and WriteData beats with data_valid
  int poisoned_beats = 0;  // WriteData beats with data_valid and every word poisoned
};

void watch_granule(Bench& b, GranuleWatch& watch) {
  auto previous = b.monitor;
  b.monitor = [&b, &watch, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    int slice = owner_slice(watch.granule);
    if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].granule == watch.granule &&
        out.ssnp[slice].op == SSNP_RECALL && watch.recall_id < 0) {
      watch.recall_id = out.ssnp[slice].id;
      watch.recall_cycle = now;
    }
    if (in.ssnp_rsp_valid[slice] && out.ssnp_rsp_ready[slice] && in.ssnp_rsp[slice].id == watch.recall_id &&
        !watch.answer_cycle) {
      const SSnpRsp& answer = in.ssnp_rsp[slice];
      if (!answer.dirty || answer.beat == 1) {
        watch.answer_cycle = now;
        watch.answer_dirty = answer.dirty;
      }
    }
    if (in.rxsnp_valid && in.rxsnp.granule == watch.granule && watch.snoop_txn < 0) {
      watch.snoop_txn = in.rxsnp.txn;
      watch.snoop_cycle = now;
    }
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP && out.txrsp.txn == watch.snoop_txn && !watch.answered_cycle) {
      watch.answered_cycle = now;
      watch.answer_state = out.txrsp.state;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.txn == watch.snoop_txn && !watch.answered_cycle) {
      watch.valid_beats += out.txdat.data_valid;
      if (out.txdat.beat == 1) {
        watch.answered_cycle = now;
        watch.answer_data = true;
        watch.answer_state = out.txdat.state;
      }
    }
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == watch.granule) {
      if (!watch.writebacks++) watch.wb_cycle = now;
      watch.wb_txn = out.txreq.txn;
    }
    if (in.rxrsp_valid && in.rxrsp.txn == watch.wb_txn && watch.wb_txn >= 0) {
      if (in.rxrsp.op == FRXRSP_DBID_RESP) {
        watch.wb_dbid = in.rxrsp.dbid;
        if (!watch.dbid_cycle) watch.dbid_cycle = now;
      }
      if (in.rxrsp.op == FRXRSP_COMP && !watch.comp_cycle) watch.comp_cycle = now;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_WRITE_DATA && out.txdat.txn == watch.wb_dbid && watch.wb_dbid >= 0 &&
        !watch.comp_cycle) {
      watch.valid_beats += out.txdat.data_valid;
      if (out.txdat.data_valid && out.txdat.poison == 15) watch.poisoned_beats++;
    }
  };
}

void flush_all(Bench& b) {
  for (auto& slice : b.slices) slice->flush();
  settle(b, 20000);
}

// Regions for background traffic, outside the directory set of every excluded region
std::vector<u64> regions_outside(int first, int count, const std::vector<u64>& excluded) {
  std::vector<u64> regions;
  for (int number = first; int(regions.size()) < count; number++) {
    u64 region = region_number(number);
    bool clash = false;
    for (u64 other : excluded)
      clash = clash || (set_of_region(region) == set_of_region(other) && dslice_of_region(region) == dslice_of_region(other));
    if (!clash) regions.push_back(region);
  }
  return regions;
}

// SNOOP AFTER THE RECALL ANSWER
// The owning slice holds G unique and dirty and answers the recall message for
// it with the data. The home snoops G for a CPU read (SnpShared) or write
// (SnpUnique) 0 to 12 cycles after the answer's last beat, so some snoops find
// the data claimed by the recall and not yet written back. Such a snoop must
// carry the data (SnpRespData I), and the dirty data leaves the agent once.
void recall_answer_snoop(Bench& b, bool uncorrectable) {
  start(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  const int snoop_ops[2] = {FSNP_UNIQUE, FSNP_SHARED};
  int iteration = 0;
  for (int snoop_op : snoop_ops) {
    int in_window = 0, with_data = 0;
    for (int delay = 0; delay <= 12; delay++, iteration++) {
      GranuleWatch watch;
      std::vector<u64> regions;
      int owner = 0;
      if (uncorrectable) {
        regions.push_back(region_number(160 + iteration));
        owner = 3;
        watch.granule = granule_in(regions[0], owner, 0);
        issue(b, 6, SREQ_READ_SHARED, granule_in(regions[0], 6, 0));
      } else {
        regions = conflict_regions(20 + iteration, 9);
        owner = 2;
        watch.granule = granule_in(regions[0], owner, 0);
      }
      u64 granule = watch.granule;
      issue(b, owner, SREQ_READ_UNIQUE, granule);
      settle(b);
      if (!b.slices[owner]->store(granule)) b.env.error("test: slice %d cannot store to granule %" PRIx64, owner, granule);
      if (!uncorrectable) fill_set(b, regions);
      auto base = b.monitor;
      watch_granule(b, watch);

      bool fired = false;
      auto previous = b.monitor;
      b.monitor = [&](const AgentIn& in, const AgentOut& out) {
        if (previous) previous(in, out);
        if (fired || !watch.answer_cycle || b.env.cycle < watch.answer_cycle + u64(delay)) return;
        fired = true;
        b.home.cpu_request(0, snoop_op == FSNP_SHARED ? Home::CPU_READ : Home::CPU_WRITE, granule, snoop_op);
      };
      if (uncorrectable)
        inject_error(b, regions[0], 0, 0, 3ull << 40);
      else
        take_victim(b, regions);
      b.run_until([&] { return fired; }, 5000, "the slice's answer to the recall");
      settle(b, 20000);
      b.monitor = base;

      bool held = !watch.dbid_cycle || watch.snoop_cycle < watch.dbid_cycle;
      bool window = fired && watch.snoop_cycle > watch.answer_cycle && (!watch.writebacks || watch.snoop_cycle < watch.wb_cycle);
      in_window += window;
      with_data += watch.answer_data;
      printf("%s delay %2d: answer %" PRIu64 ", RXSNP %" PRIu64 ", WriteBackFull %" PRIu64 ", DBIDResp %" PRIu64
             ", snoop answered %" PRIu64 " %s%s%s\n",
             fsnp_name(snoop_op), delay, watch.answer_cycle, watch.snoop_cycle, watch.wb_cycle, watch.dbid_cycle,
             watch.answered_cycle, watch.answer_data ? "SnpRespData " : "SnpResp ",
             watch.answer_state >= 0 ? gstate_name(watch.answer_state) : "-", window ? " (in the window)" : "");
      if (watch.recall_id < 0 || !watch.answer_dirty)
        b.env.error("test: %s delay %d: no dirty answer to a recall message for granule %" PRIx64, fsnp_name(snoop_op), delay, granule);
      if (!watch.answered_cycle) b.env.error("test: %s delay %d: snoop not answered", fsnp_name(snoop_op), delay);
      if (held && !watch.answer_data)
        b.env.error("test: %s delay %d: snoop in cycle %" PRIu64 " answered without the dirty data, whose writeback had no DBIDResp",
                    fsnp_name(snoop_op), delay, watch.snoop_cycle);
      if (watch.answer_state != GS_I)
        b.env.error("test: %s delay %d: snoop answered keeping %s after the recall", fsnp_name(snoop_op), delay,
                    watch.answer_state >= 0 ? gstate_name(watch.answer_state) : "nothing");
      if (watch.valid_beats != 2)
        b.env.error("test: %s delay %d: %d beats of dirty data left the agent, expected one send of 2", fsnp_name(snoop_op), delay,
                    watch.valid_beats);
      expect_state(b, owner, granule, GS_I);
      flush_all(b);
    }
    printf("%s: %d of 13 snoops in the window between the recall answer and the writeback, %d answered with data\n",
           fsnp_name(snoop_op), in_window, with_data);
    if (!in_window) b.env.error("test: cover not reached: a %s between the recall answer and its writeback", fsnp_name(snoop_op));
  }
  b.flush_and_check();
}

TestRegistration recall_answer_snoop_ue("recall_answer_snoop_ue", [](Bench& b) { recall_answer_snoop(b, true); }, false,
                                        400000);
TestRegistration recall_answer_snoop_victim("recall_answer_snoop_victim", [](Bench& b) { recall_answer_snoop(b, false); },
                                            false, 600000);

// RELEASE AFTER A WRITEBACK WHOSE DATA A RECALL TOOK
// Region 0 of a conflict set holds G dirty on slice 2 and becomes the victim.
// Slice 2 keeps the recall message at its port while 59 slow reads take the
// other read-class entries, then sends three reads and WriteBackFull G on
// stream 6, which wait at its port. A release on stream 6 follows. Slice 2
// then answers the recall from its writeback buffer, so the recall claims the
// data and its writeback reaches the home, whose Comp is held 2,500 cycles.
// The slice's writeback is checked once the slow reads return, after that
// writeback's DBIDResp. Whether its check also comes before the Comp depends
// on when the granule's chain moves on, which the specification leaves open.
// Either way the release may complete only after the Comp.
TestRegistration fence_wb_after_claim_dbid("fence_wb_after_claim_dbid", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(40, 9);
  GranuleWatch watch;
  watch.granule = granule_in(regions[0], 2, 0);
  u64 granule = watch.granule;
  issue(b, 2, SREQ_READ_UNIQUE, granule);
  settle(b);
  if (!b.slices[2]->store(granule)) b.env.error("test: slice 2 cannot store to granule %" PRIx64, granule);
  fill_set(b, regions);
  watch_granule(b, watch);

  int reads_sent = 0;
  u64 wb_accepted = 0, release_accepted = 0, release_done = 0, wb_comp = 0;
  bool message_waiting = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) reads_sent++;
    if (out.ssnp_valid[2] && out.ssnp[2].op == SSNP_RECALL && out.ssnp[2].granule == granule) message_waiting = true;
    if (in.sreq_valid[2] && out.sreq_ready[2] && in.sreq[2].op == SREQ_WRITEBACK && in.sreq[2].beat == 0 &&
        granule_of(in.sreq[2].addr) == granule)
      wb_accepted = now;
    if (in.sreq_valid[5] && out.sreq_ready[5] && in.sreq[5].op == SREQ_FENCE) release_accepted = now;
    if (out.srsp_valid[5] && out.srsp[5].op == SRSP_FENCE && !release_done) release_done = now;
    if (out.srsp_valid[2] && out.srsp[2].op == SRSP_WB_COMP && !wb_comp) wb_comp = now;
  };

  b.slices[2]->cfg.ssnp_ready_prob = 0;
  b.slices[2]->cfg.answer_delay_max = 0;
  take_victim(b, regions);
  b.run_until([&] { return message_waiting; }, 3000, "recall message for G at slice 2");

  const int readers[] = {0, 1, 3, 4, 6, 7};
  b.home.cfg.latency = 1500;
  reads_sent = 0;
  for (int slice : readers)
    for (int index = 0; index < 10; index++) issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 72 + index / 4, index % 4));
  b.run_until([&] { return reads_sent >= 59; }, 3000, "59 slow reads at the home");
  b.run(2);
  b.home.cfg.latency = 30;
  b.home.cfg.write_comp_delay = 2500;
  for (int index = 0; index < 3; index++) issue(b, 2, SREQ_READ_SHARED, granule_on(2, 76, index));
  b.slices[2]->cfg.write_stream = 6;
  issue(b, 2, SREQ_WRITEBACK, granule);
  b.run_until([&] { return wb_accepted != 0; }, 2000, "writeback handshake");
  if (!b.slices[5]->fence(6, RELEASE, SYSTEM)) b.env.error("test: slice 5 could not queue the release");
  b.run_until([&] { return release_accepted != 0; }, 2000, "release handshake");
  b.slices[2]->cfg.ssnp_ready_prob = 1;
  settle(b, 20000);
  b.monitor = previous;
  b.slices[2]->cfg.answer_delay_max = 4;
  b.home.cfg.latency = 96;
  b.home.cfg.write_comp_delay = 2;

  printf("writeback accepted %" PRIu64 ", release accepted %" PRIu64 ", recall answer %" PRIu64 ", claimed WriteBackFull %" PRIu64
         ", DBIDResp %" PRIu64 ", slice SRSP_WB_COMP %" PRIu64 ", Comp %" PRIu64 ", release completed %" PRIu64 "\n",
         wb_accepted, release_accepted, watch.answer_cycle, watch.wb_cycle, watch.dbid_cycle, wb_comp, watch.comp_cycle,
         release_done);
  if (!watch.answer_dirty) b.env.error("test: slice 2 did not answer the recall with the dirty data");
  if (watch.writebacks != 1) b.env.error("test: %d WriteBackFull flits for G, expected the recall's only", watch.writebacks);
  if (watch.valid_beats != 2) b.env.error("test: %d beats of G's data with data_valid, expected 2", watch.valid_beats);
  if (!(watch.dbid_cycle && wb_comp > watch.dbid_cycle))
    b.env.error("test: cover not reached: the slice's writeback checked after the claimed writeback's DBIDResp");
  printf("slice writeback checked %s the claimed writeback's Comp\n", wb_comp < watch.comp_cycle ? "before" : "after");
  if (release_accepted < wb_accepted) b.env.error("test: the release was accepted before the writeback");
  if (!release_done)
    b.env.error("test: the release did not complete");
  else if (release_done <= watch.comp_cycle)
    b.env.error("test: release completed in cycle %" PRIu64 ", not after the Comp of the writeback carrying its data in cycle %" PRIu64,
                release_done, watch.comp_cycle);
  if (b.ref.fence_stats.releases_waiting < 1) b.env.error("test: cover not reached: the release waited for its write");
  b.flush_and_check(80000);
}, false, 200000);

}  // namespace
}  // namespace tb
