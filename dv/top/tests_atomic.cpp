#include <algorithm>
#include <cinttypes>
#include <memory>
#include <set>

#include "atomic.h"
#include "tests.h"

namespace tb {

namespace {

// FABRIC RECORD
struct AtomicTap {
  std::vector<FReq> txreq;
  std::vector<u64> txreq_cycle;
  std::vector<FRxRsp> rxrsp;
  int line_snoop_data = 0;  // SnpRespData flits of atomic granules
  std::set<u64> granules;

  int count(int op, u64 granule, u64 after = 0) const {
    int found = 0;
    for (size_t index = 0; index < txreq.size(); index++)
      found += txreq[index].op == op && granule_of(txreq[index].addr) == granule && txreq_cycle[index] >= after;
    return found;
  }
  u64 first(int op, u64 granule, u64 after = 0) const {
    for (size_t index = 0; index < txreq.size(); index++)
      if (txreq[index].op == op && granule_of(txreq[index].addr) == granule && txreq_cycle[index] >= after)
        return txreq_cycle[index];
    return ~0ull;
  }
};

void record(Bench& b, AtomicTap& tap) {
  auto previous = b.monitor;
  b.monitor = [&b, &tap, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid) {
      tap.txreq.push_back(out.txreq);
      tap.txreq_cycle.push_back(b.env.cycle);
    }
    if (in.rxrsp_valid) tap.rxrsp.push_back(in.rxrsp);
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 0) tap.line_snoop_data++;
  };
}

// Calls the action once, in the cycle the first TXREQ flit of the opcode for
// the granule leaves, before the home has seen it.
void on_txreq(Bench& b, int op, u64 granule, std::function<void()> action) {
  auto previous = b.monitor;
  auto fired = std::make_shared<bool>(false);
  b.monitor = [granule, op, action, previous, fired](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!*fired && out.txreq_valid && out.txreq.op == op && granule_of(out.txreq.addr) == granule) {
      *fired = true;
      action();
    }
  };
}

u64 operand_for(Rng& rng) {
  static const u64 edges[] = {0,
                              1,
                              0x7FFFFFFFull,
                              0x80000000ull,
                              0xFFFFFFFFull,
                              0x7FFFFFFFFFFFFFFFull,
                              0x8000000000000000ull,
                              0xFFFFFFFFFFFFFFFFull};
  if (rng.chance(0.2)) return edges[rng.range(0, 7)];
  return rng.next();
}

// Eight slices issue atomics of every kind to a few words while slices and
// CPUs read and write the same granules.
struct AtomicMix {
  int cycles = 8000;
  double atomic = 0.15;
  double cpu = 0.03;
  double retry = 0;
  double extra_snoop = 0.1;
  double slice_traffic = 0.05;
  int latency = 60;
};

