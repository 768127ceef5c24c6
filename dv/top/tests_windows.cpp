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
  b.snoop_bound(uncorrectable ? Bench::Recalls::UNCORRECTABLE : Bench::Recalls::VICTIM);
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
  b.ref.cfg.snoop_bound = 0;  // slice 2 holds its snoop channel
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


// FENCE STAMP THROUGH A REUSED CLAIM LINE
// Four victim recalls claim dirty granules of slices 0, 1, 3 and 4, and their
// claimed writebacks send WriteData and then wait 2,000 cycles for their
// Comps. Four more victim recalls, whose reads went to a slower home, start
// after that WriteData, and the recall of G's region, whose read went to a
// slower home still, starts after them, so its line for G is likely one that
// an early claim gave back. Slice 5 keeps the fills of all these reads at its
// port until the message for G is at slice 2, so no fill line is freed in
// between. Slice 2 keeps that message at the port while 59 slow reads take the
// read-class entries, sends WriteBackFull G on stream 6 behind a read, and
// slice 5 a release on stream 6. Slice 2 then answers from its writeback
// buffer, so the recall claims G's data, and slice 6 answers its own message
// after 1,200 cycles, so the claim stays with the recall when the slice's
// writeback is checked. The release must wait for the Comp of the recall's
// writeback of G, which the home holds until 300 cycles after the early Comps.
TestRegistration fence_stamp_line_reuse("fence_stamp_line_reuse", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;  // slice 2 holds its snoop channel
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  constexpr int EARLY = 4;
  const int owners[EARLY] = {1, 3, 4, 0};
  std::vector<std::vector<u64>> early_sets;
  std::vector<u64> early_granules;
  for (int index = 0; index < EARLY; index++) {
    early_sets.push_back(conflict_regions(90 + index, 9));
    early_granules.push_back(granule_in(early_sets.back()[0], owners[index], 0));
  }
  constexpr int BRIDGES = 4;
  const int bridge_owners[BRIDGES] = {7, 3, 4, 0};
  std::vector<std::vector<u64>> bridge_sets;
  std::vector<u64> bridges;
  for (int index = 0; index < BRIDGES; index++) {
    bridge_sets.push_back(conflict_regions(90 + EARLY + index, 9));
    bridges.push_back(granule_in(bridge_sets.back()[0], bridge_owners[index], 1));
  }
  std::vector<u64> regions = conflict_regions(90 + EARLY + BRIDGES, 9);
  GranuleWatch watch;
  watch.granule = granule_in(regions[0], 2, 0);
  u64 granule = watch.granule, other = granule_in(regions[0], 6, 0);

  // Dirty granules and full sets
  for (int index = 0; index < EARLY; index++) {
    issue(b, owners[index], SREQ_READ_UNIQUE, early_granules[index]);
    settle(b);
    b.slices[owners[index]]->store(early_granules[index]);
    fill_set(b, early_sets[index]);
  }
  for (int index = 0; index < BRIDGES; index++) {
    issue(b, bridge_owners[index], SREQ_READ_UNIQUE, bridges[index]);
    settle(b);
    b.slices[bridge_owners[index]]->store(bridges[index]);
    fill_set(b, bridge_sets[index]);
  }
  issue(b, 2, SREQ_READ_UNIQUE, granule);
  issue(b, 6, SREQ_READ_SHARED, other);
  settle(b);
  b.slices[2]->store(granule);
  fill_set(b, regions);
  watch_granule(b, watch);

  std::set<int> early_txns, early_dbids;
  int reads_sent = 0, early_data = 0;
  u64 last_early_data = 0, last_early_comp = 0, message_valid = 0;
  u64 wb_accepted = 0, release_accepted = 0, release_done = 0, wb_comp = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) reads_sent++;
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK &&
        std::count(early_granules.begin(), early_granules.end(), granule_of(out.txreq.addr)))
      early_txns.insert(out.txreq.txn);
    if (in.rxrsp_valid && in.rxrsp.op == FRXRSP_DBID_RESP && early_txns.count(in.rxrsp.txn)) early_dbids.insert(in.rxrsp.dbid);
    if (out.txdat_valid && out.txdat.op == FDAT_WRITE_DATA && out.txdat.beat == 1 && early_dbids.count(out.txdat.txn)) {
      early_dbids.erase(out.txdat.txn);
      early_data++;
      last_early_data = now;
    }
    if (in.rxrsp_valid && in.rxrsp.op == FRXRSP_COMP && early_txns.count(in.rxrsp.txn)) {
      early_txns.erase(in.rxrsp.txn);
      last_early_comp = now;
    }
    if (out.ssnp_valid[2] && out.ssnp[2].op == SSNP_RECALL && out.ssnp[2].granule == granule && !message_valid)
      message_valid = now;
    if (in.sreq_valid[2] && out.sreq_ready[2] && in.sreq[2].op == SREQ_WRITEBACK && in.sreq[2].beat == 0 &&
        granule_of(in.sreq[2].addr) == granule)
      wb_accepted = now;
    if (in.sreq_valid[5] && out.sreq_ready[5] && in.sreq[5].op == SREQ_FENCE) release_accepted = now;
    if (out.srsp_valid[5] && out.srsp[5].op == SRSP_FENCE && !release_done) release_done = now;
    if (out.srsp_valid[2] && out.srsp[2].op == SRSP_WB_COMP && wb_accepted && !wb_comp) wb_comp = now;
  };
  b.home.cfg.hold_write = [&](u64 target) { return target == granule && (!last_early_comp || b.env.cycle < last_early_comp + 300); };

  // Slice 5 keeps the fills of the victim reads at its port, so their lines
  // stay taken until the message for G has its line.
  bool hold_fills = false;
  auto previous_drive = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    if (previous_drive) previous_drive(in);
    if (hold_fills) in.srsp_ready[5] = false;
  };

  // Victim read of the last set first, then the three early recalls
  b.slices[2]->cfg.ssnp_ready_prob = 0;
  b.slices[2]->cfg.answer_delay_max = 0;
  b.slices[6]->cfg.answer_delay_min = b.slices[6]->cfg.answer_delay_max = 1200;
  b.home.cfg.latency = 300;
  hold_fills = true;
  take_victim(b, regions);
  b.run(20);
  b.home.cfg.latency = 160;
  for (const auto& set : bridge_sets) take_victim(b, set);
  b.run(20);
  b.home.cfg.latency = 30;
  b.home.cfg.write_comp_delay = 2000;
  for (const auto& set : early_sets) take_victim(b, set);
  b.run_until([&] { return early_data == EARLY; }, 3000, "WriteData of the early claims");
  b.home.cfg.write_comp_delay = 2;
  b.run_until([&] { return message_valid != 0; }, 3000, "recall message for G at slice 2");
  hold_fills = false;

  // Slow reads, then the writeback and the release
  const int readers[] = {0, 1, 3, 4, 6, 7};
  b.home.cfg.latency = 400;
  reads_sent = 0;
  for (int slice : readers)
    for (int index = 0; index < 10; index++) issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 72 + index / 4, index % 4));
  b.run_until([&] { return reads_sent >= 59; }, 3000, "59 slow reads at the home");
  b.run(2);
  b.home.cfg.latency = 30;
  issue(b, 2, SREQ_READ_SHARED, granule_on(2, 76, 0));
  b.slices[2]->cfg.write_stream = 6;
  issue(b, 2, SREQ_WRITEBACK, granule);
  b.run_until([&] { return wb_accepted != 0; }, 2000, "writeback handshake");
  if (!b.slices[5]->fence(6, RELEASE, SYSTEM)) b.env.error("test: slice 5 could not queue the release");
  b.run_until([&] { return release_accepted != 0; }, 2000, "release handshake");
  b.slices[2]->cfg.ssnp_ready_prob = 1;
  settle(b, 20000);
  b.monitor = previous;
  b.pre_drive = previous_drive;
  b.home.cfg.hold_write = nullptr;
  b.home.cfg.latency = 96;
  b.slices[2]->cfg.answer_delay_max = 4;
  b.slices[6]->cfg.answer_delay_min = 0;
  b.slices[6]->cfg.answer_delay_max = 4;

  printf("early WriteData %" PRIu64 ", message for G %" PRIu64 ", last early Comp %" PRIu64 ", writeback accepted %" PRIu64 ", release accepted %" PRIu64
         ", recall answer %" PRIu64 ", slice SRSP_WB_COMP %" PRIu64 ", claimed WriteBackFull %" PRIu64 ", Comp %" PRIu64
         ", release completed %" PRIu64 "\n",
         last_early_data, message_valid, last_early_comp, wb_accepted, release_accepted, watch.answer_cycle, wb_comp, watch.wb_cycle,
         watch.comp_cycle, release_done);
  if (!(early_data == EARLY && last_early_data < message_valid))
    b.env.error("test: cover not reached: WriteData of the early claims before the message for G");
  if (!watch.answer_dirty) b.env.error("test: slice 2 did not answer the recall with the dirty data");
  if (watch.writebacks != 1) b.env.error("test: %d WriteBackFull flits for G, expected the recall's only", watch.writebacks);
  if (!(wb_comp && wb_comp < watch.wb_cycle && last_early_comp > wb_comp))
    b.env.error("test: cover not reached: slice writeback checked while the recall held the claim and the early Comps waited");
  if (release_accepted < wb_accepted) b.env.error("test: the release was accepted before the writeback");
  if (!release_done)
    b.env.error("test: the release did not complete");
  else if (release_done <= watch.comp_cycle)
    b.env.error("test: release completed in cycle %" PRIu64 ", before the Comp of the writeback carrying its data in cycle %" PRIu64,
                release_done, watch.comp_cycle);
  b.flush_and_check(80000);
}, false, 200000);


