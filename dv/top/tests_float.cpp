#include <algorithm>
#include <cinttypes>
#include <functional>
#include <map>
#include <memory>

#include "atomic.h"
#include "tests.h"

namespace tb {

namespace {

constexpr int RELEASE = 1, SYSTEM = 1;
constexpr u64 GARBAGE_HIGH = 0xDEAD5EED00000000ull;  // upper half of 32-bit operands, which the agent ignores
constexpr u64 UNUSED_COMPARE = 0x5555AAAA5555AAAAull;  // compare value of operations other than CAS

u64 f64(double value) { return bits_of(value); }
u64 f32(float value) { return bits_of(value); }

// PORT AND FABRIC RECORD
struct FloatTap {
  struct Atomic {
    int slice = 0;
    SReq flit;
    u64 accepted = 0;
    bool answered = false;
    bool refused = false;  // SRSP_ERROR
    u64 result = 0;
    int poison = 0;
  };
  struct Response {
    int slice = 0, op = 0, txn = 0;
    u64 cycle = 0;
  };
  struct Fill {
    int slice = 0;
    u64 cycle = 0;
    Data data;
  };
  std::vector<Atomic> atomics;
  std::map<int, size_t> open;  // slice*256+txn
  std::vector<Response> responses;
  std::vector<Fill> fills;
  SRsp fill_first[NUM_SLICES];
  std::vector<FReq> txreq;
  std::vector<u64> txreq_cycle;
  std::vector<SSnp> messages;
  std::vector<int> message_slice;
  std::vector<u64> message_cycle;
  int retry_acks = 0;
  int line_snoop_data = 0;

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
  u64 first_message(int op, int slice, u64 granule, u64 after = 0) const {
    for (size_t index = 0; index < messages.size(); index++)
      if (messages[index].op == op && message_slice[index] == slice && messages[index].granule == granule &&
          message_cycle[index] >= after)
        return message_cycle[index];
    return ~0ull;
  }
};

void record(Bench& b, FloatTap& tap) {
  auto previous = b.monitor;
  b.monitor = [&b, &tap, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      int base = slice * 256;
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && in.sreq[slice].op == SREQ_ATOMIC) {
        FloatTap::Atomic atomic;
        atomic.slice = slice;
        atomic.flit = in.sreq[slice];
        atomic.accepted = b.env.cycle;
        tap.open[base + atomic.flit.txn] = tap.atomics.size();
        tap.atomics.push_back(atomic);
      }
      if (out.srsp_valid[slice] && in.srsp_ready[slice]) {
        const SRsp& rsp = out.srsp[slice];
        if (rsp.op != SRSP_DATA) tap.responses.push_back({slice, rsp.op, rsp.txn, b.env.cycle});
        auto found = tap.open.find(base + rsp.txn);
        if ((rsp.op == SRSP_ATOMIC || rsp.op == SRSP_ERROR) && found != tap.open.end()) {
          FloatTap::Atomic& atomic = tap.atomics[found->second];
          atomic.answered = true;
          atomic.refused = rsp.op == SRSP_ERROR;
          atomic.result = rsp.data[0];
          atomic.poison = rsp.poison & 1;
          tap.open.erase(found);
        }
        if (rsp.op == SRSP_DATA && !rsp.last) tap.fill_first[slice] = rsp;
        if (rsp.op == SRSP_DATA && rsp.last) {
          FloatTap::Fill fill;
          fill.slice = slice;
          fill.cycle = b.env.cycle;
          for (int w = 0; w < BEAT_WORDS; w++) {
            fill.data.word[w] = tap.fill_first[slice].data[w];
            fill.data.word[BEAT_WORDS + w] = rsp.data[w];
          }
          fill.data.poison = (tap.fill_first[slice].poison & 15) | ((rsp.poison & 15) << 4);
          tap.fills.push_back(fill);
        }
      }
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice]) {
        tap.messages.push_back(out.ssnp[slice]);
        tap.message_slice.push_back(slice);
        tap.message_cycle.push_back(b.env.cycle);
      }
    }
    if (out.txreq_valid) {
      tap.txreq.push_back(out.txreq);
      tap.txreq_cycle.push_back(b.env.cycle);
    }
    if (in.rxrsp_valid && in.rxrsp.op == FRXRSP_RETRY_ACK) tap.retry_acks++;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 0) tap.line_snoop_data++;
  };
}

// TEST CONTEXT
// Slices 5 to 7 can keep atomics of their own queued for one granule, which
// keeps it in far mode once it is there, while slices 0 to 4 run the cases.
struct FloatRun {
  Bench& b;
  FloatTap tap;
  std::vector<int> filler_slices = {5, 6, 7};
  int filler_depth = 0;                       // outstanding atomics per filler slice, 0 for none
  std::function<void(int)> filler;            // issues one atomic from the slice
  u64 snoop_granule = ~0ull;                  // CPU reads take this granule every 25 cycles
  int snoops = 0;
  size_t epoch = 0;                           // first record entry since the last reset

  explicit FloatRun(Bench& bench) : b(bench) {
    start(b);
    b.ref.cfg.atomics = true;
    b.ref.cfg.allow_far_atomics = true;
    // An atomic recalls its granule alone, so the victim bound applies
    b.snoop_bound(Bench::Recalls::VICTIM);
    record(b, tap);
  }

  void cycle() {
    if (filler_depth)
      for (int slice : filler_slices)
        for (int count = b.slices[slice]->atomics_outstanding(); count < filler_depth; count++) filler(slice);
    if (snoop_granule != ~0ull && b.env.cycle % 25 == 10) {
      b.home.cpu_request(snoops % 2, Home::CPU_READ, snoop_granule, FSNP_UNIQUE);
      snoops++;
    }
    b.run(1);
  }

  bool wait(const std::function<bool()>& done, int limit, const char* what) {
    for (int count = 0; count < limit; count++) {
      if (done()) return true;
      if (b.env.cycle > b.watchdog) return false;
      cycle();
    }
    if (done()) return true;
    b.env.error("test: %s not reached within %d cycles", what, limit);
    return false;
  }

  bool answered(int slice) const {
    for (size_t index = tap.atomics.size(); index-- > epoch;)
      if (tap.atomics[index].slice == slice && !tap.atomics[index].answered) return false;
    return b.slices[slice]->atomics_outstanding() == 0;
  }