void atomic_random(Bench& b, const AtomicMix& mix) {
  start(b);
  use_atomics(b);
  // An atomic recalls its granule alone, so the victim bound applies
  b.snoop_bound(Bench::Recalls::VICTIM);
  std::vector<u64> granules = {granule_on(1, 70), granule_on(4, 70), granule_on(6, 71)};
  std::vector<u64> addrs;
  for (u64 granule : granules)
    for (int word = 0; word < 2; word++) addrs.push_back((granule << 6) | u64(8 * word));

  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 granule : granules)
      if (owner_slice(granule) == slice) s.cfg.pool.push_back(granule);
    for (int index = 0; index < 3; index++) s.cfg.pool.push_back(granule_on(slice, 72, index));
    s.cfg.request_prob = mix.slice_traffic;
    s.cfg.store_prob = mix.slice_traffic;
    s.cfg.capacity = 4;
  }
  b.home.cfg.cpu_pool = granules;
  b.home.cfg.cpu_prob = mix.cpu;
  b.home.cfg.extra_snoop_prob = mix.extra_snoop;
  b.home.cfg.retry_prob = mix.retry;
  b.home.cfg.spare_grant_prob = mix.retry > 0 ? 0.002 : 0;
  b.home.cfg.latency = mix.latency;
  b.home.cfg.latency_jitter = 20;

  // Compare values are results seen before, so compare-and-swap matches often.
  std::map<u64, u64> last_result;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (out.srsp_valid[slice] && in.srsp_ready[slice] && out.srsp[slice].op == SRSP_ATOMIC)
        last_result[out.srsp[slice].txn] = out.srsp[slice].data[0];
  };

  int issued = 0;
  for (int cycle = 0; cycle < mix.cycles; cycle++) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (!b.env.rng.chance(mix.atomic)) continue;
      u64 addr = addrs[b.env.rng.range(0, int(addrs.size()) - 1)];
      int asize = b.env.rng.range(0, 1);
      if (!asize && b.env.rng.chance(0.5)) addr |= 4;
      int aop = b.env.rng.range(AOP_ADD, AOP_LAST);
      u64 compare = operand_for(b.env.rng);
      if (aop == AOP_CAS && !last_result.empty() && b.env.rng.chance(0.6)) {
        auto pick = last_result.begin();
        std::advance(pick, b.env.rng.range(0, int(last_result.size()) - 1));
        compare = pick->second;
      }
      int poison = b.env.rng.chance(0.02) ? 1 : b.env.rng.chance(0.02) ? 2 : 0;
      u64 operand = aop >= AOP_FADD || (aop == AOP_CAS && b.env.rng.chance(0.5)) ? float_operand(b.env.rng, asize)
                                                                               : operand_for(b.env.rng);
      issued += b.slices[slice]->atomic(addr, aop, asize, operand, compare, poison);
    }
    b.run(1);
  }
  b.stop_traffic();
  b.home.cfg.retry_prob = 0;
  printf("atomics issued %d, far atomics sent %d, RetryAcks %d\n", issued, b.ref.far_atomics_sent, b.home.retries_sent);
  take_lines(b, granules);
  b.flush_and_check(60000);
}

}  // namespace

// RANDOM MIXES
static TestRegistration atomic_random_cpu("atomic_random_cpu", [](Bench& b) { atomic_random(b, AtomicMix()); }, true,
                                          400000);

// Retry responses keep arriving while snoops take the atomic unit's line
static TestRegistration atomic_random_retry_snoop("atomic_random_retry_snoop", [](Bench& b) {
  AtomicMix mix;
  mix.retry = 0.6;
  mix.cpu = 0.08;
  mix.extra_snoop = 1;
  mix.latency = 30;
  atomic_random(b, mix);
}, true, 400000);

// A CPU snoop takes the line every 40 cycles while all eight slices keep
// atomics to one word queued, and the home refuses four requests in five.
static TestRegistration atomic_retry_snoop("atomic_retry_snoop", [](Bench& b) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  // An atomic recalls its granule alone, so the victim bound applies
  b.snoop_bound(Bench::Recalls::VICTIM);
  b.home.cfg.retry_prob = 0.8;
  b.home.cfg.grant_delay_min = 1;
  b.home.cfg.grant_delay_max = 60;
  b.home.cfg.latency = 40;
  u64 granule = granule_on(2, 73);
  u64 addr = (granule << 6) | 0x10;
  int issued = 0;
  for (int cycle = 0; cycle < 4000; cycle++) {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (b.slices[slice]->atomics_outstanding() < 4)
        issued += b.slices[slice]->atomic(addr, cycle % 3 ? AOP_ADD : AOP_XOR, 1, b.env.rng.next() | 1);
    if (cycle % 40 == 20) b.home.cpu_request(cycle / 40 % 2, cycle % 80 < 40 ? Home::CPU_READ : Home::CPU_WRITE, granule,
                                             FSNP_UNIQUE);
    b.run(1);
  }
  b.home.cfg.retry_prob = 0;
  take_lines(b, {granule});
  int retried_reads = 0;
  for (const FRxRsp& flit : tap.rxrsp) retried_reads += flit.op == FRXRSP_RETRY_ACK;
  printf("atomics issued %d, snoops answered with line data %d, RetryAcks %d, far atomics %d\n", issued,
         tap.line_snoop_data, retried_reads, tap.count(FREQ_ATOMIC, granule));
  if (!tap.line_snoop_data) b.env.error("test: no snoop took the atomic line");
  if (!retried_reads) b.env.error("test: no request was refused with RetryAck");
  b.flush_and_check(60000);
}, true, 200000);

