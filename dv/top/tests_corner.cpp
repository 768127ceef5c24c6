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

// Recall messages, RetryAcks and far atomics seen at the ports
struct CornerTap {
  std::map<u64, int> recalls_by_region;
  std::vector<u64> recalled;
  std::set<u64> snooped;         // granules of forwarded snoop messages
  int atomic_retries = 0;
  int far_atomics = 0;
  int timed_out_atomics = 0;     // SRSP_ATOMIC zero and poisoned
  int far_first_sends = 0;       // far atomic flits other than reissues after a grant
  std::set<int> far_held;        // far atomics refused with RetryAck, by txn
  int errors = 0;                // SRSP_ERROR
  std::vector<int> error_slice;
  std::vector<int> error_txn;
};

void watch_corner(Bench& b, CornerTap& seen) {
  auto previous = b.monitor;
  b.monitor = [&seen, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice]) {
        if (out.ssnp[slice].op == SSNP_RECALL) {
          seen.recalls_by_region[region_of(out.ssnp[slice].granule)]++;
          seen.recalled.push_back(out.ssnp[slice].granule);
        } else {
          seen.snooped.insert(out.ssnp[slice].granule);
        }
      }
      if (out.srsp_valid[slice] && in.srsp_ready[slice]) {
        const SRsp& flit = out.srsp[slice];
        if (flit.op == SRSP_ATOMIC && flit.data[0] == 0 && (flit.poison & 1)) seen.timed_out_atomics++;
        if (flit.op == SRSP_ERROR) {
          seen.errors++;
          seen.error_slice.push_back(slice);
          seen.error_txn.push_back(flit.txn);
        }
      }
    }
    if (in.rxrsp_valid && in.rxrsp.op == FRXRSP_RETRY_ACK && in.rxrsp.pcrd_type == PCRD_ATOMIC) {
      seen.atomic_retries++;
      seen.far_held.insert(in.rxrsp.txn);
    }
    if (out.txreq_valid && out.txreq.op == FREQ_ATOMIC) {
      seen.far_atomics++;
      if (!seen.far_held.erase(out.txreq.txn)) seen.far_first_sends++;
    }
  };
}

// Snoops take the atomic line of the address every 25 cycles while the other
// slices keep atomics queued, until a far atomic leaves or the limit passes.
bool drive_far(Bench& b, const CornerTap& seen, u64 addr, int limit, int skip_slice) {
  u64 granule = granule_of(addr);
  for (int cycle = 0; cycle < limit && !seen.far_atomics; cycle++) {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (slice != skip_slice && b.slices[slice]->atomics_outstanding() < 4)
        b.slices[slice]->atomic(addr, AOP_ADD, 1, b.env.rng.next());
    if (cycle % 25 == 10) b.home.cpu_request(cycle % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
    b.run(1);
  }
  return seen.far_atomics > 0;
}

// Gives every atomic line back, so the data that left can be held to the results
void return_lines(Bench& b, const std::vector<u64>& granules) {
  b.run_until([&] { return atomics_answered(b); }, 40000, "atomic results");
  for (u64 granule : granules) b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
  settle(b, 40000);
}

// Resets the agent after a timeout and shows that traffic runs again
void reset_and_read(Bench& b, int slice, u64 granule) {
  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  b.home.cfg.latency = 96;
  issue(b, slice, SREQ_READ_SHARED, granule);
  settle(b);
  b.flush_and_check();
}

}  // namespace

// RECALL AGAINST AN EVICTION AND A WRITEBACK
// Region 0 of a conflict set holds a dirty granule on slice 2 and a clean one
// on slice 6, and becomes the victim of a read of region 8. The slices give
// both granules up (WriteBackFull and Evict) 0 to 14 cycles after the first
// CompData beat of that read, so they meet the recall at every step.
static TestRegistration recall_meets_evictions("recall_meets_evictions", [](Bench& b) {
  start(b);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  b.home.cfg.beat_swap_prob = 0;
  CornerTap seen;
  watch_corner(b, seen);
  Tap record;
  tap(b, record);
  int met = 0;
  for (int delay = 0; delay <= 14; delay += 2) {
    std::vector<u64> regions = conflict_regions(20 + delay, 9);
    u64 dirty = granule_in(regions[0], 2, 0), clean = granule_in(regions[0], 6, 1);
    issue(b, 2, SREQ_READ_UNIQUE, dirty);
    issue(b, 6, SREQ_READ_SHARED, clean);
    settle(b);
    b.slices[2]->store(dirty);
    fill_set(b, regions);
    u64 target = granule_in(regions[8], 5, 0);
    int read_txn = -1, countdown = -1;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (previous) previous(in, out);
      if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED && granule_of(out.txreq.addr) == target) read_txn = out.txreq.txn;
      if (in.rxdat_valid && in.rxdat.txn == read_txn && in.rxdat.beat == 0 && countdown < 0) countdown = delay;
    };
    // A recall that has already taken a granule leaves the slice nothing to give up
    int given_up = 0;
    b.pre_drive = [&](AgentIn&) {
      if (countdown < 0 || countdown-- > 0) return;
      if (b.slices[2]->state(dirty) != GS_I) given_up += b.slices[2]->writeback(dirty);
      if (b.slices[6]->state(clean) != GS_I) given_up += b.slices[6]->evict(clean);
    };
    size_t before = record.txreq.size();
    take_victim(b, regions);
    settle(b, 20000);
    b.monitor = previous;
    b.pre_drive = nullptr;
    int writebacks = 0;
    for (size_t index = before; index < record.txreq.size(); index++)
      writebacks += record.txreq[index].op == FREQ_WRITEBACK && granule_of(record.txreq[index].addr) == dirty;
    printf("delay %d: %d of 2 granules given up, %d recall messages for the victim region, %d WriteBackFull of the dirty "
           "granule\n",
           delay, given_up, seen.recalls_by_region[regions[0]], writebacks);
    met += given_up == 2;
    if (countdown >= 0) b.env.error("test: delay %d, the eviction was never sent", delay);
    if (writebacks != 1) b.env.error("test: delay %d, %d WriteBackFull of the dirty granule, expected 1", delay, writebacks);
    expect_state(b, 2, dirty, GS_I);
    expect_state(b, 6, clean, GS_I);
  }
  if (met < 4) b.env.error("test: cover not reached: both granules given up at only %d delays", met);
  b.flush_and_check();
}, false, 100000);

