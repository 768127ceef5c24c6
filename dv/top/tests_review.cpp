#include "tests.h"

#include <algorithm>
#include <cinttypes>
#include <map>
#include <memory>
#include <set>

namespace tb {

// Fabric and slice events that the review tests count
struct ReviewCounts {
  std::set<int> reads_open;        // read-class txns sent to the home and not yet filled
  std::map<int, int> fill_beats;   // CompData beats seen per open read
  size_t reads_open_peak = 0;
  int reads_sent = 0;
  int writebacks_sent = 0;
  std::map<int, u64> recall_out[NUM_SLICES];  // recall message id to its granule, until answered
  std::map<u64, int> recall_regions;          // region to its recall messages at the slices
  size_t recall_regions_peak = 0;
  int recalls = 0;
  int dirty_recall_answers = 0;
  int slice_writebacks = 0;
  // Slice writebacks from ingress until their WriteBackFull or their completion to the slice,
  // whichever comes first. The line is held at least that long.
  std::map<u64, std::pair<int, int>> writeback_by_granule;
  std::map<std::pair<int, int>, u64> writeback_by_txn;
  size_t writebacks_at_ingress_peak = 0;
  size_t shared_held_peak = 0;     // open reads and slice writebacks in one cycle
};

static bool read_class(int op) {
  return op == FREQ_READ_SHARED || op == FREQ_READ_UNIQUE || op == FREQ_CLEAN_UNIQUE;
}

static void count_review(Bench& b, ReviewCounts& counts) {
  auto previous = b.monitor;
  b.monitor = [&counts, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && read_class(out.txreq.op)) {
      counts.reads_sent++;
      counts.reads_open.insert(out.txreq.txn);
      counts.fill_beats[out.txreq.txn] = 0;
    }
    auto writeback_done = [&counts](u64 granule) {
      auto found = counts.writeback_by_granule.find(granule);
      if (found == counts.writeback_by_granule.end()) return;
      counts.writeback_by_txn.erase(found->second);
      counts.writeback_by_granule.erase(found);
    };
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK) {
      counts.writebacks_sent++;
      writeback_done(granule_of(out.txreq.addr));
    }
    if (in.rxrsp_valid && (in.rxrsp.op == FRXRSP_RETRY_ACK || in.rxrsp.op == FRXRSP_COMP_FAILED ||
                           in.rxrsp.op == FRXRSP_COMP))
      counts.reads_open.erase(in.rxrsp.txn);
    if (in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA && counts.reads_open.count(in.rxdat.txn) &&
        ++counts.fill_beats[in.rxdat.txn] == 2)
      counts.reads_open.erase(in.rxdat.txn);
    counts.reads_open_peak = std::max(counts.reads_open_peak, counts.reads_open.size());

    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].op == SSNP_RECALL) {
        counts.recalls++;
        counts.recall_out[slice][out.ssnp[slice].id] = out.ssnp[slice].granule;
        counts.recall_regions[region_of(out.ssnp[slice].granule)]++;
      }
      if (in.ssnp_rsp_valid[slice] && out.ssnp_rsp_ready[slice] && in.ssnp_rsp[slice].beat == 0) {
        auto found = counts.recall_out[slice].find(in.ssnp_rsp[slice].id);
        if (found != counts.recall_out[slice].end()) {
          counts.dirty_recall_answers += in.ssnp_rsp[slice].dirty;
          u64 region = region_of(found->second);
          if (--counts.recall_regions[region] == 0) counts.recall_regions.erase(region);
          counts.recall_out[slice].erase(found);
        }
      }
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && in.sreq[slice].op == SREQ_WRITEBACK &&
          in.sreq[slice].beat == 0) {
        counts.slice_writebacks++;
        u64 granule = granule_of(in.sreq[slice].addr);
        counts.writeback_by_granule[granule] = {slice, in.sreq[slice].txn};
        counts.writeback_by_txn[{slice, in.sreq[slice].txn}] = granule;
      }
      if (out.srsp_valid[slice] && in.srsp_ready[slice] && out.srsp[slice].op == SRSP_WB_COMP) {
        auto found = counts.writeback_by_txn.find({slice, out.srsp[slice].txn});
        if (found != counts.writeback_by_txn.end()) writeback_done(found->second);
      }
    }
    counts.recall_regions_peak = std::max(counts.recall_regions_peak, counts.recall_regions.size());
    counts.writebacks_at_ingress_peak = std::max(counts.writebacks_at_ingress_peak, counts.writeback_by_granule.size());
    counts.shared_held_peak =
        std::max(counts.shared_held_peak, counts.reads_open.size() + counts.writeback_by_granule.size());
  };
}

