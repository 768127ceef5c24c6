#include "tests.h"

#include "atomic.h"
#include "error_log.h"

#include <cinttypes>
#include <memory>
#include <set>

namespace tb {

static ErrorEvent directory_event(int type, u64 region, int way, int codeword) {
  ErrorEvent event;
  event.type = type;
  event.unit = UNIT_DIR;
  event.instance = dslice_of_region(region);
  event.addr = region << 11;
  event.syndrome_known = false;
  event.set = set_of_region(region);
  event.way = way;
  event.codeword = codeword;
  return event;
}

// HELPERS
static bool same_set(u64 region, u64 other) {
  return set_of_region(region) == set_of_region(other) && dslice_of_region(region) == dslice_of_region(other);
}

// Regions for background traffic, none in the directory set of any excluded region
static std::vector<u64> regions_apart(int first, int count, const std::vector<u64>& excluded) {
  std::vector<u64> regions;
  for (int number = first; int(regions.size()) < count; number++) {
    u64 region = region_number(number);
    bool clash = false;
    for (u64 other : excluded) clash = clash || same_set(region, other);
    if (!clash) regions.push_back(region);
  }
  return regions;
}

// The read load of the Performance targets section, on the given regions
static void read_load(Bench& b, const std::vector<u64>& regions, int capacity) {
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.beat_swap_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    s.cfg.pool.clear();
    for (u64 region : regions)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 1;
    s.cfg.unique_prob = 0;
    s.cfg.upgrade_prob = 0;
    s.cfg.drop_prob = 0;
    s.cfg.capacity = capacity;
    s.cfg.evict_oldest = 1;
    s.cfg.sequential = true;
  }
}

// Random reads, upgrades, stores, writebacks and CPU traffic on the given
// regions. A test whose slices hold granules elsewhere raises the capacity, so
// that no slice evicts them to make room.
static void random_load(Bench& b, const std::vector<u64>& regions, double cpu, int capacity = 0) {
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    s.cfg.pool.clear();
    for (u64 region : regions)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 0.25;
    s.cfg.store_prob = 0.15;
    s.cfg.capacity = capacity ? capacity : 6 + slice;
  }
  b.home.cfg.cpu_pool.clear();
  for (u64 region : regions)
    for (int index = 0; index < 32; index += 3) b.home.cfg.cpu_pool.push_back((region << 5) | u64(index));
  b.home.cfg.cpu_prob = cpu;
}

static u32 inject_ctrl(u64 region, int way, int codeword) {
  return u32(dslice_of_region(region)) << 4 | u32(set_of_region(region)) << 8 | u32(way) << 16 | u32(codeword) << 20;
}

// Programs the mask and arms one injection, then waits for ARM to clear
static bool inject(Bench& b, u64 region, int way, int codeword, u64 mask_low, u32 mask_high = 0) {
  b.apb_write(REG_INJ_MASK0, u32(mask_low));
  b.apb_write(REG_INJ_MASK1, u32(mask_low >> 32));
  b.apb_write(REG_INJ_MASK2, mask_high);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(region, way, codeword) | 1);
  for (int poll = 0; poll < 500; poll++)
    if (!(b.apb_read(REG_INJ_CTRL) & 1)) return true;
  b.env.error("test: INJ_CTRL.ARM still set 1,000 cycles after the injection was armed");
  return false;
}

// Cycle in which o_irq is first high from now on, or -1
static long wait_irq(Bench& b, int limit, const char* what) {
  long seen = -1;
  b.run_until([&] {
    if (b.out.irq && b.env.cycle > 0) seen = long(b.env.cycle) - 1;
    return seen >= 0;
  }, limit, what);
  return seen;
}

// An APB write that returns the harness cycle of its access phase
static u64 apb_write_cycle(Bench& b, u32 addr, u32 data) {
  u64 access = 0;
  auto watch = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (watch) watch(in, out);
    if (in.psel && in.penable && in.pwrite && out.pready) access = b.env.cycle;
  };
  b.apb_write(addr, data);
  b.monitor = watch;
  return access;
}

// Slice responses of one port seen by a test, with their cycles
struct ResponseTap {
  std::vector<SRsp> responses;
  std::vector<int> slice;
  std::vector<u64> cycle;
};

static void tap_responses(Bench& b, ResponseTap& record) {
  auto previous = b.monitor;
  b.monitor = [&b, &record, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (out.srsp_valid[slice] && in.srsp_ready[slice]) {
        record.responses.push_back(out.srsp[slice]);
        record.slice.push_back(slice);
        record.cycle.push_back(b.env.cycle);
      }
  };
}

static int recalls_of(const Tap& record, u64 region, std::vector<int>* per_slice = nullptr) {
  int count = 0;
  for (size_t index = 0; index < record.messages.size(); index++)
    if (record.messages[index].op == SSNP_RECALL && region_of(record.messages[index].granule) == region) {
      count++;
      if (per_slice) (*per_slice)[record.message_slice[index]]++;
    }
  return count;
}

// REGISTERS
struct RegReset {
  u32 offset;
  u32 value;
  const char* name;
};

static const RegReset reset_values[] = {
    {0x000, 0x00525046, "ID"},          {0x004, 0x00010001, "VERSION"},        {0x008, 0x90204048, "HWCFG"},
    {0x010, 0x00000001, "STATUS"},      {0x020, 0x00001000, "CONFIG"},         {0x024, 0x00000400, "SCRUB_INTERVAL"},
    {0x028, 0x00000100, "TRK_TIMEOUT"}, {0x02C, 0x00000100, "SNP_TIMEOUT"},    {0x040, 0x00000000, "IRQ_STATUS"},
    {0x044, 0x000003DA, "IRQ_ENABLE"},  {0x048, 0x00000000, "IRQ_RAW"},        {0x050, 0x00000000, "ERR_INFO"},
    {0x054, 0x00000000, "ERR_ADDR_LO"}, {0x058, 0x00000000, "ERR_ADDR_HI"},    {0x05C, 0x00000000, "ERR_SYNDROME"},
    {0x080, 0x00000000, "CNT_DIR_CE"},  {0x084, 0x00000000, "CNT_DIR_UE"},     {0x088, 0x00000000, "CNT_PARITY"},
    {0x08C, 0x00000000, "CNT_POISON"},  {0x090, 0x00000000, "CNT_TIMEOUT"},    {0x094, 0x00000000, "CNT_PROTOCOL"},
    {0x0A0, 0x00000000, "PERF_SNP_DIR"}, {0x0A4, 0x00000000, "PERF_SNP_FWD"},  {0x0A8, 0x00000000, "PERF_RECALL"},
    {0x0AC, 0x00000000, "PERF_READ"},   {0x0B0, 0x00000000, "PERF_WRITEBACK"}, {0x0B4, 0x00000000, "PERF_ATOMIC_NEAR"},
    {0x0B8, 0x00000000, "PERF_ATOMIC_FAR"}, {0x0C0, 0x00000000, "INJ_CTRL"},   {0x0C4, 0x00000000, "INJ_MASK0"},
    {0x0C8, 0x00000000, "INJ_MASK1"},   {0x0CC, 0x00000000, "INJ_MASK2"},      {0x0FC, 0x00000000, "CNT_CTRL"},
};

static bool mapped(u32 addr) {
  for (const RegReset& reg : reset_values)
    if (reg.offset == addr) return true;
  return false;
}

// Every register at its reset value, except PERF_READ after reads since the reset
static void check_reset_values(Bench& b, const char* when, u32 reads = 0) {
  for (const RegReset& reg : reset_values) {
    bool error = true;
    u32 value = b.apb_read(reg.offset, &error);
    u32 expected = reg.offset == REG_PERF_READ ? reads : reg.value;
    if (error || value != expected)
      b.env.error("test: %s: %s reads %08x slverr %d, expected %08x", when, reg.name, value, error, expected);
  }
}

// Writable fields, restored after the test. INJ_CTRL is written with ARM clear.
struct RegField {
  u32 offset;
  u32 mask;
  u32 fixed;  // bits that read 1 whatever is written
};

static const RegField writable[] = {
    {0x020, 0x0000FF03, 0},   {0x024, 0x00FFFFFF, 0}, {0x028, 0x0000FFFF, 0}, {0x02C, 0x0000FFFF, 0},
    {0x044, 0x000003F7, 0x8}, {0x0C0, 0x00377F30, 0}, {0x0C4, 0xFFFFFFFF, 0}, {0x0C8, 0xFFFFFFFF, 0},
    {0x0CC, 0x000000FF, 0},
};

static void apb_timing(Bench& b, u32 addr, bool write) {
  // pready must rise in the first access cycle, so the transfer takes two cycles.
  int phase = 0, ready_phase = -1;
  auto previous = b.pre_drive;
  auto watch = b.monitor;
  b.pre_drive = [&](AgentIn& in) {
    in.psel = true;
    in.penable = phase > 0;
    in.pwrite = write;
    in.paddr = addr;
    in.pwdata = 0;
    in.pstrb = 0;
    in.pprot = 7;
  };
  b.monitor = [&](const AgentIn&, const AgentOut& out) {
    if (phase > 0 && out.pready && ready_phase < 0) ready_phase = phase;
    if (phase == 0 && out.pready) b.env.error("test: pready high in the setup phase of %03x", addr);
  };
  for (; phase < 4 && ready_phase < 0; phase++) b.cycle();
  b.pre_drive = previous;
  b.monitor = watch;
  if (ready_phase != 1) b.env.error("test: APB %s of %03x took %d access cycles, expected 1", write ? "write" : "read", addr, ready_phase);
}

// A read returns the value of the cycle before its access phase: the setup
// phase of a CONFIG read is also the access phase of a write to it.
static void read_sees_previous_cycle(Bench& b) {
  int phase = 0;
  u32 read = 0;
  auto previous = b.pre_drive;
  auto watch = b.monitor;
  b.pre_drive = [&](AgentIn& in) {
    in.psel = true;
    in.penable = phase == 1 || phase == 3;
    in.pwrite = phase < 2;
    in.paddr = REG_CONFIG;
    in.pwdata = 0x00002001;
    in.pstrb = 15;
  };
  b.monitor = [&](const AgentIn&, const AgentOut& out) {
    if (phase == 3 && out.pready) read = out.prdata;
  };
  for (phase = 0; phase < 4; phase++) b.cycle();
  b.pre_drive = previous;
  b.monitor = watch;
  if (read != 0x00002001) b.env.error("test: CONFIG read right after its write gave %08x, expected 00002001", read);
  b.apb_write(REG_CONFIG, 0x00001000);
}

// Cycles in service with o_irq high, and the first of them with its APB address
struct IrqWatch {
  int cycles = 0;
  long first = -1;
  u32 paddr = 0;
};

static void watch_irq(Bench& b, IrqWatch& watch) {
  auto previous = b.monitor;
  b.monitor = [&b, &watch, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!out.irq || !b.in_service()) return;
    if (watch.first < 0) {
      watch.first = long(b.env.cycle);
      watch.paddr = in.paddr;
    }
    watch.cycles++;
  };
}