// RECALL TIMEOUT UNDER WRITEBACK TRAFFIC
// As the recall timeout case, with slices 1 to 4, 6 and 7 storing and writing back
// granules of six other regions and sending ADD atomics to two more, so the
// poisoned writeback competes with that traffic for the tracker and the line
// buffer. The specification gives no bound for the poisoned write yet, so the
// region's return to service, seen as the fill of a read of it sent with the
// recall message (home latency 40), is held to the firing limit plus 200
// cycles and the write to 2,000 cycles after the message.
TestRegistration recall_timeout_wb_traffic("recall_timeout_wb_traffic", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // recall timeout
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  b.home.cfg.unique_on_shared_prob = 0;
  const int threshold = 4;
  const u64 fire_limit = 16 * threshold + 16;
  const u64 service_limit = fire_limit + 200;
  const u64 write_limit = 2000;
  b.apb_write(reg::SNP_TIMEOUT, threshold);
  std::vector<u64> regions = conflict_regions(53, 9);
  GranuleWatch watch;
  watch.granule = granule_in(regions[0], 0, 0);
  u64 granule = watch.granule;
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  if (!b.slices[0]->store(granule)) b.env.error("test: slice 0 cannot store to granule %" PRIx64, granule);
  fill_set(b, regions);
  auto base = b.monitor;
  watch_granule(b, watch);

  // Traffic
  std::vector<u64> traffic = regions_outside(130, 6, {regions[0]});
  std::vector<u64> atomic_granules = {granule_in(traffic[4], 1, 3), granule_in(traffic[5], 4, 3)};
  const int writers[] = {1, 2, 3, 4, 6, 7};
  for (int slice : writers) {
    Slice& s = *b.slices[slice];
    for (u64 region : traffic)
      for (int index = 0; index < 3; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 0.3;
    s.cfg.store_prob = 0.4;
    s.cfg.unique_prob = 0.7;
    s.cfg.drop_prob = 0.4;
    s.cfg.capacity = 64;
  }
  int atomics_sent = 0;
  b.pre_drive = [&](AgentIn&) {
    for (int slice : writers) {
      if (!b.env.rng.chance(0.02)) continue;
      u64 target = atomic_granules[b.env.rng.range(0, 1)];
      atomics_sent += b.slices[slice]->atomic((target << 6) | u64(8 * b.env.rng.range(0, 1)), AOP_ADD, 1,
                                              1ull << b.env.rng.range(0, 40));
    }
  };
  int slice_writebacks = 0;
  u64 irq_cycle = 0, fill_cycle = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) != granule && watch.recall_cycle &&
        !watch.dbid_cycle)
      slice_writebacks++;
    if (out.irq && watch.recall_cycle && !irq_cycle) irq_cycle = b.env.cycle - 1;
  };
  b.run(2000);

  // A read of another granule of the recalled region, sent with the recall
  // message, fills only once the region is back in service.
  u64 probe = granule_in(regions[0], 5, 1);
  on_message(b, granule, SSNP_RECALL, [&] { issue(b, 5, SREQ_READ_SHARED, probe); });
  auto traffic_step = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    traffic_step(in);
    if (!fill_cycle && b.slices[5]->state(probe) != GS_I) fill_cycle = b.env.cycle - 1;
  };
  b.home.cfg.latency = 40;
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 1500;
  b.ref.cfg.timeouts = true;
  take_victim(b, regions);
  b.run_until([&] { return fill_cycle != 0 && watch.poisoned_beats >= 2; }, 4000, "return to service and the poisoned writeback");
  u64 message = watch.recall_cycle;
  printf("recall message %" PRIu64 ", interrupt +%" PRId64 ", fill of a read of the region +%" PRId64
         ", poisoned WriteBackFull +%" PRId64 ", DBIDResp +%" PRId64 ", %d slice writebacks and %d atomics sent meanwhile\n",
         message, int64_t(irq_cycle - message), int64_t(fill_cycle - message), int64_t(watch.wb_cycle - message),
         int64_t(watch.dbid_cycle - message), slice_writebacks, atomics_sent);
  if (!message) b.env.error("test: no recall message for the dirty granule");
  if (!irq_cycle || irq_cycle < message + 48 || irq_cycle > message + fire_limit + 4)
    b.env.error("test: recall timeout interrupt in cycle %" PRIu64 ", window %" PRIu64 " to %" PRIu64, irq_cycle, message + 48,
                message + fire_limit + 4);
  if (!fill_cycle || fill_cycle > message + service_limit)
    b.env.error("test: read of the recalled region filled in cycle %" PRIu64 ", limit %" PRIu64 " for its return to service",
                fill_cycle, message + service_limit);
  if (!watch.wb_cycle || watch.poisoned_beats != 2)
    b.env.error("test: poisoned WriteBackFull not seen (%d WriteBackFull flits, %d poisoned beats)", watch.writebacks,
                watch.poisoned_beats);
  else if (watch.wb_cycle > message + write_limit)
    b.env.error("test: poisoned WriteBackFull in cycle %" PRIu64 ", limit %" PRIu64, watch.wb_cycle, message + write_limit);
  if (!b.slices[0]->answers_pending()) b.env.error("test: the slice answered before the checks, so the timeout was not needed");
  if (slice_writebacks < 5) b.env.error("test: cover not reached: only %d slice writebacks during the recall", slice_writebacks);

  // Late answer, then the traffic stops
  b.run_until([&] { return !b.slices[0]->answers_pending(); }, 2000, "late recall answer");
  b.run(100);
  if (watch.writebacks != 1) b.env.error("test: %d WriteBackFull flits for the timed-out granule, expected 1", watch.writebacks);
  b.pre_drive = nullptr;
  b.monitor = base;
  b.stop_traffic();
  b.run_until([&] { return atomics_answered(b); }, 20000, "atomic results");
  for (u64 line : atomic_granules) b.home.cpu_request(0, Home::CPU_READ, line, FSNP_UNIQUE);
  settle(b, 20000);
  int results = 0;
  for (auto& slice : b.slices) results += slice->atomic_results;
  if (results < 10) b.env.error("test: cover not reached: only %d atomic results", results);
  b.slices[0]->cfg.answer_delay_min = 0;
  b.slices[0]->cfg.answer_delay_max = 4;
  b.home.cfg.latency = 96;
  b.flush_and_check(80000);
}, false, 200000);