  // Atomics not yet answered are dropped with the agent's state
  int reset(int cycles) {
    int open = 0;
    for (size_t index = epoch; index < tap.atomics.size(); index++) open += !tap.atomics[index].answered;
    filler_depth = 0;
    snoop_granule = ~0ull;
    b.reset(cycles);
    epoch = tap.atomics.size();
    tap.open.clear();
    start(b);
    // An atomic recalls its granule alone, so the victim bound applies
    b.snoop_bound(Bench::Recalls::VICTIM);
    return open;
  }

  // Queues one atomic at the slice
  void send(int slice, u64 addr, int aop, int asize, u64 operand, u64 compare = UNUSED_COMPARE, int poison = 0) {
    if (!b.slices[slice]->atomic(addr, aop, asize, operand, compare, poison))
      b.env.error("test: slice %d refused an atomic to %" PRIx64, slice, addr);
  }

  // One atomic, waiting for its answer
  FloatTap::Atomic one(int slice, u64 addr, int aop, int asize, u64 operand, u64 compare = UNUSED_COMPARE, int poison = 0) {
    size_t from = tap.atomics.size();
    send(slice, addr, aop, asize, operand, compare, poison);
    wait([&] { return answered(slice); }, 8000, "atomic result");
    for (size_t index = from; index < tap.atomics.size(); index++)
      if (tap.atomics[index].slice == slice) return tap.atomics[index];
    return FloatTap::Atomic();
  }

  u64 read_word(int slice, u64 addr, int* poison = nullptr) {
    FloatTap::Atomic readback = one(slice, addr & ~7ull, AOP_OR, 1, 0);
    if (poison) *poison = readback.poison;
    return readback.result;
  }

  // Snoops take the line while the fillers keep atomics queued, until an
  // atomic of the granule goes to the home.
  bool go_far(u64 granule, int depth_after = 2) {
    u64 begin = b.env.cycle;
    snoop_granule = granule;
    filler_depth = 4;
    bool far = wait([&] { return tap.count(FREQ_ATOMIC, granule, begin) > 0; }, 8000, "far mode");
    snoop_granule = ~0ull;
    filler_depth = depth_after;
    return far;
  }

  void stop_fillers() {
    filler_depth = 0;
    for (int slice : filler_slices) wait([&] { return answered(slice); }, 20000, "filler results");
  }

  // Index of a far flit sent at or after the cycle that carries the atomic's fields, or -1
  int far_flit(const FloatTap::Atomic& atomic, std::vector<bool>& used) const {
    u64 mask = atomic.flit.asize ? ~0ull : 0xFFFFFFFFull;
    for (size_t index = 0; index < tap.txreq.size(); index++) {
      const FReq& flit = tap.txreq[index];
      if (used.size() <= index) used.resize(index + 1, false);
      if (used[index] || flit.op != FREQ_ATOMIC || tap.txreq_cycle[index] < atomic.accepted) continue;
      if (flit.addr == atomic.flit.addr && flit.aop == atomic.flit.aop && flit.asize == atomic.flit.asize &&
          flit.operand == (atomic.flit.data[0] & mask) && flit.compare == 0) {
        used[index] = true;
        return int(index);
      }
    }
    return -1;
  }

  // Back to the home, so the final memory compare holds every result
  void finish(const std::vector<u64>& granules) {
    stop_fillers();
    for (int slice = 0; slice < NUM_SLICES; slice++) wait([&] { return answered(slice); }, 20000, "atomic results");
    for (u64 granule : granules) b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
    settle(b, 40000);
    b.flush_and_check(60000);
  }
};

// CASES
// Expected values are worked out by hand from IEEE 754, not taken from the
// reference model, so the model is checked by them too.
struct AddCase {
  u64 old, operand, sum;
};

const AddCase add32_cases[] = {
    {0x3FC00000, 0x40100000, 0x40700000},  // 1.5 + 2.25
    {0x3DCCCCCD, 0x3E4CCCCD, 0x3E99999A},  // 0.1 + 0.2
    {0x3F800000, 0x33800000, 0x3F800000},  // 1 + 2^-24, tie to even below
    {0x3F800001, 0x33800000, 0x3F800002},  // tie to even above
    {0x3F800000, 0x33800001, 0x3F800001},  // just above the tie
    {0x4CBEBC20, 0x3F800000, 0x4CBEBC20},  // 1e8 + 1 is absorbed
    {0x40490FDB, 0xC0490FDB, 0x00000000},  // x + -x is +0
    {0xC0490FDB, 0x40490FDB, 0x00000000},
    {0x80000000, 0x80000000, 0x80000000},  // -0 + -0 is -0
    {0x00000000, 0x80000000, 0x00000000},
    {0x80000000, 0x00000000, 0x00000000},
    {0x00000001, 0x00000001, 0x00000002},  // subnormals kept
    {0x00800000, 0x80000001, 0x007FFFFF},  // normal to subnormal
    {0x007FFFFF, 0x00000001, 0x00800000},  // subnormal to normal
    {0x3F800000, 0x80000001, 0x3F800000},
    {0x7F7FFFFF, 0x7F7FFFFF, 0x7F800000},  // overflow
    {0xFF7FFFFF, 0xFF7FFFFF, 0xFF800000},
    {0x7F7FFFFF, 0x73000000, 0x7F800000},  // half an ulp above the largest value rounds up to infinity
    {0x7F7FFFFF, 0x72FFFFFF, 0x7F7FFFFF},
    {0x7F800000, 0x3F800000, 0x7F800000},
    {0xFF800000, 0x7F7FFFFF, 0xFF800000},
    {0x7F800000, 0xFF800000, 0x7FC00000},  // inf - inf
    {0x3F800000, 0x7FC01234, 0x7FC00000},  // NaN payloads are not kept
    {0x7F800001, 0x3F800000, 0x7FC00000},  // signaling NaN
    {0xFFC00000, 0x00000000, 0x7FC00000},
    {0xFFFFFFFF, 0x7F800000, 0x7FC00000},
};

