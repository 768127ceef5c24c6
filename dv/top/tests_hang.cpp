#include "tests.h"

#include <cinttypes>
#include <map>

namespace tb {

// Snoops of a granule as seen at the fabric ports
struct SnoopWatch {
  u64 granule = 0;
  int txn = -1;
  long arrived = -1;     // RXSNP flit
  long answered = -1;    // first answer flit on TXRSP or TXDAT
  int answer_state = -1;
};

static void watch_snoop(Bench& b, SnoopWatch& watch) {
  auto previous = b.monitor;
  b.monitor = [&b, &watch, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    long now = long(b.env.cycle);
    if (in.rxsnp_valid && in.rxsnp.granule == watch.granule && watch.arrived < 0) {
      watch.txn = in.rxsnp.txn;
      watch.arrived = now;
    }
    if (watch.arrived < 0 || watch.answered >= 0) return;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP && out.txrsp.txn == watch.txn) {
      watch.answered = now;
      watch.answer_state = out.txrsp.state;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.txn == watch.txn) {
      watch.answered = now;
      watch.answer_state = out.txdat.state;
    }
  };
}

// SNOOP AGAINST A VICTIM RECALL HELD BY AN UPGRADE
// Slice 0 holds G shared and slice 4 holds a second granule of G's region.
// Ways 1 to 7 of the set hold three granules each, so G's region is the
// victim of the next read of the set. The recall's message for G is held by
// the CleanUnique, and the home snoops G ahead of it.
enum class UpgradeCase { SNOOP_UNIQUE, SNOOP_SHARED, HELD_UNDER_RETRY };

