#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "env.h"
#include "flits.h"
#include "ref.h"

namespace tb {

// Home node of the coherent fabric with the CPU caches behind it. It orders
// every transaction per granule, snoops the agent on behalf of the CPUs and
// keeps memory.
class Home {
 public:
  enum CpuOp { CPU_READ, CPU_WRITE, CPU_ATOMIC_ADD, CPU_FLUSH, CPU_SNOOP };

  struct Config {
    int latency = 96;
    int latency_jitter = 0;
    int cpu_latency = 12;
    int credit_start = 0;         // first cycle after reset release that TX credits are given
    int credit_delay_min = 1;     // TX credit return after the flit
    int credit_delay_max = 4;
    double retry_prob = 0;
    int grant_delay_min = 4;
    int grant_delay_max = 40;
    double spare_grant_prob = 0;  // per cycle, a grant with nothing held
    double unique_on_shared_prob = 0.3;
    double beat_swap_prob = 0.3;
    int second_beat_delay = 0;    // cycles the second CompData beat is held back
    double rx_gap_prob = 0;       // a cycle with no RX flit although one is ready
    int cpus = 2;
    double cpu_prob = 0;          // per cycle, a CPU request to a granule of cpu_pool
    std::vector<u64> cpu_pool;
    double extra_snoop_prob = 0.1;  // snoop for a CPU read although the agent holds S or I
    double poison_prob = 0;       // CompData word poisoned
    double data_parity_prob = 0;  // CompData word with a wrong parity bit
    bool hold_credits[3] = {};    // return no TX credits on TXREQ, TXRSP, TXDAT
    int write_comp_delay = 2;     // cycles from the last WriteData beat to Comp
    std::function<bool(u64)> hold_write;  // keeps an agent writeback of the granule waiting while true
  } cfg;

  Home(Env& env, Ref& ref) : env_(env), ref_(ref) {}

  void step();
  void drive(AgentIn& in);
  void observe(const AgentIn& in, const AgentOut& out);
  void reset();
  void release(u64 cycle0) { cycle0_ = cycle0; }  // cycle 0 after reset

  // Directed stimulus
  void cpu_request(int cpu, int op, u64 granule, int snoop_op = -1);
  void raw_snoop(int op, u64 granule);
  void raw_response(const FRxRsp& flit) { send_rsp(flit); }  // an RXRSP flit of the test's own
  void raw_data(FDat flit) {  // an RXDAT flit of the test's own
    flit.set_parity();
    rxdat_q_.push_back({env_.cycle, flit});
  }
  void corrupt_next(int channel, bool header);  // 0 RXSNP, 1 RXRSP, 2 RXDAT
  void poison_next_compdata(int mask) { poison_next_ = mask; }
  Data& memory(u64 granule);
  bool idle() const;
  std::string pending_summary() const;
  int cpu_state(int cpu, u64 granule);
  int agent_state(u64 granule);
  void check_memory();
  int rx_credits(int channel) const;
  int tx_credits(int channel) const { return tx_held_[channel]; }  // memory against the latest write, after the GPU has flushed

  // Counters for the measurements
  u64 rxdat_valid_cycles = 0;
  u64 first_txreq_cycle = 0;
  std::vector<u64> rxdat_cycles;
  int retries_sent = 0;
  int grants_sent = 0;
  int snoops_sent = 0;
  int dropped_rx = 0;  // flits sent with a header parity error
  std::vector<u64> rxdat_no_credit;   // cycles a CompData beat waited for an RXDAT credit
  std::vector<int> reads_open;        // agent transactions open at the home, sampled each cycle

 private:
  struct Txn {
    bool cpu = false;
    int who = 0;   // CPU index or agent txn
    int op = 0;    // CpuOp or FReqOp
    u64 granule = 0;
    u64 addr = 0;
    int phase = 0;
    u64 due = 0;
    int dbid = -1;
    int snoop_op = -1;
    int wbeats = 0;
    bool wvalid = false;
    Data wdata;
    FReq req;
  };
  struct Line {
    Data mem;
    int agent = GS_I;
    int cpu[8] = {};
    bool cpu_dirty[8] = {};
    Data cpu_data[8];
    std::deque<int> queue;  // txn ids in order
    int snoop = -1;
  };
  struct Snoop {
    int op = 0;
    u64 granule = 0;
    int txn_id = -1;  // home txn waiting, -1 for a raw snoop
    int beats = 0;
    Data data;
    int state = 0;
  };
  template <typename T>
  struct Timed {
    u64 at;
    T flit;
  };

  Env& env_;
  Ref& ref_;
  u64 cycle0_ = 0;
  std::map<u64, Line> lines_;
  std::map<int, Txn> txns_;
  int next_id_ = 1;
  std::map<int, int> agent_txn_;  // agent txn to home txn id
  std::map<int, int> dbids_;      // dbid to home txn id
  std::set<int> free_dbids_;
  std::map<int, Snoop> snoops_;   // by snoop txn
  std::set<int> free_snoop_ids_;
  std::deque<Timed<FSnp>> rxsnp_q_;
  std::deque<Timed<FRxRsp>> rxrsp_q_;
  std::multimap<u64, std::pair<FRxRsp, int>> late_comps_;  // writeback Comps held for write_comp_delay, with their txn
  std::deque<Timed<FDat>> rxdat_q_;
  std::deque<std::pair<int, u64>> raw_snoops_;
  int rx_credits_[3] = {};
  int tx_held_[3] = {};
  std::multiset<u64> tx_returns_[3];
  std::deque<FReq> held_[3];  // Retry-held requests by type
  std::deque<std::pair<u64, int>> grants_due_;
  bool drove_[3] = {};
  bool lcrd_[3] = {};
  int corrupt_header_[3] = {};
  int corrupt_data_ = 0;
  int poison_next_ = 0;
  int dat_beat_next_ = 0;
  u64 credit_reset_ = 0;

  Line& line(u64 granule);
  int new_txn(const Txn& txn);
  void advance(Line& line, u64 granule);
  void start(Txn& txn, Line& line);
  void finish(int id);
  void pull_cpus(Line& line, u64 granule, int keep_cpu, bool invalidate);
  void send_snoop(int op, u64 granule, int txn_id);
  void snoop_done(int snoop_txn);
  void send_rsp(FRxRsp flit, u64 delay = 0);
  void send_compdata(Txn& txn, Line& line, int state);
  void receive_txreq(const FReq& flit);
  void receive_txrsp(const FTxRsp& flit);
  void receive_txdat(const FDat& flit);
  Data fresh_data(u64 granule, int cpu);
  u64 serial_ = 0;
};

}  // namespace tb
