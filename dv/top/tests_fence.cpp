#include <algorithm>
#include <cinttypes>
#include <memory>
#include <set>

#include "atomic.h"
#include "tests.h"

namespace tb {
namespace {

constexpr int ACQUIRE = 0, RELEASE = 1;
constexpr int DEVICE = 0, SYSTEM = 1;

// FENCE LOG
// What the ports show of every fence, kept apart from the reference model so
// the tests can state their own covers.
struct FenceSeen {
  int slice = 0, txn = 0, stream = 0, kind = 0, scope = 0;
  u64 accepted = 0;
  u64 offered = 0;  // first cycle SRSP_FENCE was valid, 0 while open
};

struct FenceLog {
  std::vector<FenceSeen> fences;
  std::vector<u64> write_accepted[16];  // beat-0 handshakes of writebacks, per stream
  int held_fifth = 0;  // cycles a fence waited at its port while four of its stream were open
  int retry_writes = 0;

  int open(int stream) const {
    int count = 0;
    for (const FenceSeen& fence : fences) count += fence.stream == stream && !fence.offered;
    return count;
  }
  const FenceSeen* find(int slice, int stream, int kind) const {
    for (const FenceSeen& fence : fences)
      if (fence.slice == slice && fence.stream == stream && fence.kind == kind) return &fence;
    return nullptr;
  }
  bool all_done() const {
    for (const FenceSeen& fence : fences)
      if (!fence.offered) return false;
    return true;
  }
};

void watch(Bench& b, FenceLog& log) {
  auto previous = b.monitor;
  b.monitor = [&b, &log, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      // The newest fence with the txn, as a reset can leave older ones open
      if (out.srsp_valid[slice] && out.srsp[slice].op == SRSP_FENCE)
        for (auto fence = log.fences.rbegin(); fence != log.fences.rend(); ++fence)
          if (fence->slice == slice && fence->txn == out.srsp[slice].txn) {
            if (!fence->offered) fence->offered = b.env.cycle;
            break;
          }
      if (!in.sreq_valid[slice]) continue;
      const SReq& flit = in.sreq[slice];
      if (flit.op == SREQ_FENCE && !out.sreq_ready[slice] && log.open(flit.stream) >= 4) log.held_fifth++;
      if (!out.sreq_ready[slice]) continue;
      if (flit.op == SREQ_FENCE) {
        FenceSeen fence;
        fence.slice = slice;
        fence.txn = flit.txn;
        fence.stream = flit.stream;
        fence.kind = flit.fence_kind;
        fence.scope = flit.fence_scope;
        fence.accepted = b.env.cycle;
        log.fences.push_back(fence);
      }
      if (flit.op == SREQ_WRITEBACK && flit.beat == 0) {
        log.write_accepted[flit.stream].push_back(b.env.cycle);
      }
    }
    if (in.rxrsp_valid && in.rxrsp.op == FRXRSP_RETRY_ACK && in.rxrsp.pcrd_type == PCRD_WRITE) log.retry_writes++;
  };
}

// HELPERS
void fence_start(Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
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

void fence(Bench& b, int slice, int stream, int kind, int scope) {
  if (!b.slices[slice]->fence(stream, kind, scope)) b.env.error("test: slice %d could not queue a fence", slice);
}

// Runs until the given number of writeback beat-0 handshakes of the stream
void wait_writes(Bench& b, const FenceLog& log, int stream, size_t count) {
  b.run_until([&] { return log.write_accepted[stream].size() >= count; }, 2000, "writeback handshakes");
}

void require(Bench& b, bool condition, const char* what) {
  if (!condition) b.env.error("test: cover not reached: %s", what);
}

// Holds agent writebacks of the listed granules at the home while the flag is
// set and the cycle is below the limit
struct WriteHold {
  std::set<u64> granules;
  bool active = true;
  u64 until = ~0ull;
};

void hold_writes(Bench& b, const std::shared_ptr<WriteHold>& hold) {
  Env& env = b.env;
  b.home.cfg.hold_write = [hold, &env](u64 granule) {
    return hold->active && env.cycle < hold->until && hold->granules.count(granule) != 0;
  };
}

// RELEASES ON EVERY STREAM
// Each of the 16 streams gets one writeback, then every port sends a release
// on two streams, one cycle apart, and an acquire follows on another port.
TestRegistration fence_all_streams("fence_all_streams", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  int stream_of[NUM_SLICES][2];
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    stream_of[slice][0] = slice;
    stream_of[slice][1] = 8 + (slice + 5) % 8;
    for (int index = 0; index < 2; index++) make_dirty(b, slice, granule_on(slice, 60, index));
  }
  b.home.cfg.latency = 250;
  b.home.cfg.write_comp_delay = 80;
  b.home.cfg.latency_jitter = 120;
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int index = 0; index < 2; index++) write_back(b, slice, granule_on(slice, 60, index), stream_of[slice][index]);
  b.run_until([&] {
    size_t count = 0;
    for (int stream = 0; stream < 16; stream++) count += log.write_accepted[stream].size();
    return count == 16;
  }, 2000, "16 writeback handshakes");
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    fence(b, slice, slice, RELEASE, SYSTEM);
    fence(b, slice, slice + 8, RELEASE, SYSTEM);
  }
  b.run(3);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    fence(b, (slice + 1) % 8, slice, ACQUIRE, SYSTEM);
    fence(b, (slice + 1) % 8, slice + 8, ACQUIRE, DEVICE);
  }
  settle(b, 20000);
  printf("fence_all_streams: %d releases waited, %d fences completed\n", b.ref.fence_stats.releases_waiting,
         b.ref.fence_stats.completed);
  require(b, b.ref.fence_stats.releases_waiting == 16, "all 16 releases waited for their stream's write");
  require(b, b.ref.fence_stats.completed == 32, "32 fences completed");
  b.flush_and_check();
}, true);