const AddCase add64_cases[] = {
    {0x3FF8000000000000, 0x4002000000000000, 0x400E000000000000},  // 1.5 + 2.25
    {0x3FB999999999999A, 0x3FC999999999999A, 0x3FD3333333333334},  // 0.1 + 0.2
    {0x3FF0000000000000, 0x3CA0000000000000, 0x3FF0000000000000},  // 1 + 2^-53, tie to even below
    {0x3FF0000000000001, 0x3CA0000000000000, 0x3FF0000000000002},
    {0x3FF0000000000000, 0x3CA0000000000001, 0x3FF0000000000001},
    {0x4341C37937E08000, 0x3FF0000000000000, 0x4341C37937E08000},  // 1e16 + 1, tie to even
    {0x400921FB54442D18, 0xC00921FB54442D18, 0x0000000000000000},
    {0x8000000000000000, 0x8000000000000000, 0x8000000000000000},
    {0x8000000000000000, 0x0000000000000000, 0x0000000000000000},
    {0x0000000000000001, 0x0000000000000001, 0x0000000000000002},
    {0x0010000000000000, 0x8000000000000001, 0x000FFFFFFFFFFFFF},
    {0x000FFFFFFFFFFFFF, 0x0000000000000001, 0x0010000000000000},
    {0x7FEFFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFF, 0x7FF0000000000000},
    {0xFFEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF, 0xFFF0000000000000},
    {0x7FEFFFFFFFFFFFFF, 0x7C90000000000000, 0x7FF0000000000000},
    {0x7FEFFFFFFFFFFFFF, 0x7C8FFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFF},
    {0x7FF0000000000000, 0xFFF0000000000000, 0x7FF8000000000000},
    {0x7FF0000000000001, 0x3FF0000000000000, 0x7FF8000000000000},
    {0xFFF8000000000000, 0x0000000000000000, 0x7FF8000000000000},
    {0x3FF0000000000000, 0x7FF800000000BEEF, 0x7FF8000000000000},
};

struct MinMaxCase {
  u64 old, operand, minimum, maximum;
};

const MinMaxCase minmax32_cases[] = {
    {0x3F800000, 0x40000000, 0x3F800000, 0x40000000},
    {0x40000000, 0x3F800000, 0x3F800000, 0x40000000},
    {0xBF800000, 0xC0000000, 0xC0000000, 0xBF800000},  // -1 and -2, not integer order
    {0x3F800000, 0xBF800000, 0xBF800000, 0x3F800000},
    {0x80000000, 0x00000000, 0x80000000, 0x00000000},  // -0 below +0
    {0x00000000, 0x80000000, 0x80000000, 0x00000000},
    {0x80000000, 0x80000000, 0x80000000, 0x80000000},
    {0x00000001, 0x80000001, 0x80000001, 0x00000001},
    {0x00000001, 0x00000000, 0x00000000, 0x00000001},
    {0xFF800000, 0x7F800000, 0xFF800000, 0x7F800000},
    {0x7F7FFFFF, 0x7F800000, 0x7F7FFFFF, 0x7F800000},
    {0x7F7FFFFF, 0xFF7FFFFF, 0xFF7FFFFF, 0x7F7FFFFF},
    {0x40400000, 0x40400000, 0x40400000, 0x40400000},
    {0x7FC01234, 0x3F800000, 0x3F800000, 0x3F800000},  // one NaN gives the other input
    {0x3F800000, 0xFFC00001, 0x3F800000, 0x3F800000},
    {0x7F800001, 0xFF800000, 0xFF800000, 0xFF800000},
    {0x80000000, 0x7FC00000, 0x80000000, 0x80000000},
    {0x7FC01234, 0xFFC00001, 0x7FC00000, 0x7FC00000},  // two NaNs give the canonical NaN
    {0x7F800001, 0x7FC00000, 0x7FC00000, 0x7FC00000},
};

const MinMaxCase minmax64_cases[] = {
    {0x3FF0000000000000, 0x4000000000000000, 0x3FF0000000000000, 0x4000000000000000},
    {0xBFF0000000000000, 0xC000000000000000, 0xC000000000000000, 0xBFF0000000000000},
    {0x3FF0000000000000, 0xBFF0000000000000, 0xBFF0000000000000, 0x3FF0000000000000},
    {0x8000000000000000, 0x0000000000000000, 0x8000000000000000, 0x0000000000000000},
    {0x0000000000000000, 0x8000000000000000, 0x8000000000000000, 0x0000000000000000},
    {0x0000000000000001, 0x8000000000000001, 0x8000000000000001, 0x0000000000000001},
    {0x3FF0000000000001, 0x3FF0000000000000, 0x3FF0000000000000, 0x3FF0000000000001},
    {0xFFF0000000000000, 0x7FF0000000000000, 0xFFF0000000000000, 0x7FF0000000000000},
    {0x7FEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFF},
    {0x4008000000000000, 0x4008000000000000, 0x4008000000000000, 0x4008000000000000},
    {0x7FF8000000000123, 0x4000000000000000, 0x4000000000000000, 0x4000000000000000},
    {0xC000000000000000, 0x7FF0000000000001, 0xC000000000000000, 0xC000000000000000},
    {0xFFF8000000000000, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000},
    {0x7FF0000000000001, 0xFFF8000000000000, 0x7FF8000000000000, 0x7FF8000000000000},
};

struct OpCase {
  u64 old, operand, result;
};

std::vector<OpCase> cases_of(int aop, int asize) {
  std::vector<OpCase> cases;
  if (aop == AOP_FADD) {
    if (asize)
      for (const AddCase& row : add64_cases) cases.push_back({row.old, row.operand, row.sum});
    else
      for (const AddCase& row : add32_cases) cases.push_back({row.old, row.operand, row.sum});
    return cases;
  }
  auto take = [&](const MinMaxCase& row) {
    cases.push_back({row.old, row.operand, aop == AOP_FMIN ? row.minimum : row.maximum});
  };
  if (asize)
    for (const MinMaxCase& row : minmax64_cases) take(row);
  else
    for (const MinMaxCase& row : minmax32_cases) take(row);
  return cases;
}

const char* op_name(int aop) { return aop == AOP_FADD ? "fadd" : aop == AOP_FMIN ? "fmin" : aop == AOP_FMAX ? "fmax" : "float"; }