// EVERYTHING AT ONCE
// Slice reads, upgrades, stores, writebacks and evictions, atomics from every
// slice and CPU reads, writes and atomic adds on shared granules, fences,
// Retry, backpressure, a conflict set that forces victim recalls, and
// injected correctable and uncorrectable directory errors. Memory is
// compared at the end.
static TestRegistration random_all("random_all", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;  // backpressure and error events void the bound
  CornerTap seen;
  watch_corner(b, seen);
  std::vector<u64> regions = conflict_regions(45, 10);
  std::vector<u64> atomic_granules;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region : regions)
      for (int index = 0; index < 3; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 0.2;
    s.cfg.store_prob = 0.15;
    s.cfg.drop_prob = 0.15;
    s.cfg.capacity = 6 + slice;
    s.cfg.sreq_valid_prob = 0.8;
    s.cfg.srsp_ready_prob = 0.8;
    s.cfg.ssnp_ready_prob = 0.8;
    s.cfg.answer_delay_max = 10;
  }
  for (int index = 0; index < 4; index++) atomic_granules.push_back(granule_in(regions[index], 2 * index + 1, 0));
  for (u64 region : regions)
    for (int index = 0; index < 32; index += 5) b.home.cfg.cpu_pool.push_back((region << 5) | u64(index));
  for (u64 granule : atomic_granules) b.home.cfg.cpu_pool.push_back(granule);
  b.home.cfg.cpu_prob = 0.03;
  b.home.cfg.retry_prob = 0.2;
  b.home.cfg.spare_grant_prob = 0.001;
  b.home.cfg.latency = 60;
  b.home.cfg.latency_jitter = 40;
  b.home.cfg.rx_gap_prob = 0.1;
  b.home.cfg.credit_delay_max = 8;
  b.apb_write(reg::CONFIG, 0x00001002);
  b.apb_write(reg::SCRUB_INTERVAL, 256);

  int injections = 0, uncorrectable = 0;
  for (int round = 0; round < 8; round++) {
    for (int count = 0; count < 2000; count++) {
      for (int slice = 0; slice < NUM_SLICES; slice++) {
        Slice& s = *b.slices[slice];
        s.cfg.write_stream = b.env.rng.range(0, 3);
        if (b.env.rng.chance(0.01) && s.fences_outstanding() < 6)
          s.fence(b.env.rng.range(0, 3), b.env.rng.chance(0.6) ? RELEASE : ACQUIRE, b.env.rng.chance(0.7) ? SYSTEM : DEVICE);
        if (b.env.rng.chance(0.03)) {
          u64 granule = atomic_granules[b.env.rng.range(0, int(atomic_granules.size()) - 1)];
          u64 addr = (granule << 6) | u64(8 * b.env.rng.range(0, 1));
          // Integer adds, float operations of both formats and compare-and-swap on the same words
          int pick = b.env.rng.range(0, 9);
          int aop = pick < 4 ? AOP_ADD : pick < 6 ? AOP_FADD : pick == 6 ? AOP_FMIN : pick == 7 ? AOP_FMAX : AOP_CAS;
          int asize = aop >= AOP_FADD && b.env.rng.chance(0.3) ? 0 : 1;
          if (!asize) addr |= u64(4 * b.env.rng.range(0, 1));
          u64 operand = aop == AOP_ADD ? 1ull << b.env.rng.range(0, 40) : float_operand(b.env.rng, asize);
          u64 compare = aop == AOP_CAS ? float_operand(b.env.rng, 1) : 0;
          s.atomic(addr, aop, asize, operand, compare, 0, b.env.rng.range(0, 3));
        }
      }
      b.cycle();
    }
    // A second error in a way under recovery has no defined outcome
    b.run_until([&] { return !(b.apb_read(reg::STATUS) & reg::STATUS_UE_BUSY); }, 5000, "end of the recovery");
    bool two = round % 3 == 1;
    int way = b.env.rng.range(0, 7);
    int codeword = two ? 0 : b.env.rng.range(0, 2);
    int bit = b.env.rng.range(0, codeword ? 37 : 63);
    u64 mask = (1ull << bit) | (two ? 1ull << ((bit + 9) % 64) : 0);
    inject_error(b, regions[0], way, codeword, mask);
    injections++;
    uncorrectable += two;
  }
  b.stop_traffic();
  b.home.cfg.retry_prob = 0;
  b.run_until([&] { return !(b.apb_read(reg::STATUS) & reg::STATUS_UE_BUSY); }, 8000, "end of the recovery");
  return_lines(b, atomic_granules);
  u32 ce = b.apb_read(reg::CNT_DIR_CE), ue = b.apb_read(reg::CNT_DIR_UE);
  const Ref::FenceStats& fences = b.ref.fence_stats;
  int results = 0;
  for (auto& slice : b.slices) results += slice->atomic_results;
  printf("random_all: %d atomic results, %d far atomics, %d fences completed, %d RetryAcks, %zu recall messages, "
         "%d injections (%d two-bit state), CNT_DIR_CE %u, CNT_DIR_UE %u\n",
         results, seen.far_atomics, fences.completed, b.home.retries_sent, seen.recalled.size(), injections, uncorrectable,
         ce, ue);
  b.flush_and_check(80000);
  if (results < 200) b.env.error("test: cover not reached: only %d atomic results", results);
  if (fences.completed < 100) b.env.error("test: cover not reached: only %d fences completed", fences.completed);
  if (b.home.retries_sent < 100) b.env.error("test: cover not reached: only %d RetryAcks", b.home.retries_sent);
  if (seen.recalled.size() < 20) b.env.error("test: cover not reached: only %zu recall messages", seen.recalled.size());
  if (ce + ue < u32(injections - uncorrectable))
    b.env.error("test: %d injections counted as %u correctable and %u uncorrectable", injections, ce, ue);
}, false, 400000);