// RECALL MESSAGE AHEAD OF AN UPGRADE
// The slice holds A shared. The victim recall of A's region sends its message, and in that cycle,
// before the slice sees it, the slice sends CleanUnique for A. The slice answers the recall long
// after the home could have filled a read.
static TestRegistration review_recall_then_upgrade("review_recall_then_upgrade", [](Bench& b) {
  start(b);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(52, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b);
  fill_set(b, regions);
  Slice& slice = *b.slices[0];
  slice.cfg.answer_delay_min = slice.cfg.answer_delay_max = b.home.cfg.latency + 150;

  int recall_id = -1;
  u64 recall_cycle = 0, answer_cycle = 0, fill_cycle = 0;
  int clean_uniques = 0, read_uniques = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.ssnp_valid[0] && in.ssnp_ready[0] && out.ssnp[0].op == SSNP_RECALL && out.ssnp[0].granule == granule) {
      recall_id = out.ssnp[0].id;
      recall_cycle = b.env.cycle;
    }
    if (recall_id >= 0 && !answer_cycle && in.ssnp_rsp_valid[0] && out.ssnp_rsp_ready[0] &&
        in.ssnp_rsp[0].id == recall_id)
      answer_cycle = b.env.cycle;
    if (recall_id >= 0 && !fill_cycle && out.srsp_valid[0] && in.srsp_ready[0] && out.srsp[0].op == SRSP_DATA)
      fill_cycle = b.env.cycle;
    if (out.txreq_valid && granule_of(out.txreq.addr) == granule) {
      clean_uniques += out.txreq.op == FREQ_CLEAN_UNIQUE;
      read_uniques += out.txreq.op == FREQ_READ_UNIQUE;
    }
  };
  on_message(b, granule, SSNP_RECALL, [&] {
    if (!slice.clean_unique(granule)) b.env.error("test: CleanUnique of A refused");
  });
  take_victim(b, regions);
  settle(b, 20000);

  if (recall_id < 0) b.env.error("test: no recall message for A");
  if (clean_uniques) b.env.error("test: CleanUnique of A sent after its recall message");
  if (read_uniques != 1) b.env.error("test: expected one ReadUnique for A, saw %d", read_uniques);
  if (!answer_cycle || !fill_cycle)
    b.env.error("test: recall answer (cycle %" PRIu64 ") or fill (cycle %" PRIu64 ") of A missing", answer_cycle,
                fill_cycle);
  else if (fill_cycle <= answer_cycle)
    b.env.error("test: fill of A in cycle %" PRIu64 ", before the recall answer in cycle %" PRIu64, fill_cycle,
                answer_cycle);
  printf("recall message %" PRIu64 ", recall answer %" PRIu64 ", fill %" PRIu64 "\n", recall_cycle, answer_cycle,
         fill_cycle);
  expect_state(b, 0, granule, GS_U);
  b.flush_and_check();
}, false, 60000);

// SATURATION
// Slices fill every read-class entry with reads at a slow home, write dirty granules back, and
// reuse regions of a few directory sets, so victims are recalled with dirty data claimed while
// the writeback entries are busy.
struct Saturation {
  int sets = 4;
  int latency = 300;
  int answer_delay = 8;
  double unique = 0.6;
  double drop = 0.3;
  int capacity = 24;
  int outstanding = 16;
};

static void saturate(Bench& b, ReviewCounts& counts, const Saturation& mix) {
  start(b);
  count_review(b, counts);
  b.home.cfg.latency = mix.latency;
  b.home.cfg.extra_snoop_prob = 0;
  std::vector<u64> regions;
  for (int set = 0; set < mix.sets; set++) {
    std::vector<u64> conflict = conflict_regions(60 + 7 * set, 12);
    regions.insert(regions.end(), conflict.begin(), conflict.end());
  }
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region : regions)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 1;
    s.cfg.store_prob = 0.5;
    s.cfg.unique_prob = mix.unique;
    s.cfg.upgrade_prob = 0;
    s.cfg.drop_prob = mix.drop;
    s.cfg.capacity = mix.capacity;
    s.cfg.max_outstanding = mix.outstanding;
    s.cfg.answer_delay_min = mix.answer_delay / 2;
    s.cfg.answer_delay_max = mix.answer_delay;
  }
  b.ref.cfg.snoop_bound = 0;
}

static TestRegistration review_saturation("review_saturation", [](Bench& b) {
  ReviewCounts counts;
  saturate(b, counts, Saturation());
  b.run(30000);
  b.flush_and_check(100000);
  printf("read-class requests open at the home: peak %zu of 60; reads %d, slice writebacks %d, WriteBackFull %d, "
         "recall messages %d with %d dirty answers\n",
         counts.reads_open_peak, counts.reads_sent, counts.slice_writebacks, counts.writebacks_sent, counts.recalls,
         counts.dirty_recall_answers);
  if (counts.reads_open_peak < 60) b.env.error("test: only %zu read-class requests open at once, not 60", counts.reads_open_peak);
  if (counts.slice_writebacks < 100) b.env.error("test: only %d slice writebacks", counts.slice_writebacks);
  if (counts.dirty_recall_answers < 20) b.env.error("test: only %d dirty recall answers", counts.dirty_recall_answers);
}, false, 400000);

// RECALL SLOTS
// Slices answer recalls slowly at a slow home while reading and writing back granules of six
// directory sets, so recalls pile up while reads fill every read-class entry and writebacks
// hold lines at ingress.
static TestRegistration review_recall_slots("review_recall_slots", [](Bench& b) {
  ReviewCounts counts;
  Saturation mix;
  mix.sets = 6;
  mix.latency = 400;
  mix.answer_delay = 300;
  mix.unique = 0.3;
  mix.outstanding = 32;
  saturate(b, counts, mix);
  b.run(30000);
  b.flush_and_check(200000);
  printf("regions with recall messages at the slices: peak %zu; read-class requests open and slice writebacks "
         "at ingress: peak %zu (reads alone %zu, writebacks alone %zu); recall messages %d with %d dirty answers\n",
         counts.recall_regions_peak, counts.shared_held_peak, counts.reads_open_peak, counts.writebacks_at_ingress_peak,
         counts.recalls, counts.dirty_recall_answers);
  if (counts.recall_regions_peak < 12)
    b.env.error("test: at most %zu regions had recall messages out at once, not 12", counts.recall_regions_peak);
  if (counts.reads_open_peak < 60) b.env.error("test: only %zu read-class requests open at once, not 60", counts.reads_open_peak);
  if (counts.dirty_recall_answers < 20) b.env.error("test: only %d dirty recall answers", counts.dirty_recall_answers);
}, false, 600000);

}  // namespace tb