// Each case sets the word with a swap, runs the operation and reads the word
// back with an OR of zero, one atomic at a time, on rotating slices. A 32-bit
// case fills the other half with a guard value that must survive.
void run_cases(FloatRun& run, u64 granule, int aop, int asize) {
  Bench& b = run.b;
  b.ref.cfg.atomic_exact = true;
  int step = 0;
  for (const OpCase& item : cases_of(aop, asize))
    for (int half = 0; half < (asize ? 1 : 2); half++) {
      int word = step % 4;
      u64 addr = (granule << 6) | u64(8 * word) | u64(4 * half);
      u64 guard = 0x3E000000ull + u64(step);
      u64 initial = asize ? item.old : half ? (item.old << 32) | guard : (guard << 32) | item.old;
      u64 expected = asize ? item.result : half ? (item.result << 32) | guard : (guard << 32) | item.result;
      int slice = step++ % 5;
      run.one(slice, addr & ~7ull, AOP_SWAP, 1, initial);
      FloatTap::Atomic op = run.one((slice + 2) % 5, addr, aop, asize, item.operand | (asize ? 0 : GARBAGE_HIGH));
      int poison = 0;
      u64 after = run.read_word((slice + 4) % 5, addr, &poison);
      if (op.result != item.old || op.poison)
        b.env.error("test: %s%d of %" PRIx64 " and %" PRIx64 " returned %" PRIx64 " poison %d, expected the old value",
                    op_name(aop), asize ? 64 : 32, item.old, item.operand, op.result, op.poison);
      if (after != expected || poison)
        b.env.error("test: %s%d of %" PRIx64 " and %" PRIx64 " left the word %016" PRIx64 " poison %d, expected %016" PRIx64,
                    op_name(aop), asize ? 64 : 32, item.old, item.operand, after, poison, expected);
    }
  b.ref.cfg.atomic_exact = false;
}

// Every case operation went to the home with its own fields, operand zero
// extended and compare zero
void expect_far(FloatRun& run, int aop, size_t from) {
  std::vector<bool> used;
  int sent = 0, missing = 0;
  for (size_t index = from; index < run.tap.atomics.size(); index++) {
    const FloatTap::Atomic& atomic = run.tap.atomics[index];
    if (atomic.slice >= 5 || (aop >= 0 && atomic.flit.aop != aop) || (aop < 0 && atomic.flit.aop < AOP_FADD)) continue;
    if (run.far_flit(atomic, used) >= 0)
      sent++;
    else
      missing++;
  }
  printf("%s operations sent far %d, not seen far %d\n", op_name(aop), sent, missing);
  if (missing || !sent) run.b.env.error("test: %d %s operations did not go far with their own fields", missing, op_name(aop));
}

void op_test(Bench& b, int aop, int asize, bool far) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  u64 granule = granule_on(3, 110 + aop * 2 + asize);
  u64 filler_addr = (granule << 6) | 0x38;
  run.filler = [&](int slice) { run.send(slice, filler_addr, AOP_ADD, 1, b.env.rng.next()); };
  if (far && !run.go_far(granule)) return;
  size_t from = run.tap.atomics.size();
  int far_before = run.tap.count(FREQ_ATOMIC, granule);
  run_cases(run, granule, aop, asize);
  if (far)
    expect_far(run, aop, from);
  else if (run.tap.count(FREQ_ATOMIC, granule) != far_before)
    b.env.error("test: atomics went far without a snoop taking the line");
  run.finish({granule});
}

}  // namespace

// EVERY OPERATION AND FORMAT
static TestRegistration atomic_fadd32_near("atomic_fadd32_near", [](Bench& b) { op_test(b, AOP_FADD, 0, false); });
static TestRegistration atomic_fadd64_near("atomic_fadd64_near", [](Bench& b) { op_test(b, AOP_FADD, 1, false); });
static TestRegistration atomic_fmin32_near("atomic_fmin32_near", [](Bench& b) { op_test(b, AOP_FMIN, 0, false); });
static TestRegistration atomic_fmin64_near("atomic_fmin64_near", [](Bench& b) { op_test(b, AOP_FMIN, 1, false); });
static TestRegistration atomic_fmax32_near("atomic_fmax32_near", [](Bench& b) { op_test(b, AOP_FMAX, 0, false); });
static TestRegistration atomic_fmax64_near("atomic_fmax64_near", [](Bench& b) { op_test(b, AOP_FMAX, 1, false); });
static TestRegistration atomic_fadd32_far("atomic_fadd32_far", [](Bench& b) { op_test(b, AOP_FADD, 0, true); }, false, 400000);
static TestRegistration atomic_fadd64_far("atomic_fadd64_far", [](Bench& b) { op_test(b, AOP_FADD, 1, true); }, false, 400000);
static TestRegistration atomic_fmin32_far("atomic_fmin32_far", [](Bench& b) { op_test(b, AOP_FMIN, 0, true); }, false, 400000);
static TestRegistration atomic_fmin64_far("atomic_fmin64_far", [](Bench& b) { op_test(b, AOP_FMIN, 1, true); }, false, 400000);
static TestRegistration atomic_fmax32_far("atomic_fmax32_far", [](Bench& b) { op_test(b, AOP_FMAX, 0, true); }, false, 400000);
static TestRegistration atomic_fmax64_far("atomic_fmax64_far", [](Bench& b) { op_test(b, AOP_FMAX, 1, true); }, false, 400000);