// RELEASE BEHIND WRITES HELD UNDER RETRY
TestRegistration fence_retry_writes("fence_retry_writes", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  for (int round = 0; round < 3; round++) {
    b.home.cfg.retry_prob = 0;
    for (int slice = 0; slice < 4; slice++)
      for (int index = 0; index < 2; index++) make_dirty(b, slice, granule_on(slice, 61 + round, index));
    b.home.cfg.retry_prob = 1;
    b.home.cfg.grant_delay_min = 50;
    b.home.cfg.grant_delay_max = 250;
    size_t before = log.write_accepted[7].size();
    for (int slice = 0; slice < 4; slice++)
      for (int index = 0; index < 2; index++) write_back(b, slice, granule_on(slice, 61 + round, index), 7);
    wait_writes(b, log, 7, before + 8);
    fence(b, 5 + round % 3, 7, RELEASE, SYSTEM);
    fence(b, 4, 7, ACQUIRE, SYSTEM);
    settle(b, 20000);
  }
  printf("fence_retry_writes: %d RetryAck for writes, %d releases waited\n", log.retry_writes, b.ref.fence_stats.releases_waiting);
  require(b, log.retry_writes >= 8, "writebacks held under Retry");
  require(b, b.ref.fence_stats.releases_waiting == 3, "each release waited for a retried write");
  b.home.cfg.retry_prob = 0;
  b.flush_and_check();
}, true);

// WRITE TAKEN BY A SNOOP
// The snoop meets the writeback before its check, after it was sent and
// before DBIDResp, and after DBIDResp. The release waits for the SnpRespData
// in the first two cases and for the writeback's Comp in the third.
TestRegistration fence_snoop_taken("fence_snoop_taken", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  for (int when = 0; when < 3; when++) {
    u64 granule = granule_on(4, 64, when);
    make_dirty(b, 4, granule);
    b.home.cfg.latency = 300;
    b.home.cfg.write_comp_delay = 150;
    bool fired = false;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      bool trigger = (when == 1 && out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == granule) ||
                     (when == 2 && in.rxrsp_valid && in.rxrsp.op == FRXRSP_DBID_RESP);
      if (trigger && !fired) {
        fired = true;
        b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
      }
    };
    if (when == 0) b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
    size_t before = log.write_accepted[2].size();
    write_back(b, 4, granule, 2);
    wait_writes(b, log, 2, before + 1);
    fence(b, 6, 2, RELEASE, SYSTEM);
    settle(b, 20000);
    b.monitor = previous;
    if (when && !fired) b.env.error("test: trigger for the snoop never seen");
    b.home.cfg.latency = 96;
    b.home.cfg.write_comp_delay = 2;
  }
  printf("fence_snoop_taken: releases waited %d, on SnpRespData %d, on Comp %d\n", b.ref.fence_stats.releases_waiting,
         b.ref.fence_stats.waited_snoop, b.ref.fence_stats.waited_comp);
  require(b, b.ref.fence_stats.waited_snoop >= 2, "two releases waited for the SnpRespData that took their write");
  require(b, b.ref.fence_stats.waited_comp >= 1, "a release waited for the Comp of a write snooped after DBIDResp");
  b.flush_and_check();
}, true);