static TestRegistration apb_registers("apb_registers", [](Bench& b) {
  start(b);
  IrqWatch irq;
  watch_irq(b, irq);
  check_reset_values(b, "after reset");
  for (const RegReset& reg : reset_values) {
    apb_timing(b, reg.offset, false);
    if (reg.offset != REG_INJ_CTRL && reg.offset != REG_CNT_CTRL && reg.offset != REG_IRQ_STATUS && reg.offset != REG_ERR_INFO)
      apb_timing(b, reg.offset, true);
  }
  read_sees_previous_cycle(b);

  // Unmapped and misaligned addresses
  std::vector<u32> unmapped;
  for (u32 addr = 0; addr < 0x100; addr += 4)
    if (!mapped(addr)) unmapped.push_back(addr);
  for (u32 addr : {0x100u, 0x104u, 0x800u, 0xFFCu, 0x1000u - 4u}) unmapped.push_back(addr);
  for (const RegReset& reg : reset_values)
    for (u32 offset : {1u, 2u, 3u}) unmapped.push_back(reg.offset + offset);
  for (u32 addr : unmapped) {
    bool error = false;
    u32 value = b.apb_read(addr, &error);
    if (!error || value) b.env.error("test: read of unmapped %03x gave %08x slverr %d", addr, value, error);
    b.apb_write(addr, (addr & 3) ? 0x00FF0003u : 0xFFFFFFFFu, 15, &error);
    if (!error) b.env.error("test: write of unmapped %03x without slverr", addr);
  }
  // The misaligned writes above touched neither the registers next to them nor INJ_CTRL.ARM.
  check_reset_values(b, "after writes to unmapped addresses");

  // Read-only registers and fields ignore writes without an error
  for (const RegReset& reg : reset_values) {
    bool is_ro = true;
    for (const RegField& field : writable) is_ro = is_ro && field.offset != reg.offset;
    if (!is_ro || reg.offset == REG_INJ_CTRL || reg.offset == REG_CNT_CTRL || reg.offset == REG_IRQ_STATUS) continue;
    bool error = true;
    u32 before = b.apb_read(reg.offset);
    u32 data = reg.offset == REG_ERR_INFO ? 0xFFFFFFFEu : ~before;
    b.apb_write(reg.offset, data, 15, &error);
    u32 after = b.apb_read(reg.offset);
    if (error || after != before) b.env.error("test: write to read-only %s changed it to %08x or gave slverr", reg.name, after);
  }

  // Writable fields with every strobe pattern, reserved bits zero
  for (const RegField& reg : writable) {
    u32 original = b.apb_read(reg.offset);
    for (u32 strobes : {15u, 1u, 2u, 4u, 8u, 5u, 10u, 0u}) {
      u32 pattern = 0xA5C3F00Fu ^ (strobes * 0x01010101u);
      if (reg.offset == REG_INJ_CTRL) pattern &= ~1u;
      u32 before = b.apb_read(reg.offset);
      b.apb_write(reg.offset, pattern, strobes);
      u32 lanes = 0;
      for (int lane = 0; lane < 4; lane++)
        if ((strobes >> lane) & 1) lanes |= 0xFFu << (8 * lane);
      u32 expected = (((before & ~lanes) | (pattern & lanes)) & reg.mask) | reg.fixed;
      u32 value = b.apb_read(reg.offset);
      if (value != expected)
        b.env.error("test: register %03x after write %08x strobes %x reads %08x, expected %08x", reg.offset, pattern,
                    strobes, value, expected);
    }
    b.apb_write(reg.offset, 0xFFFFFFFEu);
    u32 ones = b.apb_read(reg.offset);
    if (ones & ~(reg.mask | reg.fixed)) b.env.error("test: register %03x reads %08x, reserved bits set", reg.offset, ones);
    b.apb_write(reg.offset, original);
  }

  // W1S: CNT_CTRL reads zero, and ARM clears after an injection into both tag
  // copies of way 0 of set 0. The mask is zero, so nothing is corrupted.
  b.apb_write(REG_CNT_CTRL, 0xFFFFFFFF);
  if (b.apb_read(REG_CNT_CTRL) != 0) b.env.error("test: CNT_CTRL does not read zero after a write");
  b.apb_write(REG_INJ_MASK0, 0);
  b.apb_write(REG_INJ_MASK1, 0);
  b.apb_write(REG_INJ_MASK2, 0);
  b.apb_write(REG_INJ_CTRL, 0x00300001);
  u32 ctrl = b.apb_read(REG_INJ_CTRL);
  for (int poll = 0; poll < 500 && (ctrl & 1); poll++) ctrl = b.apb_read(REG_INJ_CTRL);
  if (ctrl != 0x00300000) b.env.error("test: INJ_CTRL with CODEWORD 3 and ARM reads %08x 1,000 cycles on, expected 00300000", ctrl);
  b.apb_write(REG_INJ_CTRL, 0);

  // IRQ_ENABLE.FATAL stays 1
  b.apb_write(REG_IRQ_ENABLE, 0);
  if (b.apb_read(REG_IRQ_ENABLE) != 0x8) b.env.error("test: IRQ_ENABLE after writing 0 reads %08x", b.apb_read(REG_IRQ_ENABLE));
  b.apb_write(REG_IRQ_ENABLE, ENABLE_RESET);
  check_reset_values(b, "after the register walk");
  if (irq.cycles)
    b.env.error("test: o_irq was high in %d cycles with no error event, first in cycle %ld with the APB at %03x", irq.cycles,
                irq.first, irq.paddr);
  b.flush_and_check();
});

// Slice protocol errors read back through the whole error register set: the
// capture, OVERFLOW, the rearm by VALID, the interrupt timing against the
// enable and clear writes, and the counter clears.
static TestRegistration ras_first_error("ras_first_error", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;   // reserved opcodes are expected to get SRSP_ERROR
  ErrorLog log;
  log.check(b, "after reset");
  IrqWatch irq;
  watch_irq(b, irq);

  // Reserved opcode from slice 5, while PROTOCOL is not enabled
  b.apb_write(REG_IRQ_ENABLE, ENABLE_RESET & ~(1u << IRQ_PROTOCOL));
  log.enable = ENABLE_RESET & ~(1u << IRQ_PROTOCOL);
  SReq reserved;
  reserved.op = SREQ_RESERVED;
  reserved.txn = 200;
  reserved.addr = granule_on(5, 64) << 6;
  b.slices[5]->raw_request(reserved, false);
  settle(b);
  if (irq.cycles) b.env.error("test: o_irq high with PROTOCOL pending but not enabled");
  ErrorEvent protocol;
  protocol.type = ERR_PROTOCOL;
  protocol.unit = UNIT_XBAR;
  protocol.instance = 5;
  protocol.syndrome = 2;
  protocol.check_addr = false;
  log.log(protocol);
  log.check(b, "reserved opcode");

  // o_irq follows IRQ_STATUS one cycle late, from a register
  u64 access = apb_write_cycle(b, REG_IRQ_ENABLE, ENABLE_RESET);
  log.enable = ENABLE_RESET;
  b.cycle();
  bool early = b.out.irq;
  b.cycle();
  if (early || !b.out.irq)
    b.env.error("test: after IRQ_ENABLE written in access cycle %" PRIu64 ", o_irq is %d then %d, expected 0 then 1", access,
                early, b.out.irq);

  // A second event only sets OVERFLOW: a ReadShared on a port that does not own the granule
  u64 foreign = granule_on(4, 65);
  SReq wrong_port;
  wrong_port.op = SREQ_READ_SHARED;
  wrong_port.txn = 201;
  wrong_port.addr = foreign << 6;
  b.slices[2]->raw_request(wrong_port, false);
  settle(b);
  ErrorEvent port;
  port.type = ERR_PROTOCOL;
  port.unit = UNIT_XBAR;
  port.instance = 2;
  port.syndrome = 1;
  port.addr = foreign << 6;
  log.log(port);
  log.check(b, "wrong port after a capture");

  // VALID W1C rearms the capture, and IRQ_STATUS W1C clears IRQ_RAW. The
  // clear of o_irq shows one cycle after IRQ_STATUS drops.
  b.apb_write(REG_ERR_INFO, 0xFFFFFFFF);
  log.clear_capture();
  access = apb_write_cycle(b, REG_IRQ_STATUS, 1u << IRQ_PROTOCOL);
  log.clear_irq(1u << IRQ_PROTOCOL);
  b.cycle();
  bool late = b.out.irq;
  b.cycle();
  if (!late || b.out.irq)
    b.env.error("test: after IRQ_STATUS cleared in access cycle %" PRIu64 ", o_irq is %d then %d, expected 1 then 0", access,
                late, b.out.irq);
  log.check(b, "after clearing the capture");
  b.slices[2]->raw_request(wrong_port, false);
  settle(b);
  log.log(port);
  log.check(b, "wrong port captured again");
  b.apb_write(REG_ERR_INFO, 1);
  log.clear_capture();
  b.apb_write(REG_IRQ_STATUS, 0x3FF);
  log.clear_irq(0x3FF);

  // IRQ_STATUS W1C clears a raw bit whatever its enable
  b.slices[2]->raw_request(wrong_port, false);
  settle(b);
  log.log(port);
  b.apb_write(REG_IRQ_ENABLE, 0);
  log.enable = 0;
  b.apb_write(REG_IRQ_STATUS, 1u << IRQ_PROTOCOL);
  log.clear_irq(1u << IRQ_PROTOCOL);
  log.check(b, "after clearing a disabled bit");

  // Counter clears: bit 0 the error counters only, bit 1 the performance counters only
  issue(b, 1, SREQ_READ_SHARED, granule_on(1, 66));
  settle(b);
  u32 reads = b.apb_read(REG_PERF_READ);
  if (reads != 1) b.env.error("test: PERF_READ reads %u after one ReadShared", reads);
  b.apb_write(REG_CNT_CTRL, 1);
  log.clear_counters(1);
  log.check(b, "after CNT_CTRL bit 0");
  if (b.apb_read(REG_PERF_READ) != reads) b.env.error("test: CNT_CTRL bit 0 cleared PERF_READ");
  b.apb_write(REG_CNT_CTRL, 2);
  if (b.apb_read(REG_PERF_READ) != 0) b.env.error("test: CNT_CTRL bit 1 did not clear PERF_READ");
  log.check(b, "after CNT_CTRL bit 1");

  b.reset(2);
  start(b);
  check_reset_values(b, "after the reset");
  issue(b, 3, SREQ_READ_SHARED, granule_on(3, 68));
  settle(b);
  b.flush_and_check();
});