// RESETS UNDER EVERYTHING
// The traffic of random_all, with the agent, the slices and the home link
// reset together four times in the middle of it, twice shortly after an
// injection. Every request a slice holds valid through initialisation, and an
// ID read, must complete their transfer in cycle E. Memory is compared at the
// end.
static TestRegistration random_reset_all("random_reset_all", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  CornerTap seen;
  watch_corner(b, seen);
  std::vector<u64> regions = conflict_regions(46, 10);
  std::vector<u64> atomic_granules;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region : regions)
      for (int index = 0; index < 3; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.drop_prob = 0.15;
    s.cfg.capacity = 6 + slice;
    s.cfg.sreq_valid_prob = 0.8;
    s.cfg.srsp_ready_prob = 0.8;
    s.cfg.ssnp_ready_prob = 0.8;
    s.cfg.answer_delay_max = 10;
  }
  for (int index = 0; index < 4; index++) atomic_granules.push_back(granule_in(regions[index], 2 * index, 1));
  for (u64 region : regions)
    for (int index = 0; index < 32; index += 5) b.home.cfg.cpu_pool.push_back((region << 5) | u64(index));
  for (u64 granule : atomic_granules) b.home.cfg.cpu_pool.push_back(granule);
  b.home.cfg.retry_prob = 0.2;
  b.home.cfg.spare_grant_prob = 0.001;
  b.home.cfg.latency = 60;
  b.home.cfg.latency_jitter = 40;
  b.home.cfg.rx_gap_prob = 0.1;
  b.home.cfg.credit_delay_max = 8;
  auto traffic = [&] {
    for (auto& slice : b.slices) {
      slice->cfg.request_prob = 0.2;
      slice->cfg.store_prob = 0.15;
    }
    b.home.cfg.cpu_prob = 0.03;
  };
  traffic();
  b.apb_write(reg::CONFIG, 0x00001002);
  b.apb_write(reg::SCRUB_INTERVAL, 256);

  // First transfer on each port after a reset, and whether a request waited for it
  long first_transfer[NUM_SLICES] = {};
  bool waited[NUM_SLICES] = {};
  long first_ready = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.pready && first_ready < 0) first_ready = b.current();
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (!in.sreq_valid[slice] || first_transfer[slice] >= 0) continue;
      if (out.sreq_ready[slice])
        first_transfer[slice] = b.current();
      else if (!b.in_service())
        waited[slice] = true;
    }
  };

  int resets = 0, held_checked = 0, injections = 0;
  for (int round = 0; round < 5; round++) {
    int length = 1500 + b.env.rng.range(0, 1000);
    for (int count = 0; count < length; count++) {
      for (int slice = 0; slice < NUM_SLICES; slice++) {
        Slice& s = *b.slices[slice];
        s.cfg.write_stream = b.env.rng.range(0, 3);
        if (b.env.rng.chance(0.01) && s.fences_outstanding() < 6)
          s.fence(b.env.rng.range(0, 3), b.env.rng.chance(0.6) ? RELEASE : ACQUIRE, b.env.rng.chance(0.7) ? SYSTEM : DEVICE);
        if (b.env.rng.chance(0.03)) {
          u64 granule = atomic_granules[b.env.rng.range(0, int(atomic_granules.size()) - 1)];
          u64 addr = (granule << 6) | u64(8 * b.env.rng.range(0, 1));
          s.atomic(addr, AOP_ADD, 1, 1ull << b.env.rng.range(0, 40), 0, 0, b.env.rng.range(0, 3));
        }
      }
      b.cycle();
    }
    if (round == 4) break;

    // Odd rounds reset while the recovery or correction of an injection may still run
    if (round % 2) {
      bool two = round == 1;
      int way = b.env.rng.range(0, 7);
      int bit = b.env.rng.range(0, 63);
      u64 mask = (1ull << bit) | (two ? 1ull << ((bit + 9) % 64) : 0);
      inject_error(b, regions[0], way, 0, mask);
      injections++;
      b.run(b.env.rng.range(0, 200));
    }

    for (int slice = 0; slice < NUM_SLICES; slice++) {
      first_transfer[slice] = -1;
      waited[slice] = false;
    }
    first_ready = -1;
    b.reset(1 + b.env.rng.range(0, 5));
    resets++;

    // An APB read waits in its access phase through initialisation and completes in cycle E
    u32 id = b.apb_read(reg::ID);
    if (id != 0x00525046 || first_ready != b.init_end())
      b.env.error("test: reset %d, ID read waiting through initialisation completed in cycle %ld with %08x, E is %ld", resets,
                  first_ready, id, b.init_end());
    b.run(24);
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (!waited[slice]) continue;
      held_checked++;
      if (first_transfer[slice] != b.init_end())
        b.env.error("test: reset %d, slice %d request held through initialisation transferred in cycle %ld, E is %ld", resets,
                    slice, first_transfer[slice], b.init_end());
    }
    traffic();
    b.apb_write(reg::CONFIG, 0x00001002);
    b.apb_write(reg::SCRUB_INTERVAL, 256);
  }
  b.monitor = previous;

  b.stop_traffic();
  b.home.cfg.retry_prob = 0;
  b.run_until([&] { return !(b.apb_read(reg::STATUS) & reg::STATUS_UE_BUSY); }, 8000, "end of the recovery");
  return_lines(b, atomic_granules);
  const Ref::FenceStats& fences = b.ref.fence_stats;
  int results = 0;
  for (auto& slice : b.slices) results += slice->atomic_results;
  printf("random_reset_all: %d resets, %d ports held a request through initialisation, %d injections, %d atomic results, "
         "%d far atomics, %d fences completed and %d dropped, %d RetryAcks, %zu recall messages\n",
         resets, held_checked, injections, results, seen.far_atomics, fences.completed, fences.dropped, b.home.retries_sent,
         seen.recalled.size());
  b.flush_and_check(80000);
  if (held_checked < 8) b.env.error("test: cover not reached: only %d requests held through initialisation", held_checked);
  if (results < 100) b.env.error("test: cover not reached: only %d atomic results", results);
  if (fences.completed < 50) b.env.error("test: cover not reached: only %d fences completed", fences.completed);
  if (fences.dropped < 1) b.env.error("test: cover not reached: no fence open at a reset");
}, false, 400000);