// SNOOP DATA HELD BY TXDAT CREDITS
// The home stops returning TXDAT credits and fillers use up the agent's own,
// then a snoop takes a claimed writeback's data before DBIDResp. Its
// SnpRespData cannot leave for 300 cycles, and the release must wait for it.
TestRegistration fence_snoop_credits("fence_snoop_credits", [](Bench& b) {
  fence_start(b);
  b.ref.cfg.snoop_bound = 0;
  FenceLog log;
  watch(b, log);
  u64 granule = granule_on(4, 110);
  make_dirty(b, 4, granule);
  for (int slice = 0; slice < NUM_SLICES; slice++) make_dirty(b, slice, granule_on(slice, 111));
  b.home.cfg.latency = 150;
  b.home.cfg.hold_credits[2] = true;
  for (int slice = 0; slice < NUM_SLICES; slice++) write_back(b, slice, granule_on(slice, 111), 5);
  b.run_until([&] { return b.home.tx_credits(2) == 0; }, 3000, "TXDAT credits used up");
  bool fired = false;
  u64 data_left = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!fired && out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == granule) {
      fired = true;
      b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 1) data_left = b.env.cycle;
  };
  write_back(b, 4, granule, 2);
  wait_writes(b, log, 2, 1);
  fence(b, 6, 2, RELEASE, SYSTEM);
  b.run(300);
  b.home.cfg.hold_credits[2] = false;
  settle(b, 20000);
  b.monitor = previous;
  const FenceSeen* release = log.find(6, 2, RELEASE);
  printf("fence_snoop_credits: release accepted in cycle %" PRIu64 ", SnpRespData left in %" PRIu64 ", release completed in %" PRIu64 "\n",
         release ? release->accepted : 0, data_left, release ? release->offered : 0);
  require(b, fired, "snoop ordered ahead of the writeback");
  require(b, release && data_left >= release->accepted + 250, "SnpRespData held by credits long after the release");
  require(b, b.ref.fence_stats.waited_snoop >= 1, "the release waited for the SnpRespData");
  b.flush_and_check();
}, true);

// WRITE TAKEN BY A RECALL
// An atomic to a granule that slice 3 holds dirty makes the agent recall it.
// Slice 3 keeps the recall message waiting at its port while it starts a
// writeback of the granule, then takes the message some cycles after the
// writeback's handshake and answers it from its writeback buffer. When the
// recall's answer claims the data first, the release waits for the recall's
// writeback.
TestRegistration fence_recall_atomic("fence_recall_atomic", [](Bench& b) {
  fence_start(b);
  b.ref.cfg.allow_far_atomics = true;
  b.ref.cfg.snoop_bound = 0;
  FenceLog log;
  watch(b, log);
  int met = 0;
  for (int delay = 0; delay < 6; delay++) {
    u64 granule = granule_on(3, 66 + delay);
    make_dirty(b, 3, granule);
    b.home.cfg.latency = 200;
    b.home.cfg.write_comp_delay = 100;
    b.slices[3]->cfg.ssnp_ready_prob = 0;
    b.slices[3]->cfg.answer_delay_max = 0;
    bool pending = false;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (out.ssnp_valid[3] && out.ssnp[3].op == SSNP_RECALL && out.ssnp[3].granule == granule) pending = true;
    };
    if (!b.slices[5]->atomic(granule << 6, AOP_ADD, 1, 1 + delay, 0, 0, 0)) b.env.error("test: atomic not queued");
    b.run_until([&] { return pending; }, 5000, "recall message for the atomic's granule");
    size_t before = log.write_accepted[4].size();
    write_back(b, 3, granule, 4);
    wait_writes(b, log, 4, before + 1);
    fence(b, 6, 4, RELEASE, SYSTEM);
    b.run(delay);
    met += pending && b.slices[3]->busy(granule);
    b.slices[3]->cfg.ssnp_ready_prob = 1;
    settle(b, 20000);
    b.monitor = previous;
    b.slices[3]->cfg.answer_delay_max = 4;
    b.home.cfg.latency = 96;
    b.home.cfg.write_comp_delay = 2;
  }
  printf("fence_recall_atomic: recall met the writeback %d times, %d releases waited\n", met,
         b.ref.fence_stats.releases_waiting);
  require(b, met >= 1, "a recall message taken while the granule's writeback was outstanding");
  require(b, b.ref.fence_stats.releases_waiting >= 6, "every release waited for its write");

  // A CPU read takes each atomic line back, so the atomic results can be checked
  for (int delay = 0; delay < 6; delay++) b.home.cpu_request(0, Home::CPU_READ, granule_on(3, 66 + delay), FSNP_UNIQUE);
  settle(b, 20000);
  b.flush_and_check();
}, true, 400000);