// Fabric events read back through the error registers: an unexpected Comp
// naming tracker 70, a data parity error together with poison in one RXDAT
// flit, and the header parity error that makes the agent fatal.
static TestRegistration ras_error_sources("ras_error_sources", [](Bench& b) {
  start(b);
  ErrorLog log;

  // Unexpected home response
  FRxRsp stray;
  stray.op = FRXRSP_COMP;
  stray.txn = 70;
  b.home.raw_response(stray);
  b.run(60);
  ErrorEvent unexpected;
  unexpected.type = ERR_UNEXPECTED;
  unexpected.unit = UNIT_FABRIC;
  unexpected.syndrome = 70u | u32(FRXRSP_COMP) << 8 | 1u << 12;
  log.log(unexpected);
  log.check(b, "unexpected Comp");
  b.apb_write(REG_ERR_INFO, 1);
  log.clear_capture();

  // One RXDAT flit with a data parity error in word 0 and poison in word 1:
  // types 9 and 10 in one cycle, so type 9 is captured.
  u64 granule = granule_on(1, 66);
  b.home.corrupt_next(2, false);
  b.home.poison_next_compdata(0x20);
  issue(b, 1, SREQ_READ_SHARED, granule);
  settle(b);
  ErrorEvent parity;
  parity.type = ERR_DATA_PARITY;
  parity.unit = UNIT_FABRIC;
  parity.addr = granule << 6;
  parity.syndrome = 0x1;
  ErrorEvent poison;
  poison.type = ERR_POISON;
  poison.unit = UNIT_FABRIC;
  poison.addr = granule << 6;
  poison.syndrome = 0x2;
  log.log({poison, parity});
  b.run(32);
  log.overflow = b.apb_read(REG_ERR_INFO) & 2;  // not specified for the losing event of the cycle
  log.check(b, "data parity and poison in one flit");

  // Fatal header parity error on RXSNP, with every enable off except FATAL
  b.apb_write(REG_ERR_INFO, 1);
  log.clear_capture();
  b.apb_write(REG_IRQ_ENABLE, 0);
  log.enable = 0;
  b.apb_write(REG_IRQ_STATUS, 0x3FF);
  log.clear_irq(0x3FF);
  b.ref.cfg.snoop_bound = 0;  // RX header parity error
  b.home.corrupt_next(0, true);
  b.home.raw_snoop(FSNP_SHARED, granule_on(4, 67));
  b.run(100);
  ErrorEvent header;
  header.type = ERR_HDR_PARITY;
  header.unit = UNIT_FABRIC;
  header.syndrome = 0;
  log.log(header);
  log.check(b, "header parity on RXSNP");
  if (!b.out.irq) b.env.error("test: o_irq low with FATAL pending and every other enable off");
  b.apb_write(REG_IRQ_STATUS, 0x3FF);
  log.clear_irq(0x3FF);
  log.check(b, "after clearing IRQ_STATUS with FATAL set");

  b.reset(2);
  start(b);
  check_reset_values(b, "after the reset that follows the fatal error");
  issue(b, 3, SREQ_READ_SHARED, granule_on(3, 68));
  settle(b);
  b.flush_and_check();
}, true);

// Protocol errors on all eight ports in one cycle: the lowest port is captured.
// The ports show only the transfers, so the eight events are taken to be of
// one cycle when the eight transfers are.
static TestRegistration ras_error_priority("ras_error_priority", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  std::vector<long> transfers(NUM_SLICES, -1);
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && transfers[slice] < 0) transfers[slice] = long(b.env.cycle);
  };
  for (int slice = NUM_SLICES - 1; slice >= 0; slice--) {
    SReq reserved;
    reserved.op = SREQ_RESERVED;
    reserved.txn = 220;
    b.slices[slice]->raw_request(reserved, false);
  }
  settle(b);
  b.monitor = previous;
  for (int slice = 1; slice < NUM_SLICES; slice++)
    if (transfers[slice] != transfers[0])
      b.env.error("test: the eight requests did not transfer in one cycle (port %d in %ld, port 0 in %ld)", slice,
                  transfers[slice], transfers[0]);
  ErrorLog log;
  std::vector<ErrorEvent> events;
  for (int slice = NUM_SLICES - 1; slice >= 0; slice--) {
    ErrorEvent event;
    event.type = ERR_PROTOCOL;
    event.unit = UNIT_XBAR;
    event.instance = slice;
    event.syndrome = 2;
    event.check_addr = false;
    events.push_back(event);
  }
  log.log(events);
  // OVERFLOW is left open for the other events of the capture's cycle, so it
  // is read rather than predicted.
  b.run(200);
  log.overflow = b.apb_read(REG_ERR_INFO) & 2;
  log.check(b, "eight protocol errors in one cycle");
  b.flush_and_check();
});

// The performance counters against the transfers seen at the ports
static TestRegistration ras_perf_counters("ras_perf_counters", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  int reads = 0, upgrades = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (in.sreq_valid[slice] && out.sreq_ready[slice]) {
        reads += in.sreq[slice].op <= SREQ_READ_UNIQUE;
        upgrades += in.sreq[slice].op == SREQ_CLEAN_UNIQUE;
      }
  };
  std::vector<u64> regions = conflict_regions(29, 9);
  random_load(b, {region_number(69), region_number(70), regions[0]}, 0.03);
  b.run(4000);
  b.stop_traffic();
  settle(b, 20000);
  fill_set(b, regions);
  take_victim(b, regions);
  settle(b, 20000);
  b.monitor = previous;

  int recalls = 0, snoops = 0, forwarded = 0;
  for (const SSnp& message : record.messages) {
    recalls += message.op == SSNP_RECALL;
    forwarded += message.op != SSNP_RECALL;
  }
  for (const FTxRsp& flit : record.txrsp) snoops += flit.op == FTXRSP_SNP_RESP;
  for (const FDat& flit : record.txdat) snoops += flit.op == FDAT_SNP_RESP_DATA && flit.beat == 0;
  // No Retry in this test, so every WriteBackFull flit is a first send
  int writebacks = record.count_txreq(FREQ_WRITEBACK);
  struct Expect {
    u32 addr;
    int value;
    const char* name;
  } expected[] = {
      {REG_PERF_READ, reads, "PERF_READ"},
      {REG_PERF_RECALL, recalls, "PERF_RECALL"},
      {REG_PERF_WRITEBACK, writebacks, "PERF_WRITEBACK"},
      {REG_PERF_ATOMIC_NEAR, 0, "PERF_ATOMIC_NEAR"},
      {REG_PERF_ATOMIC_FAR, 0, "PERF_ATOMIC_FAR"},
  };
  for (const Expect& counter : expected) {
    u32 value = b.apb_read(counter.addr);
    if (value != u32(counter.value)) b.env.error("test: %s reads %u, the ports show %d", counter.name, value, counter.value);
  }
  u32 direct = b.apb_read(REG_PERF_SNP_DIR), fwd = b.apb_read(REG_PERF_SNP_FWD);
  if (direct + fwd != u32(snoops)) b.env.error("test: PERF_SNP_DIR %u plus PERF_SNP_FWD %u, %d snoops answered", direct, fwd, snoops);
  if (fwd != u32(forwarded)) b.env.error("test: PERF_SNP_FWD %u with %d snoop messages sent to slices", fwd, forwarded);
  if (!reads || !recalls || !writebacks || !snoops) b.env.error("test: the traffic left a counter untested");
  printf("perf counters: %d reads, %d upgrades, %d recall messages, %d writebacks, %d snoops (%u forwarded)\n", reads,
         upgrades, recalls, writebacks, snoops, fwd);
  b.flush_and_check();
}, true, 120000);

// COUNTER CLEAR AGAINST ONE EVENT
// An error event caused by one flit, with the stimulus that sends it
struct TimedEvent {
  const char* name;
  int irq;
  std::function<void(Bench&, int)> send;  // occurrence 0 is timed, occurrence 1 follows the clear
  std::function<bool(const AgentIn&, const AgentOut&)> flit;
  std::function<ErrorEvent(int)> logged;
};

struct EventTiming {
  long lead = -1;  // cycles from the stimulus to the flit, from the first run
  long flit = -1;  // cycle of the flit in the last run
};

// Every run starts from a reset, so the flit and its event keep their cycles
// from run to run. The write's access phase is placed offset cycles after the
// flit, and the run without a write measures the lead.
static bool timed_run(Bench& b, const TimedEvent& source, EventTiming& timing, bool write, u32 addr, u32 data,
                      int offset) {
  b.reset(2);
  start(b);
  const long origin = long(b.env.cycle) + 8;
  const long target = write ? origin + timing.lead + offset : -1;
  long flit = -1, access = -1;
  auto hook = b.pre_drive;
  auto watch = b.monitor;
  b.pre_drive = [&](AgentIn& in) {
    if (hook) hook(in);
    long now = long(b.env.cycle);
    if (now != target - 1 && now != target) return;
    in.psel = true;
    in.penable = now == target;
    in.pwrite = true;
    in.paddr = addr;
    in.pwdata = data;
    in.pstrb = 15;
  };
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (watch) watch(in, out);
    if (flit < 0 && source.flit(in, out)) flit = long(b.env.cycle);
    if (in.psel && in.penable && out.pready) access = long(b.env.cycle);
  };
  for (int count = 0; count < 2000 && (flit < 0 || long(b.env.cycle) <= target); count++) {
    if (long(b.env.cycle) == origin) source.send(b, 0);
    b.cycle();
  }
  b.pre_drive = hook;
  b.monitor = watch;

  if (flit < 0) {
    b.env.error("test: %s: no flit within 2,000 cycles of the stimulus", source.name);
    return false;
  }
  if (timing.lead < 0) timing.lead = flit - origin;
  if (flit - origin != timing.lead) {
    b.env.error("test: %s: flit %ld cycles after the stimulus, %ld in the first run", source.name, flit - origin,
                timing.lead);
    return false;
  }
  if (write && access != target) {
    b.env.error("test: %s: APB write of %03x placed in cycle %ld completed in cycle %ld", source.name, addr, target,
                access);
    return false;
  }
  timing.flit = flit;
  return settle(b);
}

// The event's cycle e, counted from its flit, is the last place of a W1C of its
// IRQ_STATUS bit that leaves the IRQ_RAW bit set, because an event in the
// cycle of the clear wins. The bit must stay set up to e and clear from e+1 on.
static bool place_event(Bench& b, const TimedEvent& source, EventTiming& timing, int& event) {
  bool seen_set = false, seen_clear = false;
  int first_clear = 0;
  for (int offset = -2; offset <= 48; offset++) {
    if (!timed_run(b, source, timing, true, REG_IRQ_STATUS, 1u << source.irq, offset)) return false;
    b.run(32);
    u32 raw = b.apb_read(REG_IRQ_RAW);
    bool set = (raw >> source.irq) & 1;
    if (raw & ~(1u << source.irq))
      b.env.error("test: %s: IRQ_RAW reads %03x after a W1C %d cycles after the flit", source.name, raw, offset);
    if (set && seen_clear) {
      b.env.error("test: %s: a W1C %d cycles after the flit cleared IRQ_RAW bit %d, one %d cycles after did not",
                  source.name, first_clear, source.irq, offset);
      return false;
    }
    if (set) {
      seen_set = true;
      event = offset;
    } else if (!seen_clear) {
      seen_clear = true;
      first_clear = offset;
    }
    if (seen_clear && offset == first_clear + 2) break;
  }
  if (!seen_set) {
    b.env.error("test: %s: a W1C of IRQ_STATUS bit %d two cycles before the flit cleared the event, so e cannot be placed",
                source.name, source.irq);
    return false;
  }
  if (!seen_clear) {
    b.env.error("test: %s: IRQ_RAW bit %d survived every W1C up to 48 cycles after the flit, so e cannot be placed",
                source.name, source.irq);
    return false;
  }
  return true;
}

// CNT_CTRL written from e-2 to e+4. A clear before e leaves the event counted,
// and one in e or later leaves zero. A further event then counts once more.
static void clear_against_event(Bench& b, const TimedEvent& source) {
  EventTiming timing;
  if (!timed_run(b, source, timing, false, 0, 0, 0)) return;
  ErrorLog probe;
  probe.log(source.logged(0));
  probe.check(b, source.name);

  int event = 0;
  if (!place_event(b, source, timing, event)) return;
  printf("counter clear: %s, flit %ld cycles after the stimulus, event e %d cycles after the flit\n", source.name,
         timing.lead, event);

  for (int offset = event - 2; offset <= event + 4; offset++) {
    if (!timed_run(b, source, timing, true, REG_CNT_CTRL, 1, offset)) return;
    char when[200];
    snprintf(when, sizeof when, "%s, CNT_CTRL in cycle e%+d (%ld, e is %ld)", source.name, offset - event,
             timing.flit + offset, timing.flit + event);
    ErrorLog log;
    log.log(source.logged(0));
    if (offset >= event) log.clear_counters(1);
    log.check(b, when);

    source.send(b, 1);
    settle(b);
    log.log(source.logged(1));
    snprintf(when, sizeof when, "%s, a further event after CNT_CTRL in cycle e%+d", source.name, offset - event);
    log.check(b, when);
  }
}

