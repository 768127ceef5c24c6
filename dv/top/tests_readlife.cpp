#include <cinttypes>
#include <memory>

#include "atomic.h"
#include "tests.h"

namespace tb {
namespace {

void inject_ue(Bench& b, u64 region, int way) { inject_error(b, region, way, 0, 0x11); }

// PORT RECORD OF ONE GRANULE
struct GranuleWatch {
  int slice = 0;
  u64 granule = 0;
  long fill_offered = -1;   // first cycle SRSP_DATA or SRSP_COMP was valid
  long fill_accepted = -1;  // last flit taken
  long first_message = -1;
  int messages = 0;
  int recalls = 0;
  long comp_ack = -1;
  int snoop_data = 0;       // SnpRespData beats, of any granule
  int fills = 0;
};

void watch_granule(Bench& b, GranuleWatch& watch) {
  auto previous = b.monitor;
  b.monitor = [&b, &watch, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    long now = long(b.env.cycle);
    int slice = watch.slice;
    bool fill = out.srsp_valid[slice] && (out.srsp[slice].op == SRSP_DATA || out.srsp[slice].op == SRSP_COMP);
    if (fill && watch.fill_offered < 0) watch.fill_offered = now;
    if (fill && in.srsp_ready[slice] && out.srsp[slice].last) {
      watch.fill_accepted = now;
      watch.fills++;
    }
    if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].granule == watch.granule) {
      if (watch.first_message < 0) watch.first_message = now;
      watch.messages++;
      watch.recalls += out.ssnp[slice].op == SSNP_RECALL;
    }
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_COMP_ACK && watch.comp_ack < 0 && watch.fill_offered >= 0)
      watch.comp_ack = now;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA) watch.snoop_data++;
  };
}

// FILL HELD AT THE SLICE
// Slice 0 reads A shared and takes no response for the given number of
// cycles once the fill is at its port. A CPU store to A follows, so the home
// snoops A as soon as CompAck has left. With an uncorrectable error injected
// into A's region, the region's recall meets the same fill. Neither message
// for A may reach the slice before the fill has been taken.
void held_fill(Bench& b, int hold, bool ue) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // the slice holds its response channel, against the bound's assumptions
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  u64 region = region_number(ue ? 77 : 76);
  u64 granule = granule_in(region, 0, 0);
  Slice& slice = *b.slices[0];
  GranuleWatch watch;
  watch.granule = granule;
  watch_granule(b, watch);

  slice.cfg.srsp_ready_prob = 0;
  issue(b, 0, SREQ_READ_SHARED, granule);
  b.run_until([&] { return watch.fill_offered >= 0; }, 2000, "fill of A at port 0");
  b.run(20);
  if (ue) inject_ue(b, region, 0);
  b.home.cpu_request(0, Home::CPU_WRITE, granule);
  b.run(hold);
  if (watch.fill_accepted >= 0) b.env.error("test: fill of A taken while port 0 held its response channel");
  if (watch.first_message >= 0)
    b.env.error("test: message for A reached slice 0 in cycle %ld while its fill waited since cycle %ld", watch.first_message,
                watch.fill_offered);
  long released = long(b.env.cycle);
  slice.cfg.srsp_ready_prob = 1;
  settle(b, 20000);

  printf("fill offered %ld, CompAck %ld, fill released %ld, taken %ld, first message for A %ld (%d messages, %d recalls)\n",
         watch.fill_offered, watch.comp_ack, released, watch.fill_accepted, watch.first_message, watch.messages,
         watch.recalls);
  if (watch.fill_accepted < released) b.env.error("test: fill of A not taken after the port was released");
  if (watch.messages < 1) b.env.error("test: no message for A reached slice 0 after its fill");
  if (watch.snoop_data) b.env.error("test: %d SnpRespData beats, although slice 0 held A clean", watch.snoop_data);
  expect_state(b, 0, granule, GS_I);
  if (hold > 4096 && irq_raw_bit(b, reg::SNP_TMO)) b.env.error("test: snoop or recall timeout while the snoop was held on the fill");
  if (ue) {
    if (!irq_raw_bit(b, reg::DIR_UE) || !irq_raw_bit(b, reg::UE_DONE)) b.env.error("test: IRQ_RAW lacks DIR_UE or UE_DONE");
    if (watch.recalls != 1) b.env.error("test: %d recall messages for A, expected 1", watch.recalls);
  }
  b.flush_and_check();
}

}  // namespace

// SHARED STEPS
// Two mask bits in the state codeword make an uncorrectable error, one a correctable one.
void inject_error(Bench& b, u64 region, int way, int codeword, u64 mask) {
  b.apb_write(reg::INJ_MASK0, u32(mask));
  b.apb_write(reg::INJ_MASK1, u32(mask >> 32));
  b.apb_write(reg::INJ_MASK2, 0);
  u32 ctrl = u32(dslice_of_region(region)) << 4 | u32(set_of_region(region)) << 8 | u32(way) << 16 | u32(codeword) << 20;
  b.apb_write(reg::INJ_CTRL, ctrl | 1);
  for (int poll = 0; poll < 200; poll++)
    if (!(b.apb_read(reg::INJ_CTRL) & 1)) return;
  b.env.error("test: INJ_CTRL.ARM still set 400 cycles after the injection was armed");
}