// ATOMIC RECALLS ONE GRANULE
// Slice 3 holds G, dirty in the second round, and slices 1, 3 and 5 hold other
// granules of G's region. An atomic from slice 6 recalls G alone (one
// SSNP_RECALL), the dirty data goes home before the acquisition, and every
// other granule of the region stays where it was.
static TestRegistration atomic_granule_recall("atomic_granule_recall", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  CornerTap seen;
  watch_corner(b, seen);
  for (int round = 0; round < 2; round++) {
    u64 region = region_number(130 + round);
    u64 granule = granule_in(region, 3, 0);
    std::vector<std::pair<int, u64>> others = {
        {3, granule_in(region, 3, 1)}, {1, granule_in(region, 1, 0)}, {5, granule_in(region, 5, 2)}};
    issue(b, 3, round ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, granule);
    for (auto& [slice, other] : others) issue(b, slice, SREQ_READ_SHARED, other);
    settle(b);
    if (round) b.slices[3]->store(granule);
    size_t before = seen.recalled.size();
    if (!b.slices[6]->atomic(granule << 6, AOP_ADD, 1, 7)) b.env.error("test: atomic refused");
    b.run_until([&] { return atomics_answered(b); }, 5000, "atomic result");
    settle(b, 5000);
    size_t recalls = seen.recalled.size() - before;
    if (recalls != 1 || seen.recalled.back() != granule)
      b.env.error("test: round %d, %zu recall messages for the atomic, expected one for G %" PRIx64, round, recalls, granule);
    expect_state(b, 3, granule, GS_I);
    for (auto& [slice, other] : others) expect_state(b, slice, other, GS_S);
    return_lines(b, {granule});
  }
  b.flush_and_check();
});

// FAR ATOMICS UNDER A RETRY STORM
// Once the granule is far, the home refuses four requests in five and grants
// credits 1 to 60 cycles later. Every far atomic is reissued with AllowRetry
// 0 after a grant and its result is the home's. PERF_ATOMIC_FAR counts first
// sends only.
static TestRegistration atomic_far_retry_storm("atomic_far_retry_storm", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.latency = 20;
  CornerTap seen;
  watch_corner(b, seen);
  u64 granule = granule_on(4, 132);
  u64 addr = (granule << 6) | 0x18;
  if (!drive_far(b, seen, addr, 6000, -1)) {
    b.env.error("test: no far atomic after 6,000 cycles of snoops taking the line with atomics queued");
    return;
  }
  b.home.cfg.retry_prob = 0.8;
  b.home.cfg.grant_delay_min = 1;
  b.home.cfg.grant_delay_max = 60;
  for (int cycle = 0; cycle < 3000; cycle++) {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (b.slices[slice]->atomics_outstanding() < 4) b.slices[slice]->atomic(addr, AOP_ADD, 1, b.env.rng.next());
    if (cycle % 25 == 10) b.home.cpu_request(cycle % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
    b.run(1);
  }
  b.home.cfg.retry_prob = 0;
  printf("far atomics %d, RetryAck of type atomic %d\n", seen.far_atomics, seen.atomic_retries);
  if (seen.far_atomics < 20) b.env.error("test: only %d far atomics", seen.far_atomics);
  if (seen.atomic_retries < 10) b.env.error("test: only %d far atomics refused", seen.atomic_retries);
  return_lines(b, {granule});
  u32 counted = b.apb_read(reg::PERF_ATOMIC_FAR);
  printf("PERF_ATOMIC_FAR %u, %d first sends and %d reissues at TXREQ\n", counted, seen.far_first_sends,
         seen.far_atomics - seen.far_first_sends);
  if (counted != u32(seen.far_first_sends))
    b.env.error("test: PERF_ATOMIC_FAR reads %u, TXREQ shows %d first sends of far atomics", counted, seen.far_first_sends);
  b.flush_and_check(40000);
}, false, 100000);