static TestRegistration ras_counter_clear_after_event("ras_counter_clear_after_event", [](Bench& b) {
  b.home.cfg.beat_swap_prob = 0;
  b.home.cfg.unique_on_shared_prob = 0;

  // ReadShared from port 2 for a granule that slice 4 owns
  const u64 foreign = granule_on(4, 65);
  TimedEvent wrong_port;
  wrong_port.name = "ReadShared on a port that does not own the granule";
  wrong_port.irq = IRQ_PROTOCOL;
  wrong_port.send = [foreign](Bench& bench, int) {
    SReq request;
    request.op = SREQ_READ_SHARED;
    request.txn = 201;
    request.addr = foreign << 6;
    bench.slices[2]->raw_request(request, false);
  };
  wrong_port.flit = [](const AgentIn& in, const AgentOut& out) {
    return in.sreq_valid[2] && out.sreq_ready[2] && in.sreq[2].txn == 201;
  };
  wrong_port.logged = [foreign](int) {
    ErrorEvent event;
    event.type = ERR_PROTOCOL;
    event.unit = UNIT_XBAR;
    event.instance = 2;
    event.syndrome = 1;
    event.addr = foreign << 6;
    return event;
  };

  // Comp naming txn 200, which no tracker has
  TimedEvent stray;
  stray.name = "Comp with txn 200";
  stray.irq = IRQ_UNEXP;
  stray.send = [](Bench& bench, int) {
    FRxRsp flit;
    flit.op = FRXRSP_COMP;
    flit.txn = 200;
    bench.home.raw_response(flit);
  };
  stray.flit = [](const AgentIn& in, const AgentOut&) {
    return in.rxrsp_valid && in.rxrsp.op == FRXRSP_COMP && in.rxrsp.txn == 200;
  };
  stray.logged = [](int) {
    ErrorEvent event;
    event.type = ERR_UNEXPECTED;
    event.unit = UNIT_FABRIC;
    event.syndrome = 200u | u32(FRXRSP_COMP) << 8 | 1u << 12;
    return event;
  };

  // CompData with a parity error in word 0 of beat 1, counted in CNT_PARITY
  TimedEvent parity;
  parity.name = "data parity error on RXDAT";
  parity.irq = IRQ_DATA_PAR;
  parity.send = [](Bench& bench, int occurrence) {
    bench.home.corrupt_next(2, false);
    issue(bench, 1, SREQ_READ_SHARED, granule_on(1, 58 + occurrence));
  };
  parity.flit = [](const AgentIn& in, const AgentOut&) {
    return in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA && in.rxdat.beat == 1;
  };
  parity.logged = [](int occurrence) {
    ErrorEvent event;
    event.type = ERR_DATA_PARITY;
    event.unit = UNIT_FABRIC;
    event.addr = granule_on(1, 58 + occurrence) << 6;
    event.syndrome = 0x1;
    return event;
  };

  for (const TimedEvent* source : {&wrong_port, &stray, &parity}) clear_against_event(b, *source);
  b.flush_and_check();
});

// PENDING TESTS OF THE RAS UNIT
static TestRegistration error_log_parity("error_log_parity", [](Bench& b) {
  start(b);
  ErrorLog log;
  log.check(b, "after reset");

  // Data parity error on RXDAT, logged and counted once per flit. The home
  // flips the parity of word 0 of beat 1.
  u64 first = granule_on(1, 54);
  b.home.corrupt_next(2, false);
  issue(b, 1, SREQ_READ_SHARED, first);
  settle(b);
  ErrorEvent parity;
  parity.type = ERR_DATA_PARITY;
  parity.unit = UNIT_FABRIC;
  parity.addr = first << 6;
  parity.syndrome = 0x1;
  log.log(parity);
  log.check(b, "data parity");
  b.run(2);
  if (!b.out.irq) b.env.error("test: o_irq low with DATA_PAR enabled and pending");

  // Poisoned CompData beat 0, then a second event sets OVERFLOW
  u64 second = granule_on(2, 54);
  b.home.poison_next_compdata(0x3);
  issue(b, 2, SREQ_READ_SHARED, second);
  settle(b);
  ErrorEvent poison;
  poison.type = ERR_POISON;
  poison.unit = UNIT_FABRIC;
  poison.addr = second << 6;
  poison.syndrome = 0x3;
  log.log(poison);
  log.check(b, "poison after data parity");

  // Clear the capture and the pending bits, then a fatal header parity error
  b.apb_write(REG_ERR_INFO, 1);
  b.apb_write(REG_IRQ_STATUS, 0x3FF);
  log.clear_capture();
  log.clear_irq(0x3FF);
  log.check(b, "after the clears");
  b.run(3);
  if (b.out.irq) b.env.error("test: o_irq still high after every bit was cleared");
  b.ref.cfg.snoop_bound = 0;  // RX header parity error
  b.home.corrupt_next(0, true);
  b.home.raw_snoop(FSNP_SHARED, granule_on(4, 55));
  b.run(200);
  ErrorEvent header;
  header.type = ERR_HDR_PARITY;
  header.unit = UNIT_FABRIC;
  header.syndrome = 0;
  log.log(header);
  log.check(b, "header parity on RXSNP");
  b.apb_write(REG_CNT_CTRL, 1);
  log.clear_counters(1);
  log.check(b, "after CNT_CTRL");
  b.reset(2);
  start(b);
  check_reset_values(b, "after the reset that follows the fatal error");
  issue(b, 4, SREQ_READ_SHARED, granule_on(4, 56));
  settle(b);
  b.flush_and_check();
}, true);

// Region with all 32 granules U and dirty, two-bit error injected into its
// state codeword while the read load runs on other regions. The region is the
// first allocated in its set after reset, so it sits in way 0.
static TestRegistration ue_recovery_target("ue_recovery_target", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  u64 region = region_number(56);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.slices[slice]->cfg.answer_delay_max = 6;
    for (int index = 0; index < 4; index++) issue(b, slice, SREQ_READ_UNIQUE, granule_in(region, slice, index));
  }
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int index = 0; index < 4; index++) b.slices[slice]->store(granule_in(region, slice, index));
  read_load(b, regions_apart(400, 600, {region}), 32);
  b.run(2000);

  b.apb_write(REG_IRQ_ENABLE, 1u << IRQ_DIR_UE);
  b.apb_write(REG_INJ_MASK0, 0x5);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
  long t0 = -1;
  bool before = b.out.irq;
  b.run_until([&] {
    if (b.out.irq && !before) t0 = b.current();
    before = b.out.irq;
    return t0 >= 0;
  }, 3000, "DIR_UE interrupt");

  // From the cycle after the enable write, o_irq shows UE_DONE only.
  b.apb_write(REG_IRQ_ENABLE, 1u << IRQ_UE_DONE);
  long t1 = -1;
  b.run(2);
  b.run_until([&] {
    if (b.out.irq) t1 = b.current();
    return t1 >= 0;
  }, 3000, "UE_DONE interrupt");
  if (t0 >= 0 && t1 >= 0) printf("ue_recovery %ld cycles from DIR_UE to UE_DONE (limit 300)\n", t1 - t0);
  if (t0 < 0 || t1 < 0 || t1 - t0 > 300)
    b.env.error("test: recovery took %ld cycles, the specification's limit is 300", t0 >= 0 && t1 >= 0 ? t1 - t0 : -1);
  std::vector<int> per_slice(NUM_SLICES);
  int recalls = recalls_of(record, region, &per_slice);
  if (recalls != 32) b.env.error("test: %d recall messages for the failed region, expected 32", recalls);
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (per_slice[slice] != 4) b.env.error("test: slice %d got %d recall messages of the region, expected 4", slice, per_slice[slice]);
  b.flush_and_check(80000);
  for (int slice = 0; slice < NUM_SLICES; slice++)
    for (int index = 0; index < 4; index++)
      if (count_for(record, FREQ_WRITEBACK, granule_in(region, slice, index)) != 1)
        b.env.error("test: granule %" PRIx64 " not written back exactly once", granule_in(region, slice, index));
}, true, 200000);

// Single-bit errors in the state codeword and in each tag copy, and a two-bit
// error in tag copy 1, injected into a region that slices hold while traffic
// runs elsewhere. Each is corrected by the scrub read that follows the
// injection and leaves the coherence state alone. The region sits in way 1,
// behind another region of its set.
static TestRegistration ras_scrub_ce("ras_scrub_ce", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> pair = conflict_regions(37, 2);
  u64 region = pair[1];
  issue(b, 0, SREQ_READ_SHARED, granule_in(pair[0], 0, 0));
  settle(b);
  std::vector<u64> held;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    held.push_back(granule_in(region, slice, 0));
    issue(b, slice, slice % 2 ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, held.back());
  }
  settle(b);
  for (int slice = 1; slice < NUM_SLICES; slice += 2) b.slices[slice]->store(held[slice]);
  random_load(b, regions_apart(110, 6, pair), 0.02, 64);
  b.apb_write(REG_CONFIG, 0x00001002);
  b.apb_write(REG_SCRUB_INTERVAL, 3);
  b.run(1500);

  ErrorLog log;
  struct Case {
    int codeword;
    u64 mask_low;
    u32 mask_high;
  } cases[] = {{0, 1ull << 17, 0}, {0, 0, 0x40}, {1, 1ull << 37, 0}, {2, 1ull << 3, 0}, {2, 0x3ull << 20, 0}};
  size_t messages = record.messages.size();
  for (const Case& item : cases) {
    if (!inject(b, region, 1, item.codeword, item.mask_low, item.mask_high)) break;
    b.run(40);
    log.log(directory_event(ERR_DIR_CE, region, 1, item.codeword));
    log.check(b, "injected correctable error");
    b.apb_write(REG_ERR_INFO, 1);
    log.clear_capture();
    b.run(300);
  }
  for (size_t index = messages; index < record.messages.size(); index++)
    if (region_of(record.messages[index].granule) == region)
      b.env.error("test: %s for granule %" PRIx64 " after a correctable error", ssnp_name(record.messages[index].op),
                  record.messages[index].granule);
  for (int slice = 0; slice < NUM_SLICES; slice++) expect_state(b, slice, held[slice], slice % 2 ? GS_U : GS_S);

  // Snoops to the region after the errors: held granules reach their slices,
  // and the others are answered from the directory.
  b.stop_traffic();
  settle(b, 20000);
  messages = record.messages.size();
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.home.raw_snoop(FSNP_SHARED, held[slice]);
    b.home.raw_snoop(FSNP_SHARED, granule_in(region, slice, 2));
  }
  settle(b);
  int forwarded = 0;
  for (size_t index = messages; index < record.messages.size(); index++) forwarded++;
  if (forwarded != NUM_SLICES) b.env.error("test: %d snoops reached a slice after the errors, expected %d", forwarded, NUM_SLICES);
  log.check(b, "at the end");
  b.flush_and_check();
}, true, 150000);