// TARGET
// Each slice keeps four atomics to one 64-bit address outstanding and reuses
// a slot 12 cycles after its result, so the harness adds a loop of its own
// that the agent has to cover. The integer run uses 64-bit ADDs of one, the
// float runs binary32 or binary64 adds of one, binary64 minimums of falling
// values and binary32 maximums of rising ones, so that most operations change
// the word.
static void atomic_rate(Bench& b, const char* figure, int aop, int asize) {
  start(b);
  use_atomics(b);
  constexpr int REISSUE_DELAY = 12;
  u64 granule = granule_on(0, 52);
  u64 addr = granule << 6;
  std::vector<std::deque<u64>> ready(NUM_SLICES);
  std::vector<size_t> seen(NUM_SLICES, 0);
  for (auto& slots : ready) slots.assign(4, 0);
  int issued = 0;
  auto operand = [&]() -> u64 {
    switch (aop) {
      case AOP_FADD: return asize ? bits_of(1.0) : bits_of(1.0f);
      case AOP_FMIN: return bits_of(-double(issued));
      case AOP_FMAX: return bits_of(float(issued));
    }
    return 1;
  };
  for (int cycle = 0; cycle < 3000; cycle++) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      Slice& s = *b.slices[slice];
      for (; seen[slice] < s.result_cycles.size(); seen[slice]++)
        ready[slice].push_back(s.result_cycles[seen[slice]] + REISSUE_DELAY);
      while (!ready[slice].empty() && ready[slice].front() <= b.env.cycle && s.atomic(addr, aop, asize, operand())) {
        ready[slice].pop_front();
        issued++;
      }
    }
    b.run(1);
  }
  std::vector<u64> results;
  for (auto& slice : b.slices) results.insert(results.end(), slice->result_cycles.begin(), slice->result_cycles.end());
  std::sort(results.begin(), results.end());
  int count = 0;
  for (u64 cycle : results) count += !results.empty() && cycle < results[0] + 1000;
  double rate = count / 1000.0;
  printf("%s %.3f SRSP_ATOMIC per cycle over 1000 cycles (limit 0.5)\n", figure, rate);
  if (rate < 0.5) b.env.error("test: atomic rate %.3f per cycle, the specification's limit is 0.5", rate);
  take_lines(b, {granule});
  b.flush_and_check();
}

static TestRegistration perf_atomic_rate("perf_atomic_rate", [](Bench& b) { atomic_rate(b, "atomic_rate", AOP_ADD, 1); },
                                         true);
static TestRegistration perf_atomic_rate_fadd32("perf_atomic_rate_fadd32",
                                                [](Bench& b) { atomic_rate(b, "atomic_rate_fadd32", AOP_FADD, 0); });
static TestRegistration perf_atomic_rate_fadd64("perf_atomic_rate_fadd64",
                                                [](Bench& b) { atomic_rate(b, "atomic_rate_fadd64", AOP_FADD, 1); });
static TestRegistration perf_atomic_rate_fmin("perf_atomic_rate_fmin",
                                              [](Bench& b) { atomic_rate(b, "atomic_rate_fmin", AOP_FMIN, 1); });
static TestRegistration perf_atomic_rate_fmax("perf_atomic_rate_fmax",
                                              [](Bench& b) { atomic_rate(b, "atomic_rate_fmax", AOP_FMAX, 0); });