// ATOMIC TIMEOUTS
// TRK_TIMEOUT 8 fires 112 to 144 cycles after TXREQ and the home answers after
// 600. Every queued atomic of a timed-out acquisition gets zero with poison[0],
// and the late CompData is acknowledged and written back.
static TestRegistration atomic_timeout_acquisition("atomic_timeout_acquisition", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  b.ref.cfg.timeouts = true;
  CornerTap seen;
  watch_corner(b, seen);
  Tap record;
  tap(b, record);
  b.apb_write(reg::TRK_TIMEOUT, 8);
  b.home.cfg.latency = 600;
  u64 granule = granule_on(2, 133);
  for (int count = 0; count < 3; count++)
    if (!b.slices[2]->atomic((granule << 6) | u64(8 * count), AOP_ADD, 1, 1)) b.env.error("test: atomic refused");
  b.run_until([&] { return atomics_answered(b); }, 1000, "atomic results of the timed-out acquisition");
  u64 sent = 0;
  count_for(record, FREQ_READ_UNIQUE, granule, &sent);
  long answered = long(b.env.cycle) - long(sent);
  printf("acquisition sent in cycle %" PRIu64 ", %d atomics answered zero and poisoned, %ld cycles later\n", sent,
         seen.timed_out_atomics, answered);
  if (seen.timed_out_atomics != 3) b.env.error("test: %d of 3 atomics answered zero and poisoned", seen.timed_out_atomics);
  if (answered < 112 || answered > 144 + 8) b.env.error("test: timeout answers %ld cycles after TXREQ, window 112 to 144", answered);
  if (!irq_raw_bit(b, reg::TRK_TMO)) b.env.error("test: IRQ_RAW.TRK_TMO not set");
  b.run_until([&] { return count_for(record, FREQ_WRITEBACK, granule) > 0; }, 2000, "give-back of the late CompData");
  settle(b, 4000);
  if (count_for(record, FREQ_WRITEBACK, granule) != 1) b.env.error("test: late CompData not written back once");
  b.apb_write(reg::TRK_TIMEOUT, 0x100);
  reset_and_read(b, 2, granule_on(2, 134));
});

// A far atomic at a home that answers after 600 cycles gets zero with poison[0]
// and its late Comp is dropped.
static TestRegistration atomic_timeout_far("atomic_timeout_far", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.latency = 20;
  CornerTap seen;
  watch_corner(b, seen);
  u64 granule = granule_on(5, 135);
  u64 addr = (granule << 6) | 0x30;
  if (!drive_far(b, seen, addr, 6000, -1)) {
    b.env.error("test: no far atomic after 6,000 cycles of snoops taking the line with atomics queued");
    return;
  }
  b.ref.cfg.timeouts = true;
  b.apb_write(reg::TRK_TIMEOUT, 8);
  b.home.cfg.latency = 600;
  for (int slice = 0; slice < NUM_SLICES; slice++) b.slices[slice]->atomic(addr, AOP_ADD, 1, 3);
  // The granule must still be far at the first timeout, or an acquisition would time out instead
  int acquisitions = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && out.txreq.op == FREQ_READ_UNIQUE && granule_of(out.txreq.addr) == granule) acquisitions++;
  };
  b.run_until([&] { return seen.timed_out_atomics > 0; }, 3000, "far atomic answered zero and poisoned");
  b.monitor = previous;
  if (acquisitions) b.env.error("test: the granule left far mode before the first timeout");
  b.run_until([&] { return atomics_answered(b); }, 40000, "atomic results");
  settle(b, 8000);
  printf("far atomics %d, %d answered zero and poisoned\n", seen.far_atomics, seen.timed_out_atomics);
  if (!irq_raw_bit(b, reg::TRK_TMO)) b.env.error("test: IRQ_RAW.TRK_TMO not set");
  b.apb_write(reg::TRK_TIMEOUT, 0x100);
  reset_and_read(b, 5, granule_on(5, 136));
}, false, 100000);