// Both tag copies of way 1 made uncorrectable by one injection with CODEWORD 3.
// Region R sits in way 1 behind the way 0 region and every slice holds a
// granule of it, the odd slices dirty. The error is fatal and quarantines the
// set: every later snoop to a region of the set reaches its owning slice, and
// no way of the set is allocated again. Reads of thirteen more regions of the
// set then complete with no recall, and granules of a further region are taken
// U and either written back dirty or evicted with EVICT_TO_HOME set. Both reach
// the home, because a writeback or Evict that misses in the set is checked as
// for a granule held U.
static TestRegistration ras_ue_both_tags_fatal("ras_ue_both_tags_fatal", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(63, 16);
  u64 region = regions[1];
  for (auto& slice : b.slices) slice->cfg.keep_shared_prob = 1;
  std::map<u64, std::vector<std::pair<int, u64>>> present;  // usable ways: region to held granules
  auto read_into = [&](u64 target, int count) {
    for (int index = 0; index < count; index++) {
      int slice = (int(target) + index) % NUM_SLICES;
      u64 granule = granule_in(target, slice, index / NUM_SLICES);
      issue(b, slice, SREQ_READ_SHARED, granule);
      present[target].push_back({slice, granule});
    }
    settle(b);
  };
  read_into(regions[0], 9);
  std::vector<u64> held;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    held.push_back(granule_in(region, slice, 0));
    issue(b, slice, slice % 2 ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, held.back());
  }
  settle(b);
  for (int slice = 1; slice < NUM_SLICES; slice += 2) b.slices[slice]->store(held[slice]);

  // Snoops to the set are answered only after a message to their slice
  std::map<int, u64> snoops;
  std::set<u64> messaged;
  int set_snoops = 0;
  long irq_rise = -1;
  int irq_falls = 0;
  bool armed = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.irq && armed && irq_rise < 0) irq_rise = long(b.env.cycle);
    if (!out.irq && irq_rise >= 0 && armed) irq_falls++;
    if (in.rxsnp_valid) {
      snoops[in.rxsnp.txn] = in.rxsnp.granule;
      messaged.erase(in.rxsnp.granule);
    }
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].op != SSNP_RECALL) messaged.insert(out.ssnp[slice].granule);
    std::vector<int> answered;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP) answered.push_back(out.txrsp.txn);
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.beat == 0) answered.push_back(out.txdat.txn);
    for (int txn : answered) {
      if (!snoops.count(txn)) continue;
      u64 granule = snoops[txn];
      snoops.erase(txn);
      if (!armed || !same_set(region_of(granule), region)) continue;
      set_snoops++;
      if (!messaged.count(granule))
        b.env.error("test: snoop txn %d of granule %" PRIx64 " in the quarantined set answered without a message to slice %d", txn,
                    granule, owner_slice(granule));
    }
  };
  if (b.out.irq) b.env.error("test: o_irq high before the injection");

  // One injection into both tag copies
  ErrorLog log;
  armed = true;
  if (inject(b, region, 1, 3, 3ull << 20)) b.run_until([&] { return irq_rise >= 0; }, 400, "o_irq after the fatal tag injection");
  ErrorEvent fatal = directory_event(ERR_TAG_FATAL, region, 1, 1);
  fatal.addr = 0;
  fatal.either_tag_copy = true;
  log.log(fatal);
  log.check(b, "after the injection into both tag copies");
  const u32 status_fatal = 1u | STATUS_FATAL | 8u;
  u32 status = b.apb_read(REG_STATUS);
  if (status != status_fatal) b.env.error("test: STATUS reads %08x after the fatal tag error, expected %08x", status, status_fatal);
  const u32 info = b.apb_read(REG_ERR_INFO);
  const u32 syndrome = b.apb_read(REG_ERR_SYNDROME);
  // One mask into two copies of one codeword gives one syndrome twice.
  if ((syndrome & 0xFF) != ((syndrome >> 8) & 0xFF))
    b.env.error("test: ERR_SYNDROME reads %08x, the copies were corrupted by one mask but their syndromes differ", syndrome);
  for (int slice = 0; slice < NUM_SLICES; slice++) expect_state(b, slice, held[slice], slice % 2 ? GS_U : GS_S);

  // Snoops to R, to the way 0 region and to a region of the set that the
  // directory never held, held or not, and to an untouched region elsewhere
  size_t messages = record.messages.size();
  std::vector<u64> targets;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    targets.push_back(held[slice]);
    targets.push_back(granule_in(region, slice, 2));
    targets.push_back(granule_in(regions[15], slice, 1));
  }
  targets.push_back(present[regions[0]][0].second);
  targets.push_back(granule_in(regions[0], 3, 3));
  u64 elsewhere = granule_in(regions_apart(140, 1, {region})[0], 4, 0);
  for (u64 granule : targets) b.home.raw_snoop(FSNP_SHARED, granule);
  b.home.raw_snoop(FSNP_SHARED, elsewhere);
  settle(b);
  std::set<u64> reached;
  for (size_t index = messages; index < record.messages.size(); index++)
    if (record.message_slice[index] == owner_slice(record.messages[index].granule)) reached.insert(record.messages[index].granule);
  for (u64 granule : targets)
    if (!reached.count(granule))
      b.env.error("test: snoop of granule %" PRIx64 " in the quarantined set did not reach slice %d", granule, owner_slice(granule));
  printf("%d snoops to the set answered after the first round\n", set_snoops);
  if (reached.count(elsewhere)) b.env.error("test: snoop of granule %" PRIx64 " outside the set, which no slice holds, reached a slice", elsewhere);

  // Thirteen more regions of the set, none allocated and none recalled
  messages = record.messages.size();
  for (int number = 2; number < 15; number++) read_into(regions[number], number + 8);
  for (size_t index = messages; index < record.messages.size(); index++)
    if (record.messages[index].op == SSNP_RECALL)
      b.env.error("test: recall of granule %" PRIx64 " after the set was quarantined", record.messages[index].granule);
  for (const auto& [target, granules] : present)
    for (const auto& [slice, granule] : granules) expect_state(b, slice, granule, GS_S);

  // Snoops to a held and an unheld granule of every region of the set
  messages = record.messages.size();
  targets.clear();
  for (int number = 0; number < 16; number++) {
    targets.push_back(granule_in(regions[number], number % NUM_SLICES, 3));
    if (present.count(regions[number])) targets.push_back(present[regions[number]].back().second);
  }
  for (u64 granule : targets) b.home.raw_snoop(FSNP_SHARED, granule);
  settle(b);
  reached.clear();
  for (size_t index = messages; index < record.messages.size(); index++)
    if (record.message_slice[index] == owner_slice(record.messages[index].granule)) reached.insert(record.messages[index].granule);
  for (u64 granule : targets)
    if (!reached.count(granule))
      b.env.error("test: snoop of granule %" PRIx64 " after the fill did not reach slice %d", granule, owner_slice(granule));
  for (const auto& [target, granules] : present)
    for (const auto& [slice, granule] : granules) expect_state(b, slice, granule, GS_S);
  int second_round = int(targets.size());
  printf("%d snoops to the set answered after the second round\n", set_snoops);

  // Granules of a new region of the set taken U, the even ones stored to and
  // written back, the odd ones evicted clean with EVICT_TO_HOME set
  std::vector<u64> fresh;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    fresh.push_back(granule_in(regions[15], slice, 0));
    issue(b, slice, SREQ_READ_UNIQUE, fresh.back());
  }
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) expect_state(b, slice, fresh[slice], GS_U);
  const u32 config = b.apb_read(REG_CONFIG);
  b.apb_write(REG_CONFIG, config | 1u);
  b.ref.cfg.evict_to_home = true;
  Tap late;
  tap(b, late);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (slice % 2) {
      issue(b, slice, SREQ_EVICT, fresh[slice]);
      continue;
    }
    b.slices[slice]->store(fresh[slice]);
    issue(b, slice, SREQ_WRITEBACK, fresh[slice]);
  }
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    expect_state(b, slice, fresh[slice], GS_I);
    int op = slice % 2 ? FREQ_EVICT : FREQ_WRITEBACK;
    int count = count_for(late, op, fresh[slice]);
    if (count != 1)
      b.env.error("test: %d %s for granule %" PRIx64 " at the home after the quarantine, expected 1", count,
                  slice % 2 ? "Evict" : "WriteBackFull", fresh[slice]);
  }
  const int beats = 2 * (NUM_SLICES / 2);
  int valid_beats = 0, written_beats = 0;
  for (const FDat& flit : late.txdat)
    if (flit.op == FDAT_WRITE_DATA) {
      written_beats++;
      valid_beats += flit.data_valid && !flit.poison;
    }
  if (written_beats != beats || valid_beats != beats)
    b.env.error("test: %d WriteData beats after the quarantine, %d of them valid and unpoisoned, expected %d of each",
                written_beats, valid_beats, beats);
  printf("%d WriteBackFull and %d Evict at the home after the quarantine, %d valid WriteData beats\n",
         late.count_txreq(FREQ_WRITEBACK), late.count_txreq(FREQ_EVICT), valid_beats);
  b.apb_write(REG_CONFIG, config);
  b.ref.cfg.evict_to_home = false;
  for (int slice = 0; slice < NUM_SLICES; slice += 2) b.home.cpu_request(0, Home::CPU_READ, fresh[slice]);
  settle(b);

  // CPU reads take R back
  for (int slice = 0; slice < NUM_SLICES; slice++) b.home.cpu_request(slice % 2, Home::CPU_READ, held[slice], FSNP_UNIQUE);
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) expect_state(b, slice, held[slice], GS_I);

  // The record stays, later lookups of the set may only add OVERFLOW and count
  u32 seen = b.apb_read(REG_ERR_INFO);
  if ((seen | 2u) != (info | 2u)) b.env.error("test: ERR_INFO reads %08x at the end, captured %08x", seen, info);
  if (b.apb_read(REG_ERR_SYNDROME) != syndrome) b.env.error("test: ERR_SYNDROME changed after the capture");
  if (b.apb_read(REG_ERR_ADDR_LO) || b.apb_read(REG_ERR_ADDR_HI)) b.env.error("test: ERR_ADDR not zero for a fatal tag error");
  u32 raw = b.apb_read(REG_IRQ_RAW);
  if (raw != 1u << IRQ_FATAL) b.env.error("test: IRQ_RAW reads %08x at the end, expected only FATAL", raw);
  static const char* names[6] = {"CNT_DIR_CE", "CNT_DIR_UE", "CNT_PARITY", "CNT_POISON", "CNT_TIMEOUT", "CNT_PROTOCOL"};
  for (int counter = 0; counter < 6; counter++) {
    u32 count = b.apb_read(cnt_reg(counter));
    if (counter == CNT_DIR_UE ? count < 1 : count != 0) b.env.error("test: %s reads %u at the end", names[counter], count);
  }
  if (irq_falls) b.env.error("test: o_irq fell in %d cycles while FATAL was pending", irq_falls);

  // FATAL cleared in IRQ_RAW, STATUS keeps it until reset
  armed = false;
  b.apb_write(REG_IRQ_STATUS, 1u << IRQ_FATAL);
  b.run(4);
  if (b.out.irq) b.env.error("test: o_irq still high after IRQ_STATUS.FATAL was cleared");
  status = b.apb_read(REG_STATUS);
  if (status != status_fatal) b.env.error("test: STATUS reads %08x after the interrupt was cleared, expected %08x", status, status_fatal);
  printf("interrupt in cycle %ld, %d snoops to the quarantined set answered\n", irq_rise, set_snoops);
  if (set_snoops < int(3 * NUM_SLICES + 2) + second_round + NUM_SLICES)
    b.env.error("test: only %d snoops to the set were answered", set_snoops);
  b.monitor = previous;
  b.flush_and_check();
}, false, 200000);