// BOTH TAG COPIES OF ONE WAY
// Region R sits in way 1 of its set and every slice holds a granule of it.
// Two-bit errors are injected into tag copy 0 and then tag copy 1 of that way.
// Each injection is followed at once by the scrub read, which repairs the
// corrupted copy from the other one, so both are correctable and nothing is
// fatal. The way then stays in service: snoops are answered as usual and a
// fill of the set recalls the way 0 region with the fewest present granules.
void expect_register(Bench& b, u32 addr, u32 value, const char* name, const char* when) {
  u32 seen = b.apb_read(addr);
  if (seen != value) b.env.error("test: %s: %s reads %08x, expected %08x", when, name, seen, value);
}

TestRegistration ras_ue_both_tags("ras_ue_both_tags", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(61, 9);
  u64 region = regions[1];
  u64 first = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_SHARED, first);
  settle(b);
  std::vector<u64> held;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    held.push_back(granule_in(region, slice, 0));
    issue(b, slice, slice % 2 ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, held.back());
  }
  settle(b);
  for (int slice = 1; slice < NUM_SLICES; slice += 2) b.slices[slice]->store(held[slice]);
  int irq_high = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    irq_high += out.irq;
  };

  const u32 dslice = u32(dslice_of_region(region)), set = u32(set_of_region(region));
  for (int copy = 1; copy <= 2; copy++) {
    size_t messages = record.messages.size();
    inject_error(b, region, 1, copy, 3ull << 20);
    b.run(40);
    const char* when = copy == 1 ? "after the error in tag copy 0" : "after the error in tag copy 1";
    u32 info = 1u | (copy == 2 ? 2u : 0u) | 11u << 4 | 2u << 8 | dslice << 12 | set << 16 | 1u << 24 | 1u << 28;
    expect_register(b, reg::IRQ_RAW, 1u << reg::DIR_CE, "IRQ_RAW", when);
    expect_register(b, reg::STATUS, 1, "STATUS", when);
    expect_register(b, reg::CNT_DIR_CE, u32(copy), "CNT_DIR_CE", when);
    expect_register(b, reg::CNT_DIR_UE, 0, "CNT_DIR_UE", when);
    expect_register(b, reg::ERR_INFO, info, "ERR_INFO", when);
    expect_register(b, reg::ERR_ADDR_LO, u32(region << 11), "ERR_ADDR_LO", when);
    expect_register(b, reg::ERR_ADDR_HI, u32(region >> 21), "ERR_ADDR_HI", when);
    u32 syndrome = b.apb_read(reg::ERR_SYNDROME);
    if (!syndrome || (syndrome & ~0xFFu))
      b.env.error("test: %s: ERR_SYNDROME reads %08x, expected a nonzero SECDED syndrome in 7:0", when, syndrome);
    for (size_t index = messages; index < record.messages.size(); index++)
      b.env.error("test: %s: %s for granule %" PRIx64 " after a correctable error", when, ssnp_name(record.messages[index].op),
                  record.messages[index].granule);
  }
  if (irq_high) b.env.error("test: o_irq high for %d cycles, only DIR_CE was raised and it is not enabled", irq_high);
  for (int slice = 0; slice < NUM_SLICES; slice++) expect_state(b, slice, held[slice], slice % 2 ? GS_U : GS_S);

  // Snoops after the errors
  size_t messages = record.messages.size();
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.home.raw_snoop(FSNP_SHARED, held[slice]);
    b.home.raw_snoop(FSNP_SHARED, granule_in(region, slice, 2));
  }
  settle(b);
  std::set<u64> reached;
  for (size_t index = messages; index < record.messages.size(); index++) reached.insert(record.messages[index].granule);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (!reached.count(held[slice])) b.env.error("test: snoop of held granule %" PRIx64 " did not reach slice %d", held[slice], slice);
    if (reached.count(granule_in(region, slice, 2)))
      b.env.error("test: snoop of granule %" PRIx64 ", which no slice holds, reached slice %d", granule_in(region, slice, 2), slice);
  }

  // Ways 2 to 7 with two granules each, then a ninth region needs a victim
  messages = record.messages.size();
  for (int way = 2; way < 8; way++) {
    issue(b, way % 8, SREQ_READ_SHARED, granule_in(regions[way], way % 8, 0));
    issue(b, (way + 3) % 8, SREQ_READ_SHARED, granule_in(regions[way], (way + 3) % 8, 1));
    settle(b);
  }
  u64 last = granule_in(regions[8], 5, 0);
  issue(b, 5, SREQ_READ_SHARED, last);
  settle(b, 20000);
  int recalls = 0;
  for (size_t index = messages; index < record.messages.size(); index++) {
    if (record.messages[index].op != SSNP_RECALL) continue;
    recalls++;
    if (record.messages[index].granule != first)
      b.env.error("test: recall of granule %" PRIx64 ", expected only the way 0 region's granule %" PRIx64,
                  record.messages[index].granule, first);
  }
  if (recalls != 1) b.env.error("test: %d recall messages for the ninth region, expected 1", recalls);
  expect_state(b, 5, last, GS_S);
  expect_state(b, 0, first, GS_I);
  expect_register(b, reg::CNT_DIR_CE, 2, "CNT_DIR_CE", "at the end");
  expect_register(b, reg::STATUS, 1, "STATUS", "at the end");
  b.monitor = previous;
  b.flush_and_check();
}, false, 150000);