// The same with a victim recall. Region 0 of a conflict set holds the dirty
// granule on slice 2 and is the victim of a read of region 8. Slice 2 keeps
// the recall message waiting at its port while it starts the writeback, and
// takes it some cycles after the writeback's handshake.
TestRegistration fence_recall_victim("fence_recall_victim", [](Bench& b) {
  fence_start(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  FenceLog log;
  watch(b, log);
  int met = 0;
  for (int delay = 0; delay < 6; delay++) {
    std::vector<u64> regions = conflict_regions(40 + delay, 9);
    u64 victim = granule_in(regions[0], 2, 0);
    make_dirty(b, 2, victim);
    for (int way = 1; way < 8; way++) {
      issue(b, way % 8, SREQ_READ_SHARED, granule_in(regions[way], way % 8, 0));
      issue(b, (way + 3) % 8, SREQ_READ_SHARED, granule_in(regions[way], (way + 3) % 8, 1));
      settle(b);
    }
    b.home.cfg.latency = 200;
    b.home.cfg.write_comp_delay = 100;
    b.slices[2]->cfg.ssnp_ready_prob = 0;
    b.slices[2]->cfg.answer_delay_max = 0;
    bool pending = false;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (out.ssnp_valid[2] && out.ssnp[2].op == SSNP_RECALL && out.ssnp[2].granule == victim) pending = true;
    };
    issue(b, 0, SREQ_READ_SHARED, granule_in(regions[8], 0, 0));
    b.run_until([&] { return pending; }, 5000, "recall message for the victim granule");
    size_t before = log.write_accepted[6].size();
    write_back(b, 2, victim, 6);
    wait_writes(b, log, 6, before + 1);
    fence(b, 7, 6, RELEASE, SYSTEM);
    b.run(delay);
    met += pending && b.slices[2]->busy(victim);
    b.slices[2]->cfg.ssnp_ready_prob = 1;
    settle(b, 20000);
    b.monitor = previous;
    b.slices[2]->cfg.answer_delay_max = 4;
    b.home.cfg.latency = 96;
    b.home.cfg.write_comp_delay = 2;
  }
  printf("fence_recall_victim: recall met the writeback %d times, %d releases waited\n", met,
         b.ref.fence_stats.releases_waiting);
  require(b, met >= 1, "a recall message taken while the granule's writeback was outstanding");
  require(b, b.ref.fence_stats.releases_waiting >= 6, "every release waited for its write");
  b.flush_and_check();
}, true, 400000);

// WRITE QUEUED BEHIND READS
// Six ports take all 60 read-class entries with slow reads. Port 2 then sends
// two reads and a writeback, which waits behind them at its port, and an idle
// port sends a release in the same cycle as the writeback's handshake (port 5,
// then port 0, below the writer) or three cycles after it (port 5).
TestRegistration fence_queued_write("fence_queued_write", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  const int readers[] = {0, 1, 3, 4, 6, 7};
  u64 queued_for = 0;
  for (int variant = 0; variant < 3; variant++) {
    int releaser = variant == 2 ? 0 : 5;
    bool same_cycle = variant != 1;
    u64 granule = granule_on(2, 70, variant);
    u64 first_read = granule_on(2, 75 + variant * 4, 0), last_read = granule_on(2, 75 + variant * 4, 1);
    make_dirty(b, 2, granule);
    b.home.cfg.latency = 500;
    for (int slice : readers)
      for (int index = 0; index < 10; index++)
        issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 72 + variant * 4 + index / 4, index % 4));
    int sent = 0;
    auto previous = b.monitor;
    u64 write_accepted = 0, write_sent = 0;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) sent++;
      if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == granule) write_sent = b.env.cycle;
      if (!in.sreq_valid[2] || !out.sreq_ready[2]) return;
      const SReq& flit = in.sreq[2];
      if (flit.op == SREQ_WRITEBACK && flit.beat == 0) write_accepted = b.env.cycle;
      // Let the release go with the last read's handshake, so that it is
      // presented together with the writeback's beat 0.
      if (same_cycle && flit.op == SREQ_READ_SHARED && granule_of(flit.addr) == last_read)
        b.slices[releaser]->cfg.hold_requests = false;
    };
    b.run_until([&] { return sent >= 60; }, 3000, "60 reads at the home");
    b.slices[releaser]->cfg.hold_requests = true;
    fence(b, releaser, 9, RELEASE, SYSTEM);
    issue(b, 2, SREQ_READ_SHARED, first_read);
    issue(b, 2, SREQ_READ_SHARED, last_read);
    write_back(b, 2, granule, 9);
    if (!same_cycle) {
      b.run_until([&] { return write_accepted != 0; }, 2000, "writeback handshake");
      b.run(3);
      b.slices[releaser]->cfg.hold_requests = false;
    }
    settle(b, 20000);
    b.monitor = previous;
    b.slices[releaser]->cfg.hold_requests = false;
    const FenceSeen* release = nullptr;
    for (const FenceSeen& seen : log.fences)
      if (seen.slice == releaser && seen.stream == 9 && seen.accepted + 4 >= write_accepted) release = &seen;
    if (release && write_sent > release->accepted) queued_for = std::max(queued_for, write_sent - release->accepted);
    printf("fence_queued_write variant %d: writeback accepted in cycle %" PRIu64 ", sent in %" PRIu64
           ", release from port %d accepted in %" PRIu64 ", completed in %" PRIu64 "\n",
           variant, write_accepted, write_sent, releaser, release ? release->accepted : 0, release ? release->offered : 0);
    b.home.cfg.latency = 96;
  }
  require(b, b.ref.fence_stats.same_cycle_cover >= 1, "a release covering a write accepted in its own cycle");
  require(b, b.ref.fence_stats.releases_waiting == 3, "every release waited for the queued write");
  require(b, queued_for >= 200, "the writeback left its port queue long after the release");
  b.flush_and_check(80000);
}, true, 400000);