static void victim_upgrade_round(Bench& b, UpgradeCase variant, int set, int delay) {
  auto saved_monitor = b.monitor;
  bool unique_snoop = variant != UpgradeCase::SNOOP_SHARED;
  int slice_op = unique_snoop ? SSNP_UNIQUE : SSNP_SHARED;

  std::vector<u64> regions = conflict_regions(set, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  u64 other = granule_in(regions[0], 4, 0);
  issue(b, 0, SREQ_READ_SHARED, granule);
  issue(b, 4, SREQ_READ_SHARED, other);
  settle(b);
  for (int way = 1; way < 8; way++) {
    for (int slice : {way % 8, (way + 3) % 8, (way + 5) % 8}) issue(b, slice, SREQ_READ_SHARED, granule_in(regions[way], slice, 0));
    settle(b);
  }
  b.slices[0]->cfg.keep_shared_prob = 1;
  b.slices[0]->cfg.answer_delay_min = 0;
  b.slices[0]->cfg.answer_delay_max = 4;
  bool retry = variant == UpgradeCase::HELD_UNDER_RETRY;
  if (retry) b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 40;
  // The bound's assumptions leave out a message held by an upgrade at the home, but the snoop is
  // forwarded and never waits for that message, so the victim bound is kept as the test's limit.
  b.snoop_bound(Bench::Recalls::VICTIM);
  int bound = b.ref.cfg.snoop_bound;

  // Port events of G
  SnoopWatch snoop;
  snoop.granule = granule;
  watch_snoop(b, snoop);
  int upgrade_txn = -1, forwarded_op = -1;
  long upgrade_sent = -1, upgrade_answer = -1, recall_start = -1, recall_message = -1, forwarded = -1, slice_comp = -1;
  int upgrade_answer_op = -1, clean_uniques = 0, read_uniques = 0, recall_messages = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    long now = long(b.env.cycle);
    if (out.txreq_valid && granule_of(out.txreq.addr) == granule) {
      clean_uniques += out.txreq.op == FREQ_CLEAN_UNIQUE;
      read_uniques += out.txreq.op == FREQ_READ_UNIQUE;
      if (out.txreq.op == FREQ_CLEAN_UNIQUE && upgrade_txn < 0) {
        upgrade_txn = out.txreq.txn;
        upgrade_sent = now;
      }
    }
    if (in.rxrsp_valid && upgrade_txn >= 0 && in.rxrsp.txn == upgrade_txn && upgrade_answer < 0 &&
        (in.rxrsp.op == FRXRSP_COMP || in.rxrsp.op == FRXRSP_COMP_FAILED || in.rxrsp.op == FRXRSP_RETRY_ACK)) {
      upgrade_answer = now;
      upgrade_answer_op = in.rxrsp.op;
    }
    if (out.ssnp_valid[4] && in.ssnp_ready[4] && out.ssnp[4].op == SSNP_RECALL && out.ssnp[4].granule == other &&
        recall_start < 0)
      recall_start = now;
    if (out.ssnp_valid[0] && in.ssnp_ready[0] && out.ssnp[0].granule == granule) {
      if (out.ssnp[0].op == SSNP_RECALL) {
        recall_messages++;
        if (recall_message < 0) recall_message = now;
      } else if (forwarded < 0) {
        forwarded = now;
        forwarded_op = out.ssnp[0].op;
      }
    }
    if (out.srsp_valid[0] && in.srsp_ready[0] && out.srsp[0].op == SRSP_COMP && slice_comp < 0) slice_comp = now;
  };

  // Upgrade at the home, or refused and waiting for its grant
  if (retry) {
    b.home.cfg.retry_prob = 1;
    b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 1500;
  } else {
    b.home.cfg.latency = bound + delay + 2000;
  }
  issue(b, 0, SREQ_CLEAN_UNIQUE, granule);
  b.run_until([&] { return upgrade_txn >= 0; }, 500, "CleanUnique of G at the home");
  b.run(4);
  b.home.cfg.latency = 96;
  b.home.cfg.retry_prob = 0;
  if (retry && upgrade_answer_op != FRXRSP_RETRY_ACK)
    b.env.error("test: the CleanUnique of G was not refused with RetryAck");

  // Victim read, then the snoop once the recall has reached the region
  take_victim(b, regions);
  b.run_until([&] { return recall_start >= 0; }, 3000, "recall message of the victim region");
  b.run(delay);
  b.home.raw_snoop(unique_snoop ? FSNP_UNIQUE : FSNP_SHARED, granule);
  b.run_until([&] { return snoop.arrived >= 0; }, 200, "snoop of G at the agent");

  // Window cover: the recall holds G, with its message held by the upgrade at the home, or under
  // Retry with the message free to go
  bool window = snoop.arrived >= 0 && recall_start >= 0 && recall_start <= snoop.arrived &&
                (retry ? upgrade_answer_op == FRXRSP_RETRY_ACK && (recall_message < 0 || recall_message >= snoop.arrived - 40)
                       : recall_message < 0 && upgrade_answer < 0);
  if (window)
    printf("window: set %d, snoop txn %d of G meets the recall holding G in cycle %ld, %d cycles after the recall started "
           "(CleanUnique sent in %ld)\n", set, snoop.txn, snoop.arrived, delay, upgrade_sent);
  else
    b.env.error("test: set %d, window not reached (snoop in %ld, recall started in %ld, recall message of G in %ld, upgrade answered in %ld)",
                set, snoop.arrived, recall_start, recall_message, upgrade_answer);

  b.run_until([&] { return snoop.answered >= 0; }, bound + 100, "answer to the snoop of G");
  settle(b, 20000);
  b.run(300);
  bool message_first = retry && recall_message >= 0 && (forwarded < 0 || recall_message < forwarded);

  // Snoop forwarded and answered ahead of the upgrade's completion
  if (snoop.answered >= 0)
    printf("snoop of G answered %ld cycles after RXSNP (limit %d), %s\n", snoop.answered - snoop.arrived, bound,
           message_first ? "after the recall message" : forwarded >= 0 ? "forwarded" : "not forwarded");
  if (message_first) {
    if (forwarded >= 0) b.env.error("test: the snoop of G was forwarded in cycle %ld after the recall message", forwarded);
  } else if (forwarded < 0 || forwarded_op != slice_op)
    b.env.error("test: the snoop of G reached slice 0 as op %d in cycle %ld, expected %s", forwarded_op, forwarded, unique_snoop ? "SSNP_UNIQUE" : "SSNP_SHARED");
  if (!message_first && recall_message >= 0 && forwarded >= 0 && recall_message < forwarded)
    b.env.error("test: recall message of G in cycle %ld, ahead of the forwarded snoop in %ld", recall_message, forwarded);
  if (!retry && snoop.answered >= 0 && upgrade_answer >= 0 && upgrade_answer < snoop.answered)
    b.env.error("test: the home answered the CleanUnique in cycle %ld before the snoop it ordered first was answered in %ld",
                upgrade_answer, snoop.answered);

  // Outcome of the upgrade and of the recall of G
  if (unique_snoop) {
    if (snoop.answer_state != GS_I) b.env.error("test: SnpUnique of G answered state %d, expected I", snoop.answer_state);
    if (variant == UpgradeCase::SNOOP_UNIQUE && upgrade_answer_op != FRXRSP_COMP_FAILED)
      b.env.error("test: the CleanUnique of G got op %d, expected CompFailed", upgrade_answer_op);
    if (clean_uniques != 1 || read_uniques != 1)
      b.env.error("test: G went to the home as %d CleanUnique and %d ReadUnique, expected one each", clean_uniques, read_uniques);
    if (recall_messages > (message_first ? 1 : 0))
      b.env.error("test: %d recall messages for G, the snoop took it %s", recall_messages, message_first ? "after one" : "first");
    expect_state(b, 0, granule, GS_U);
  } else {
    if (snoop.answer_state != GS_S) b.env.error("test: SnpShared of G answered state %d, expected S", snoop.answer_state);
    if (upgrade_answer_op != FRXRSP_COMP) b.env.error("test: the CleanUnique of G got op %d, expected Comp", upgrade_answer_op);
    if (clean_uniques != 1 || read_uniques) b.env.error("test: G went to the home as %d CleanUnique and %d ReadUnique", clean_uniques, read_uniques);
    if (recall_messages != 1 || slice_comp < 0 || recall_message < slice_comp)
      b.env.error("test: %d recall messages for G, first in cycle %ld, expected one after SRSP_COMP in %ld", recall_messages,
                  recall_message, slice_comp);
    expect_state(b, 0, granule, GS_I);
  }
  b.monitor = saved_monitor;
}