// QUEUED WRITEBACK, SNOOP, THEN AN UNCORRECTABLE ERROR
// Slice 6 holds G unique and dirty in a region that slices 2 and 3 also hold.
// Sixty slow reads take the read-class entries, so slice 6's read of another
// region waits for one and its WriteBackFull of G waits behind it at the port.
// A CPU read snoops G, the snoop is forwarded and slice 6 answers with the data
// from its writeback buffer. A two-bit error then hits the state codeword of
// G's region while recall answers take 800 cycles, so the writeback is checked
// during the recovery. The snoop took the data, so no valid WriteData of G may
// follow.
TestRegistration ras_ue_queued_writeback("ras_ue_queued_writeback", [](Bench& b) {
  start(b);
  b.home.cfg.extra_snoop_prob = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  constexpr int OWNER = 6;
  u64 region = region_number(150);
  u64 granule = granule_in(region, OWNER, 0);
  issue(b, OWNER, SREQ_READ_UNIQUE, granule);
  issue(b, 2, SREQ_READ_SHARED, granule_in(region, 2, 0));
  issue(b, 3, SREQ_READ_SHARED, granule_in(region, 3, 0));
  settle(b);
  b.slices[OWNER]->store(granule);

  // Port events of G, its region's recall and slice 6's queued read
  u64 queued_read = granule_on(OWNER, 160);
  u64 wb_accepted = 0, snoop_answered = 0, read_sent = 0;
  int reads_sent = 0, recall_messages = 0, recall_answers = 0, open_at_read = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.sreq_valid[OWNER] && out.sreq_ready[OWNER] && in.sreq[OWNER].op == SREQ_WRITEBACK && in.sreq[OWNER].beat == 0 &&
        granule_of(in.sreq[OWNER].addr) == granule)
      wb_accepted = b.env.cycle;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 1 && wb_accepted) snoop_answered = b.env.cycle;
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) {
      reads_sent++;
      if (granule_of(out.txreq.addr) == queued_read) {
        read_sent = b.env.cycle;
        open_at_read = recall_messages - recall_answers;
      }
    }
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].op == SSNP_RECALL &&
          region_of(out.ssnp[slice].granule) == region)
        recall_messages++;
      if (in.ssnp_rsp_valid[slice] && out.ssnp_rsp_ready[slice] && in.ssnp_rsp[slice].id >= 512 &&
          (!in.ssnp_rsp[slice].dirty || in.ssnp_rsp[slice].beat == 1))
        recall_answers++;
    }
  };

  b.home.cfg.latency = 700;
  const int readers[] = {0, 1, 2, 3, 4, 5};
  for (int slice : readers)
    for (int index = 0; index < 10; index++)
      issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 152 + index / 4, index % 4));
  b.run_until([&] { return reads_sent >= 60; }, 3000, "60 reads at the home");
  issue(b, OWNER, SREQ_READ_SHARED, queued_read);
  issue(b, OWNER, SREQ_WRITEBACK, granule);
  b.run_until([&] { return wb_accepted != 0; }, 500, "handshake of the writeback of G");
  b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_SHARED);
  b.run_until([&] { return snoop_answered != 0; }, 500, "SnpRespData for G");

  for (auto& slice : b.slices) slice->cfg.answer_delay_min = slice->cfg.answer_delay_max = 800;
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  inject_error(b, region, 0, 0, 0x11);
  b.run_until([&] { return read_sent != 0; }, 3000, "slice 6's queued read sent");
  printf("writeback accepted in cycle %" PRIu64 ", SnpRespData in %" PRIu64 ", queued read sent in %" PRIu64
         " with %d recall answers of the region outstanding\n",
         wb_accepted, snoop_answered, read_sent, open_at_read);
  if (open_at_read <= 0) b.env.error("test: cover not reached: the recovery ended before the writeback left its port");
  b.home.cfg.latency = 96;
  settle(b, 20000);
  for (auto& slice : b.slices) {
    slice->cfg.answer_delay_min = 0;
    slice->cfg.answer_delay_max = 4;
  }
  u32 count = b.apb_read(reg::CNT_DIR_UE);
  if (count != 1) b.env.error("test: CNT_DIR_UE reads %u, expected 1", count);
  b.monitor = previous;
  b.flush_and_check();
}, false, 100000);


// RELEASE BEHIND A WRITEBACK WHOSE RECALL CLAIM A SNOOP TAKES
// Slice 2 holds G unique and dirty, slice 6 holds H of the same region, and
// the region is made the victim while slice 2 keeps the recall message at its
// port. Sixty reads of 400 cycles take the read-class entries, so a read of
// slice 2 waits for one and its WriteBackFull of G (stream 6) waits behind it,
// and slice 5 sends a release on stream 6. Slice 2 then answers the recall from
// its writeback buffer, so the recall claims the data, and slice 6 answers
// after 300 cycles, so the claim stays with the recall. A CPU write snoops G
// at 0 to 30 cycles after the first CompData of the slow reads, which sweeps the
// snoop's take of the claim across the writeback's check. The SnpRespData
// performs the write, so the release must complete. The wait is limited to
// 20,000 cycles, as the specification gives no bound.
TestRegistration fence_wb_claim_snooped("fence_wb_claim_snooped", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;  // slice 2 holds its snoop channel
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  for (int step = 0; step < 16; step++) {
    int offset = 2 * step;
    std::vector<u64> regions = conflict_regions(60 + step, 9);
    u64 granule = granule_in(regions[0], 2, 0), other = granule_in(regions[0], 6, 0);
    issue(b, 2, SREQ_READ_UNIQUE, granule);
    issue(b, 6, SREQ_READ_SHARED, other);
    settle(b);
    if (!b.slices[2]->store(granule)) b.env.error("test: slice 2 cannot store to granule %" PRIx64, granule);
    fill_set(b, regions);

    int reads_sent = 0;
    u64 first_fill = 0, wb_accepted = 0, release_accepted = 0, release_done = 0, wb_comp = 0, snoop_data = 0;
    bool message_waiting = false;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      u64 now = b.env.cycle;
      if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) reads_sent++;
      if (in.rxdat_valid && reads_sent >= 60 && !first_fill) first_fill = now;
      if (out.ssnp_valid[2] && out.ssnp[2].op == SSNP_RECALL && out.ssnp[2].granule == granule) message_waiting = true;
      if (in.sreq_valid[2] && out.sreq_ready[2] && in.sreq[2].op == SREQ_WRITEBACK && in.sreq[2].beat == 0 &&
          granule_of(in.sreq[2].addr) == granule)
        wb_accepted = now;
      if (in.sreq_valid[5] && out.sreq_ready[5] && in.sreq[5].op == SREQ_FENCE) release_accepted = now;
      if (out.srsp_valid[5] && out.srsp[5].op == SRSP_FENCE && !release_done) release_done = now;
      if (out.srsp_valid[2] && out.srsp[2].op == SRSP_WB_COMP && wb_accepted && !wb_comp) wb_comp = now;
      if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 1 && release_accepted && !snoop_data)
        snoop_data = now;
    };

    // Victim recall held at slice 2, then the slow reads
    b.slices[2]->cfg.ssnp_ready_prob = 0;
    b.slices[2]->cfg.answer_delay_max = 0;
    b.slices[6]->cfg.answer_delay_min = b.slices[6]->cfg.answer_delay_max = 300;
    take_victim(b, regions);
    b.run_until([&] { return message_waiting; }, 3000, "recall message for G at slice 2");
    const int readers[] = {0, 1, 3, 4, 6, 7};
    b.home.cfg.latency = 400;
    reads_sent = 0;
    for (int slice : readers)
      for (int index = 0; index < 10; index++)
        issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 72 + index / 4, index % 4));
    b.run_until([&] { return reads_sent >= 60; }, 3000, "60 slow reads at the home");
    b.home.cfg.latency = 30;
    issue(b, 2, SREQ_READ_SHARED, granule_on(2, 76, 0));
    b.slices[2]->cfg.write_stream = 6;
    issue(b, 2, SREQ_WRITEBACK, granule);
    b.run_until([&] { return wb_accepted != 0; }, 2000, "writeback handshake");
    if (!b.slices[5]->fence(6, RELEASE, SYSTEM)) b.env.error("test: slice 5 could not queue the release");
    b.run_until([&] { return release_accepted != 0; }, 2000, "release handshake");
    b.slices[2]->cfg.ssnp_ready_prob = 1;

    // Snoop swept from the first slow fill on
    b.run_until([&] { return first_fill != 0; }, 2000, "first CompData of the slow reads");
    b.run(offset);
    b.home.cpu_request(0, Home::CPU_WRITE, granule, FSNP_UNIQUE);
    if (!b.run_until([&] { return release_done != 0; }, 20000, "completion of the release after the snoop")) {
      printf("offset %d: first slow fill %" PRIu64 ", SnpRespData %" PRIu64 ", slice SRSP_WB_COMP %" PRIu64
             ", release not completed\n%s",
             offset, first_fill, snoop_data, wb_comp, b.ref.pending_summary().c_str());
      b.monitor = previous;
      return;
    }
    settle(b, 20000);
    b.monitor = previous;
    b.slices[2]->cfg.answer_delay_max = 4;
    b.slices[6]->cfg.answer_delay_min = 0;
    b.slices[6]->cfg.answer_delay_max = 4;
    printf("offset %d: first slow fill %" PRIu64 ", SnpRespData %" PRIu64 ", slice SRSP_WB_COMP %" PRIu64
           ", release completed %" PRIu64 "\n",
           offset, first_fill, snoop_data, wb_comp, release_done);
    if (!snoop_data) b.env.error("test: cover not reached: no SnpRespData took G's data at offset %d", offset);
    for (auto& slice : b.slices) slice->flush();
    settle(b, 20000);
  }
  b.flush_and_check(80000);
}, false, 400000);