// RELEASES WITH NOTHING TO WAIT FOR
// Stream 1 has writes held at the home until every other stream's release has
// completed. The specification gives no bound for a release with no earlier
// writes, so the latency is printed and not checked.
TestRegistration fence_no_writes("fence_no_writes", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  auto hold = std::make_shared<WriteHold>();
  for (int slice = 0; slice < 4; slice++) {
    u64 granule = granule_on(slice, 80);
    make_dirty(b, slice, granule);
    hold->granules.insert(granule);
  }
  // A stream whose only write was performed long ago
  make_dirty(b, 6, granule_on(6, 81));
  write_back(b, 6, granule_on(6, 81), 14);
  settle(b);
  hold_writes(b, hold);
  for (int slice = 0; slice < 4; slice++) write_back(b, slice, granule_on(slice, 80), 1);
  wait_writes(b, log, 1, 4);
  fence(b, 0, 1, RELEASE, SYSTEM);
  for (int stream = 0; stream < 16; stream++)
    if (stream != 1) fence(b, (stream + 1) % 8, stream, RELEASE, SYSTEM);
  auto others_done = [&] {
    int done = 0;
    for (const FenceSeen& seen : log.fences) done += seen.stream != 1 && seen.offered;
    return done == 15;
  };
  b.run_until(others_done, 5000, "completion of the 15 releases with no writes");
  hold->active = false;
  settle(b, 20000);
  u64 worst = 0;
  for (const FenceSeen& seen : log.fences)
    if (seen.stream != 1 && seen.offered) worst = std::max(worst, seen.offered - seen.accepted);
  printf("fence_no_writes: release without earlier writes completed after at most %" PRIu64 " cycles (no bound given)\n", worst);
  const FenceSeen* waiting = log.find(0, 1, RELEASE);
  require(b, waiting && waiting->offered > 0, "the release of stream 1 completed after its writes");
  b.flush_and_check();
}, true);

// EPOCH WINDOW
// Every stream gets a held write, a release and three more fences, so 64
// fences are open. A fifth fence of streams 0 to 7 then waits at ports 0 to 7
// until the writes are let go.
TestRegistration fence_epoch_window("fence_epoch_window", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  auto hold = std::make_shared<WriteHold>();
  for (int stream = 0; stream < 16; stream++) {
    u64 granule = granule_on(stream % 8, 84 + stream / 8);
    make_dirty(b, stream % 8, granule);
    hold->granules.insert(granule);
  }
  hold_writes(b, hold);
  for (int stream = 0; stream < 16; stream++) write_back(b, stream % 8, granule_on(stream % 8, 84 + stream / 8), stream);
  wait_writes(b, log, 15, 1);
  b.run(4);
  for (int stream = 0; stream < 16; stream++) fence(b, (stream + 1) % 8, stream, RELEASE, SYSTEM);
  b.run_until([&] { return log.fences.size() == 16; }, 3000, "16 releases accepted");
  for (int stream = 0; stream < 16; stream++) {
    fence(b, (stream + 2) % 8, stream, ACQUIRE, SYSTEM);
    fence(b, (stream + 3) % 8, stream, RELEASE, DEVICE);
    fence(b, (stream + 4) % 8, stream, ACQUIRE, DEVICE);
  }
  b.run_until([&] { return log.fences.size() == 64; }, 3000, "64 fences accepted");
  for (int stream = 0; stream < 8; stream++) fence(b, stream, stream, ACQUIRE, SYSTEM);
  b.run(300);
  size_t accepted = log.fences.size();
  int held = log.held_fifth;
  hold->active = false;
  settle(b, 20000);
  printf("fence_epoch_window: %zu fences accepted while 64 were open, fifth fences held for %d port-cycles\n",
         accepted - 64, held);
  if (accepted != 64) b.env.error("test: %zu fifth fences accepted while four of their stream were open", accepted - 64);
  require(b, held >= 8 * 250, "eight fifth fences held at their ports");
  require(b, log.fences.size() == 72 && log.all_done(), "every fence completed after the writes were let go");
  b.flush_and_check();
}, true);

// FULL WRITE COUNTER
// 80 writes on stream 11, held at the home for 600 cycles, with a release
// after the first 40 handshakes and another after all 80. The specification
// does not size the write counter, so this loads it as far as the line buffer
// lets the writebacks in.
TestRegistration fence_write_counter("fence_write_counter", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  auto hold = std::make_shared<WriteHold>();
  std::vector<std::pair<int, u64>> writes;
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int index = 0; index < 10; index++) {
      u64 granule = granule_on(slice, 90 + index / 4, index % 4);
      issue(b, slice, SREQ_READ_UNIQUE, granule);
      writes.push_back({slice, granule});
      hold->granules.insert(granule);
    }
  settle(b, 20000);
  for (auto& [slice, granule] : writes) b.slices[slice]->store(granule);
  hold->until = b.env.cycle + 600;
  hold_writes(b, hold);
  for (int half = 0; half < 2; half++) {
    for (size_t index = 0; index < writes.size(); index++)
      if (int(index % 10) / 5 == half) write_back(b, writes[index].first, writes[index].second, 11);
    b.run_until([&] { return log.write_accepted[11].size() >= size_t(40 * (half + 1)); }, 5000, "writeback handshakes");
    fence(b, 3 + half, 11, RELEASE, SYSTEM);
  }
  size_t held_writes = log.write_accepted[11].size();
  b.run_until([&] { return b.env.cycle >= hold->until; }, 5000, "end of the hold");
  bool early = false;
  for (const FenceSeen& seen : log.fences) early = early || seen.offered;
  if (early) b.env.error("test: a release completed while all its writes were held at the home");
  settle(b, 40000);
  printf("fence_write_counter: %zu writes on stream 11, %zu accepted during the hold, %d releases waited\n",
         log.write_accepted[11].size(), held_writes, b.ref.fence_stats.releases_waiting);
  require(b, b.ref.fence_stats.releases_waiting == 2, "both releases waited");
  b.flush_and_check(80000);
}, true, 400000);