// SNOOP DURING AN ACQUISITION
// The home orders a CPU write ahead of the acquisition and snoops the agent
// while the ReadUnique is in flight, or held under Retry. The snoop is answered
// from the directory and is no loss. A second such snoop after a real loss
// must not switch the granule to far mode.
static void acquire_snoop(Bench& b, bool retry) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  b.ref.cfg.snoop_bound = 0;
  u64 granule = granule_on(3, 74);
  u64 addr = (granule << 6) | 0x20;
  if (retry) {
    b.home.cfg.retry_prob = 1;
    b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 50;
  }
  int ordered_first = 0;
  auto cpu_first = [&b, &ordered_first, granule] {
    b.home.cpu_request(1, Home::CPU_WRITE, granule, FSNP_UNIQUE);
    ordered_first++;
  };

  on_txreq(b, FREQ_READ_UNIQUE, granule, cpu_first);
  b.slices[1]->atomic(addr, AOP_ADD, 1, 3);
  b.run_until([&] { return atomics_answered(b); }, 3000, "first atomic");
  settle(b, 3000);
  b.home.cfg.retry_prob = 0;

  // A loss with atomics queued, then a snoop during the acquisition that follows
  u64 loss_cycle = b.env.cycle;
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int count = 0; count < 4; count++) b.slices[slice]->atomic(addr, AOP_ADD, 1, u64(slice * 4 + count) << 8);
  bool lost = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES && !lost; slice++)
      if (out.srsp_valid[slice] && in.srsp_ready[slice] && out.srsp[slice].op == SRSP_ATOMIC) {
        lost = true;
        b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
        if (retry) b.home.cfg.retry_prob = 1;
      }
  };
  on_txreq(b, FREQ_READ_UNIQUE, granule, cpu_first);
  take_lines(b, {granule});
  int acquisitions = tap.count(FREQ_READ_UNIQUE, granule, loss_cycle);
  printf("ReadUnique flits after the loss %d, snoops during an acquisition %d, snoops with line data %d\n", acquisitions,
         ordered_first, tap.line_snoop_data);
  if (tap.count(FREQ_ATOMIC, granule)) b.env.error("test: far atomics sent, so a snoop during an acquisition counted as a loss");
  if (ordered_first != 2) b.env.error("test: the second acquisition, after the loss, never left");
  b.flush_and_check();
}

static TestRegistration atomic_acquire_snoop("atomic_acquire_snoop", [](Bench& b) { acquire_snoop(b, false); }, true);
static TestRegistration atomic_acquire_retry_snoop("atomic_acquire_retry_snoop", [](Bench& b) { acquire_snoop(b, true); },
                                                   true);

// UPGRADE BEHIND AN ACQUISITION
// The owning slice holds G shared and sends CleanUnique a few cycles after
// another slice's atomic to G. When the acquisition's recall takes G first,
// the upgrade is lost and goes as ReadUnique.
static TestRegistration atomic_upgrade_lost("atomic_upgrade_lost", [](Bench& b) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  b.home.cfg.unique_on_shared_prob = 0;
  int lost = 0;
  std::vector<u64> granules;
  for (int delay = 0; delay < 10; delay++) {
    u64 granule = granule_on(5, 80 + delay);
    granules.push_back(granule);
    issue(b, 5, SREQ_READ_SHARED, granule);
    settle(b);
    u64 begin = b.env.cycle;
    // The last case sends the upgrade as the recall message reaches the slice.
    if (delay == 9) on_message(b, granule, SSNP_RECALL, [&b, granule] { issue(b, 5, SREQ_CLEAN_UNIQUE, granule); });
    b.slices[2]->atomic((granule << 6) | 8, AOP_OR, 1, 0x10);
    b.run(delay);
    if (delay < 9 && b.slices[5]->state(granule) == GS_S) issue(b, 5, SREQ_CLEAN_UNIQUE, granule);
    settle(b, 20000);
    if (b.slices[5]->state(granule) != GS_I && b.slices[5]->state(granule) != GS_U)
      b.env.error("test: slice 5 holds granule %" PRIx64 " S after its upgrade", granule);
    lost += tap.count(FREQ_CLEAN_UNIQUE, granule, begin) == 0;
  }
  printf("upgrades lost to the acquisition's recall %d of 10\n", lost);
  if (!lost) b.env.error("test: no upgrade met the acquisition's recall");
  take_lines(b, granules);
  b.flush_and_check();
}, true);

