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
  u64 snoop_in = 0;        // SnpUnique on RXSNP
  u64 message = 0;         // SSNP_UNIQUE to the writer
  u64 answer_last = 0;     // last beat of the writer's dirty answer
  u64 wb_comp = 0;         // first cycle SRSP_WB_COMP is valid
  u64 fence_accepted = 0;
  u64 fence_offered = 0;   // first cycle SRSP_FENCE is valid
  u64 credits_back = 0;
  std::vector<u64> snoop_data;  // SnpRespData beats on TXDAT
  bool answer_dirty = false;
  int reads_sent = 0;
  bool wrote_to_home = false;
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
    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) round.reads_sent++;
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == round.granule)
      round.wrote_to_home = true;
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

}  // namespace

// SNOOP DATA QUEUED WHEN THE WRITEBACK IS CHECKED
// Slice 2's WriteBackFull of G waits at its port behind two reads, which wait
// for the 60 read-class entries that slow reads of six other ports hold. A CPU
// read snoops G in that time, the slice answers with the dirty data, and the
// SnpRespData cannot leave because the agent has no TXDAT credit. The
// writeback is then checked and finds the data gone. The write is performed
// only when the SnpRespData has been sent, so the release of stream 9 from
// port 5, accepted after the writeback's handshake, must wait for the credits
// given back some cycles after SRSP_WB_COMP. In the last round the credits
// come back before the check, and the write is performed when its data left.
TestRegistration fence_snoop_before_check("fence_snoop_before_check", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  const int snoop_delays[] = {0, 3, 10, 40, 120, 2, 6, 4};
  const int credit_delays[] = {0, 1, 2, 4, 8, 40, 200, -1};
  const int rounds = 8;
  int windows = 0;
  bool left_before_check = false;

  for (int index = 0; index < rounds; index++) {
    Round round;
    round.granule = granule_on(WRITER, 160 + index);
    u64 first_read = granule_on(WRITER, 170 + index, 0), second_read = granule_on(WRITER, 170 + index, 1);
    make_dirty(b, WRITER, round.granule);
    for (int slice = 0; slice < NUM_SLICES; slice++) make_dirty(b, slice, granule_on(slice, 180 + index));

    // Fillers spend the agent's TXDAT credits
    b.home.cfg.hold_credits[2] = true;
    for (int slice = 0; slice < NUM_SLICES; slice++) write_back(b, slice, granule_on(slice, 180 + index), FILLER_STREAM);
    b.run_until([&] { return b.home.tx_credits(2) == 0; }, 3000, "TXDAT credits used up");

    auto previous = b.monitor;
    watch(b, round);
    b.home.cfg.latency = 500;
    for (int slice : READERS)
      for (int read = 0; read < 10; read++)
        issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 190 + index * 3 + read / 4, read % 4));
    b.run_until([&] { return round.reads_sent >= 60; }, 3000, "60 reads at the home");

    issue(b, WRITER, SREQ_READ_SHARED, first_read);
    issue(b, WRITER, SREQ_READ_SHARED, second_read);
    write_back(b, WRITER, round.granule, STREAM);
    b.run_until([&] { return round.write_accepted != 0; }, 2000, "writeback handshake");
    b.run(1);
    if (!b.slices[RELEASER]->fence(STREAM, RELEASE, SYSTEM)) b.env.error("test: slice %d could not queue a fence", RELEASER);
    b.run(snoop_delays[index]);
    b.home.cpu_request(CPU, Home::CPU_READ, round.granule, FSNP_UNIQUE);

    // The last round lets the SnpRespData go before the writeback's check
    if (credit_delays[index] < 0) {
      b.run_until([&] { return round.answer_last != 0; }, 2000, "the writer's answer to the snoop");
      b.run(20);
    } else {
      b.run_until([&] { return round.wb_comp != 0; }, 4000, "SRSP_WB_COMP of the writeback");
      b.run(credit_delays[index]);
    }
    round.credits_back = b.env.cycle;
    b.home.cfg.hold_credits[2] = false;
    settle(b, 20000);
    b.monitor = previous;
    b.home.cfg.latency = 96;

    u64 data_last = round.snoop_data.size() >= 2 ? round.snoop_data.back() : 0;
    bool window = round.answer_last && round.answer_last < round.wb_comp && data_last > round.wb_comp &&
                  round.fence_accepted > round.write_accepted && round.fence_accepted < round.wb_comp;
    windows += window;
    if (credit_delays[index] < 0) left_before_check = data_last && data_last < round.wb_comp;
    printf("fence_snoop_before_check round %d: writeback beat 0 %" PRIu64 ", release accepted %" PRIu64 ", SnpUnique %" PRIu64
           ", message %" PRIu64 ", dirty answer %" PRIu64 ", SRSP_WB_COMP %" PRIu64 ", credits back %" PRIu64
           ", SnpRespData %" PRIu64 " and %" PRIu64 ", SRSP_FENCE %" PRIu64 "%s\n",
           index, round.write_accepted, round.fence_accepted, round.snoop_in, round.message, round.answer_last, round.wb_comp,
           round.credits_back, round.snoop_data.empty() ? 0 : round.snoop_data.front(), data_last, round.fence_offered,
           window ? ", window reached" : "");

    if (!round.answer_dirty) b.env.error("test: round %d, the writer answered the snoop without its dirty data", index);
    if (round.snoop_data.size() != 2)
      b.env.error("test: round %d, %zu SnpRespData beats for granule %" PRIx64, index, round.snoop_data.size(), round.granule);
    if (round.wrote_to_home && round.answer_last < round.wb_comp)
      b.env.error("test: round %d, WriteBackFull of granule %" PRIx64 " sent after the snoop took its data before the check",
                  index, round.granule);
    if (!round.fence_offered) b.env.error("test: round %d, the release never completed", index);
    else if (round.fence_offered <= data_last)
      b.env.error("test: round %d, SRSP_FENCE valid in cycle %" PRIu64 ", not after the SnpRespData's last beat in %" PRIu64,
                  index, round.fence_offered, data_last);
  }

  printf("fence_snoop_before_check: %d of %d rounds reached the window\n", windows, rounds - 1);
  if (windows < rounds - 2) b.env.error("test: cover not reached: the snoop data queued at the writeback's check in %d rounds", windows);
  if (!left_before_check) b.env.error("test: cover not reached: the SnpRespData left before the writeback's check");
  b.flush_and_check();
}, true, 400000);

}  // namespace tb