// SLICE WRITEBACK BEHIND A TIMED-OUT CLAIMED WRITEBACK
// As fence_wb_after_claim_dbid, but the 60 reads that hold the read-class
// entries are refused with RetryAck and granted 2,000 cycles later, and
// TRK_TIMEOUT is 8. The recall's claimed writeback of G gets DBIDResp after 30
// cycles and its Comp 2,500 cycles after WriteData, so its tracker timeout
// fires between the two. Slice 2's WriteBackFull of G leaves its port once the
// granted reads complete, after that DBIDResp and before that Comp. Its check
// waits for the Comp, so SRSP_WB_COMP and the release on stream 6 must follow
// the Comp, and G's data goes to the home once.
TestRegistration fence_wb_claim_timeout("fence_wb_claim_timeout", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.timeouts = true;
  b.ref.cfg.snoop_bound = 0;  // tracker timeout
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  std::vector<u64> regions = conflict_regions(41, 9);
  GranuleWatch watch;
  watch.granule = granule_in(regions[0], 2, 0);
  u64 granule = watch.granule;
  issue(b, 2, SREQ_READ_UNIQUE, granule);
  settle(b);
  if (!b.slices[2]->store(granule)) b.env.error("test: slice 2 cannot store to granule %" PRIx64, granule);
  fill_set(b, regions);
  watch_granule(b, watch);

  u64 queued_read = granule_on(2, 76, 0);
  int reads_sent = 0;
  u64 wb_accepted = 0, release_accepted = 0, release_done = 0, wb_comp = 0, read_sent = 0;
  bool message_waiting = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) {
      reads_sent++;
      if (granule_of(out.txreq.addr) == queued_read && !read_sent) read_sent = now;
    }
    if (out.ssnp_valid[2] && out.ssnp[2].op == SSNP_RECALL && out.ssnp[2].granule == granule) message_waiting = true;
    if (in.sreq_valid[2] && out.sreq_ready[2] && in.sreq[2].op == SREQ_WRITEBACK && in.sreq[2].beat == 0 &&
        granule_of(in.sreq[2].addr) == granule)
      wb_accepted = now;
    if (in.sreq_valid[5] && out.sreq_ready[5] && in.sreq[5].op == SREQ_FENCE) release_accepted = now;
    if (out.srsp_valid[5] && out.srsp[5].op == SRSP_FENCE && !release_done) release_done = now;
    if (out.srsp_valid[2] && out.srsp[2].op == SRSP_WB_COMP && wb_accepted && !wb_comp) wb_comp = now;
  };

  // Victim recall held at slice 2, then 60 reads held under Retry
  b.slices[2]->cfg.ssnp_ready_prob = 0;
  b.slices[2]->cfg.answer_delay_max = 0;
  take_victim(b, regions);
  b.run_until([&] { return message_waiting; }, 3000, "recall message for G at slice 2");
  const int readers[] = {0, 1, 3, 4, 6, 7};
  b.home.cfg.latency = 30;
  b.home.cfg.retry_prob = 1;
  b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 2000;
  reads_sent = 0;
  for (int slice : readers)
    for (int index = 0; index < 10; index++) issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 72 + index / 4, index % 4));
  b.run_until([&] { return reads_sent >= 60; }, 3000, "60 reads refused by the home");
  b.run(20);
  b.home.cfg.retry_prob = 0;
  b.home.cfg.grant_delay_min = 4;
  b.home.cfg.grant_delay_max = 40;

  // Slice 2's read and writeback wait at the port, then the recall answer
  issue(b, 2, SREQ_READ_SHARED, queued_read);
  b.slices[2]->cfg.write_stream = 6;
  issue(b, 2, SREQ_WRITEBACK, granule);
  b.run_until([&] { return wb_accepted != 0; }, 2000, "writeback handshake");
  if (!b.slices[5]->fence(6, RELEASE, SYSTEM)) b.env.error("test: slice 5 could not queue the release");
  b.run_until([&] { return release_accepted != 0; }, 2000, "release handshake");
  b.apb_write(reg::TRK_TIMEOUT, 8);
  b.home.cfg.write_comp_delay = 2500;
  b.slices[2]->cfg.ssnp_ready_prob = 1;
  b.run_until([&] { return watch.comp_cycle != 0; }, 6000, "Comp of the claimed writeback");
  b.home.cfg.write_comp_delay = 2;
  settle(b, 20000);
  b.monitor = previous;
  b.slices[2]->cfg.answer_delay_max = 4;
  b.home.cfg.latency = 96;

  bool timed_out = irq_raw_bit(b, reg::TRK_TMO);
  printf("writeback accepted %" PRIu64 ", release accepted %" PRIu64 ", recall answer %" PRIu64 ", claimed WriteBackFull %" PRIu64
         ", DBIDResp %" PRIu64 ", queued read sent %" PRIu64 ", slice SRSP_WB_COMP %" PRIu64 ", Comp %" PRIu64
         ", release completed %" PRIu64 ", tracker timeout %d\n",
         wb_accepted, release_accepted, watch.answer_cycle, watch.wb_cycle, watch.dbid_cycle, read_sent, wb_comp,
         watch.comp_cycle, release_done, timed_out);
  if (!watch.answer_dirty) b.env.error("test: slice 2 did not answer the recall with the dirty data");
  if (watch.writebacks != 1) b.env.error("test: %d WriteBackFull flits for G, expected the recall's only", watch.writebacks);
  if (watch.valid_beats != 2) b.env.error("test: %d beats of G's data with data_valid, expected 2", watch.valid_beats);
  if (!timed_out) b.env.error("test: cover not reached: no tracker timeout");
  if (!(watch.dbid_cycle && read_sent > watch.dbid_cycle && read_sent < watch.comp_cycle))
    b.env.error("test: cover not reached: slice 2's queued read did not leave between DBIDResp and Comp");
  if (!wb_comp || wb_comp <= watch.comp_cycle)
    b.env.error("test: SRSP_WB_COMP of the slice's writeback in cycle %" PRIu64 ", not after the Comp in cycle %" PRIu64,
                wb_comp, watch.comp_cycle);
  if (!release_done || release_done <= watch.comp_cycle)
    b.env.error("test: release completed in cycle %" PRIu64 ", not after the Comp in cycle %" PRIu64, release_done,
                watch.comp_cycle);
  b.apb_write(reg::TRK_TIMEOUT, 0x100);
  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  issue(b, 2, SREQ_READ_SHARED, granule);
  settle(b);
  b.flush_and_check();
}, false, 200000);