// FAR MODE AGAINST A DIRTY SLICE COPY
// Snoops take the line until the granule goes far. The owning slice then reads
// G unique and stores to it. The next far atomic must recall G and write the
// dirty data back before it goes to the home.
static TestRegistration atomic_far_dirty("atomic_far_dirty", [](Bench& b) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.latency = 20;
  u64 granule = granule_on(4, 75);
  u64 addr = (granule << 6) | 0x28;
  auto keep_busy = [&] {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (slice != 4 && b.slices[slice]->atomics_outstanding() < 4) b.slices[slice]->atomic(addr, AOP_ADD, 1, b.env.rng.next());
  };
  for (int cycle = 0; cycle < 6000 && !tap.count(FREQ_ATOMIC, granule); cycle++) {
    keep_busy();
    if (cycle % 25 == 10) b.home.cpu_request(cycle % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
    b.run(1);
  }
  if (!tap.count(FREQ_ATOMIC, granule)) {
    b.env.error("test: no far atomic after 6,000 cycles of snoops taking the line with atomics queued");
    return;
  }
  bool stored = false;
  u64 store_cycle = 0;
  for (int cycle = 0; cycle < 8000 && !stored; cycle++) {
    keep_busy();
    if (!b.slices[4]->busy(granule) && b.slices[4]->state(granule) == GS_I) b.slices[4]->read_unique(granule);
    if (b.slices[4]->state(granule) == GS_U) {
      stored = b.slices[4]->store(granule);
      store_cycle = b.env.cycle;
    }
    b.run(1);
  }
  if (!stored) {
    b.env.error("test: slice 4 never obtained G unique");
    return;
  }
  for (int cycle = 0; cycle < 2000 && !tap.count(FREQ_ATOMIC, granule, store_cycle); cycle++) {
    keep_busy();
    b.run(1);
  }
  u64 far = tap.first(FREQ_ATOMIC, granule, store_cycle);
  u64 writeback = tap.first(FREQ_WRITEBACK, granule, store_cycle);
  u64 acquisition = tap.first(FREQ_READ_UNIQUE, granule, store_cycle + 1);
  printf("store in cycle %" PRIu64 ", first WriteBackFull %" PRIu64 ", first far atomic %" PRIu64 ", first ReadUnique %" PRIu64
         "\n",
         store_cycle, writeback, far, acquisition);
  u64 next = std::min(far, acquisition);
  if (next == ~0ull) b.env.error("test: no atomic went to the home after the store");
  if (writeback > next) b.env.error("test: an atomic of G reached the home before the dirty data of slice 4");
  take_lines(b, {granule});
  b.flush_and_check(40000);
}, true, 100000);

// PORT ORDER
// Each slice sends four atomics to one granule back to back: swaps with
// values of its own on word 0, which show the order, and one-bit ADDs on
// word 1. First each slice alone sends four swaps, which wait together
// behind an acquisition, then all eight slices send at once.
static TestRegistration atomic_port_order("atomic_port_order", [](Bench& b) {
  start(b);
  use_atomics(b);
  std::vector<u64> granules;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    u64 granule = granule_on(slice, 78);
    granules.push_back(granule);
    for (int count = 0; count < 4; count++) b.slices[slice]->atomic(granule << 6, AOP_SWAP, 1, 0x5000 + u64(count));
    b.run_until([&] { return atomics_answered(b); }, 3000, "atomic results");
  }
  take_lines(b, granules);

  u64 granule = granule_on(6, 76);
  for (int round = 0; round < 2; round++) {
    for (int count = 0; count < 4; count++)
      for (int slice = 0; slice < NUM_SLICES; slice++) {
        u64 base = granule << 6;
        bool swap = count % 2 == 0;
        u64 operand = swap ? (u64(round) << 48 | u64(slice) << 40 | u64(count) << 32 | 0xABCD) : 1ull << (round * 32 + slice * 4 + count);
        if (!b.slices[slice]->atomic(swap ? base : base | 8, swap ? AOP_SWAP : AOP_ADD, 1, operand))
          b.env.error("test: slice %d refused atomic %d", slice, count);
      }
    b.run_until([&] { return atomics_answered(b); }, 5000, "atomic results");
  }
  take_lines(b, {granule});
  b.flush_and_check();
}, true);

