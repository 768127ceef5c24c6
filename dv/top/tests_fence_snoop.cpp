#include <cinttypes>
#include <vector>

#include "tests.h"

namespace tb {
namespace {

constexpr int RELEASE = 1, SYSTEM = 1;
constexpr int WRITER = 2, RELEASER = 5, CPU = 0;
constexpr int STREAM = 9, FILLER_STREAM = 5;
constexpr int READERS[] = {0, 1, 3, 4, 6, 7};

// What the ports show of one round, in harness cycles, 0 while not seen
struct Round {
  u64 granule = 0;
  int write_txn = -1, fence_txn = -1;
  u64 write_accepted = 0;
  u64 snoop_in = 0;         // SnpUnique on RXSNP
  u64 message = 0;          // SSNP_UNIQUE to the writer
  u64 answer_last = 0;      // last beat of the writer's dirty answer
  u64 wb_comp = 0;          // first cycle SRSP_WB_COMP is valid
  u64 fence_accepted = 0;
  u64 fence_offered = 0;    // first cycle SRSP_FENCE is valid
  u64 credits_back = 0;
  std::vector<u64> snoop_data;  // SnpRespData beats on TXDAT
  bool answer_dirty = false;
  u64 first_read_sent = 0;  // first of the 60 slow reads on TXREQ
  u64 first_fill = 0;       // first CompData after them
  u64 write_sent = 0;       // WriteBackFull of the granule on TXREQ
  int reads_sent = 0;
};

void watch(Bench& b, Round& round) {
  auto previous = b.monitor;
  b.monitor = [&b, &round, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    if (in.sreq_valid[WRITER] && out.sreq_ready[WRITER] && in.sreq[WRITER].op == SREQ_WRITEBACK &&
        in.sreq[WRITER].beat == 0 && granule_of(in.sreq[WRITER].addr) == round.granule) {
      round.write_accepted = now;
      round.write_txn = in.sreq[WRITER].txn;
    }
    if (in.sreq_valid[RELEASER] && out.sreq_ready[RELEASER] && in.sreq[RELEASER].op == SREQ_FENCE &&
        in.sreq[RELEASER].stream == STREAM) {
      round.fence_accepted = now;
      round.fence_txn = in.sreq[RELEASER].txn;
    }
    if (in.rxsnp_valid && in.rxsnp.granule == round.granule && !round.snoop_in) round.snoop_in = now;
    if (out.ssnp_valid[WRITER] && in.ssnp_ready[WRITER] && out.ssnp[WRITER].granule == round.granule) round.message = now;
    if (in.ssnp_rsp_valid[WRITER] && round.message && !round.answer_last && in.ssnp_rsp[WRITER].beat == 1) {
      round.answer_last = now;
      round.answer_dirty = in.ssnp_rsp[WRITER].dirty;
    }
    if (out.srsp_valid[WRITER] && out.srsp[WRITER].op == SRSP_WB_COMP && out.srsp[WRITER].txn == round.write_txn &&
        round.write_accepted && !round.wb_comp)
      round.wb_comp = now;
    if (out.srsp_valid[RELEASER] && out.srsp[RELEASER].op == SRSP_FENCE && out.srsp[RELEASER].txn == round.fence_txn &&
        round.fence_accepted && !round.fence_offered)
      round.fence_offered = now;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && round.snoop_in) round.snoop_data.push_back(now);
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED && !round.reads_sent++) round.first_read_sent = now;
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == round.granule && !round.write_sent)
      round.write_sent = now;
    if (in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA && round.reads_sent >= 60 && !round.first_fill) round.first_fill = now;
  };
}

void make_dirty(Bench& b, int slice, u64 granule) {
  issue(b, slice, SREQ_READ_UNIQUE, granule);
  settle(b);
  if (!b.slices[slice]->store(granule)) b.env.error("test: slice %d cannot store to granule %" PRIx64, slice, granule);
}

void write_back(Bench& b, int slice, u64 granule, int stream) {
  b.slices[slice]->cfg.write_stream = stream;
  issue(b, slice, SREQ_WRITEBACK, granule);
}

// ONE ROUND
// Slice 2's WriteBackFull of G waits at its port behind two reads, which wait
// for the 60 read-class entries that slow reads of six other ports hold, and
// fillers have spent the agent's TXDAT credits. A release of stream 9 from
// port 5 follows the writeback's handshake, and a CPU read snoops G. No
// entry is free before the first CompData of the slow reads, so the
// writeback cannot be checked before it. The credits come back a chosen
// number of cycles after that CompData, or 20 cycles after the slice's answer
// when that number is negative.
struct Plan {
  int region = 0;                // first region of the round, 20 apart between rounds
  bool from_first_read = false;  // snoop timed from the first slow read on TXREQ instead of the handshake
  int snoop_delay = 0;
  int credit_delay = 0;
};