// FAR OPERATIONS AGAINST A SLICE COPY
// Slices 5 to 7 keep G far with one float operation on words 1 to 6, and the
// owning slice then reads G shared, or unique and stores to it. Every atomic
// of G is then of that operation, so the far atomic whose check finds the
// slice holding G is one. The check must recall G and write dirty data back
// before the atomic leaves, slice 0's operation on word 0 must see the
// slice's data, and a later read of G must show its result.
namespace {

void far_recall(Bench& b, bool dirty) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  constexpr int OWNER = 4;
  const int ops[] = {AOP_FADD, AOP_FMIN, AOP_FMAX};
  std::vector<u64> granules;
  for (int aop : ops) {
    u64 granule = granule_on(OWNER, 120 + 2 * (aop - AOP_FADD) + dirty);
    granules.push_back(granule);
    u64 addr = granule << 6;
    run.filler = [&run, &b, addr, aop](int slice) {
      int asize = b.env.rng.range(0, 1);
      u64 target = addr | u64(8 * b.env.rng.range(1, 6)) | (asize ? 0 : u64(4 * b.env.rng.range(0, 1)));
      run.send(slice, target, aop, asize, float_operand(b.env.rng, asize));
    };
    run.one(0, addr, AOP_SWAP, 1, f64(10.0));
    if (!run.go_far(granule)) return;

    // A copy at the owning slice, dirty or not
    Slice& owner = *b.slices[OWNER];
    bool held = false;
    u64 held_cycle = 0;
    for (int count = 0; count < 8000 && !held; count++) {
      if (!owner.busy(granule) && owner.state(granule) == GS_I) dirty ? owner.read_unique(granule) : owner.read_shared(granule);
      if (!owner.busy(granule) && owner.state(granule) != GS_I) held = dirty ? owner.store(granule) : true;
      held_cycle = b.env.cycle;
      run.cycle();
    }
    if (!held) {
      b.env.error("test: slice %d never held G %s", OWNER, dirty ? "dirty" : "shared");
      return;
    }
    Data copy = b.ref.latest(granule);
    u64 old = dirty ? copy.word[0] : f64(10.0);
    u64 operand = aop == AOP_FADD ? f64(1.5) : aop == AOP_FMIN ? f64(2.0) : f64(20.0);
    if (dirty && aop != AOP_FADD) operand = aop == AOP_FMIN ? f64(0.0) : 0xFFF0000000000000ull;
    size_t from = run.tap.atomics.size();
    FloatTap::Atomic result = run.one(0, addr, aop, 1, operand);
    expect_far(run, aop, from);

    u64 far = run.tap.first(FREQ_ATOMIC, granule, held_cycle);
    u64 recall = run.tap.first_message(SSNP_RECALL, OWNER, granule, held_cycle);
    u64 writeback = run.tap.first(FREQ_WRITEBACK, granule, held_cycle);
    printf("%s: copy held from cycle %" PRIu64 ", recall %" PRIu64 ", WriteBackFull %" PRIu64 ", next far atomic %" PRIu64 "\n",
           op_name(aop), held_cycle, recall, writeback, far);
    if (far == ~0ull) b.env.error("test: no far atomic after slice %d took G", OWNER);
    if (recall >= far) b.env.error("test: far %s left before the recall of G from slice %d", op_name(aop), OWNER);
    if (dirty && writeback >= far) b.env.error("test: far %s left before the dirty data of G went home", op_name(aop));
    if (result.result != old || result.poison)
      b.env.error("test: far %s found %016" PRIx64 " poison %d, the slice's copy had %016" PRIx64, op_name(aop), result.result,
                  result.poison, old);

    // A later read shows the result, and the rest of the stored data
    run.stop_fillers();
    size_t fills = run.tap.fills.size();
    issue(b, OWNER, SREQ_READ_SHARED, granule);
    run.wait([&] { return !owner.busy(granule); }, 5000, "fill");
    u64 expected = atomic_apply(aop, 1, old, operand, 0);
    const FloatTap::Fill* fill = nullptr;
    for (size_t index = fills; index < run.tap.fills.size(); index++)
      if (run.tap.fills[index].slice == OWNER) fill = &run.tap.fills[index];
    if (!fill || fill->data.word[0] != expected)
      b.env.error("test: slice %d read word 0 of G as %016" PRIx64 " after the far %s, expected %016" PRIx64, OWNER,
                  fill ? fill->data.word[0] : 0, op_name(aop), expected);
    if (fill && dirty && fill->data.word[7] != copy.word[7])
      b.env.error("test: word 7 of the stored data was lost, read %016" PRIx64 ", stored %016" PRIx64, fill->data.word[7],
                  copy.word[7]);
  }
  run.finish(granules);
}

// HALVES AND THE WHOLE WORD
// One port sends binary32 operations on both halves of a word and binary64
// ones on the whole word back to back, so each result follows in port order.
// Then three ports send one each in the same cycle, and the results and the
// word after them must fit one of the six orders.
void halves(FloatRun& run, u64 granule) {
  Bench& b = run.b;
  u64 addr = (granule << 6) | 0x10;
  run.one(0, addr, AOP_SWAP, 1, 0x402000003F800000ull);
  size_t from = run.tap.atomics.size();
  run.send(1, addr, AOP_FADD, 0, GARBAGE_HIGH | f32(0.5f));
  run.send(1, addr | 4, AOP_FMIN, 0, f32(-1.0f));
  run.send(1, addr, AOP_FADD, 1, f64(1.0));
  run.send(1, addr | 4, AOP_FMAX, 0, f32(0.25f));
  run.wait([&] { return run.answered(1); }, 8000, "results");
  u64 sum = f64(double_of(0xBF8000003FC00000ull) + 1.0);
  u64 high = float_of(sum >> 32) > 0.25f ? sum >> 32 : f32(0.25f);
  u64 whole = (high << 32) | (sum & 0xFFFFFFFFull);
  const u64 expected[] = {0x3F800000, 0x40200000, 0xBF8000003FC00000ull, sum >> 32};
  int index = 0;
  for (size_t at = from; at < run.tap.atomics.size(); at++) {
    const FloatTap::Atomic& atomic = run.tap.atomics[at];
    if (atomic.slice != 1) continue;
    if (index < 4 && (atomic.result != expected[index] || atomic.poison))
      b.env.error("test: back-to-back operation %d on the halves returned %016" PRIx64 ", expected %016" PRIx64, index,
                  atomic.result, expected[index]);
    index++;
  }
  u64 word = run.read_word(2, addr);
  if (index != 4 || word != whole)
    b.env.error("test: %d results, word after the halves %016" PRIx64 ", expected %016" PRIx64, index, word, whole);

  // Three ports at once
  run.one(0, addr, AOP_SWAP, 1, 0x3F8000003F800000ull);
  from = run.tap.atomics.size();
  struct Op {
    int slice, aop, asize;
    u64 addr, operand;
  };
  const Op together[] = {{2, AOP_FADD, 0, addr, f32(2.0f)}, {3, AOP_FMAX, 0, addr | 4, f32(3.0f)}, {4, AOP_FADD, 1, addr, f64(1.0)}};
  for (const Op& op : together) run.send(op.slice, op.addr, op.aop, op.asize, op.operand);
  for (const Op& op : together) run.wait([&] { return run.answered(op.slice); }, 8000, "results");
  word = run.read_word(0, addr);
  std::map<int, u64> results;
  for (size_t at = from; at < run.tap.atomics.size(); at++) results[run.tap.atomics[at].slice] = run.tap.atomics[at].result;
  int order[] = {0, 1, 2};
  bool fits = false;
  do {
    u64 value = 0x3F8000003F800000ull;
    bool match = true;
    for (int position : order) {
      const Op& op = together[position];
      u64 old = atomic_field(value, op.addr, op.asize);
      match = match && results[op.slice] == old;
      value = atomic_merge(value, op.addr, op.asize, atomic_apply(op.aop, op.asize, old, op.operand, 0));
    }
    fits = fits || (match && value == word);
  } while (std::next_permutation(order, order + 3));
  if (!fits) b.env.error("test: results of three ports on the halves and the whole word fit no order, word %016" PRIx64, word);
}