// EVICT BEHIND A WAITING RECALL MESSAGE
// Slice 1 holds G shared, and the victim recall's message for G waits at its
// port while the slice keeps both ready signals low. The slice then evicts G.
// A slice takes messages without waiting on its response channel, so once the
// message waits, the Evict's SRSP_COMP must not be offered until the message
// has gone. The slice raises both ready signals in one cycle in the first
// variant, and takes the message 20 cycles before the response in the second.
TestRegistration recall_message_then_evict("recall_message_then_evict", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // slice 1 holds both ready signals
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  constexpr int PORT = 1;
  bool hold_message = false, hold_response = false;
  auto previous_drive = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    if (previous_drive) previous_drive(in);
    if (hold_message) in.ssnp_ready[PORT] = false;
    if (hold_response) in.srsp_ready[PORT] = false;
  };
  int offered_early = 0;
  for (int variant = 0; variant < 2; variant++) {
    std::vector<u64> regions = conflict_regions(42 + variant, 9);
    u64 granule = granule_in(regions[0], PORT, 0);
    issue(b, PORT, SREQ_READ_SHARED, granule);
    settle(b);
    fill_set(b, regions);
    bool message_waiting = false, comp_offered = false;
    u64 message_taken = 0, comp_taken = 0;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      bool message = out.ssnp_valid[PORT] && out.ssnp[PORT].op == SSNP_RECALL && out.ssnp[PORT].granule == granule;
      if (message) {
        message_waiting = true;
        if (in.ssnp_ready[PORT] && !message_taken) message_taken = b.env.cycle;
      }
      if (out.srsp_valid[PORT] && out.srsp[PORT].op == SRSP_COMP) {
        if (message && !message_taken) comp_offered = true;
        if (in.srsp_ready[PORT] && !comp_taken) comp_taken = b.env.cycle;
      }
    };
    hold_message = hold_response = true;
    take_victim(b, regions);
    b.run_until([&] { return message_waiting; }, 3000, "recall message for G waiting at the port");
    issue(b, PORT, SREQ_EVICT, granule);
    b.run(100);
    hold_message = false;
    if (variant == 1) b.run(20);
    hold_response = false;
    b.run_until([&] { return message_taken && comp_taken; }, 2000, "recall message and SRSP_COMP taken");
    settle(b);
    b.monitor = previous;
    printf("variant %d: SRSP_COMP offered while the message waited %d, message taken %" PRIu64 ", SRSP_COMP taken %" PRIu64 "\n",
           variant, comp_offered, message_taken, comp_taken);
    offered_early += comp_offered;
    expect_state(b, PORT, granule, GS_I);
    for (auto& slice : b.slices) slice->flush();
    settle(b, 20000);
  }
  b.pre_drive = previous_drive;
  if (offered_early) b.env.error("test: SRSP_COMP of the Evict offered while the recall message for G waited, in %d variants", offered_early);
  b.flush_and_check();
});


// SNOOP AND VICTIM RECALL AROUND A HELD FILL, THEN A WRITEBACK
// Slice 2 reads G unique and keeps the SRSP_DATA at its port until cycle T.
// G's region, where G is the only present granule, becomes the victim of a
// read of the set, and a CPU read snoops G. The CPU read is queued at the home
// 8 cycles before T to 8 cycles after it, and the victim read 60 to 20 cycles
// before T, on a 5 x 5 grid, with slice 2 answering messages at once and then
// after 30 cycles. The slice stores and writes G back as soon as it holds the
// fill, so a forwarded snoop finds G in its writeback buffer and takes the
// data. No valid WriteData of G may follow.
//
// With SnpShared the slice answers S with the data, so the recall entry must
// hold G S afterwards and a writeback checked later goes no further. The slice
// model answers from its writeback buffer with I, so slice 2 sends this
// WriteBackFull as a raw request and keeps its line, which answers SSNP_SHARED
// S with the dirty data and a later recall message I. The line is dropped
// from the model at the end of the variant.
static void held_fill_writeback_rounds(Bench& b, int snoop_op) {
  start(b);
  const bool shared = snoop_op == FSNP_SHARED;
  b.ref.cfg.snoop_bound = 0;  // slice 2 holds its response channel
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  b.home.cfg.cpu_latency = 4;
  constexpr int PORT = 2;
  if (shared) b.slices[PORT]->cfg.keep_shared_prob = 1;
  bool hold_fill = false;
  auto previous_drive = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    if (previous_drive) previous_drive(in);
    if (hold_fill) in.srsp_ready[PORT] = false;
  };
  int both = 0;
  for (int variant = 0; variant < 50; variant++) {
    int snoop_at = 4 * (variant % 5) - 8, victim_at = -60 + 10 * (variant / 5 % 5);
    int delay = variant < 25 ? 0 : 30;
    b.slices[PORT]->cfg.answer_delay_min = delay;
    b.slices[PORT]->cfg.answer_delay_max = delay + 4;
    std::vector<u64> regions = conflict_regions(44 + variant, 9);
    u64 granule = granule_in(regions[0], PORT, 0);
    b.home.cfg.latency = 96;
    fill_set(b, regions);
    bool fill_waiting = false, acked = false;
    int read_txn = -1, snoops = 0, recalls = 0;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (out.txreq_valid && out.txreq.op == FREQ_READ_UNIQUE && granule_of(out.txreq.addr) == granule) read_txn = out.txreq.txn;
      if (out.srsp_valid[PORT] && out.srsp[PORT].op == SRSP_DATA) fill_waiting = true;
      if (out.txrsp_valid && out.txrsp.op == FTXRSP_COMP_ACK && read_txn >= 0) acked = true;
      if (out.ssnp_valid[PORT] && in.ssnp_ready[PORT] && out.ssnp[PORT].granule == granule)
        (out.ssnp[PORT].op == SSNP_RECALL ? recalls : snoops)++;
    };
    hold_fill = true;
    issue(b, PORT, SREQ_READ_UNIQUE, granule);
    b.run_until([&] { return fill_waiting && acked; }, 2000, "fill of G held at the port after CompAck");
    b.home.cfg.latency = 30;
    bool written = false;
    for (int at = -70; at < 100; at++) {
      if (at == victim_at) take_victim(b, regions);
      if (at == snoop_at) b.home.cpu_request(0, Home::CPU_READ, granule, snoop_op);
      if (at == 0) hold_fill = false;
      if (!written && b.slices[PORT]->state(granule) == GS_U) {
        b.slices[PORT]->store(granule);
        if (shared)
          raw_writeback(b, PORT, granule);
        else
          issue(b, PORT, SREQ_WRITEBACK, granule);
        written = true;
      }
      b.run(1);
    }
    settle(b, 20000);
    b.monitor = previous;
    printf("variant %d: CPU read at %d, victim read at %d, answers after %d: %d snoop and %d recall messages for G\n",
           variant, snoop_at, victim_at, delay, snoops, recalls);
    b.slices[PORT]->cfg.answer_delay_min = 0;
    b.slices[PORT]->cfg.answer_delay_max = 4;
    both += snoops && recalls;
    if (shared) b.slices[PORT]->drop(granule);
    for (auto& slice : b.slices) slice->flush();
    settle(b, 20000);
  }
  printf("%d variants sent G both a snoop and a recall message\n", both);
  b.home.cfg.latency = 96;
  b.pre_drive = previous_drive;
  b.flush_and_check();
}

