#pragma once

#include <algorithm>
#include <vector>

#include "tests.h"

namespace tb {

// REGISTER MAP
enum Reg : u32 {
  REG_ID = 0x000,
  REG_VERSION = 0x004,
  REG_HWCFG = 0x008,
  REG_STATUS = 0x010,
  REG_CONFIG = 0x020,
  REG_SCRUB_INTERVAL = 0x024,
  REG_TRK_TIMEOUT = 0x028,
  REG_SNP_TIMEOUT = 0x02C,
  REG_IRQ_STATUS = 0x040,
  REG_IRQ_ENABLE = 0x044,
  REG_IRQ_RAW = 0x048,
  REG_ERR_INFO = 0x050,
  REG_ERR_ADDR_LO = 0x054,
  REG_ERR_ADDR_HI = 0x058,
  REG_ERR_SYNDROME = 0x05C,
  REG_CNT_DIR_CE = 0x080,
  REG_PERF_SNP_DIR = 0x0A0,
  REG_PERF_SNP_FWD = 0x0A4,
  REG_PERF_RECALL = 0x0A8,
  REG_PERF_READ = 0x0AC,
  REG_PERF_WRITEBACK = 0x0B0,
  REG_PERF_ATOMIC_NEAR = 0x0B4,
  REG_PERF_ATOMIC_FAR = 0x0B8,
  REG_INJ_CTRL = 0x0C0,
  REG_INJ_MASK0 = 0x0C4,
  REG_INJ_MASK1 = 0x0C8,
  REG_INJ_MASK2 = 0x0CC,
  REG_CNT_CTRL = 0x0FC,
};

enum IrqBit { IRQ_DIR_CE, IRQ_DIR_UE, IRQ_UE_DONE, IRQ_FATAL, IRQ_DATA_PAR, IRQ_POISON, IRQ_TRK_TMO, IRQ_SNP_TMO, IRQ_PROTOCOL, IRQ_UNEXP };
enum Counter { CNT_DIR_CE, CNT_DIR_UE, CNT_PARITY, CNT_POISON, CNT_TIMEOUT, CNT_PROTOCOL };
enum ErrType {
  ERR_HDR_PARITY = 1,
  ERR_TAG_FATAL,
  ERR_DIR_UE,
  ERR_TRK_TIMEOUT,
  ERR_SNP_TIMEOUT,
  ERR_RCL_TIMEOUT,
  ERR_UNEXPECTED,
  ERR_PROTOCOL,
  ERR_DATA_PARITY,
  ERR_POISON,
  ERR_DIR_CE
};
enum ErrUnit { UNIT_FABRIC, UNIT_XBAR, UNIT_DIR, UNIT_TRACKER, UNIT_SNOOP, UNIT_RECALL };
constexpr u32 PROTOCOL_DIRTY_NO_LINE = 10;  // syndrome of a dirty answer to a message with no line reserved

constexpr u32 STATUS_FATAL = 2;
constexpr u32 STATUS_UE_BUSY = 4;
constexpr u32 ENABLE_RESET = 0x3DA;

inline u32 cnt_reg(int counter) { return 0x080 + 4 * u32(counter); }

// ERROR LOG REFERENCE
// Directory syndromes depend on the SECDED matrix, which is not given at the
// ports, so for them only a nonzero value inside the field is required.
struct ErrorEvent {
  int type = 0;
  int unit = 0;
  int instance = 0;
  u64 addr = 0;
  u32 syndrome = 0;
  bool syndrome_known = true;
  bool check_addr = true;
  int set = 0, way = 0, codeword = 0;
  bool either_tag_copy = false;  // CODEWORD may name tag copy 0 or 1
};

class ErrorLog {
 public:
  u32 raw = 0;
  u32 enable = ENABLE_RESET;
  u64 counters[6] = {};
  bool valid = false;
  bool overflow = false;
  bool fatal = false;
  ErrorEvent first;

  // Events of one cycle: the lowest type wins, then the lowest unit and instance.
  void log(std::vector<ErrorEvent> events) {
    if (events.empty()) return;
    for (const ErrorEvent& event : events) {
      raw |= 1u << irq_bit(event.type);
      u64& count = counters[counter_of(event.type)];
      if (count < 0xFFFFFFFFull) count++;
      if (event.type == ERR_HDR_PARITY || event.type == ERR_TAG_FATAL) fatal = true;
    }
    std::sort(events.begin(), events.end(), [](const ErrorEvent& a, const ErrorEvent& b) {
      if (a.type != b.type) return a.type < b.type;
      if (a.unit != b.unit) return a.unit < b.unit;
      return a.instance < b.instance;
    });
    if (valid) {
      overflow = true;
    } else {
      valid = true;
      first = events[0];
    }
  }
  void log(const ErrorEvent& event) { log(std::vector<ErrorEvent>{event}); }
  void done_ue() { raw |= 1u << IRQ_UE_DONE; }
  void clear_irq(u32 mask) { raw &= ~mask; }
  void clear_capture() { valid = overflow = false; }
  void clear_counters(u32 bits) {
    if (bits & 1)
      for (u64& count : counters) count = 0;
  }