// SECOND REQUEST FOR ONE GRANULE
// Slice 3 sends ReadShared for G while its ReadUnique for G waits at a slow
// home, then WriteBackFull for H while the SRSP_COMP of its Evict of H waits at
// the port, so the Evict is still outstanding. Each repeat is protocol error
// 6: SRSP_ERROR, no state change, and the event logged with the port and the
// code. The second only counts and sets OVERFLOW.
static TestRegistration ras_repeat_request("ras_repeat_request", [](Bench& b) {
  start(b);
  b.ref.cfg.repeat_requests = true;
  b.ref.cfg.snoop_bound = 0;
  CornerTap seen;
  watch_corner(b, seen);
  b.home.cfg.latency = 300;
  u64 granule = granule_on(3, 137);
  issue(b, 3, SREQ_READ_UNIQUE, granule);
  b.run(40);
  SReq repeat;
  repeat.op = SREQ_READ_SHARED;
  repeat.txn = 210;
  repeat.addr = granule << 6;
  b.slices[3]->raw_request(repeat, false);
  b.run_until([&] { return seen.errors > 0; }, 200, "SRSP_ERROR for the repeated request");
  settle(b);
  expect_state(b, 3, granule, GS_U);
  if (seen.errors != 1 || seen.error_slice[0] != 3 || seen.error_txn[0] != 210)
    b.env.error("test: expected one SRSP_ERROR to slice 3 txn 210, saw %d", seen.errors);
  if (!irq_raw_bit(b, reg::PROTOCOL)) b.env.error("test: IRQ_RAW.PROTOCOL not set");
  u32 info = b.apb_read(reg::ERR_INFO), syndrome = b.apb_read(reg::ERR_SYNDROME);
  u32 count = b.apb_read(reg::CNT_PROTOCOL);
  u64 addr = u64(b.apb_read(reg::ERR_ADDR_LO)) | u64(b.apb_read(reg::ERR_ADDR_HI)) << 32;
  u32 expected_info = 1 | 8u << 4 | 1u << 8 | 3u << 12;
  printf("ERR_INFO %08x, ERR_SYNDROME %08x, ERR_ADDR %" PRIx64 ", CNT_PROTOCOL %u\n", info, syndrome, addr, count);
  if ((info & 0x7FF1) != expected_info) b.env.error("test: ERR_INFO reads %08x, expected %08x", info, expected_info);
  if (syndrome != 6) b.env.error("test: ERR_SYNDROME reads %08x, expected 6", syndrome);
  if (addr != granule << 6) b.env.error("test: ERR_ADDR reads %" PRIx64 ", expected %" PRIx64, addr, granule << 6);
  if (count != 1) b.env.error("test: CNT_PROTOCOL reads %u, expected 1", count);
  b.home.cfg.latency = 96;

  // Writeback while an Evict waits for the slice to take its completion
  Slice& slice = *b.slices[3];
  u64 other = granule_on(3, 138);
  issue(b, 3, SREQ_READ_SHARED, other);
  settle(b);
  slice.cfg.srsp_ready_prob = 0;
  issue(b, 3, SREQ_EVICT, other);
  b.run(60);
  SReq writeback;
  writeback.op = SREQ_WRITEBACK;
  writeback.txn = 211;
  writeback.addr = other << 6;
  slice.raw_request(writeback, true);
  b.run(40);
  slice.cfg.srsp_ready_prob = 1;
  b.run_until([&] { return seen.errors > 1; }, 200, "SRSP_ERROR for the writeback behind the Evict");
  settle(b);
  expect_state(b, 3, other, GS_I);
  if (seen.errors != 2 || seen.error_slice[1] != 3 || seen.error_txn[1] != 211)
    b.env.error("test: expected a second SRSP_ERROR to slice 3 txn 211, saw %d errors", seen.errors);
  info = b.apb_read(reg::ERR_INFO);
  count = b.apb_read(reg::CNT_PROTOCOL);
  if ((info & 0x7FF3) != (expected_info | 2)) b.env.error("test: ERR_INFO reads %08x after the second error, expected %08x", info, expected_info | 2);
  if (count != 2) b.env.error("test: CNT_PROTOCOL reads %u, expected 2", count);
  b.flush_and_check();
});