// SLICE REQUESTS AND ATOMICS ON ONE GRANULE
// A slice ReadUnique of G is in flight when an atomic to G arrives. The slice
// stores to G once filled, so the atomic's check must recall G and write the
// data back before the acquisition.
static TestRegistration atomic_after_read_unique("atomic_after_read_unique", [](Bench& b) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  std::vector<u64> granules;
  for (int delay = 0; delay < 4; delay++) {
    u64 granule = granule_on(7, 90 + delay);
    granules.push_back(granule);
    u64 begin = b.env.cycle;
    issue(b, 7, SREQ_READ_UNIQUE, granule);
    b.run(1 + 20 * delay);
    b.slices[0]->atomic((granule << 6) | 0x30, AOP_ADD, 1, 5);
    b.run_until([&] { return b.slices[7]->state(granule) == GS_U || !b.slices[7]->busy(granule); }, 3000, "fill");
    bool stored = b.slices[7]->store(granule);
    settle(b, 20000);
    u64 writeback = tap.first(FREQ_WRITEBACK, granule, begin);
    u64 acquisition = tap.first(FREQ_READ_UNIQUE, granule, tap.first(FREQ_READ_UNIQUE, granule, begin) + 1);
    if (acquisition == ~0ull) b.env.error("test: no acquisition of granule %" PRIx64, granule);
    if (!stored) b.env.error("test: the recall of granule %" PRIx64 " came before the slice could store", granule);
    if (stored && writeback > acquisition)
      b.env.error("test: acquisition of granule %" PRIx64 " before the slice's dirty data went home", granule);
  }
  take_lines(b, granules);
  b.flush_and_check();
}, true);

// A slice request reaches a granule whose line the atomic unit holds, or
// whose acquisition is in flight. The unit writes the line back first, the
// slice's fill carries the atomic results, and later atomics take G back.
static void slice_meets_line(Bench& b, int op, bool during_acquisition) {
  start(b);
  use_atomics(b);
  AtomicTap tap;
  record(b, tap);
  u64 granule = granule_on(3, 95 + op + 2 * during_acquisition);
  u64 addr = (granule << 6) | 0x38;
  auto request = [&b, op, granule] {
    bool ok = op == SREQ_READ_SHARED ? b.slices[3]->read_shared(granule) : b.slices[3]->read_unique(granule);
    if (!ok) b.env.error("test: slice 3 refused the request");
  };
  if (during_acquisition) on_txreq(b, FREQ_READ_UNIQUE, granule, request);
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (slice != 3) b.slices[slice]->atomic(addr, AOP_XOR, 1, 0x1111ull << (4 * slice));
  b.run_until([&] { return atomics_answered(b); }, 3000, "atomic results");
  u64 begin = b.env.cycle;
  if (!during_acquisition) request();
  settle(b, 20000);
  u64 writeback = tap.first(FREQ_WRITEBACK, granule);
  u64 read = tap.first(op == SREQ_READ_SHARED ? FREQ_READ_SHARED : FREQ_READ_UNIQUE, granule, during_acquisition ? 0 : begin);
  if (op == SREQ_READ_UNIQUE && during_acquisition)
    read = tap.first(FREQ_READ_UNIQUE, granule, tap.first(FREQ_READ_UNIQUE, granule) + 1);
  printf("WriteBackFull in cycle %" PRIu64 ", slice read in cycle %" PRIu64 "\n", writeback, read);
  if (writeback == ~0ull || read == ~0ull || writeback > read)
    b.env.error("test: the slice's read of G did not follow the atomic unit's WriteBackFull");
  if (b.slices[3]->state(granule) == GS_I) b.env.error("test: slice 3 did not get G");

  // Queued atomics take G back from the slice
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (slice != 3) b.slices[slice]->atomic(addr, AOP_ADD, 1, 7);
  take_lines(b, {granule});
  b.flush_and_check();
}

static TestRegistration atomic_line_then_read("atomic_line_then_read",
                                              [](Bench& b) { slice_meets_line(b, SREQ_READ_SHARED, false); }, true);