// Uncorrectable state error in a region that several slices hold dirty, others
// clean or shared, while a read of one of its granules arrives during the
// recovery and a snoop meets it. Dirty data leaves once, by the recall's
// writebacks.
static TestRegistration ras_ue_dirty("ras_ue_dirty", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 region = region_number(90);
  std::set<u64> dirty;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    issue(b, slice, slice % 3 == 1 ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, granule_in(region, slice, 0));
    if (slice % 2 == 0) issue(b, slice, SREQ_READ_SHARED, granule_in(region, slice, 1));
    if (slice == 0 || slice == 5) issue(b, slice, SREQ_READ_UNIQUE, granule_in(region, slice, 2));
  }
  settle(b);
  for (int slice = 1; slice < NUM_SLICES; slice += 3) {
    b.slices[slice]->store(granule_in(region, slice, 0));
    dirty.insert(granule_in(region, slice, 0));
  }
  std::vector<u64> others = regions_apart(120, 8, {region});
  random_load(b, others, 0, 64);
  b.run(1000);

  // No more stores, so the granules that are dirty now are the ones the recall must write back
  dirty.clear();
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.slices[slice]->cfg.store_prob = 0;
    for (int index = 0; index < 4; index++)
      if (b.slices[slice]->dirty(granule_in(region, slice, index))) dirty.insert(granule_in(region, slice, index));
  }

  b.apb_write(REG_IRQ_ENABLE, 1u << IRQ_DIR_UE);
  b.apb_write(REG_INJ_MASK0, 0);
  b.apb_write(REG_INJ_MASK1, 0x00010000);
  b.apb_write(REG_INJ_MASK2, 0x1);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
  long t0 = wait_irq(b, 2000, "DIR_UE interrupt");
  u64 read = granule_in(region, 4, 3);
  long filled = -1;
  b.pre_drive = [&](AgentIn&) {
    if (filled < 0 && b.slices[4]->state(read) != GS_I) filled = long(b.env.cycle) - 1;
  };
  issue(b, 4, SREQ_READ_SHARED, read);
  b.home.raw_snoop(FSNP_SHARED, granule_in(region, 2, 1));
  if (!(b.apb_read(REG_STATUS) & STATUS_UE_BUSY)) b.env.error("test: STATUS.UE_BUSY clear while the recovery runs");
  b.apb_write(REG_IRQ_ENABLE, 1u << IRQ_UE_DONE);
  b.run(2);
  long t1 = wait_irq(b, 5000, "UE_DONE interrupt");
  printf("recovery with %zu dirty granules: DIR_UE in cycle %ld, UE_DONE in cycle %ld\n", dirty.size(), t0, t1);
  if (b.apb_read(REG_STATUS) & STATUS_UE_BUSY) b.env.error("test: STATUS.UE_BUSY still set after UE_DONE");
  b.stop_traffic();
  settle(b, 20000);

  std::vector<int> per_slice(NUM_SLICES);
  if (recalls_of(record, region, &per_slice) != 32) b.env.error("test: %d recall messages for the region, expected 32", recalls_of(record, region));
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (per_slice[slice] != 4) b.env.error("test: slice %d got %d recall messages, expected 4", slice, per_slice[slice]);
  for (int gidx = 0; gidx < 32; gidx++) {
    u64 granule = (region << 5) | u64(gidx);
    int expected = dirty.count(granule) ? 1 : 0;
    if (count_for(record, FREQ_WRITEBACK, granule) != expected)
      b.env.error("test: %d WriteBackFull of granule %" PRIx64 ", expected %d", count_for(record, FREQ_WRITEBACK, granule), granule, expected);
  }
  b.pre_drive = nullptr;
  int snoop_data = 0;
  for (const FDat& flit : record.txdat) snoop_data += flit.op == FDAT_SNP_RESP_DATA;
  if (snoop_data) b.env.error("test: %d SnpRespData beats, the only snoop was to a clean granule", snoop_data);
  if (filled < 0)
    b.env.error("test: read of the failed region did not complete");
  else if (filled < t1 - 2)
    b.env.error("test: read of the failed region filled in cycle %ld, before UE_DONE in cycle %ld", filled, t1);

  ErrorLog log;
  log.enable = 1u << IRQ_UE_DONE;
  log.log(directory_event(ERR_DIR_UE, region, 0, 0));
  log.done_ue();
  log.check(b, "after the recovery");
  b.flush_and_check();
}, true, 150000);

// A UE recall meets an upgrade of one of its granules (DR-02). In the first
// variant the CleanUnique is at the home when the error hits, so the recall of
// that granule waits for SRSP_COMP and takes the granule as U, dirty after a
// store. In the second it is held under Retry, so the recall takes the copy
// and the upgrade goes as ReadUnique.
static void ue_meets_upgrade(Bench& b, bool at_home) {
  start(b);
  Tap record;
  tap(b, record);
  ResponseTap responses;
  tap_responses(b, responses);
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 region = region_number(at_home ? 91 : 92);
  u64 granule = granule_in(region, 3, 0);
  u64 other = granule_in(region, 5, 0);
  issue(b, 3, SREQ_READ_SHARED, granule);
  issue(b, 5, SREQ_READ_UNIQUE, other);
  settle(b);
  b.slices[5]->store(other);

  if (at_home)
    b.home.cfg.latency = 400;
  else {
    b.home.cfg.retry_prob = 1;
    b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 600;
  }
  bool stored = false;
  auto hook = b.pre_drive;
  b.pre_drive = [&](AgentIn& in) {
    if (hook) hook(in);
    if (!stored && b.slices[3]->state(granule) == GS_U) stored = b.slices[3]->store(granule);
  };
  issue(b, 3, SREQ_CLEAN_UNIQUE, granule);
  b.run_until([&] { return count_for(record, FREQ_CLEAN_UNIQUE, granule) > 0; }, 500, "CleanUnique at the home");
  b.run(at_home ? 20 : 40);
  b.home.cfg.retry_prob = 0;
  if (!at_home && b.home.retries_sent != 1) b.env.error("test: the CleanUnique was not held under Retry");
  b.apb_write(REG_INJ_MASK0, 0x30);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
  settle(b, 20000);

  // The drain can end in the cycle the fill is taken, before the hook runs again
  if (!stored && b.slices[3]->state(granule) == GS_U) stored = b.slices[3]->store(granule);
  b.pre_drive = hook;

  u64 recall_cycle = 0, response_cycle = 0;
  int response_op = -1;
  for (size_t index = 0; index < record.messages.size(); index++)
    if (record.messages[index].op == SSNP_RECALL && record.messages[index].granule == granule) recall_cycle = record.message_cycle[index];
  for (size_t index = 0; index < responses.responses.size(); index++)
    if (responses.slice[index] == 3 && responses.responses[index].last) {
      response_cycle = responses.cycle[index];
      response_op = responses.responses[index].op;
    }
  if (!recall_cycle) b.env.error("test: no recall message for the upgraded granule");
  if (recalls_of(record, region) != 32) b.env.error("test: %d recall messages for the region, expected 32", recalls_of(record, region));
  if (at_home) {
    if (response_op != SRSP_COMP) b.env.error("test: upgrade at the home completed with %s, expected SRSP_COMP", srsp_name(response_op));
    if (recall_cycle <= response_cycle)
      b.env.error("test: recall of the upgraded granule in cycle %" PRIu64 ", before the slice took SRSP_COMP in %" PRIu64,
                  recall_cycle, response_cycle);
    if (count_for(record, FREQ_READ_UNIQUE, granule)) b.env.error("test: the upgrade at the home was converted");
  } else {
    if (response_op != SRSP_DATA) b.env.error("test: upgrade held under Retry completed with %s, expected SRSP_DATA", srsp_name(response_op));
    if (count_for(record, FREQ_READ_UNIQUE, granule) != 1) b.env.error("test: the held upgrade was not sent as ReadUnique");
    if (response_cycle <= recall_cycle) b.env.error("test: the converted upgrade filled before the recall of its granule");
  }
  if (!stored) b.env.error("test: the slice never held the upgraded granule U");
  if (count_for(record, FREQ_WRITEBACK, other) != 1) b.env.error("test: dirty granule of slice 5 not written back once");
  b.flush_and_check();
}

static TestRegistration ras_ue_upgrade_at_home("ras_ue_upgrade_at_home", [](Bench& b) { ue_meets_upgrade(b, true); }, true);
static TestRegistration ras_ue_upgrade_held("ras_ue_upgrade_held", [](Bench& b) { ue_meets_upgrade(b, false); }, true);

// A UE hits the way of a region while its victim recall is still waiting for a
// slow slice answer. The way may then hold the victim, the new region or
// nothing, so any recovery is accepted. The dirty granule leaves once.
static TestRegistration ras_ue_during_recall("ras_ue_during_recall", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  ResponseTap responses;
  tap_responses(b, responses);
  std::vector<u64> regions = conflict_regions(52, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[0]->store(granule);
  fill_set(b, regions);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 60;
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  bool recalled = false;
  on_message(b, granule, SSNP_RECALL, [&] { recalled = true; });
  take_victim(b, regions);
  b.run_until([&] { return recalled; }, 2000, "victim recall");
  b.apb_write(REG_INJ_MASK0, 0x3);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(regions[0], 0, 0) | 1);
  settle(b, 20000);
  if (count_for(record, FREQ_WRITEBACK, granule) != 1) b.env.error("test: dirty granule not written back exactly once");
  u32 raw = b.apb_read(REG_IRQ_RAW);
  u32 status = b.apb_read(REG_STATUS);
  if (b.apb_read(cnt_reg(CNT_DIR_UE)) != 1) b.env.error("test: CNT_DIR_UE is not 1 after one two-bit injection");
  if (((raw >> IRQ_DIR_UE) & 1) && !((raw >> IRQ_UE_DONE) & 1)) b.env.error("test: recovery started and never ended");
  if (status != 1) b.env.error("test: STATUS reads %08x at the end", status);
  bool filled = false;
  for (size_t index = 0; index < responses.responses.size(); index++)
    filled = filled || (responses.slice[index] == 5 && responses.responses[index].op == SRSP_DATA);
  if (!filled) b.env.error("test: the read that needed the victim did not complete");
  printf("UE during a victim recall: IRQ_RAW %03x, recall messages: %d of the victim, %d of the new region\n", raw,
         recalls_of(record, regions[0]), recalls_of(record, regions[8]));
  b.flush_and_check();
}, true);