// REPEAT BEHIND A REFUSED REPEAT
// Slice 3 holds the SRSP_DATA of its ReadUnique for G at the port and repeats
// the request (txn 200), which is refused with code 6. It then takes the fill
// alone and sends a third request for G (txn 201) while the first SRSP_ERROR
// still waits at the port. The refused repeat counts as an earlier request,
// so the third is refused too. After both errors are taken, a writeback of G
// is served. Then a WriteBackFull of G on stream 7 holds its SRSP_WB_COMP at
// the port, a repeat of it (txn 202) is refused, and a release on stream 7
// from slice 5 must wait for the first writeback's Comp.
static TestRegistration ras_repeat_after_refusal("ras_repeat_after_refusal", [](Bench& b) {
  start(b);
  b.ref.cfg.repeat_requests = true;
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.extra_snoop_prob = 0;
  b.home.cfg.latency = 100;
  CornerTap seen;
  watch_corner(b, seen);
  constexpr int PORT = 3;
  u64 granule = granule_on(PORT, 139);

  // Port 3's response ready, held low or let through until a flit is taken
  enum { FREE, HOLD, UNTIL_LAST } ready_mode = FREE;
  int release_txn = -1;
  u64 last_taken = 0;
  bool pending_third = false;
  SReq third;
  third.op = SREQ_READ_SHARED;
  third.txn = 201;
  third.addr = granule << 6;
  std::map<int, u64> sent, taken;  // by txn, request handshake and last response flit
  auto previous_drive = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    if (previous_drive) previous_drive(in);
    if (ready_mode != FREE) in.srsp_ready[PORT] = ready_mode == UNTIL_LAST;
  };
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.sreq_valid[PORT] && out.sreq_ready[PORT] && in.sreq[PORT].beat == 0) sent[in.sreq[PORT].txn] = b.env.cycle;
    if (out.srsp_valid[PORT] && in.srsp_ready[PORT] && out.srsp[PORT].last) {
      taken[out.srsp[PORT].txn] = b.env.cycle;
      if (ready_mode == UNTIL_LAST && out.srsp[PORT].txn == release_txn) {
        ready_mode = HOLD;
        last_taken = b.env.cycle;
        if (pending_third) b.slices[PORT]->raw_request(third, false);
        pending_third = false;
      }
    }
  };

  // Fill held at the port, then the first repeat
  ready_mode = HOLD;
  issue(b, PORT, SREQ_READ_UNIQUE, granule);
  b.run_until([&] { return b.out.srsp_valid[PORT] && b.out.srsp[PORT].op == SRSP_DATA; }, 1000, "fill of G at the port");
  int fill_txn = b.out.srsp[PORT].txn;
  SReq repeat;
  repeat.op = SREQ_READ_SHARED;
  repeat.txn = 200;
  repeat.addr = granule << 6;
  b.slices[PORT]->raw_request(repeat, false);
  b.run_until([&] { return sent.count(200) != 0; }, 200, "handshake of the first repeat");
  b.run(60);

  // Fill taken alone, third request in the next cycle
  release_txn = fill_txn;
  pending_third = true;
  ready_mode = UNTIL_LAST;
  b.run_until([&] { return ready_mode == HOLD; }, 200, "fill taken");
  b.run_until([&] { return sent.count(201) != 0; }, 200, "handshake of the third request");
  b.run(60);
  if (taken.count(200) || taken.count(201)) b.env.error("test: an SRSP_ERROR was taken while the port was held");
  printf("fill taken in cycle %" PRIu64 ", third request sent in cycle %" PRIu64 "\n", last_taken, sent[201]);
  if (!sent.count(201) || sent[201] <= last_taken) b.env.error("test: third request not sent after the fill was taken");
  ready_mode = FREE;
  b.run_until([&] { return seen.errors >= 2; }, 400, "SRSP_ERROR for both repeats");
  settle(b);
  if (seen.errors != 2 || seen.error_txn[0] + seen.error_txn[1] != 401)
    b.env.error("test: expected SRSP_ERROR for txns 200 and 201, saw %d errors", seen.errors);
  if (taken.count(201) && taken.count(200) && taken[201] < taken[200])
    b.env.error("test: the third request was answered before the repeat ahead of it");
  expect_state(b, PORT, granule, GS_U);
  u32 count = b.apb_read(reg::CNT_PROTOCOL), syndrome = b.apb_read(reg::ERR_SYNDROME);
  printf("CNT_PROTOCOL %u, ERR_SYNDROME %08x\n", count, syndrome);
  if (count != 2) b.env.error("test: CNT_PROTOCOL reads %u, expected 2", count);
  if (syndrome != 6) b.env.error("test: ERR_SYNDROME reads %08x, expected 6", syndrome);

  // Writeback after both errors were taken
  b.slices[PORT]->store(granule);
  issue(b, PORT, SREQ_WRITEBACK, granule);
  settle(b);
  expect_state(b, PORT, granule, GS_I);

  // Refused repeat of a writeback ahead of a release of its stream
  issue(b, PORT, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[PORT]->store(granule);
  b.slices[PORT]->cfg.write_stream = 7;
  b.home.cfg.write_comp_delay = 400;
  ready_mode = HOLD;
  int accepted_before = b.ref.fence_stats.accepted;
  issue(b, PORT, SREQ_WRITEBACK, granule);
  b.run_until([&] { return b.out.srsp_valid[PORT] && b.out.srsp[PORT].op == SRSP_WB_COMP; }, 1000,
              "SRSP_WB_COMP of G at the port");
  SReq writeback;
  writeback.op = SREQ_WRITEBACK;
  writeback.txn = 202;
  writeback.addr = granule << 6;
  writeback.stream = 7;
  for (int w = 0; w < BEAT_WORDS; w++) writeback.data[w] = 0x5EED0000ull + u64(w);
  b.slices[PORT]->raw_request(writeback, true);
  b.run_until([&] { return sent.count(202) != 0; }, 200, "handshake of the repeated writeback");
  if (!b.slices[5]->fence(7, RELEASE, SYSTEM)) b.env.error("test: release refused");
  b.run_until([&] { return b.ref.fence_stats.accepted > accepted_before; }, 200, "release accepted");
  b.run(100);
  ready_mode = FREE;
  b.run_until([&] { return seen.errors >= 3; }, 400, "SRSP_ERROR for the repeated writeback");
  settle(b, 5000);
  b.home.cfg.write_comp_delay = 2;
  if (seen.errors != 3 || seen.error_txn[2] != 202)
    b.env.error("test: expected a third SRSP_ERROR, for txn 202, saw %d errors", seen.errors);
  count = b.apb_read(reg::CNT_PROTOCOL);
  printf("CNT_PROTOCOL %u, releases that waited for a write %d\n", count, b.ref.fence_stats.releases_waiting);
  if (count != 3) b.env.error("test: CNT_PROTOCOL reads %u at the end, expected 3", count);
  if (b.ref.fence_stats.releases_waiting != 1) b.env.error("test: the release did not wait for the writeback's Comp");
  b.pre_drive = previous_drive;
  b.flush_and_check();
});

// UNCORRECTABLE-ERROR QUEUE FULL
// Nine regions of directory slice 0, each in its own set and held by a slice,
// get uncorrectable state errors while slow recall answers keep the first
// eight in recovery. The ninth is neither counted nor queued, its snoops are
// still forwarded, and a snoop after room is free queues and reports it. That
// snoop is forwarded, so the recall may leave out its granule.
static TestRegistration ras_ue_queue_full("ras_ue_queue_full", [](Bench& b) {
  start(b);
  b.home.cfg.extra_snoop_prob = 0;
  CornerTap seen;
  watch_corner(b, seen);
  std::vector<u64> regions;
  std::set<int> sets;
  for (int number = 140; regions.size() < 9; number++) {
    u64 region = region_number(number);
    if (dslice_of_region(region) != 0 || sets.count(set_of_region(region))) continue;
    sets.insert(set_of_region(region));
    regions.push_back(region);
  }
  for (size_t index = 0; index < regions.size(); index++) {
    int slice = int(index % NUM_SLICES);
    issue(b, slice, SREQ_READ_SHARED, granule_in(regions[index], slice, 0));
  }
  settle(b);
  for (auto& slice : b.slices) slice->cfg.answer_delay_min = slice->cfg.answer_delay_max = 400;
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  for (u64 region : regions) inject_error(b, region, 0, 0, 0x11);
  u32 counted = b.apb_read(reg::CNT_DIR_UE);
  bool busy = b.apb_read(reg::STATUS) & reg::STATUS_UE_BUSY;
  int ninth_recalls = seen.recalls_by_region[regions[8]];
  u64 probe = granule_in(regions[8], 6, 3);
  b.home.raw_snoop(FSNP_SHARED, probe);
  b.run_until([&] { return seen.snooped.count(probe) != 0; }, 600, "snoop to the unqueued region forwarded");
  printf("after nine injections: CNT_DIR_UE %u, UE_BUSY %d, recall messages for the ninth region %d\n", counted, busy,
         ninth_recalls);
  if (counted != 8) b.env.error("test: CNT_DIR_UE reads %u with eight regions in recovery, expected 8", counted);
  if (!busy) b.env.error("test: STATUS.UE_BUSY clear during the recoveries");
  if (ninth_recalls) b.env.error("test: %d recall messages for the ninth region before it was queued", ninth_recalls);

  b.run_until([&] { return seen.recalls_by_region[regions[0]] == 32 && !b.slices[0]->answers_pending(); }, 6000,
              "answers of the first recoveries");
  b.run(600);
  u64 late_probe = granule_in(regions[8], 2, 2);
  b.home.raw_snoop(FSNP_SHARED, late_probe);
  if (!b.run_until([&] { return seen.snooped.count(late_probe) != 0; }, 600, "snoop after room was free forwarded"))
    b.env.error("test: snoop to the unqueued region after room was free not forwarded");
  b.run(100);
  b.run_until([&] { return !(b.apb_read(reg::STATUS) & reg::STATUS_UE_BUSY); }, 8000, "end of every recovery");
  for (auto& slice : b.slices) {
    slice->cfg.answer_delay_min = 0;
    slice->cfg.answer_delay_max = 4;
  }
  settle(b, 8000);
  counted = b.apb_read(reg::CNT_DIR_UE);
  printf("at the end: CNT_DIR_UE %u\n", counted);
  if (counted != 9) b.env.error("test: CNT_DIR_UE reads %u at the end, expected 9", counted);
  // The probe's forwarded snoop left slice 2 without the granule, so the recall may skip it
  for (size_t index = 0; index < regions.size(); index++) {
    int expected = seen.recalls_by_region[regions[index]];
    bool skipped = index == 8 && expected == 31 &&
                   std::find(seen.recalled.begin(), seen.recalled.end(), late_probe) == seen.recalled.end();
    if (expected != 32 && !skipped)
      b.env.error("test: region %zu got %d recall messages, expected 32", index, expected);
  }
  b.flush_and_check();
}, false, 100000);