  static int irq_bit(int type) {
    static const int bits[12] = {0, IRQ_FATAL, IRQ_FATAL, IRQ_DIR_UE, IRQ_TRK_TMO, IRQ_SNP_TMO, IRQ_SNP_TMO,
                                 IRQ_UNEXP, IRQ_PROTOCOL, IRQ_DATA_PAR, IRQ_POISON, IRQ_DIR_CE};
    return bits[type];
  }
  static int counter_of(int type) {
    static const int counters[12] = {0, CNT_PARITY, CNT_DIR_UE, CNT_DIR_UE, CNT_TIMEOUT, CNT_TIMEOUT, CNT_TIMEOUT,
                                     CNT_PROTOCOL, CNT_PROTOCOL, CNT_PARITY, CNT_POISON, CNT_DIR_CE};
    return counters[type];
  }

  // Logging has no bounded delay after its event, so a few cycles pass first.
  void check(Bench& b, const char* when) const {
    b.run(32);
    auto expect = [&](u32 addr, u32 value, const char* name) {
      u32 seen = b.apb_read(addr);
      if (seen != value) b.env.error("test: %s: %s reads %08x, expected %08x", when, name, seen, value);
    };
    expect(REG_IRQ_RAW, raw, "IRQ_RAW");
    expect(REG_IRQ_STATUS, raw & (enable | (1u << IRQ_FATAL)), "IRQ_STATUS");
    static const char* names[6] = {"CNT_DIR_CE", "CNT_DIR_UE", "CNT_PARITY", "CNT_POISON", "CNT_TIMEOUT", "CNT_PROTOCOL"};
    for (int counter = 0; counter < 6; counter++) expect(cnt_reg(counter), u32(counters[counter]), names[counter]);
    u32 status = b.apb_read(REG_STATUS);
    if (bool(status & STATUS_FATAL) != fatal) b.env.error("test: %s: STATUS reads %08x, FATAL expected %d", when, status, fatal);

    if (!valid) {
      expect(REG_ERR_INFO, 0, "ERR_INFO");
      expect(REG_ERR_ADDR_LO, 0, "ERR_ADDR_LO");
      expect(REG_ERR_ADDR_HI, 0, "ERR_ADDR_HI");
      expect(REG_ERR_SYNDROME, 0, "ERR_SYNDROME");
      return;
    }
    bool directory = first.type == ERR_DIR_UE || first.type == ERR_DIR_CE || first.type == ERR_TAG_FATAL;
    u32 info = 1u | (overflow ? 2u : 0u) | u32(first.type) << 4 | u32(first.unit) << 8 | u32(first.instance) << 12;
    if (directory) info |= u32(first.set) << 16 | u32(first.way) << 24 | u32(first.codeword) << 28;
    if (first.either_tag_copy) {
      u32 seen = b.apb_read(REG_ERR_INFO);
      u32 codeword = (seen >> 28) & 3;
      info &= ~(3u << 28);
      if ((seen & ~(3u << 28)) != info || (codeword != 1 && codeword != 2))
        b.env.error("test: %s: ERR_INFO reads %08x, expected %08x with CODEWORD 1 or 2", when, seen, info | 1u << 28);
    } else {
      expect(REG_ERR_INFO, info, "ERR_INFO");
    }
    if (first.check_addr) {
      expect(REG_ERR_ADDR_LO, u32(first.addr), "ERR_ADDR_LO");
      expect(REG_ERR_ADDR_HI, u32(first.addr >> 32), "ERR_ADDR_HI");
    }
    u32 syndrome = b.apb_read(REG_ERR_SYNDROME);
    if (first.syndrome_known) {
      if (syndrome != first.syndrome)
        b.env.error("test: %s: ERR_SYNDROME reads %08x, expected %08x", when, syndrome, first.syndrome);
    } else {
      u32 field = first.type == ERR_TAG_FATAL ? 0xFFFF : 0xFF;
      bool each_copy = first.type != ERR_TAG_FATAL || ((syndrome & 0xFF) && (syndrome & 0xFF00));
      if (!syndrome || (syndrome & ~field) || !each_copy)
        b.env.error("test: %s: ERR_SYNDROME reads %08x, expected a nonzero SECDED syndrome in %x%s", when, syndrome, field,
                    first.type == ERR_TAG_FATAL ? " for each copy" : "");
    }
  }
};

}  // namespace tb