// ORDER WITHIN A STREAM, INDEPENDENCE OF STREAMS
// Stream 2 has a release waiting on a held write. Stream 6 has fences of its
// own that must complete while that write is still held. Then every port
// offers a fence of stream 2 from the same cycle, so whatever order the
// crossbar takes them in, the three free slots fill with fences accepted
// together and the other five wait at their ports until the write is released.
TestRegistration fence_order("fence_order", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  auto hold = std::make_shared<WriteHold>();
  u64 granule = granule_on(0, 100);
  make_dirty(b, 0, granule);
  hold->granules.insert(granule);
  hold_writes(b, hold);
  write_back(b, 0, granule, 2);
  wait_writes(b, log, 2, 1);
  fence(b, 7, 2, RELEASE, SYSTEM);
  b.run_until([&] { return log.fences.size() == 1; }, 2000, "release of stream 2 accepted");

  // Another stream, free to complete
  fence(b, 2, 6, RELEASE, SYSTEM);
  fence(b, 6, 6, ACQUIRE, SYSTEM);
  fence(b, 0, 6, RELEASE, DEVICE);
  auto stream_done = [&](int stream) {
    int done = 0;
    for (const FenceSeen& seen : log.fences) done += seen.stream == stream && seen.offered;
    return done;
  };
  b.run_until([&] { return stream_done(6) == 3; }, 5000, "stream 6 fences completing while stream 2 waits");

  // Every port offers a fence of stream 2
  for (auto& slice : b.slices) slice->cfg.hold_requests = true;
  const int kinds[3][2] = {{RELEASE, SYSTEM}, {ACQUIRE, SYSTEM}, {RELEASE, DEVICE}};
  for (int slice = 0; slice < NUM_SLICES; slice++) fence(b, slice, 2, kinds[slice % 3][0], kinds[slice % 3][1]);
  b.run(1);
  for (auto& slice : b.slices) slice->cfg.hold_requests = false;
  b.run(200);
  if (stream_done(2)) b.env.error("test: %d fences of stream 2 completed while its release waited for a held write", stream_done(2));
  if (log.open(2) > 4) b.env.error("test: %d fences of stream 2 open, the specification's limit is 4", log.open(2));
  hold->active = false;
  settle(b, 20000);

  // Largest group of stream 2 fences accepted in one cycle
  u64 pair_cycle = 0;
  int largest = 0;
  for (const FenceSeen& seen : log.fences) {
    int group = 0;
    for (const FenceSeen& other : log.fences) group += other.stream == 2 && seen.stream == 2 && other.accepted == seen.accepted;
    if (group > largest) {
      largest = group;
      pair_cycle = seen.accepted;
    }
  }
  printf("fence_order: %d fences of stream 2 accepted in cycle %" PRIu64 ", %d cycles with a fifth fence held\n", largest,
         pair_cycle, log.held_fifth);
  require(b, largest >= 2, "two fences of one stream accepted in the same cycle");
  require(b, log.all_done() && log.fences.size() == 12, "all twelve fences completed");
  b.flush_and_check();
}, true);

// LATER WRITE OUTSTANDING
// A release covers one slow write. A write of the same stream accepted after
// the release is held at the home until the release has completed, so a
// release that waited for later writes would never complete.
TestRegistration fence_later_write("fence_later_write", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  u64 covered = granule_on(1, 102), later = granule_on(2, 102);
  make_dirty(b, 1, covered);
  make_dirty(b, 2, later);
  auto hold = std::make_shared<WriteHold>();
  hold->granules.insert(later);
  hold_writes(b, hold);
  b.home.cfg.latency = 200;
  b.home.cfg.write_comp_delay = 60;
  write_back(b, 1, covered, 8);
  wait_writes(b, log, 8, 1);
  fence(b, 4, 8, RELEASE, SYSTEM);
  b.run_until([&] { return log.fences.size() == 1; }, 2000, "release accepted");
  write_back(b, 2, later, 8);
  b.run_until([&] { return log.all_done(); }, 5000, "release completing with a later write held");
  hold->active = false;
  settle(b, 20000);
  printf("fence_later_write: %d completions with a later write of the stream outstanding\n", b.ref.fence_stats.later_write_open);
  require(b, b.ref.fence_stats.later_write_open >= 1, "a release completed while a later write of its stream was outstanding");
  b.flush_and_check();
}, true);