void play_round(Bench& b, Round& round, const Plan& plan) {
  round.granule = granule_on(WRITER, plan.region);
  u64 first_read = granule_on(WRITER, plan.region + 1, 0), second_read = granule_on(WRITER, plan.region + 1, 1);
  make_dirty(b, WRITER, round.granule);
  for (int slice = 0; slice < NUM_SLICES; slice++) make_dirty(b, slice, granule_on(slice, plan.region + 2));

  // Fillers spend the agent's TXDAT credits
  b.home.cfg.hold_credits[2] = true;
  for (int slice = 0; slice < NUM_SLICES; slice++) write_back(b, slice, granule_on(slice, plan.region + 2), FILLER_STREAM);
  b.run_until([&] { return b.home.tx_credits(2) == 0; }, 3000, "TXDAT credits used up");

  auto previous = b.monitor;
  watch(b, round);
  b.home.cfg.latency = 500;
  for (int slice : READERS)
    for (int read = 0; read < 10; read++) issue(b, slice, SREQ_READ_SHARED, granule_on(slice, plan.region + 3 + read / 4, read % 4));
  b.run_until([&] { return round.reads_sent >= 60; }, 3000, "60 reads at the home");

  issue(b, WRITER, SREQ_READ_SHARED, first_read);
  issue(b, WRITER, SREQ_READ_SHARED, second_read);
  write_back(b, WRITER, round.granule, STREAM);
  b.run_until([&] { return round.write_accepted != 0; }, 2000, "writeback handshake");
  b.run(1);
  if (!b.slices[RELEASER]->fence(STREAM, RELEASE, SYSTEM)) b.env.error("test: slice %d could not queue a fence", RELEASER);
  if (plan.from_first_read) {
    u64 at = round.first_read_sent + u64(plan.snoop_delay);
    b.run_until([&] { return b.env.cycle >= at; }, 2000, "the snoop's cycle");
  } else {
    b.run(plan.snoop_delay);
  }
  b.home.cpu_request(CPU, Home::CPU_READ, round.granule, FSNP_UNIQUE);

  if (plan.credit_delay < 0) {
    b.run_until([&] { return round.answer_last != 0; }, 2000, "the writer's answer to the snoop");
    b.run(20);
  } else {
    b.run_until([&] { return round.first_fill != 0; }, 4000, "the first slow CompData");
    u64 at = round.first_fill + u64(plan.credit_delay);
    b.run_until([&] { return b.env.cycle >= at; }, 4000, "the cycle for the credits");
  }
  round.credits_back = b.env.cycle;
  b.home.cfg.hold_credits[2] = false;
  settle(b, 20000);
  b.monitor = previous;
  b.home.cfg.latency = 96;

  // Drop the round's reads
  for (int slice : READERS)
    for (int read = 0; read < 10; read++) issue(b, slice, SREQ_EVICT, granule_on(slice, plan.region + 3 + read / 4, read % 4));
  issue(b, WRITER, SREQ_EVICT, first_read);
  issue(b, WRITER, SREQ_EVICT, second_read);
  settle(b);
}

u64 data_last(const Round& round) { return round.snoop_data.size() >= 2 ? round.snoop_data.back() : 0; }

// A forwarded snoop found the writeback not yet checked, so the check finds
// its data gone and waits for the SnpRespData
bool forwarded(const Round& round) { return round.message && round.answer_last; }

// The writer's dirty answer was in before the writeback could be checked, and
// the SnpRespData was still queued when it could
bool in_window(const Round& round) {
  return round.answer_last && round.first_fill && round.answer_last < round.first_fill && data_last(round) > round.first_fill &&
         round.fence_accepted > round.write_accepted && round.fence_accepted < data_last(round);
}

void report(const char* test, int index, const Round& round) {
  printf("%s round %d: first slow read %" PRIu64 ", writeback beat 0 %" PRIu64 ", release accepted %" PRIu64 ", first slow CompData %" PRIu64
         ", SnpUnique %" PRIu64 ", message %" PRIu64 ", dirty answer %" PRIu64 ", SRSP_WB_COMP %" PRIu64
         ", WriteBackFull sent %" PRIu64 ", credits back %" PRIu64 ", SnpRespData %" PRIu64 " and %" PRIu64
         ", SRSP_FENCE %" PRIu64 "%s\n",
         test, index, round.first_read_sent, round.write_accepted, round.fence_accepted, round.first_fill, round.snoop_in, round.message,
         round.answer_last, round.wb_comp, round.write_sent, round.credits_back,
         round.snoop_data.empty() ? 0 : round.snoop_data.front(), data_last(round), round.fence_offered,
         in_window(round) ? ", window reached" : "");
}