// TIMEOUTS WITH SMALL THRESHOLDS
// Tracker: a Retry hold longer than the threshold does not count, then a home
// slower than the threshold makes the read time out.
static TestRegistration ras_tracker_timeout("ras_tracker_timeout", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  ResponseTap responses;
  tap_responses(b, responses);
  b.ref.cfg.snoop_bound = 0;  // tracker timeout
  b.home.cfg.unique_on_shared_prob = 0;
  b.apb_write(REG_TRK_TIMEOUT, 8);
  if (b.apb_read(REG_TRK_TIMEOUT) != 8) b.env.error("test: TRK_TIMEOUT not written");

  b.home.cfg.retry_prob = 1;
  b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 400;
  b.home.cfg.latency = 60;
  u64 held = granule_on(2, 71);
  issue(b, 2, SREQ_READ_SHARED, held);
  b.run_until([&] { return b.home.retries_sent > 0; }, 500, "RetryAck");
  b.home.cfg.retry_prob = 0;
  settle(b);
  expect_state(b, 2, held, GS_S);
  if (b.apb_read(cnt_reg(CNT_TIMEOUT)) != 0) b.env.error("test: time held under Retry counted towards the tracker timeout");

  b.ref.cfg.timeouts = true;
  b.home.cfg.latency = 600;
  u64 granule = granule_on(6, 72);
  issue(b, 6, SREQ_READ_UNIQUE, granule);
  b.run_until([&] { return b.ref.timeout_fills > 0; }, 1000, "timeout completion");
  u64 sent = 0, completed = 0;
  int txn = -1;
  for (size_t index = 0; index < record.txreq.size(); index++)
    if (granule_of(record.txreq[index].addr) == granule && !sent) {
      sent = record.txreq_cycle[index];
      txn = record.txreq[index].txn;
    }
  for (size_t index = 0; index < responses.responses.size(); index++)
    if (responses.slice[index] == 6 && responses.responses[index].op == SRSP_DATA && !completed) completed = responses.cycle[index];
  long delay = long(completed) - long(sent);
  printf("tracker timeout after %ld cycles (threshold 8, window 112 to 148)\n", delay);
  if (!sent || !completed || delay < 112 || delay > 148)
    b.env.error("test: tracker timeout fired %ld cycles after TXREQ, window 112 to 148", delay);
  b.run(20);
  ErrorLog log;
  ErrorEvent event;
  event.type = ERR_TRK_TIMEOUT;
  event.unit = UNIT_TRACKER;
  event.addr = granule << 6;
  event.syndrome = u32(txn);
  log.log(event);
  log.check(b, "tracker timeout");
  if (!b.out.irq) b.env.error("test: o_irq low after a tracker timeout");
  b.run_until([&] { return count_for(record, FREQ_WRITEBACK, granule) > 0; }, 3000, "give-back of the late CompData");
  settle(b, 3000);
  if (count_for(record, FREQ_WRITEBACK, granule) != 1) b.env.error("test: the late CompData was not given back");
  b.reset(2);
  start(b);
  check_reset_values(b, "after the reset that follows the timeout");
  b.ref.cfg.timeouts = false;
  b.home.cfg.latency = 96;
  issue(b, 6, SREQ_READ_SHARED, granule_on(6, 73));
  settle(b);
  b.flush_and_check();
}, false, 60000);

// Thresholds of zero: a home 5,000 cycles late and a slice answering 5,000
// cycles late time nothing out.
static TestRegistration ras_timeout_disabled("ras_timeout_disabled", [](Bench& b) {
  start(b);
  b.home.cfg.unique_on_shared_prob = 0;
  b.apb_write(REG_TRK_TIMEOUT, 0);
  b.apb_write(REG_SNP_TIMEOUT, 0);
  u64 dirty = granule_on(6, 76);
  issue(b, 6, SREQ_READ_UNIQUE, dirty);
  settle(b);
  b.slices[6]->store(dirty);
  b.slices[6]->cfg.answer_delay_min = b.slices[6]->cfg.answer_delay_max = 5000;
  b.snoop_bound(Bench::Recalls::NONE);
  b.home.cfg.latency = 5000;
  u64 read = granule_on(3, 77);
  issue(b, 3, SREQ_READ_SHARED, read);
  b.home.raw_snoop(FSNP_UNIQUE, dirty);
  settle(b, 12000);
  expect_state(b, 3, read, GS_S);
  if (b.apb_read(cnt_reg(CNT_TIMEOUT)) || b.apb_read(REG_IRQ_RAW))
    b.env.error("test: CNT_TIMEOUT %u and IRQ_RAW %03x with both thresholds zero", b.apb_read(cnt_reg(CNT_TIMEOUT)),
                b.apb_read(REG_IRQ_RAW));
  b.home.cfg.latency = 96;
  b.flush_and_check();
}, false, 60000);

// Snoop: SNP_TIMEOUT 4 and a slice that answers only after 1,500 cycles
static TestRegistration ras_snoop_timeout("ras_snoop_timeout", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.ref.cfg.snoop_bound = 0;  // snoop timeout
  b.apb_write(REG_SNP_TIMEOUT, 4);
  u64 granule = granule_on(6, 74);
  issue(b, 6, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[6]->store(granule);
  b.slices[6]->cfg.answer_delay_min = b.slices[6]->cfg.answer_delay_max = 1500;
  b.ref.cfg.timeouts = true;
  long sent = -1, answered = -1;
  int snoop_txn = -1, answers = 0, data_beats = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.rxsnp_valid && sent < 0) {
      sent = long(b.env.cycle);
      snoop_txn = in.rxsnp.txn;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA) {
      if (answered < 0) answered = long(b.env.cycle);
      data_beats++;
      if (out.txdat.beat == 1) answers++;
    }
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP) answers++;
  };
  b.home.raw_snoop(FSNP_UNIQUE, granule);
  b.run_until([&] { return b.ref.timeout_snoops > 0; }, 400, "snoop timeout answer");
  long delay = answered - sent;
  printf("snoop timeout after %ld cycles (threshold 4, window 48 to 84)\n", delay);
  if (sent < 0 || answered < 0 || delay < 48 || delay > 84)
    b.env.error("test: snoop timeout answered %ld cycles after RXSNP, window 48 to 84", delay);
  b.run(20);
  ErrorLog log;
  ErrorEvent event;
  event.type = ERR_SNP_TIMEOUT;
  event.unit = UNIT_SNOOP;
  event.addr = granule << 6;
  event.syndrome = u32(snoop_txn);
  log.log(event);
  log.check(b, "snoop timeout");
  b.run_until([&] { return !b.slices[6]->answers_pending(); }, 2000, "late slice answer");
  b.run(50);
  if (answers != 1 || data_beats != 2) b.env.error("test: %d answers and %d data beats for one snoop", answers, data_beats);
  log.check(b, "after the late answer");
  b.monitor = previous;
  b.reset(2);
  start(b);
  check_reset_values(b, "after the reset that follows the timeout");
  b.ref.cfg.timeouts = false;
  b.slices[6]->cfg.answer_delay_min = 0;
  b.slices[6]->cfg.answer_delay_max = 4;
  issue(b, 6, SREQ_READ_SHARED, granule_on(6, 75));
  b.home.raw_snoop(FSNP_SHARED, granule_on(6, 75));
  settle(b);
  b.flush_and_check();
}, false, 60000);

// Recall: SNP_TIMEOUT 4 and a victim recall of a dirty granule that its slice
// answers only after 1,500 cycles. The granule counts as answered I and dirty
// with poisoned data, so the home gets a poisoned WriteBackFull, and the region
// returns to service before the late answer.
static TestRegistration ras_recall_timeout("ras_recall_timeout", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  ResponseTap responses;
  tap_responses(b, responses);
  b.ref.cfg.snoop_bound = 0;  // recall timeout
  b.apb_write(REG_SNP_TIMEOUT, 4);
  std::vector<u64> regions = conflict_regions(53, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[0]->store(granule);
  fill_set(b, regions);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 1500;
  b.ref.cfg.timeouts = true;
  u64 message_cycle = 0;
  int message_id = -1;
  on_message(b, granule, SSNP_RECALL, [&] {
    message_cycle = b.env.cycle;
    message_id = b.out.ssnp[0].id;
  });
  u64 poisoned_data = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txdat_valid && out.txdat.op == FDAT_WRITE_DATA && out.txdat.poison == 15 && out.txdat.data_valid) poisoned_data++;
  };
  take_victim(b, regions);
  long irq = wait_irq(b, 1000, "recall timeout interrupt");
  long delay = irq - long(message_cycle);
  printf("recall timeout interrupt %ld cycles after the message (threshold 4, window 48 to 84)\n", delay);
  if (!message_cycle || irq < 0 || delay < 48 || delay > 84)
    b.env.error("test: recall timeout interrupt %ld cycles after the recall message, window 48 to 84", delay);
  u64 target = granule_in(regions[8], 5, 0);
  b.run_until([&] { return b.slices[5]->state(target) != GS_I; }, 1200, "read that needed the victim");
  if (b.slices[0]->answers_pending() == false) b.env.error("test: the slice answered before the region returned to service");
  b.run_until([&] { return count_for(record, FREQ_WRITEBACK, granule) > 0 && poisoned_data >= 2; }, 1000, "poisoned WriteBackFull");

  ErrorLog log;
  ErrorEvent event;
  event.type = ERR_RCL_TIMEOUT;
  event.unit = UNIT_RECALL;
  event.addr = regions[0] << 11;
  event.syndrome = u32((message_id - 512) >> 5) | u32(gidx_of(granule)) << 4;
  log.log(event);
  log.check(b, "recall timeout");

  size_t messages = record.messages.size();
  b.run_until([&] { return !b.slices[0]->answers_pending(); }, 2000, "late recall answer");
  b.run(100);
  if (count_for(record, FREQ_WRITEBACK, granule) != 1) b.env.error("test: the late dirty answer was written back");
  for (size_t index = messages; index < record.messages.size(); index++)
    if (record.messages[index].granule == granule) b.env.error("test: a second message for the timed-out granule");
  log.check(b, "after the late answer");
  b.monitor = previous;
  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  b.slices[0]->cfg.answer_delay_min = 0;
  b.slices[0]->cfg.answer_delay_max = 4;
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b);
  b.flush_and_check();
}, true, 60000);

// RESET
// The one reset in the middle of traffic with error state, configuration and a
// UE recovery in flight, then with an injection armed that has not yet been
// made. Every register is back at its reset value, an APB read waiting from
// cycle 0 completes in cycle E, and a request to the failed region held valid
// through initialisation transfers in cycle E and completes.
static TestRegistration ras_reset_mid("ras_reset_mid", [](Bench& b) {
  start(b);
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  b.ref.cfg.atomics = true;
  u64 region = region_number(93);
  std::vector<u64> others = regions_apart(130, 6, {region});
  for (int round = 0; round < 2; round++) {
    for (int slice = 0; slice < NUM_SLICES; slice++) issue(b, slice, SREQ_READ_UNIQUE, granule_in(region, slice, round));
    settle(b);
    for (int slice = 0; slice < NUM_SLICES; slice++) b.slices[slice]->store(granule_in(region, slice, round));
    random_load(b, others, 0.03, 64);
    b.apb_write(REG_CONFIG, 0x00002002);
    b.apb_write(REG_SCRUB_INTERVAL, 5);
    b.apb_write(REG_TRK_TIMEOUT, 0x1234);
    b.apb_write(REG_SNP_TIMEOUT, 0);
    b.apb_write(REG_IRQ_ENABLE, 0x3FF);
    SReq reserved;
    reserved.op = SREQ_RESERVED;
    reserved.txn = 210;
    b.slices[round + 1]->raw_request(reserved, false);
    b.run(800);
    b.apb_write(REG_INJ_MASK0, 0x0C);
    if (round == 0) {
      // Reset while the recovery runs
      b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
      wait_irq(b, 1000, "interrupt");
      b.run_until([&] { return (b.apb_read(REG_STATUS) & STATUS_UE_BUSY) != 0; }, 400, "UE_BUSY");
      b.run(5);
    } else {
      // Reset with ARM set: the injection's directory slice is kept busy with
      // snoops to its other sets and STARVE_LIMIT is at its maximum, so the
      // injection read waits for a free slot.
      b.apb_write(REG_CONFIG, 0x0000FF00);
      int flood = 0;
      for (u64 snooped = 0x300000; flood < 300; snooped++) {
        if (dslice_of_region(snooped) != dslice_of_region(region) || set_of_region(snooped) == set_of_region(region)) continue;
        b.home.raw_snoop(FSNP_SHARED, (snooped << 5) | u64(flood % 32));
        flood++;
      }
      b.run(40);
      b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
      b.apb_write(REG_INJ_MASK0, 0xFF);
      b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 5, 1));
      u32 mask = b.apb_read(REG_INJ_MASK0);
      u32 ctrl = b.apb_read(REG_INJ_CTRL);
      if (!(ctrl & 1))
        b.env.error("test: ARM clear under a snoop flood (INJ_CTRL %08x), so the writes and the reset do not meet an armed injection", ctrl);
      else if (mask != 0x0C || ctrl != (inject_ctrl(region, 0, 0) | 1))
        b.env.error("test: injection registers written while ARM reads 1: INJ_MASK0 %08x, INJ_CTRL %08x, expected 0000000c and %08x",
                    mask, ctrl, inject_ctrl(region, 0, 0) | 1);
    }

    // Reset, with an APB read of STATUS and a request of slice 0 waiting from cycle 0
    long ready = -1, transfer = -1;
    u32 status = 0;
    u64 waiting = granule_in(region, 0, 3);
    b.stop_traffic();
    b.reset(1 + 2 * round);
    issue(b, 0, SREQ_READ_SHARED, waiting);
    b.pre_drive = [&](AgentIn& in) {
      if (ready >= 0) return;
      in.psel = true;
      in.penable = b.current() > 0;
      in.paddr = REG_STATUS;
    };
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (in.penable && out.pready && ready < 0) {
        ready = b.current();
        status = out.prdata;
      }
      if (in.sreq_valid[0] && out.sreq_ready[0] && transfer < 0) transfer = b.current();
    };
    b.run(INIT_CYCLES + 6);
    b.pre_drive = nullptr;
    b.monitor = nullptr;
    if (b.init_end() < 0 || ready != b.init_end() || transfer != b.init_end())
      b.env.error("test: APB read completed in cycle %ld and request transferred in cycle %ld, initialisation ended in %ld",
                  ready, transfer, b.init_end());
    if (status != 1) b.env.error("test: STATUS read in cycle E gave %08x", status);
    start(b);
    check_reset_values(b, round ? "after a reset with ARM set" : "after a reset during UE recovery", 1);
    settle(b);
    if (b.slices[0]->state(waiting) == GS_I) b.env.error("test: request waiting through the reset did not complete");
    random_load(b, others, 0.03);
    b.run(1500);
    b.stop_traffic();
    settle(b, 20000);
    for (u32 counter = 0; counter < 6; counter++)
      if (b.apb_read(cnt_reg(int(counter)))) b.env.error("test: counter %03x counted after the reset", cnt_reg(int(counter)));
    if (b.apb_read(REG_IRQ_RAW)) b.env.error("test: IRQ_RAW %03x after the reset", b.apb_read(REG_IRQ_RAW));
    b.flush_and_check();
    b.stop_traffic();
  }
}, true, 120000);