// RESET WITH EVERYTHING HELD
// Reset while an atomic line is held, a victim recall waits for a slow slice,
// a release waits on a write held at the home, and reads wait under Retry with
// no grant in sight. The reset comes long before any timeout. A read held
// valid through initialisation transfers in cycle E and everything works
// afterwards.
static TestRegistration reset_held_state("reset_held_state", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  CornerTap seen;
  watch_corner(b, seen);
  u64 line = granule_on(1, 150), written = granule_on(2, 151);
  issue(b, 2, SREQ_READ_UNIQUE, written);
  settle(b);
  b.slices[2]->store(written);

  // Atomic line held
  b.slices[1]->atomic(line << 6, AOP_ADD, 1, 9);
  b.run_until([&] { return atomics_answered(b); }, 2000, "atomic result");

  // Victim recall waiting for slice 0
  std::vector<u64> regions = conflict_regions(70, 9);
  u64 victim = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_UNIQUE, victim);
  settle(b);
  b.slices[0]->store(victim);
  fill_set(b, regions);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 3000;
  take_victim(b, regions);
  b.run_until([&] { return seen.recalls_by_region[regions[0]] > 0; }, 2000, "victim recall message");

  // Release waiting on a held write
  b.home.cfg.hold_write = [written](u64 granule) { return granule == written; };
  b.slices[2]->cfg.write_stream = 5;
  issue(b, 2, SREQ_WRITEBACK, written);
  b.run(20);
  if (!b.slices[4]->fence(5, RELEASE, SYSTEM)) b.env.error("test: release refused");

  // Reads held under Retry
  b.home.cfg.retry_prob = 1;
  b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 100000;
  issue(b, 6, SREQ_READ_SHARED, granule_on(6, 152));
  issue(b, 7, SREQ_READ_UNIQUE, granule_on(7, 152));
  b.run(300);
  if (b.home.retries_sent < 2) b.env.error("test: only %d RetryAcks before the reset", b.home.retries_sent);
  if (b.ref.fence_stats.completed) b.env.error("test: the release completed while its write was held");
  if (!b.slices[0]->answers_pending()) b.env.error("test: the recall was answered before the reset");

  b.reset(3);
  b.home.cfg.retry_prob = 0;
  b.home.cfg.grant_delay_min = 4;
  b.home.cfg.grant_delay_max = 40;
  b.home.cfg.hold_write = nullptr;
  b.slices[0]->cfg.answer_delay_min = 0;
  b.slices[0]->cfg.answer_delay_max = 4;
  long transfer = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (transfer < 0 && in.sreq_valid[1] && out.sreq_ready[1]) transfer = b.current();
  };
  issue(b, 1, SREQ_READ_SHARED, line);
  b.run(INIT_CYCLES + 4);
  if (b.init_end() < 0 || transfer != b.init_end())
    b.env.error("test: read waiting through initialisation transferred in cycle %ld, initialisation ended in cycle %ld",
                transfer, b.init_end());
  b.monitor = previous;
  settle(b);
  issue(b, 2, SREQ_READ_UNIQUE, written);
  issue(b, 0, SREQ_READ_SHARED, victim);
  issue(b, 6, SREQ_READ_SHARED, granule_on(6, 152));
  b.slices[3]->atomic(line << 6, AOP_ADD, 1, 4);
  settle(b);
  b.slices[2]->store(written);
  b.slices[2]->cfg.write_stream = 5;
  issue(b, 2, SREQ_WRITEBACK, written);
  if (!b.slices[4]->fence(5, RELEASE, SYSTEM)) b.env.error("test: release after the reset refused");
  settle(b);
  return_lines(b, {line});
  b.flush_and_check();
}, false, 60000);

}  // namespace tb