bool irq_raw_bit(Bench& b, int bit) { return (b.apb_read(reg::IRQ_RAW) >> bit) & 1; }

// READ LIFETIME: FILL HELD, SNOOP WAITS
static TestRegistration model_cex_9("model_cex_9", [](Bench& b) { held_fill(b, 300, false); });
static TestRegistration review_held_fill_snoop_timer("review_held_fill_snoop_timer", [](Bench& b) {
  held_fill(b, 5000, false);
}, false, 60000);
static TestRegistration review_ue_held_fill_snoop("review_ue_held_fill_snoop", [](Bench& b) { held_fill(b, 300, true); });

// ATOMIC RESULT WAITING AT ITS PORT
// Slice 0 takes no response while its atomic result for A is at the port, and
// A's region is recalled in full for an uncorrectable error. SRSP_ATOMIC holds
// no message, so the recall message for A goes out and the recovery ends while
// the result still waits.
static TestRegistration review_atomic_result_recall("review_atomic_result_recall", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  b.ref.cfg.snoop_bound = 0;
  u64 region = region_number(78);
  u64 granule = granule_in(region, 0, 2);
  issue(b, 1, SREQ_READ_SHARED, granule_in(region, 1, 0));
  settle(b);
  GranuleWatch watch;
  watch.granule = granule;
  watch_granule(b, watch);
  long result_offered = -1, result_taken = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.srsp_valid[0] && out.srsp[0].op == SRSP_ATOMIC) {
      if (result_offered < 0) result_offered = long(b.env.cycle);
      if (in.srsp_ready[0] && result_taken < 0) result_taken = long(b.env.cycle);
    }
  };

  Slice& slice = *b.slices[0];
  slice.cfg.srsp_ready_prob = 0;
  if (!slice.atomic(granule << 6, AOP_ADD, 1, 5)) b.env.error("test: atomic to A refused");
  b.run_until([&] { return result_offered >= 0; }, 3000, "SRSP_ATOMIC at port 0");
  inject_ue(b, region, 0);
  bool done = b.run_until([&] { return irq_raw_bit(b, reg::UE_DONE); }, 4000, "UE_DONE while the atomic result waits");
  if (result_taken >= 0) b.env.error("test: atomic result taken while port 0 held its response channel");
  if (watch.recalls != 1) b.env.error("test: %d recall messages for A while its atomic result waited, expected 1", watch.recalls);
  printf("atomic result offered %ld, recall message for A %ld, UE_DONE %s\n", result_offered, watch.first_message,
         done ? "seen" : "not seen");
  slice.cfg.srsp_ready_prob = 1;
  settle(b, 20000);
  if (slice.atomic_results != 1) b.env.error("test: %d atomic results, expected 1", slice.atomic_results);
  b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
  settle(b, 20000);
  b.flush_and_check();
});

// READ TIMER AGAINST SPLIT BEATS
// TRK_TIMEOUT 7 fires 96 to 128 cycles after TXREQ. Beat 0 of the CompData
// arrives before that window and beat 1 after it. The timer stops at beat 0,
// so the read completes normally with one SRSP_DATA and nothing timed out.
static TestRegistration review_timeout_first_beat("review_timeout_first_beat", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;
  b.apb_write(reg::TRK_TIMEOUT, 7);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.beat_swap_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  b.home.cfg.latency = 72;
  b.home.cfg.second_beat_delay = 60;
  u64 granule = granule_on(0, 79);
  long sent = -1, beat0 = -1, beat1 = -1;
  int fills = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    long now = long(b.env.cycle);
    if (out.txreq_valid && granule_of(out.txreq.addr) == granule && sent < 0) sent = now;
    if (in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA) (in.rxdat.beat ? beat1 : beat0) = now;
    if (out.srsp_valid[0] && in.srsp_ready[0] && out.srsp[0].op == SRSP_DATA && out.srsp[0].last) fills++;
  };
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b, 5000);
  printf("ReadShared in cycle %ld, CompData beat 0 after %ld cycles and beat 1 after %ld\n", sent, beat0 - sent,
         beat1 - sent);
  if (sent < 0 || beat0 - sent > 94 || beat1 - sent < 130)
    b.env.error("test: stimulus missed, beats %ld and %ld cycles after TXREQ, wanted at most 94 and at least 130",
                beat0 - sent, beat1 - sent);
  if (fills != 1) b.env.error("test: %d SRSP_DATA for the read, expected 1", fills);
  expect_state(b, 0, granule, GS_S);
  if (irq_raw_bit(b, reg::TRK_TMO)) b.env.error("test: tracker timeout although CompData beat 0 arrived before the window");
  b.home.cfg.second_beat_delay = 0;
  b.apb_write(reg::TRK_TIMEOUT, 0x100);
  b.flush_and_check();
});

}  // namespace tb
