#pragma once

#include <algorithm>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

struct TestInfo {
  std::function<void(Bench&)> body;
  bool pending = false;  // exercises a unit that is specified but not built
  u64 watchdog = 200000;
};

std::map<std::string, TestInfo>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, std::function<void(Bench&)> body, bool pending = false, u64 watchdog = 200000) {
    test_registry()[name] = {body, pending, watchdog};
  }
};

// Addresses used by the tests
u64 granule_on(int slice, int region, int index = 0);  // index-th granule of region owned by slice
u64 region_base(int region);
u64 region_number(int region);
u64 granule_in(u64 region, int slice, int index);
std::vector<u64> conflict_regions(int set, int count);  // regions of one directory set and slice

// Fabric flits seen by the tests
struct Tap {
  std::vector<FReq> txreq;
  std::vector<u64> txreq_cycle;
  std::vector<FTxRsp> txrsp;
  std::vector<u64> txrsp_cycle;
  std::vector<FDat> txdat;
  std::vector<SSnp> messages;
  std::vector<int> message_slice;
  std::vector<u64> message_cycle;
  std::vector<FRxRsp> rxrsp;
  int count_txreq(int op) const {
    return int(std::count_if(txreq.begin(), txreq.end(), [&](const FReq& flit) { return flit.op == op; }));
  }
};

// Shared steps
void start(Bench& b);
void issue(Bench& b, int slice, int op, u64 granule);
bool settle(Bench& b, int limit = 5000);
bool atomics_answered(Bench& b);  // no slice has an atomic outstanding
void use_atomics(Bench& b);  // the reference model takes near and far atomics
// Waits for every atomic result, then a CPU read snoops each granule, so the data that left can
// be held to the results
void take_lines(Bench& b, const std::vector<u64>& granules);
// WriteBackFull of the granule's latest data as a raw request on txn 255, so the slice keeps its
// line; the slice sends nothing else while txn 255 is in use
void raw_writeback(Bench& b, int slice, u64 granule);
void expect_state(Bench& b, int slice, u64 granule, int state);
void tap(Bench& b, Tap& record);
void fill_set(Bench& b, const std::vector<u64>& regions);  // ways 1 to 7 of the set, two granules each
void take_victim(Bench& b, const std::vector<u64>& regions);
int count_for(const Tap& record, int op, u64 granule, u64* first_cycle = nullptr);
void on_message(Bench& b, u64 granule, int op, std::function<void()> action);

// Registers and injection of the read-lifetime and corner tests
namespace reg {
constexpr u32 STATUS = 0x010, CONFIG = 0x020, SCRUB_INTERVAL = 0x024, TRK_TIMEOUT = 0x028, SNP_TIMEOUT = 0x02C;
constexpr u32 IRQ_RAW = 0x048, ERR_INFO = 0x050, ERR_ADDR_LO = 0x054, ERR_ADDR_HI = 0x058, ERR_SYNDROME = 0x05C;
constexpr u32 CNT_DIR_CE = 0x080, CNT_DIR_UE = 0x084, CNT_TIMEOUT = 0x090, CNT_PROTOCOL = 0x094;
constexpr u32 INJ_CTRL = 0x0C0, INJ_MASK0 = 0x0C4, INJ_MASK1 = 0x0C8, INJ_MASK2 = 0x0CC;
constexpr u32 ID = 0x000, PERF_ATOMIC_FAR = 0x0B8;
constexpr int DIR_CE = 0, DIR_UE = 1, UE_DONE = 2, TRK_TMO = 6, SNP_TMO = 7, PROTOCOL = 8;  // IRQ_RAW bits
constexpr u32 STATUS_UE_BUSY = 4;
}  // namespace reg
void inject_error(Bench& b, u64 region, int way, int codeword, u64 mask);  // arms one injection, waits for ARM to clear
bool irq_raw_bit(Bench& b, int bit);

}  // namespace tb