// SCRUB AND INJECTION UNDER LOAD
// Scrub every cycle must not delay directory-miss snoops past the target.
static TestRegistration ras_scrub_snoop_latency("ras_scrub_snoop_latency", [](Bench& b) {
  start(b);
  b.apb_write(REG_SCRUB_INTERVAL, 0);
  b.apb_write(REG_CONFIG, 0x00001002);
  b.run(200);
  std::set<u64> miss;
  for (int index = 0; index < 400; index++) {
    u64 granule = (region_number(1000 + index) << 5) | u64(index % 32);
    miss.insert(granule);
    b.home.raw_snoop(index % 3, granule);
  }
  b.run(2000);
  int worst = -1, count = 0;
  for (size_t index = 0; index < b.ref.snoop_latency.size(); index++)
    if (miss.count(b.ref.snoop_granule[index])) {
      worst = std::max(worst, b.ref.snoop_latency[index]);
      count++;
    }
  printf("scrub every cycle: snoop_miss_latency_max %d cycles over %d snoops (limit 8)\n", worst, count);
  if (count != 400) b.env.error("test: %d of 400 miss snoops answered", count);
  if (worst > 8) b.env.error("test: directory-miss snoop latency %d cycles with scrub on, the specification's limit is 8", worst);
  if (b.apb_read(cnt_reg(CNT_DIR_CE)) || b.apb_read(cnt_reg(CNT_DIR_UE))) b.env.error("test: scrub found errors nobody injected");
  b.flush_and_check();
});

// Random traffic with injections: single-bit errors in every codeword, two-bit
// errors in the tag copies (repaired from the other copy) and in the state
// codeword (UE recovery), all of which keep coherence. Every injection is
// reported at most once, with its type and region. It may go unreported only
// when an operation in its set can have rewritten the way from a read made
// before the corrupting write.
static TestRegistration random_inject("random_inject", [](Bench& b) {
  start(b);
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  std::vector<u64> regions;
  for (int region = 0; region < 6; region++) regions.push_back(region_number(100 + region));
  random_load(b, regions, 0.02);
  b.apb_write(REG_CONFIG, 0x00001002);
  b.apb_write(REG_SCRUB_INTERVAL, 64);

  // Set activity
  // The ports do not show when an operation reads or rewrites a directory row,
  // so every slice request and home snoop of the set since the last injection
  // counts as an operation that may have read the row before the corrupting write.
  u64 watched_region = 0;
  bool set_busy = false;
  auto same_set = [&](u64 granule) {
    u64 region = region_of(granule);
    return set_of_region(region) == set_of_region(watched_region) &&
           dslice_of_region(region) == dslice_of_region(watched_region);
  };
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && same_set(granule_of(in.sreq[slice].addr))) set_busy = true;
    if (in.rxsnp_valid && same_set(in.rxsnp.granule)) set_busy = true;
  };

  int corrected = 0, uncorrected = 0, injections = 0, vanished = 0;
  for (int round = 0; round < 24; round++) {
    u64 region = regions[b.env.rng.range(0, int(regions.size()) - 1)];
    watched_region = region;
    set_busy = false;
    b.run(b.env.rng.range(300, 900));
    int way = b.env.rng.range(0, 1);
    int codeword = b.env.rng.range(0, 2);
    int width = codeword ? 38 : 72;
    int bit = b.env.rng.range(0, width - 1);
    bool two = b.env.rng.chance(0.4);
    int other = (bit + b.env.rng.range(1, width - 1)) % width;
    u64 low = 0;
    u32 high = 0;
    for (int flip : {bit, two ? other : -1}) {
      if (flip < 0) continue;
      if (flip < 64) low |= 1ull << flip;
      else high |= 1u << (flip - 64);
    }
    // A second error in a way under recovery has no defined outcome
    b.run_until([&] { return !(b.apb_read(REG_STATUS) & STATUS_UE_BUSY); }, 3000, "end of the recovery");
    u32 ce_before = b.apb_read(cnt_reg(CNT_DIR_CE)), ue_before = b.apb_read(cnt_reg(CNT_DIR_UE));
    b.apb_write(REG_ERR_INFO, 1);
    if (!inject(b, region, way, codeword, low, high)) break;
    bool uncorrectable = two && codeword == 0;
    b.run(60);
    bool busy = set_busy;
    u32 ce = b.apb_read(cnt_reg(CNT_DIR_CE)) - ce_before, ue = b.apb_read(cnt_reg(CNT_DIR_UE)) - ue_before;
    u32 info = b.apb_read(REG_ERR_INFO);

    // Count and type
    // A two-bit state error of an invalid way is counted without a named
    // counter, and the ports do not show whether the way was valid.
    bool either = uncorrectable && ce + ue == 1;
    bool exact = either || (ce == u32(!uncorrectable) && ue == u32(uncorrectable));
    bool gone = ce == 0 && ue == 0 && busy;
    if (!exact && !gone)
      b.env.error("test: injection %d into region %" PRIx64 " way %d codeword %d mask %02x%016" PRIx64
                  " counted %u correctable and %u uncorrectable%s",
                  round, region, way, codeword, high, low, ce, ue, busy ? "" : " with no operation in its set");

    // Place of the first error
    u32 place = 1u | u32(dslice_of_region(region)) << 12 | u32(set_of_region(region)) << 16 | u32(way) << 24 |
                u32(codeword) << 28;
    u32 fields = 1u | 7u << 12 | 0x7Fu << 16 | 7u << 24 | 3u << 28;
    if (ce + ue && (info & fields) != place)
      b.env.error("test: injection %d into region %" PRIx64 " way %d codeword %d logged ERR_INFO %08x, expected %08x in bits %08x",
                  round, region, way, codeword, info, place, fields);
    corrected += int(ce);
    uncorrected += int(ue);
    vanished += gone;
    injections++;
  }
  b.monitor = nullptr;
  b.stop_traffic();
  settle(b, 40000);
  u32 ce = b.apb_read(cnt_reg(CNT_DIR_CE)), ue = b.apb_read(cnt_reg(CNT_DIR_UE));
  printf("%d injections: %d counted correctable, %d uncorrectable, %d overwritten before the scrub; CNT_DIR_CE %u, CNT_DIR_UE %u\n",
         injections, corrected, uncorrected, vanished, ce, ue);

  // A rewrite from a stale read needs an operation in the set in the few
  // cycles around the corrupting write, so most injections must be counted.
  if (4 * vanished > injections)
    b.env.error("test: %d of %d injections went unreported, the test's bound is a quarter", vanished, injections);
  if (injections != 24 || ce != u32(corrected) || ue != u32(uncorrected))
    b.env.error("test: CNT_DIR_CE %u and CNT_DIR_UE %u at the end, %d and %d counted at the injections", ce, ue, corrected,
                uncorrected);
  u32 raw = b.apb_read(REG_IRQ_RAW);
  if (uncorrected && !(raw & (1u << IRQ_UE_DONE))) b.env.error("test: uncorrectable errors counted but no UE_DONE (IRQ_RAW %03x)", raw);
  u32 status = b.apb_read(REG_STATUS);
  if (status != 1) b.env.error("test: STATUS reads %08x after the injections drained", status);
  b.flush_and_check(60000);
}, true, 400000);

// PENDING: NEEDS THE ATOMIC UNIT
// An uncorrectable error hits the entry of a region while a snoop and near
// atomics to one of its granules are outstanding.
static TestRegistration ras_ue_atomic_snoop("ras_ue_atomic_snoop", [](Bench& b) {
  start(b);
  b.snoop_bound(Bench::Recalls::UNCORRECTABLE);
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  u64 region = region_number(94);
  u64 granule = granule_in(region, 2, 0);
  u64 addr = (granule << 6) | 0x20;
  for (int slice = 0; slice < NUM_SLICES; slice++) issue(b, slice, SREQ_READ_UNIQUE, granule_in(region, slice, 1));
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) b.slices[slice]->store(granule_in(region, slice, 1));
  int sent = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++)
    sent += b.slices[slice]->atomic(addr, AOP_ADD, 1, 1ull << slice) ? 1 : 0;
  b.run_until([&] { return b.slices[0]->atomic_results + b.slices[1]->atomic_results > 0; }, 3000, "first atomic result");
  for (int slice = 0; slice < NUM_SLICES; slice++)
    sent += b.slices[slice]->atomic(addr, AOP_ADD, 1, 1ull << (8 + slice)) ? 1 : 0;
  b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
  b.apb_write(REG_INJ_MASK0, 0x11);
  b.apb_write(REG_INJ_CTRL, inject_ctrl(region, 0, 0) | 1);
  settle(b, 20000);
  int results = 0;
  for (auto& slice : b.slices) results += slice->atomic_results;
  if (results != sent) b.env.error("test: %d of %d atomics answered", results, sent);
  u32 raw = b.apb_read(REG_IRQ_RAW);
  if (!((raw >> IRQ_DIR_UE) & 1) || !((raw >> IRQ_UE_DONE) & 1)) b.env.error("test: IRQ_RAW %03x, expected DIR_UE and UE_DONE", raw);
  b.home.cpu_request(1, Home::CPU_READ, granule, FSNP_SHARED);
  settle(b);
  b.flush_and_check();
}, true);

}  // namespace tb