static TestRegistration atomic_line_then_read_unique("atomic_line_then_read_unique",
                                                     [](Bench& b) { slice_meets_line(b, SREQ_READ_UNIQUE, false); }, true);
static TestRegistration atomic_read_behind_acquisition("atomic_read_behind_acquisition",
                                                       [](Bench& b) { slice_meets_line(b, SREQ_READ_SHARED, true); }, true);

// EDGE VALUES
// Each case sets the field with a swap, then runs the operation, one atomic at
// a time, so every result and the final word are predicted exactly.
namespace {

struct EdgeCase {
  int aop;
  int asize;
  u64 initial;
  u64 operand;
  u64 compare;
  int poison;
};

const EdgeCase edge_cases[] = {
    {AOP_ADD, 1, 0x7FFFFFFFFFFFFFFFull, 1, 0, 0},
    {AOP_ADD, 1, 0xFFFFFFFFFFFFFFFFull, 1, 0, 0},
    {AOP_ADD, 1, 0x8000000000000000ull, 0x8000000000000000ull, 0, 0},
    {AOP_ADD, 0, 0x7FFFFFFF, 1, 0, 0},
    {AOP_ADD, 0, 0xFFFFFFFF, 1, 0, 0},
    {AOP_ADD, 0, 0xFFFFFFFF, 0xDEADBEEF00000001ull, 0, 0},
    {AOP_SMIN, 1, 0x7FFFFFFFFFFFFFFFull, 0x8000000000000000ull, 0, 0},
    {AOP_SMIN, 1, 0, 0xFFFFFFFFFFFFFFFFull, 0, 0},
    {AOP_SMIN, 1, 0xFFFFFFFFFFFFFFFFull, 0xFFFFFFFFFFFFFFFFull, 0, 0},
    {AOP_SMIN, 0, 0x7FFFFFFF, 0x80000000, 0, 0},
    {AOP_SMIN, 0, 0x80000000, 0x123456787FFFFFFFull, 0, 0},
    {AOP_SMAX, 1, 0x8000000000000000ull, 0x7FFFFFFFFFFFFFFFull, 0, 0},
    {AOP_SMAX, 1, 0xFFFFFFFFFFFFFFFFull, 0, 0, 0},
    {AOP_SMAX, 0, 0x80000000, 0x7FFFFFFF, 0, 0},
    {AOP_SMAX, 0, 0xFFFFFFFF, 0xFFFFFFFF00000000ull, 0, 0},
    {AOP_UMIN, 1, 0x8000000000000000ull, 0x7FFFFFFFFFFFFFFFull, 0, 0},
    {AOP_UMIN, 1, 0, 0xFFFFFFFFFFFFFFFFull, 0, 0},
    {AOP_UMIN, 0, 0x80000000, 0x7FFFFFFF, 0, 0},
    {AOP_UMIN, 0, 0x00000001, 0xFFFFFFFF00000000ull, 0, 0},
    {AOP_UMAX, 1, 0x7FFFFFFFFFFFFFFFull, 0x8000000000000000ull, 0, 0},
    {AOP_UMAX, 0, 0x7FFFFFFF, 0x80000000, 0, 0},
    {AOP_UMAX, 0, 0xFFFFFFFE, 0xFFFFFFFF, 0, 0},
    {AOP_AND, 1, 0xFFFFFFFFFFFFFFFFull, 0xA5A5A5A55A5A5A5Aull, 0, 0},
    {AOP_AND, 0, 0xFFFFFFFF, 0x0000FFFFFFFF0000ull, 0, 0},
    {AOP_OR, 1, 0, 0x8000000000000001ull, 0, 0},
    {AOP_OR, 0, 0x0000FFFF, 0xFFFF0000FFFF0000ull, 0, 0},
    {AOP_XOR, 1, 0xFFFFFFFFFFFFFFFFull, 0xFFFFFFFFFFFFFFFFull, 0, 0},
    {AOP_XOR, 0, 0x80000001, 0xFFFFFFFFFFFFFFFFull, 0, 0},
    {AOP_SWAP, 1, 0x0123456789ABCDEFull, 0, 0, 0},
    {AOP_SWAP, 0, 0x89ABCDEF, 0xFFFFFFFF00000000ull, 0, 0},
    {AOP_CAS, 1, 0x1122334455667788ull, 0xCAFEF00DCAFEF00Dull, 0x1122334455667788ull, 0},
    {AOP_CAS, 1, 0x1122334455667788ull, 0xCAFEF00DCAFEF00Dull, 0x1122334455667789ull, 0},
    {AOP_CAS, 1, 0x8000000000000000ull, 1, 0x0000000000000080ull, 0},
    {AOP_CAS, 0, 0x12345678, 0x9ABCDEF0, 0xFFFFFFFF12345678ull, 0},
    {AOP_CAS, 0, 0x12345678, 0x9ABCDEF0, 0x0000000012345679ull, 0},
    {AOP_CAS, 0, 0, 0xFFFFFFFF, 0, 0},
    {AOP_ADD, 1, 5, 6, 0, 1},
    {AOP_SWAP, 0, 5, 6, 0, 1},
    {AOP_CAS, 1, 7, 8, 7, 2},
    {AOP_CAS, 0, 7, 8, 9, 2},
    {AOP_XOR, 1, 7, 8, 0, 2},
};

}  // namespace