// A FLOAT ADD FOLLOWED AT ONCE BY MORE OPERATIONS ON ITS WORD
// First one port sends four operations back to back. Then slice 0 sends an
// add and, one to three cycles later, slices 1 to 4 send two operations each.
// The add is admitted first, so it returns the old value and every other
// operation sees its result.
void add_then_others(FloatRun& run, u64 granule) {
  Bench& b = run.b;
  u64 addr = (granule << 6) | 0x18;
  run.one(0, addr, AOP_SWAP, 1, f64(100.0));
  size_t from = run.tap.atomics.size();
  run.send(0, addr, AOP_FADD, 1, f64(1.0));
  run.send(0, addr, AOP_FADD, 1, f64(0.5));
  run.send(0, addr, AOP_FMIN, 1, f64(2.0));
  run.send(0, addr, AOP_FADD, 1, f64(0.25));
  run.wait([&] { return run.answered(0); }, 8000, "results");
  const double chain[] = {100.0, 101.0, 101.5, 2.0};
  int index = 0;
  for (size_t at = from; at < run.tap.atomics.size(); at++) {
    const FloatTap::Atomic& atomic = run.tap.atomics[at];
    if (atomic.slice != 0) continue;
    if (index < 4 && atomic.result != f64(chain[index]))
      b.env.error("test: operation %d of the back-to-back chain returned %016" PRIx64 ", expected %g", index, atomic.result,
                  chain[index]);
    index++;
  }
  if (index != 4) b.env.error("test: %d results of the back-to-back chain, expected 4", index);
  u64 word = run.read_word(1, addr);
  if (word != f64(2.25)) b.env.error("test: word after the chain %016" PRIx64 ", expected 2.25", word);

  for (int delay = 1; delay <= 3; delay++) {
    run.one(0, addr, AOP_SWAP, 1, f64(100.0));
    from = run.tap.atomics.size();
    run.send(0, addr, AOP_FADD, 1, f64(1.0));
    for (int count = 0; count < delay; count++) run.cycle();
    run.send(1, addr, AOP_FADD, 1, f64(2.0));
    run.send(1, addr, AOP_CAS, 1, f64(1000.0), f64(101.0));
    run.send(2, addr, AOP_FADD, 1, f64(4.0));
    run.send(2, addr, AOP_FMAX, 1, f64(300.0));
    run.send(3, addr, AOP_FMIN, 1, f64(50.0));
    run.send(3, addr, AOP_FADD, 1, f64(8.0));
    run.send(4, addr, AOP_FMIN, 1, f64(1e6));
    run.send(4, addr, AOP_FADD, 1, f64(-0.5));
    for (int slice = 0; slice < 5; slice++) run.wait([&] { return run.answered(slice); }, 8000, "results");
    int seen_old = 0, add_first = 0;
    for (size_t at = from; at < run.tap.atomics.size(); at++) {
      const FloatTap::Atomic& atomic = run.tap.atomics[at];
      if (atomic.slice >= 5) continue;
      if (atomic.slice == 0)
        add_first += atomic.result == f64(100.0);
      else
        seen_old += atomic.result == f64(100.0);
    }
    if (!add_first || seen_old)
      b.env.error("test: delay %d, the add %s the old value and %d later operations did not see it", delay,
                  add_first ? "returned" : "did not return", seen_old);
  }
}

// POISON
// Near, a poisoned swap poisons the word, a float add on it returns the old
// value poisoned and keeps the poison, a poisoned operand poisons a clean word
// after the operation, and a poisoned compare value does not, as the
// operation is no compare-and-swap. Far, the home returns the poisoned word
// with its poison, and a poisoned operand at the head of the queue is
// answered zero and poisoned without changing the word.
void expect(Bench& b, const char* what, const FloatTap::Atomic& atomic, u64 result, int poison) {
  if (atomic.result != result || atomic.poison != poison)
    b.env.error("test: %s returned %016" PRIx64 " poison %d, expected %016" PRIx64 " poison %d", what, atomic.result,
                atomic.poison, result, poison);
}

void poison_cases(FloatRun& run, u64 granule, bool far) {
  Bench& b = run.b;
  u64 base = granule << 6;
  size_t from = run.tap.atomics.size();
  if (!far) {
    run.one(0, base | 0x10, AOP_SWAP, 1, f64(2.5), 0, 1);
    expect(b, "float add on a poisoned word", run.one(1, base | 0x10, AOP_FADD, 1, f64(1.0)), f64(2.5), 1);
    expect(b, "read after the add", run.one(2, base | 0x10, AOP_OR, 1, 0), f64(3.5), 1);

    run.one(0, base | 0x18, AOP_SWAP, 1, 0x3F80000040000000ull);
    expect(b, "binary32 minimum with a poisoned operand", run.one(3, base | 0x18, AOP_FMIN, 0, f32(1.0f), 0, 1), f32(2.0f), 0);
    expect(b, "read after the minimum", run.one(4, base | 0x18, AOP_OR, 1, 0), 0x3F8000003F800000ull, 1);

    run.one(0, base | 0x20, AOP_SWAP, 1, f64(1.0));
    expect(b, "float add with a poisoned compare value", run.one(1, base | 0x20, AOP_FADD, 1, f64(2.0), f64(7.0), 2), f64(1.0), 0);
    expect(b, "float maximum with a poisoned compare value", run.one(2, base | 0x20, AOP_FMAX, 1, f64(9.0), f64(7.0), 2), f64(3.0), 0);
    expect(b, "read after both", run.one(3, base | 0x20, AOP_OR, 1, 0), f64(9.0), 0);
    return;
  }
  expect(b, "far float add on a poisoned word", run.one(1, base, AOP_FADD, 1, f64(1.0)), f64(9.0), 1);
  expect(b, "far float maximum with a poisoned operand", run.one(2, base, AOP_FMAX, 1, f64(100.0), 0, 1), 0, 1);
  expect(b, "far read after both", run.one(3, base, AOP_OR, 1, 0), f64(10.0), 1);
  expect(b, "far binary32 add with a poisoned operand", run.one(4, base | 8, AOP_FADD, 0, f32(1.0f), 0, 1), 0, 1);
  expect(b, "far read of the clean word", run.one(0, base | 8, AOP_OR, 1, 0), f64(4.0), 0);
  std::vector<bool> used;
  for (size_t index = from; index < run.tap.atomics.size(); index++) {
    const FloatTap::Atomic& atomic = run.tap.atomics[index];
    if (atomic.slice >= 5) continue;
    bool sent = run.far_flit(atomic, used) >= 0;
    if (sent == bool(atomic.flit.poison & 1))
      b.env.error("test: far-mode atomic aop %d with operand poison %d %s", atomic.flit.aop, atomic.flit.poison & 1,
                  sent ? "went to the home" : "did not go to the home");
  }
}

}  // namespace