// The snoop comes 1 to 400 cycles after the recall's first message, so it meets the recall
// before and after the other granule's outcome. Under Retry the recall does not wait for the
// upgrade, so the snoop must come within slice 0's 40-cycle answer to G's message.
static void victim_upgrade_snoop(Bench& b, UpgradeCase variant) {
  start(b);
  b.apb_write(reg::SNP_TIMEOUT, 0);
  b.apb_write(reg::TRK_TIMEOUT, 0);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  int set = 61;
  std::vector<int> delays = variant == UpgradeCase::HELD_UNDER_RETRY ? std::vector<int>{0, 10, 30} : std::vector<int>{0, 60, 400};
  for (int delay : delays) victim_upgrade_round(b, variant, set++, delay);
  b.flush_and_check();
}

static TestRegistration snoop_victim_recall_upgrade("snoop_victim_recall_upgrade",
                                                    [](Bench& b) { victim_upgrade_snoop(b, UpgradeCase::SNOOP_UNIQUE); }, false, 120000);
static TestRegistration snoop_victim_recall_upgrade_shared("snoop_victim_recall_upgrade_shared",
                                                           [](Bench& b) { victim_upgrade_snoop(b, UpgradeCase::SNOOP_SHARED); }, false, 120000);
static TestRegistration snoop_victim_recall_upgrade_retry("snoop_victim_recall_upgrade_retry",
                                                          [](Bench& b) { victim_upgrade_snoop(b, UpgradeCase::HELD_UNDER_RETRY); }, false, 120000);

