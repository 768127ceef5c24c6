#pragma once

#include <functional>
#include <memory>
#include <vector>

#include "env.h"
#include "flits.h"
#include "home.h"
#include "ref.h"
#include "slice.h"

namespace tb {

std::unique_ptr<Dut> make_dut(int argc, char** argv);

class Bench {
 public:
  Bench(Env& env, Dut& dut);

  Env& env;
  Dut& dut;
  Ref ref;
  Home home;
  RecallAudit audit;
  std::vector<std::unique_ptr<Slice>> slices;
  u64 watchdog = 200000;  // cycles per test
  int assert_from_reset = 0;  // reset edges to pass before assertions are enabled, 0 for always on

  void cycle();
  void run(int cycles);
  bool run_until(const std::function<bool()>& done, int limit, const char* what);
  void reset(int cycles = 4);  // agent, slices and home link together
  void hold_reset(bool low) { force_reset_ = low; }
  bool in_service() const { return init_end_ >= 0 && current_ >= init_end_; }
  long current() const { return current_; }  // cycle number after the reset release
  long init_end() const { return init_end_; }  // cycle E of the last reset, -1 until seen
  // Snoop answer bound of the specification for the recalls a test causes, from
  // the slices' largest answer delay
  enum class Recalls { NONE, VICTIM, UNCORRECTABLE };
  void snoop_bound(Recalls recalls);

  void stop_traffic();
  bool drain(int limit = 20000);
  void flush_and_check(int limit = 40000);

  // APB
  u32 apb_read(u32 addr, bool* slverr = nullptr);
  void apb_write(u32 addr, u32 data, u32 strobes = 15, bool* slverr = nullptr);

  // Hooks run each cycle before the inputs are driven, and after the outputs settle
  std::function<void(AgentIn&)> pre_drive;
  std::function<void(const AgentIn&, const AgentOut&)> monitor;

  AgentIn in;
  AgentOut out;
  int irq_cycles = 0;

 private:
  bool force_reset_ = false;
  long current_ = -1;
  long init_end_ = -1;
  bool quiet_ = false;
  bool reset_seen_ = false;
  int reset_edges_ = 0;
  bool last_rst_n_ = true;
  AgentOut last_out_;
  bool last_srsp_ready_[NUM_SLICES] = {};
  bool last_ssnp_ready_[NUM_SLICES] = {};
  bool apb_active_ = false;
  void check_outputs();
};

}  // namespace tb