TestRegistration recall_snoop_held_fill_writeback("recall_snoop_held_fill_writeback", [](Bench& b) {
  held_fill_writeback_rounds(b, FSNP_UNIQUE);
}, false, 400000);

TestRegistration recall_snoop_shared_writeback("recall_snoop_shared_writeback", [](Bench& b) {
  held_fill_writeback_rounds(b, FSNP_SHARED);
}, false, 400000);


// SNOOP AGAINST AN ATOMIC'S GRANULE RECALL
// Slice 1 owns G and slice 6 holds N of G's region shared. In the near
// variant slices 2 and 3 run ADDs on G, so the atomic unit holds its line,
// and slices 3, 4 and 5 send more ADDs two cycles after slice 1's ReadUnique
// of G. In the far variant snoops take the line from under queued ADDs until
// G is far, and slices 2 to 5 keep ADDs queued throughout. Either way an
// atomic checked after the read's CompAck finds slice 1 holding G and starts
// a granule recall, whose message waits until the slice has taken its fill.
// Slice 1 stores to G as soon as it holds it, and a CPU read snoops G
// (SnpUnique) 0 to 12 cycles after that CompAck, and its answer must carry
// the slice's dirty data in SnpRespData I. The ports do not show when the
// recall starts, so a round is in the window when SSNP_UNIQUE reaches slice 1
// after its fill and ahead of any recall message, while atomics of G are
// queued and none has gone to the home since the read.
struct GranuleRecallSnoop {
  u64 granule = 0;
  bool armed = false;       // slice 1's ReadUnique has been issued
  int read_txn = -1;
  int read_dbid = -1;
  u64 ack_cycle = 0;
  u64 fill_taken = 0;       // last beat of SRSP_DATA accepted by slice 1
  u64 forward_cycle = 0;    // SSNP_UNIQUE to slice 1
  u64 recall_cycle = 0;     // first SSNP_RECALL of G
  int message_id = -1;      // first message of G to slice 1
  int queued_at_forward = 0;
  int home_requests = 0;    // acquisitions and far atomics of G after slice 1's read
  int first_request_op = -1;
  int home_requests_at_forward = 0;
  Data slice_data;
  int slice_beats = 0;
  int snoop_txn = -1;
  u64 snoop_cycle = 0;
  u64 answered_cycle = 0;
  bool answer_data = false;
  int answer_state = -1;
  int valid_beats = 0;
  Data answer;
};

void watch_recall_snoop(Bench& b, GranuleRecallSnoop& watch, const std::vector<int>& atomic_ports) {
  auto previous = b.monitor;
  b.monitor = [&b, &watch, atomic_ports, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!watch.armed) return;
    u64 now = b.env.cycle;
    u64 granule = watch.granule;

    // Slice 1's read, its CompAck and the fill
    if (out.txreq_valid && granule_of(out.txreq.addr) == granule &&
        (out.txreq.op == FREQ_READ_UNIQUE || out.txreq.op == FREQ_ATOMIC)) {
      if (watch.read_txn < 0 && out.txreq.op == FREQ_READ_UNIQUE)
        watch.read_txn = out.txreq.txn;
      else if (watch.read_txn >= 0 && !watch.home_requests++)
        watch.first_request_op = out.txreq.op;
    }
    if (in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA && in.rxdat.txn == watch.read_txn && watch.read_dbid < 0)
      watch.read_dbid = in.rxdat.dbid;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_COMP_ACK && watch.read_dbid >= 0 && out.txrsp.txn == watch.read_dbid &&
        !watch.ack_cycle)
      watch.ack_cycle = now;
    if (out.srsp_valid[1] && in.srsp_ready[1] && out.srsp[1].op == SRSP_DATA && out.srsp[1].last && watch.ack_cycle &&
        !watch.fill_taken)
      watch.fill_taken = now;

    // Messages of G and slice 1's answer to the first
    if (out.ssnp_valid[1] && in.ssnp_ready[1] && out.ssnp[1].granule == granule) {
      if (watch.message_id < 0) watch.message_id = out.ssnp[1].id;
      if (out.ssnp[1].op == SSNP_RECALL && !watch.recall_cycle) watch.recall_cycle = now;
      if (out.ssnp[1].op == SSNP_UNIQUE && !watch.forward_cycle) {
        watch.forward_cycle = now;
        watch.home_requests_at_forward = watch.home_requests;
        for (int port : atomic_ports) watch.queued_at_forward += b.slices[port]->atomic_pending(granule);
      }
    }
    if (in.ssnp_rsp_valid[1] && out.ssnp_rsp_ready[1] && in.ssnp_rsp[1].id == watch.message_id && in.ssnp_rsp[1].dirty &&
        watch.slice_beats < 2) {
      const SSnpRsp& flit = in.ssnp_rsp[1];
      for (int w = 0; w < BEAT_WORDS; w++) watch.slice_data.word[4 * flit.beat + w] = flit.data[w];
      watch.slice_data.poison |= (flit.poison & 15) << (4 * flit.beat);
      watch.slice_beats++;
    }

    // The home's snoop and its answer
    if (in.rxsnp_valid && in.rxsnp.granule == granule && watch.snoop_txn < 0) {
      watch.snoop_txn = in.rxsnp.txn;
      watch.snoop_cycle = now;
    }
    if (watch.snoop_txn < 0 || watch.answered_cycle) return;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP && out.txrsp.txn == watch.snoop_txn) {
      watch.answered_cycle = now;
      watch.answer_state = out.txrsp.state;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.txn == watch.snoop_txn) {
      watch.valid_beats += out.txdat.data_valid;
      for (int w = 0; w < BEAT_WORDS; w++) watch.answer.word[4 * out.txdat.beat + w] = out.txdat.data[w];
      watch.answer.poison |= (out.txdat.poison & 15) << (4 * out.txdat.beat);
      if (out.txdat.beat == 1) {
        watch.answered_cycle = now;
        watch.answer_data = true;
        watch.answer_state = out.txdat.state;
      }
    }
  };
}

enum class RecallRound { IN_WINDOW, FORWARDED, MESSAGE_FIRST, NO_MESSAGE };