static TestRegistration atomic_float_far_shared("atomic_float_far_shared", [](Bench& b) { far_recall(b, false); }, false, 400000);
static TestRegistration atomic_float_far_dirty("atomic_float_far_dirty", [](Bench& b) { far_recall(b, true); }, false, 400000);

static TestRegistration atomic_float_halves("atomic_float_halves", [](Bench& b) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  u64 near = granule_on(1, 124), far = granule_on(2, 125);
  halves(run, near);
  run.filler = [&](int slice) { run.send(slice, (far << 6) | 0x38, AOP_ADD, 1, b.env.rng.next()); };
  if (!run.go_far(far)) return;
  size_t from = run.tap.atomics.size();
  halves(run, far);
  expect_far(run, -1, from);
  run.finish({near, far});
}, false, 400000);

static TestRegistration atomic_float_add_then_others("atomic_float_add_then_others", [](Bench& b) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  u64 near = granule_on(3, 126), far = granule_on(4, 127);
  add_then_others(run, near);
  run.filler = [&](int slice) { run.send(slice, (far << 6) | 0x38, AOP_FADD, 1, f64(0.5)); };
  if (!run.go_far(far)) return;
  size_t from = run.tap.atomics.size();
  add_then_others(run, far);
  expect_far(run, -1, from);
  run.finish({near, far});
}, false, 400000);

static TestRegistration atomic_float_poison("atomic_float_poison", [](Bench& b) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  u64 near = granule_on(5, 128), far = granule_on(6, 129);
  poison_cases(run, near, false);
  run.one(0, far << 6, AOP_SWAP, 1, f64(9.0), 0, 1);
  run.one(0, (far << 6) | 8, AOP_SWAP, 1, f64(4.0));
  run.filler = [&](int slice) { run.send(slice, (far << 6) | 0x38, AOP_FMAX, 1, float_operand(b.env.rng, 1)); };
  if (!run.go_far(far)) return;
  poison_cases(run, far, true);
  run.finish({near, far});
}, false, 400000);

// RESET WITH FLOAT OPERATIONS IN FLIGHT
// Five slices queue four float operations each on two words and the agent is
// reset 2 to 17 cycles later, near in four rounds and far in two. After each
// reset the word is what the home holds, which the reference model predicts
// exactly, and a float add on it must return that value.
static TestRegistration atomic_float_reset("atomic_float_reset", [](Bench& b) {
  FloatRun run(b);
  b.home.cfg.latency = 20;
  u64 granule = granule_on(2, 130);
  u64 base = granule << 6;
  run.filler = [&](int slice) { run.send(slice, base | 0x38, AOP_FADD, 1, f64(0.5)); };
  int dropped = 0;
  for (int round = 0; round < 6; round++) {
    run.one(0, base, AOP_SWAP, 1, f64(1.0 + round));
    if (round >= 4 && !run.go_far(granule)) return;
    for (int slice = 0; slice < 5; slice++)
      for (int count = 0; count < 4; count++) {
        u64 addr = base | u64(8 * (count % 2));
        switch ((slice + count) % 4) {
          case 0: run.send(slice, addr, AOP_FADD, 1, f64(0.25 * (slice + 1))); break;
          case 1: run.send(slice, addr, AOP_FMIN, 1, f64(-count)); break;
          case 2: run.send(slice, addr, AOP_FMAX, 1, f64(10.0 * slice)); break;
          default: run.send(slice, addr | 4, AOP_FADD, 0, f32(1.5f)); break;
        }
      }
    for (int count = 0; count < 2 + 3 * round; count++) run.cycle();
    dropped += run.reset(1 + round % 4);

    b.ref.cfg.atomic_exact = true;
    u64 value = run.read_word(3, base);
    FloatTap::Atomic add = run.one(4, base, AOP_FADD, 1, f64(0.75));
    u64 after = run.read_word(1, base);
    b.ref.cfg.atomic_exact = false;
    u64 sum = f64(double_of(value) + 0.75);
    if (add.result != value || after != sum)
      b.env.error("test: round %d, after the reset the add returned %016" PRIx64 " on a word read as %016" PRIx64
                  " and left %016" PRIx64 ", expected %016" PRIx64,
                  round, add.result, value, after, sum);
  }
  printf("atomics unanswered at the resets %d\n", dropped);
  if (!dropped) b.env.error("test: cover not reached: no atomic was in flight at a reset");
  run.finish({granule});
}, false, 400000);