static TestRegistration atomic_ops_edges("atomic_ops_edges", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.atomic_exact = true;
  u64 granule = granule_on(2, 77);
  int step = 0;
  auto run_one = [&](int slice, u64 addr, int aop, int asize, u64 operand, u64 compare, int poison) {
    if (!b.slices[slice]->atomic(addr, aop, asize, operand, compare, poison)) b.env.error("test: slice %d refused an atomic", slice);
    b.run_until([&] { return b.slices[slice]->atomics_outstanding() == 0; }, 5000, "atomic result");
  };
  for (const EdgeCase& edge : edge_cases)
    for (int half = 0; half < (edge.asize ? 1 : 2); half++) {
      // Poisoned cases use a word of their own, because poison stays.
      int word = edge.poison ? 2 + step % 6 : half;
      u64 addr = (granule << 6) | u64(8 * word) | u64(4 * half);
      int slice = step++ % NUM_SLICES;
      run_one(slice, addr, AOP_SWAP, edge.asize, edge.initial, 0, 0);
      run_one((slice + 3) % NUM_SLICES, addr, edge.aop, edge.asize, edge.operand, edge.compare, edge.poison);
      run_one((slice + 5) % NUM_SLICES, addr, AOP_OR, edge.asize, 0, 0, 0);
    }

  // Misaligned, reserved and fifth atomics are protocol errors.
  SReq flit;
  flit.op = SREQ_ATOMIC;
  flit.txn = 200;
  flit.aop = AOP_ADD;
  flit.asize = 1;
  flit.addr = (granule << 6) | 4;
  b.slices[0]->raw_request(flit, false);
  flit.txn = 201;
  flit.asize = 0;
  flit.addr = (granule << 6) | 2;
  b.slices[1]->raw_request(flit, false);
  flit.txn = 202;
  flit.addr = granule << 6;
  flit.aop = AOP_LAST + 1 + step % 3;
  b.slices[2]->raw_request(flit, false);
  flit.aop = 15;
  flit.txn = 203;
  b.slices[3]->raw_request(flit, false);
  settle(b);
  // Results wait at the port, so four atomics are still outstanding when the fifth arrives.
  b.slices[4]->cfg.srsp_ready_prob = 0;
  for (int count = 0; count < 4; count++) b.slices[4]->atomic(granule << 6, AOP_ADD, 1, 1);
  flit.op = SREQ_ATOMIC;
  flit.aop = AOP_ADD;
  flit.asize = 1;
  flit.txn = 204;
  b.slices[4]->raw_request(flit, false);
  b.run(60);
  b.slices[4]->cfg.srsp_ready_prob = 1;
  settle(b);
  take_lines(b, {granule});
  b.flush_and_check();
}, true);

}  // namespace tb