RecallRound granule_recall_round(Bench& b, bool far, int delay) {
  constexpr int OWNER = 1, HOLDER = 6;
  const char* variant = far ? "far" : "near";
  u64 region = region_number((far ? 200 : 180) + delay);
  u64 granule = granule_in(region, OWNER, 0);
  u64 present = granule_in(region, HOLDER, 0);
  const std::vector<int> atomic_ports = far ? std::vector<int>{2, 3, 4, 5} : std::vector<int>{3, 4, 5};
  auto saved_monitor = b.monitor;
  auto saved_drive = b.pre_drive;
  issue(b, HOLDER, SREQ_READ_SHARED, present);
  settle(b);
  b.home.cfg.latency = 15;

  GranuleRecallSnoop watch;
  watch.granule = granule;
  watch_recall_snoop(b, watch, atomic_ports);
  bool feeding = false, stored = false, requested = false;
  int far_atomics = 0;
  b.pre_drive = [&](AgentIn& in) {
    if (saved_drive) saved_drive(in);
    if (feeding)
      for (int port : atomic_ports)
        if (b.slices[port]->atomics_outstanding() < 4)
          b.slices[port]->atomic((granule << 6) | u64(8 * port), AOP_ADD, 1, b.env.rng.next() | 3);
    if (watch.armed && !stored && b.slices[OWNER]->state(granule) == GS_U) stored = b.slices[OWNER]->store(granule);
  };
  auto inner = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    inner(in, out);
    if (out.txreq_valid && out.txreq.op == FREQ_ATOMIC && granule_of(out.txreq.addr) == granule) far_atomics++;
    if (!requested && watch.ack_cycle && b.env.cycle >= watch.ack_cycle + u64(delay)) {
      requested = true;
      b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
    }
  };

  // Atomic line of G, or G far
  if (far) {
    feeding = true;
    for (int cycle = 0; cycle < 6000 && !far_atomics; cycle++) {
      if (cycle % 25 == 10) b.home.cpu_request(cycle % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
      b.run(1);
    }
    b.run(100);
    if (!far_atomics) b.env.error("test: far, delay %d: G did not go far within 6,000 cycles", delay);
  } else {
    for (int port : {2, 3})
      if (!b.slices[port]->atomic((granule << 6) | u64(8 * (port - 2)), AOP_ADD, 1, 0x100 + u64(port)))
        b.env.error("test: near, delay %d: slice %d refused an atomic", delay, port);
    b.run_until([&] { return atomics_answered(b); }, 2000, "results of the first atomics");
  }

  // Slice 1's read, with atomics behind it
  watch.armed = true;
  issue(b, OWNER, SREQ_READ_UNIQUE, granule);
  if (!far) {
    b.run(2);
    for (int port : atomic_ports)
      if (!b.slices[port]->atomic((granule << 6) | u64(8 * (port - 3)), AOP_ADD, 1, 0x3000u << port))
        b.env.error("test: near, delay %d: slice %d refused an atomic", delay, port);
  }
  b.run_until([&] { return watch.answered_cycle != 0; }, 3000, "answer to the snoop of G");
  feeding = false;
  b.run_until([&] { return atomics_answered(b); }, 5000, "results of the atomics of G");
  settle(b, 5000);
  b.monitor = saved_monitor;
  b.pre_drive = saved_drive;

  bool forwarded = watch.forward_cycle && (!watch.recall_cycle || watch.forward_cycle < watch.recall_cycle);
  bool window = forwarded && watch.fill_taken && watch.forward_cycle > watch.fill_taken && watch.queued_at_forward &&
                !watch.home_requests_at_forward;
  printf("%s, delay %2d: CompAck %" PRIu64 ", fill taken %" PRIu64 ", RXSNP %" PRIu64 ", SSNP_UNIQUE %" PRIu64
         ", SSNP_RECALL %" PRIu64 ", %d ports with atomics queued, answered %" PRIu64 " %s %s%s\n",
         variant, delay, watch.ack_cycle, watch.fill_taken, watch.snoop_cycle, watch.forward_cycle, watch.recall_cycle,
         watch.queued_at_forward, watch.answered_cycle, watch.answer_data ? "SnpRespData" : "SnpResp",
         watch.answer_state >= 0 ? gstate_name(watch.answer_state) : "-", window ? " (in the window)" : "");

  // The atomics behind the read went the variant's way
  int expected_op = far ? FREQ_ATOMIC : FREQ_READ_UNIQUE;
  if (watch.first_request_op != expected_op)
    b.env.error("test: %s, delay %d: the atomics of G behind slice 1's read went to the home as %s, expected %s", variant, delay,
                watch.first_request_op >= 0 ? freq_name(watch.first_request_op) : "nothing", freq_name(expected_op));

  // The slice's dirty data in the snoop's answer, and no protocol error
  if (!stored) b.env.error("test: %s, delay %d: slice 1 never held G unique", variant, delay);
  if (watch.slice_beats != 2)
    b.env.error("test: %s, delay %d: slice 1 did not answer its first message for G with dirty data", variant, delay);
  if (!watch.answered_cycle)
    b.env.error("test: %s, delay %d: snoop of G not answered", variant, delay);
  else if (!watch.answer_data || watch.answer_state != GS_I)
    b.env.error("test: %s, delay %d: snoop of G answered %s %s, expected SnpRespData I with slice 1's data", variant, delay,
                watch.answer_data ? "SnpRespData" : "SnpResp", watch.answer_state >= 0 ? gstate_name(watch.answer_state) : "-");
  else if (watch.valid_beats != 2 || watch.answer != watch.slice_data)
    b.env.error("test: %s, delay %d: SnpRespData with %d valid beats carries %s, slice 1 returned %s", variant, delay,
                watch.valid_beats, watch.answer.str().c_str(), watch.slice_data.str().c_str());
  if (irq_raw_bit(b, reg::PROTOCOL)) b.env.error("test: %s, delay %d: IRQ_RAW shows a slice protocol error", variant, delay);
  u32 count = b.apb_read(reg::CNT_PROTOCOL);
  if (count) b.env.error("test: %s, delay %d: CNT_PROTOCOL reads %u, expected 0", variant, delay, count);
  u32 info = b.apb_read(reg::ERR_INFO);
  if (info & 1) b.env.error("test: %s, delay %d: ERR_INFO reads %08x, expected no capture", variant, delay, info);

  // Lines back to the home
  b.home.cpu_request(1, Home::CPU_READ, granule, FSNP_UNIQUE);
  settle(b, 5000);
  for (auto& slice : b.slices) slice->flush();
  settle(b, 20000);
  b.home.cfg.latency = 96;
  if (window) return RecallRound::IN_WINDOW;
  if (forwarded) return RecallRound::FORWARDED;
  return watch.recall_cycle ? RecallRound::MESSAGE_FIRST : RecallRound::NO_MESSAGE;
}

// Each sweep must show both sides of the window, a snoop forwarded while the
// recall waited and a later one behind the recall message.
TestRegistration snoop_dirty_granule_recall("snoop_dirty_granule_recall", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  b.snoop_bound(Bench::Recalls::VICTIM);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  for (bool far : {false, true}) {
    int in_window = 0, message_first = 0;
    for (int delay = 0; delay <= 12; delay++) {
      RecallRound outcome = granule_recall_round(b, far, delay);
      in_window += outcome == RecallRound::IN_WINDOW;
      message_first += outcome == RecallRound::MESSAGE_FIRST;
    }
    printf("%s: %d of 13 snoops forwarded while the granule recall waited, %d after its message\n", far ? "far" : "near",
           in_window, message_first);
    if (!in_window) b.env.error("test: cover not reached: no %s snoop forwarded while the granule recall waited", far ? "far" : "near");
    if (!message_first) b.env.error("test: cover not reached: no %s snoop after the granule recall's message", far ? "far" : "near");
  }
  b.flush_and_check();
}, false, 400000);

}  // namespace
}  // namespace tb