// RETRY WHILE SNOOPS TAKE THE LINE
// As atomic_retry_snoop, with float operations of both formats among integer
// ones and compare-and-swap on the same two words. Compare values are results
// seen before on the word, so compare-and-swap matches often.
static TestRegistration atomic_float_retry_snoop("atomic_float_retry_snoop", [](Bench& b) {
  FloatRun run(b);
  b.home.cfg.retry_prob = 0.8;
  b.home.cfg.grant_delay_min = 1;
  b.home.cfg.grant_delay_max = 60;
  b.home.cfg.latency = 40;
  u64 granule = granule_on(2, 131);
  const u64 words[] = {(granule << 6) | 0x10, (granule << 6) | 0x30};
  std::map<u64, u64> last;  // the word after the latest answered 64-bit operation
  size_t seen = 0;
  int issued = 0;
  for (int cycle = 0; cycle < 4000; cycle++) {
    for (; seen < run.tap.atomics.size(); seen++) {
      const FloatTap::Atomic& atomic = run.tap.atomics[seen];
      if (atomic.answered && atomic.flit.asize)
        last[atomic.flit.addr] = atomic_apply(atomic.flit.aop, 1, atomic.result, atomic.flit.data[0], atomic.flit.data[1]);
    }
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (b.slices[slice]->atomics_outstanding() >= 4) continue;
      u64 addr = words[b.env.rng.range(0, 1)];
      int asize = 1, aop = AOP_ADD;
      u64 operand = 0, compare = UNUSED_COMPARE;
      switch (b.env.rng.range(0, 9)) {
        case 0: operand = b.env.rng.next() | 1; break;
        case 1: aop = AOP_XOR; operand = b.env.rng.next(); break;
        case 2: case 3: aop = AOP_FADD; break;
        case 4: aop = AOP_FADD; asize = 0; break;
        case 5: aop = AOP_FMIN; break;
        case 6: aop = AOP_FMAX; break;
        case 7: aop = b.env.rng.chance(0.5) ? AOP_FMIN : AOP_FMAX; asize = 0; break;
        default:
          aop = AOP_CAS;
          compare = b.env.rng.chance(0.3) ? CANONICAL_NAN64 : last.count(addr) ? last[addr] : f64(0.0);
          break;
      }
      if (aop >= AOP_FADD || aop == AOP_CAS) operand = float_operand(b.env.rng, asize);
      if (!asize) addr |= u64(4 * b.env.rng.range(0, 1));
      issued += b.slices[slice]->atomic(addr, aop, asize, operand, compare);
    }
    if (cycle % 40 == 20)
      b.home.cpu_request(cycle / 40 % 2, cycle % 80 < 40 ? Home::CPU_READ : Home::CPU_WRITE, granule, FSNP_UNIQUE);
    b.run(1);
  }
  b.home.cfg.retry_prob = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++) run.wait([&] { return run.answered(slice); }, 40000, "atomic results");
  int float_results = 0, cas_results = 0, cas_hits = 0, float_far = 0;
  for (const FloatTap::Atomic& atomic : run.tap.atomics) {
    float_results += atomic.answered && atomic.flit.aop >= AOP_FADD;
    cas_results += atomic.answered && atomic.flit.aop == AOP_CAS;
    cas_hits += atomic.flit.aop == AOP_CAS && atomic.result == atomic.flit.data[1];
  }
  for (const FReq& flit : run.tap.txreq) float_far += flit.op == FREQ_ATOMIC && flit.aop >= AOP_FADD;
  printf("atomics issued %d, float results %d, CAS results %d (%d matching), snoops with line data %d, RetryAcks %d, "
         "far float atomics %d\n",
         issued, float_results, cas_results, cas_hits, run.tap.line_snoop_data, run.tap.retry_acks, float_far);
  if (!run.tap.line_snoop_data) b.env.error("test: no snoop took the atomic line");
  if (!run.tap.retry_acks) b.env.error("test: no request was refused with RetryAck");
  if (float_results < 30 || cas_results < 5 || !float_far)
    b.env.error("test: cover not reached: %d float results, %d CAS results, %d far float atomics", float_results, cas_results,
                float_far);
  run.finish({granule});
}, false, 200000);

// RESERVED CODES AND A WRONG PORT ON ONE STREAM
// Slices 1 to 3 send atomics with the reserved codes 13, 14 and 15 and slice
// 4 a WriteBackFull of a granule that slice 6 owns, all on stream 9, with a
// system release on stream 9 from slice 0 after them, and in a second round
// in the same cycle. Each error is answered SRSP_ERROR and is no write, so
// the release must complete. A float add on stream 9 and a release behind it
// follow.
static TestRegistration atomic_reserved_release("atomic_reserved_release", [](Bench& b) {
  FloatRun run(b);
  constexpr int STREAM = 9;
  u64 granule = granule_on(6, 132);
  for (int round = 0; round < 2; round++) {
    u64 begin = b.env.cycle;
    SReq flit;
    flit.op = SREQ_ATOMIC;
    flit.asize = 1;
    flit.stream = STREAM;
    flit.data[0] = f64(1.0);
    for (int code = 13; code <= 15; code++) {
      flit.txn = 200 + 4 * round + code - 13;
      flit.aop = code;
      flit.addr = (granule << 6) | u64(8 * (code - 13));
      b.slices[code - 12]->raw_request(flit, false);
    }
    SReq writeback;
    writeback.op = SREQ_WRITEBACK;
    writeback.txn = 210 + round;
    writeback.addr = granule << 6;
    writeback.stream = STREAM;
    for (int w = 0; w < BEAT_WORDS; w++) writeback.data[w] = 0xC0FFEE0000000000ull + u64(w);
    b.slices[4]->raw_request(writeback, true);
    if (round == 0) run.wait([&] { return b.env.cycle > begin + 2; }, 10, "writeback beats");
    if (!b.slices[0]->fence(STREAM, RELEASE, SYSTEM)) b.env.error("test: slice 0 could not queue the release");
    auto count = [&](int op) {
      int found = 0;
      for (const FloatTap::Response& rsp : run.tap.responses) found += rsp.op == op && rsp.cycle >= begin;
      return found;
    };
    run.wait([&] { return count(SRSP_ERROR) == 4 && count(SRSP_FENCE) == 1; }, 2000, "four errors and the release");
    printf("round %d: %d SRSP_ERROR, release completed %s\n", round, count(SRSP_ERROR), count(SRSP_FENCE) ? "yes" : "no");
  }
  u64 begin = b.env.cycle;
  if (!b.slices[1]->atomic(granule << 6, AOP_FADD, 1, f64(1.0), 0, 0, STREAM)) b.env.error("test: float add refused");
  if (!b.slices[0]->fence(STREAM, RELEASE, SYSTEM)) b.env.error("test: slice 0 could not queue the release");
  run.wait([&] {
    for (const FloatTap::Response& rsp : run.tap.responses)
      if (rsp.op == SRSP_FENCE && rsp.cycle >= begin) return true;
    return false;
  }, 2000, "release behind a float add");
  run.finish({granule});
});

}  // namespace tb