// SNOOP STORM AGAINST AN UNCORRECTABLE-ERROR RECALL
// Every granule of the region is held, the region's state codeword gets a
// two-bit error, and the slices answer recall messages after 600 cycles. Once
// the messages are out, a snoop of every granule arrives, so 32 snoops wait at
// one directory slice for the recall's outcomes.
static TestRegistration snoop_retry_storm_recall("snoop_retry_storm_recall", [](Bench& b) {
  constexpr int LIMIT = 20000;  // the test's own limit, as the bound does not cover 21 or more waiting snoops
  constexpr int STORM = 21;
  start(b);
  b.apb_write(reg::SNP_TIMEOUT, 0);
  b.home.cfg.extra_snoop_prob = 0;
  b.ref.cfg.snoop_bound = 0;
  u64 region = region_number(70);
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int index = 0; index < 4; index++) issue(b, slice, SREQ_READ_SHARED, granule_in(region, slice, index));
  settle(b);
  for (auto& slice : b.slices) slice->cfg.answer_delay_min = slice->cfg.answer_delay_max = 600;

  // Recall messages and snoop answers of the region. A snoop waits for a recall when its granule's
  // message went out before the RXSNP flit and has no answer yet.
  std::map<int, long> arrived, answered;  // by snoop txn
  std::map<int, u64> snooped;             // granule by snoop txn
  std::map<u64, long> message_at, recall_answer_at;
  std::map<int, u64> recall_id[NUM_SLICES];
  int messages = 0, waiting_peak = 0;
  long peak_cycle = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    long now = long(b.env.cycle);
    if (in.rxsnp_valid && region_of(in.rxsnp.granule) == region) {
      arrived[in.rxsnp.txn] = now;
      snooped[in.rxsnp.txn] = in.rxsnp.granule;
    }
    int txn = -1;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP) txn = out.txrsp.txn;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA) txn = out.txdat.txn;
    if (txn >= 0 && arrived.count(txn) && !answered.count(txn)) answered[txn] = now;
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].op == SSNP_RECALL &&
          region_of(out.ssnp[slice].granule) == region) {
        messages++;
        message_at[out.ssnp[slice].granule] = now;
        recall_id[slice][out.ssnp[slice].id] = out.ssnp[slice].granule;
      }
      if (in.ssnp_rsp_valid[slice] && out.ssnp_rsp_ready[slice] && in.ssnp_rsp[slice].beat == 0 &&
          recall_id[slice].count(in.ssnp_rsp[slice].id)) {
        recall_answer_at[recall_id[slice][in.ssnp_rsp[slice].id]] = now;
        recall_id[slice].erase(in.ssnp_rsp[slice].id);
      }
    }
    int waiting = 0;
    for (auto& [snoop_txn, cycle] : arrived) {
      u64 granule = snooped[snoop_txn];
      waiting += !answered.count(snoop_txn) && message_at.count(granule) && message_at[granule] < cycle &&
                 !recall_answer_at.count(granule);
    }
    if (waiting > waiting_peak) {
      waiting_peak = waiting;
      peak_cycle = now;
    }
  };

  inject_error(b, region, 0, 0, 0x5);
  long injected = long(b.env.cycle);
  b.run_until([&] { return messages >= 24; }, 3000, "24 recall messages of the region");

  // One snoop per granule, SnpShared and SnpUnique in turn
  for (int gidx = 0; gidx < 32; gidx++) b.home.raw_snoop(gidx % 2 ? FSNP_UNIQUE : FSNP_SHARED, (region << 5) | u64(gidx));
  b.run_until([&] { return arrived.size() == 32; }, 2000, "32 snoops at the agent");
  if (waiting_peak >= STORM)
    printf("window: %d snoops of the region wait in cycle %ld with the recall's answers outstanding\n", waiting_peak, peak_cycle);
  else
    b.env.error("test: at most %d snoops of the region waited at once, the case needs %d", waiting_peak, STORM);

  // Every snoop answered and the region back in service
  b.run_until([&] { return answered.size() == 32; }, LIMIT, "answers to the 32 snoops");
  long done = -1;
  for (int poll = 0; poll < 200 && done < 0; poll++) {
    if (irq_raw_bit(b, reg::UE_DONE)) done = long(b.env.cycle);
    else b.run(50);
  }
  if (done < 0) b.env.error("test: no UE_DONE within %ld cycles of the injection", long(b.env.cycle) - injected);
  long slowest = 0;
  for (auto& [txn, cycle] : arrived) {
    if (!answered.count(txn)) {
      b.env.error("test: snoop txn %d of the region not answered", txn);
      continue;
    }
    slowest = std::max(slowest, answered[txn] - cycle);
    if (answered[txn] - cycle > LIMIT) b.env.error("test: snoop txn %d answered after %ld cycles", txn, answered[txn] - cycle);
  }
  printf("slowest snoop answer %ld cycles (limit %d), UE_DONE %ld cycles after the injection\n", slowest, LIMIT,
         done >= 0 ? done - injected : -1);

  u64 probe = granule_in(region, 3, 0);
  issue(b, 3, SREQ_READ_UNIQUE, probe);
  settle(b, 4000);
  expect_state(b, 3, probe, GS_U);
  b.flush_and_check();
}, false, 80000);

}  // namespace tb