// Checks of the test's own, from the port trace
void check_round(Bench& b, int index, const Round& round) {
  if (round.message && !round.answer_dirty)
    b.env.error("test: round %d, the writer answered the snoop without its dirty data", index);
  if (round.write_sent && round.answer_last && round.answer_last < round.wb_comp)
    b.env.error("test: round %d, WriteBackFull of granule %" PRIx64 " sent after the snoop took its data before the check",
                index, round.granule);
  if (forwarded(round) && round.wb_comp <= data_last(round))
    b.env.error("test: round %d, SRSP_WB_COMP valid in cycle %" PRIu64 ", not after the last beat in %" PRIu64
                " of the SnpRespData that took its data",
                index, round.wb_comp, data_last(round));
  if (!round.fence_offered) b.env.error("test: round %d, the release never completed", index);
  else if (round.snoop_data.size() >= 2 && round.fence_offered <= data_last(round))
    b.env.error("test: round %d, SRSP_FENCE valid in cycle %" PRIu64 ", not after the SnpRespData's last beat in %" PRIu64,
                index, round.fence_offered, data_last(round));
}

}  // namespace

// SNOOP DATA QUEUED WHEN THE WRITEBACK IS CHECKED
// The snoop comes 0 to 120 cycles after the writeback's handshake, long before
// the check, and its SnpRespData waits for TXDAT credits given back 0 to 220
// cycles after the first slow CompData. The write is performed at the check,
// which waits for the SnpRespData's last beat, so SRSP_WB_COMP and the release
// must both follow that beat. In the last round the credits come back before
// the check can take place.
TestRegistration fence_snoop_before_check("fence_snoop_before_check", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  const int snoop_delays[] = {0, 3, 10, 40, 120, 2, 6, 4};
  const int credit_delays[] = {0, 10, 26, 28, 32, 60, 220, -1};
  const int rounds = 8;
  int windows = 0;
  bool left_before_check = false;

  for (int index = 0; index < rounds; index++) {
    Round round;
    Plan plan;
    plan.region = 200 + 20 * index;
    plan.snoop_delay = snoop_delays[index];
    plan.credit_delay = credit_delays[index];
    play_round(b, round, plan);
    report("fence_snoop_before_check", index, round);
    windows += in_window(round);
    if (plan.credit_delay < 0) left_before_check = data_last(round) && data_last(round) < round.first_fill;
    if (round.snoop_data.size() != 2)
      b.env.error("test: round %d, %zu SnpRespData beats for granule %" PRIx64, index, round.snoop_data.size(), round.granule);
    if (!round.message) b.env.error("test: round %d, the snoop was not forwarded to the writer", index);
    check_round(b, index, round);
  }

  printf("fence_snoop_before_check: %d of %d rounds reached the window\n", windows, rounds - 1);
  if (windows < rounds - 2) b.env.error("test: cover not reached: the snoop data queued at the writeback's check in %d rounds", windows);
  if (!left_before_check) b.env.error("test: cover not reached: the SnpRespData left before the writeback's check");
  b.flush_and_check();
}, true, 400000);

// SNOOP SWEPT ACROSS THE CHECK
// The snoop is timed from the first of the slow reads, whose CompData 500
// cycles later frees the entries that let the writer's reads and then its
// writeback in, so its outcome lands shortly before or after the writeback's
// check. Credits come back 80 cycles after that CompData. Before the check the
// slice answers the forwarded snoop. After it the snoop takes the claimed data,
// or the home orders the writeback first and the write is performed by its
// Comp.
TestRegistration fence_snoop_near_check("fence_snoop_near_check", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  const int rounds = 28;
  int windows = 0, near = 0, late = 0;

  for (int index = 0; index < rounds; index++) {
    Round round;
    Plan plan;
    plan.region = 200 + 20 * index;
    plan.from_first_read = true;
    plan.snoop_delay = 476 + 2 * index;
    plan.credit_delay = 80;
    play_round(b, round, plan);
    report("fence_snoop_near_check", index, round);
    windows += in_window(round);
    near += forwarded(round) && round.answer_last > round.first_fill && data_last(round) > round.answer_last;
    late += round.snoop_in && !round.message;
    check_round(b, index, round);
  }

  printf("fence_snoop_near_check: %d rounds reached the window, %d answers came after the first slow CompData, %d snoops came after the check\n",
         windows, near, late);
  if (windows < 1) b.env.error("test: cover not reached: the snoop data queued at the writeback's check");
  if (near < 1) b.env.error("test: cover not reached: a forwarded snoop answered after the first slow CompData");
  if (late < 1) b.env.error("test: cover not reached: a snoop after the writeback's check");
  b.flush_and_check();
}, true, 600000);

}  // namespace tb