// RESET WITH FENCES OPEN
// Fences wait on held writes when the agent is reset with its slices and the
// home link. A release then waits through initialisation at port 0 and must
// transfer in cycle E, and new fences on the same streams behave as before.
TestRegistration fence_reset("fence_reset", [](Bench& b) {
  fence_start(b);
  FenceLog log;
  watch(b, log);
  for (int round = 0; round < 2; round++) {
    auto hold = std::make_shared<WriteHold>();
    for (int slice = 0; slice < 4; slice++) {
      u64 granule = granule_on(slice, 104 + round);
      make_dirty(b, slice, granule);
      hold->granules.insert(granule);
    }
    hold_writes(b, hold);
    for (int slice = 0; slice < 4; slice++) write_back(b, slice, granule_on(slice, 104 + round), slice % 2);
    for (int stream = 0; stream < 2; stream++) wait_writes(b, log, stream, size_t(2 * (round + 1)));
    // A fence may wait at its port while its stream has free slots, so the
    // acquire and device release are sent only once the release is taken.
    // Taken ahead of it they would have nothing to wait for.
    size_t before = log.fences.size();
    for (int stream = 0; stream < 2; stream++) fence(b, 4 + stream, stream, RELEASE, SYSTEM);
    b.run_until([&] { return log.fences.size() >= before + 2; }, 2000, "releases accepted before the reset");
    for (int stream = 0; stream < 2; stream++) {
      fence(b, 6, stream, ACQUIRE, SYSTEM);
      fence(b, 7, stream, RELEASE, DEVICE);
    }
    b.run_until([&] { return log.fences.size() >= before + 6; }, 2000, "six fences accepted before the reset");
    b.run(200);
    b.reset(1 + 4 * round);
    b.home.cfg.hold_write = nullptr;

    // A release waiting through initialisation
    long transfer = -1;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (transfer < 0 && in.sreq_valid[0] && out.sreq_ready[0]) transfer = b.current();
    };
    fence(b, 0, 0, RELEASE, SYSTEM);
    fence_start(b);
    if (b.init_end() < 0 || transfer != b.init_end())
      b.env.error("test: release waiting in initialisation transferred in cycle %ld, initialisation ended in cycle %ld",
                  transfer, b.init_end());
    b.monitor = previous;
    settle(b);
  }

  // Streams 0 and 1 after the resets
  make_dirty(b, 3, granule_on(3, 106));
  b.home.cfg.latency = 200;
  write_back(b, 3, granule_on(3, 106), 0);
  b.run(4);
  fence(b, 5, 0, RELEASE, SYSTEM);
  fence(b, 5, 1, RELEASE, SYSTEM);
  settle(b, 20000);
  printf("fence_reset: %d fences dropped by resets, %d completed\n", b.ref.fence_stats.dropped, b.ref.fence_stats.completed);
  require(b, b.ref.fence_stats.dropped >= 12, "fences open at each reset");
  require(b, b.ref.fence_stats.waited_comp >= 1, "a release after the resets waited for its write");
  b.flush_and_check();
}, true);

// WRITE WHOSE TRACKER TIMES OUT
// The home holds a writeback before DBIDResp until the release covering it
// has completed. With a threshold of 16 the tracker timeout fires 240 to 272
// cycles after the WriteBackFull flit, and the write is performed then, so
// the release may not complete before cycle 240 and must complete after it.
TestRegistration fence_write_timeout("fence_write_timeout", [](Bench& b) {
  fence_start(b);
  b.ref.cfg.timeouts = true;
  b.ref.cfg.snoop_bound = 0;
  FenceLog log;
  watch(b, log);
  const int threshold = 16;
  b.apb_write(0x028, threshold);
  u64 granule = granule_on(5, 108);
  make_dirty(b, 5, granule);
  auto hold = std::make_shared<WriteHold>();
  hold->granules.insert(granule);
  hold_writes(b, hold);
  u64 sent = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!sent && out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == granule) sent = b.env.cycle;
  };
  write_back(b, 5, granule, 12);
  wait_writes(b, log, 12, 1);
  fence(b, 1, 12, RELEASE, SYSTEM);
  b.run_until([&] { return sent != 0; }, 2000, "WriteBackFull sent");
  u64 earliest = sent + 16 * threshold - 16;
  b.run_until([&] { return b.env.cycle >= earliest; }, 2000, "earliest timeout");
  b.ref.writes_timed_out(granule);
  b.run_until([&] { return log.all_done(); }, 2000, "release completing after the writeback's timeout");
  const FenceSeen* release = log.find(1, 12, RELEASE);
  printf("fence_write_timeout: WriteBackFull in cycle %" PRIu64 ", release completed %" PRIu64 " cycles later\n", sent,
         release && release->offered ? release->offered - sent : 0);
  hold->active = false;
  settle(b, 5000);
  b.monitor = previous;
  b.apb_write(0x028, 0x100);
  b.flush_and_check();
}, true);

// RANDOM MIXES
struct FenceMix {
  int cycles = 20000;
  double retry = 0;
  bool conflict_set = false;
  int regions = 6;
  int resets = 0;
  double backpressure = 0;
  double cpu = 0.02;
  int latency = 96;
  int jitter = 0;
};

void fence_random(Bench& b, const FenceMix& mix) {
  fence_start(b);
  std::vector<u64> regions;
  if (mix.conflict_set)
    regions = conflict_regions(51, mix.regions);
  else
    for (int region = 0; region < mix.regions; region++) regions.push_back(region_number(110 + region));
  auto traffic = [&] {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      Slice& s = *b.slices[slice];
      s.cfg.request_prob = 0.25;
      s.cfg.store_prob = 0.15;
    }
    b.home.cfg.cpu_prob = mix.cpu;
    b.ref.cfg.atomics = true;
    if (mix.backpressure > 0) b.ref.cfg.snoop_bound = 0;
  };
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region : regions)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.capacity = 6 + slice;
    s.cfg.drop_prob = 0.15;
    s.cfg.sreq_valid_prob = 1 - mix.backpressure;
    s.cfg.srsp_ready_prob = 1 - mix.backpressure;
    s.cfg.ssnp_ready_prob = 1 - mix.backpressure;
    s.cfg.answer_delay_max = mix.backpressure > 0 ? 12 : 4;
  }
  for (u64 region : regions)
    for (int index = 0; index < 32; index += 3) b.home.cfg.cpu_pool.push_back((region << 5) | u64(index));
  b.home.cfg.retry_prob = mix.retry;
  b.home.cfg.spare_grant_prob = mix.retry > 0 ? 0.001 : 0;
  b.home.cfg.latency = mix.latency;
  b.home.cfg.latency_jitter = mix.jitter;
  b.home.cfg.rx_gap_prob = mix.backpressure / 2;
  b.home.cfg.write_comp_delay = 2 + mix.jitter / 2;
  if (mix.backpressure > 0) b.home.cfg.credit_delay_max = 12;
  traffic();

  int parts = mix.resets + 1;
  for (int part = 0; part < parts; part++) {
    for (int count = 0; count < mix.cycles / parts; count++) {
      for (int slice = 0; slice < NUM_SLICES; slice++) {
        Slice& s = *b.slices[slice];
        s.cfg.write_stream = b.env.rng.range(0, 3);
        if (b.env.rng.chance(0.015) && s.fences_outstanding() < 6)
          s.fence(b.env.rng.range(0, 3), b.env.rng.chance(0.6) ? RELEASE : ACQUIRE, b.env.rng.chance(0.7) ? SYSTEM : DEVICE);
      }
      b.cycle();
    }
    if (part + 1 < parts) {
      b.reset(1 + b.env.rng.range(0, 5));
      start(b);
      traffic();
    }
  }
  b.flush_and_check(60000);
  const Ref::FenceStats& stats = b.ref.fence_stats;
  printf("%s: %d fences accepted, %d completed, %d dropped by resets, %d releases waited (%d on Comp, %d on SnpRespData), "
         "%d with a later write open\n",
         b.env.test.c_str(), stats.accepted, stats.completed, stats.dropped, stats.releases_waiting, stats.waited_comp,
         stats.waited_snoop, stats.later_write_open);
  require(b, stats.completed >= 200, "at least 200 fences completed");
  require(b, stats.releases_waiting >= 20, "at least 20 releases waited for a write");
  require(b, stats.later_write_open >= 1, "a release completed while a later write of its stream was outstanding");
  if (mix.resets) require(b, stats.dropped >= 1, "a fence open at a reset");
}

TestRegistration fence_random_basic("fence_random_basic", [](Bench& b) { fence_random(b, FenceMix()); }, true, 400000);
TestRegistration fence_random_retry("fence_random_retry", [](Bench& b) {
  FenceMix mix;
  mix.retry = 0.3;
  mix.latency = 30;
  mix.jitter = 60;
  fence_random(b, mix);
}, true, 400000);
TestRegistration fence_random_recall("fence_random_recall", [](Bench& b) {
  FenceMix mix;
  mix.conflict_set = true;
  mix.regions = 12;
  mix.latency = 40;
  fence_random(b, mix);
}, true, 400000);
TestRegistration fence_random_snoop("fence_random_snoop", [](Bench& b) {
  FenceMix mix;
  mix.cpu = 0.12;
  mix.backpressure = 0.3;
  mix.jitter = 40;
  fence_random(b, mix);
}, true, 400000);
TestRegistration fence_random_reset("fence_random_reset", [](Bench& b) {
  FenceMix mix;
  mix.resets = 3;
  mix.backpressure = 0.2;
  fence_random(b, mix);
}, true, 400000);

}  // namespace
}  // namespace tb
