#pragma once

#include <deque>
#include <functional>
#include <map>
#include <set>
#include <vector>

#include "env.h"
#include "flits.h"

namespace tb {

// Transaction-level reference of the agent as seen at its ports. It keeps the
// shadows the invariants are stated on, predicts what the agent may answer and
// send, and holds every data value to the latest write in the home's order.
class Ref {
 public:
  explicit Ref(Env& env) : env_(env) {
    for (long& granule : offered_granule_) granule = -1;
  }

  struct Config {
    bool evict_to_home = false;
    int snoop_bound = 0;  // cycles from RXSNP to the answer, 0 for none
    bool allow_far_atomics = false;
    bool atomics = false;       // slices send atomics and fences
    bool atomic_exact = false;  // atomics to a word are serialised, so each result is predicted
    bool timeouts = false;      // tracker and snoop timeouts may fire
    bool snoop_hold = true;     // snoop messages wait for unaccepted responses, as recall messages do
    bool repeat_requests = false;  // a slice may repeat a request for a granule, which must get SRSP_ERROR
  } cfg;
  int timeout_fills = 0;      // poisoned SRSP_DATA with state I
  int timeout_snoops = 0;     // poisoned SnpRespData of a snoop timeout

  // SLICE PORT EVENTS
  void sreq(int slice, const SReq& flit);
  void srsp(int slice, const SRsp& flit);
  void ssnp(int slice, const SSnp& flit);
  void ssnp_rsp(int slice, const SSnpRsp& flit);
  void srsp_offered(int slice, const SRsp* flit);  // response valid this cycle, or none

  // FABRIC EVENTS
  void txreq(const FReq& flit);
  void txrsp(const FTxRsp& flit);
  void txdat(const FDat& flit);
  void rxsnp(const FSnp& flit);
  void rxrsp(const FRxRsp& flit);
  void rxdat(const FDat& flit);

  // MODEL EVENTS
  void gpu_write(u64 granule, const Data& data);
  void cpu_write(u64 granule, const Data& data);
  void cpu_read(u64 granule, const Data& data, const char* what);
  bool settled(u64 granule) const { return !unsettled_.count(granule); }
  void set_latest(u64 granule, const Data& data) {
    latest_[granule] = data;
    atomic_write(granule, data);
  }
  std::function<Data(u64)> initial_value;  // memory content of a granule nobody has written
  bool has_latest(u64 granule) const { return latest_.count(granule) != 0; }
  const Data& latest(u64 granule) {
    if (!has_latest(granule) && initial_value) latest_[granule] = initial_value(granule);
    return latest_[granule];
  }
  int home_state(u64 granule) const;

  void reset();
  void end_of_cycle();
  void final_checks();  // after drain and flush
  void check_atomic_order();  // ADD atomics with one-bit operands form one sequential order
  void far_executed(int txn, u64 result, int poison);  // the home performs a far atomic
  bool atomic_line_held(u64 granule) const;
  int far_atomics_sent = 0;
  void writes_timed_out(u64 granule);  // the writeback's tracker timeout may have fired, so its writes are performed
  bool quiet() const;   // nothing outstanding anywhere
  std::string pending_summary() const;

  // MEASUREMENTS
  std::vector<int> snoop_latency;  // RXSNP flit to first answer flit
  struct FenceStats {
    int accepted = 0;
    int completed = 0;
    int dropped = 0;             // open at a reset
    int releases_waiting = 0;    // system releases that covered a write not yet performed
    int waited_comp = 0;         // ... whose last covered write was performed by a Comp
    int waited_snoop = 0;        // ... by a SnpRespData
    int later_write_open = 0;    // release completed while a later write of its stream was outstanding
    int same_cycle_cover = 0;    // release covering a write accepted in its own cycle on another port
    int order_inversions = 0;    // SRSP_FENCE valid while an earlier fence of the stream had none yet
  } fence_stats;
  std::vector<bool> snoop_forwarded;
  std::vector<u64> snoop_granule;
  int srsp_data_count = 0;
  int compdata_beats = 0;

 private:
  struct SliceReq {
    int op = 0, txn = 0, slice = 0;
    u64 granule = 0;
    u64 accepted = 0;
    int beats_in = 0;       // writeback beats received
    bool copy_lost = false;  // CleanUnique whose S copy a message took
    u64 lost_cycle = 0;
    bool sent_home = false;
    int home_txn = -1;
    bool rsp_seen = false;
    int rsp_beats = 0;
    bool had_data = false;   // WriteBackFull issued while the slice was dirty
  };
  struct HomeTxn {
    int op = 0;
    u64 granule = 0;
    u64 addr = 0;
    bool held = false;
    int held_type = 0;
    bool lost = false;          // CleanUnique lost its copy while held
    int compdata_mask = 0;
    int compdata_state = 0;
    int dbid = -1;
    Data fill;                  // CompData as the agent must pass it on
    bool fill_delivered = false;
    bool ack_allowed = false;
    bool failed = false;
    bool wdata_expected = false;
    int wdata_beats = 0;
    bool wdata_valid = false;
    Data wdata;
    int slice_req = -1;         // key into slice_reqs_, -1 for claimed writebacks
    bool acquisition = false;   // ReadUnique of the atomic unit
    int maybe_slice_req = -1;   // ReadUnique that is either an acquisition or this slice request
    int owner_state = GS_I;     // owning slice's shadow when the flit left
    int line_event = -1;        // EV_START taken for this ReadUnique before the slice showed whose it was
  };
  struct HomeSnoop {
    int op = 0;
    u64 granule = 0;
    u64 cycle = 0;
    bool forwarded = false;
    bool dropped = false;  // header parity error
    std::vector<int> answer_states;
    std::vector<bool> answer_dirty;
    std::vector<bool> answer_recall;
    std::vector<Data> answer_data;
    int dat_beats = 0;
    int dat_state = 0;
    Data dat;
  };
  struct Message {
    int op = 0;
    u64 granule = 0;
    u64 cycle = 0;
    int beats = 0;
    SSnpRsp first;
    Data data;
  };
  struct Atomic {
    int slice = 0, txn = 0, aop = 0, asize = 0, poison = 0, stream = 0;
    u64 addr = 0, operand = 0, compare = 0;
    u64 accepted = 0;
    bool error = false;
    bool answered = false;
    bool far = false;
    bool far_done = false;
    bool behind_release = false;  // not yet sent far when a release covering it completed
    u64 far_result = 0;
    int far_poison = 0;
    u64 result = 0;
    int result_poison = 0;
    bool timed_out = false;  // answered zero and poisoned by a tracker timeout
    std::vector<int> far_twins;  // port heads whose fields the far flit also carried
  };
  struct Fence {
    int slice = 0, txn = 0, stream = 0, kind = 0, scope = 0;
    u64 accepted = 0;
    bool offered = false;  // SRSP_FENCE valid at the port, which counts as its completion
    u64 offered_cycle = 0;
    bool done = false;     // SRSP_FENCE taken by the slice, or dropped by a reset
    u64 done_cycle = 0;
  };
  enum PerformedBy { BY_NONE, BY_ACCEPTANCE, BY_COMP, BY_SNOOP, BY_ATOMIC, BY_RESET, BY_TIMEOUT };
  struct Write {
    int stream = 0;
    u64 accepted = 0;
    u64 granule = 0;
    bool performed = false;
    u64 performed_cycle = 0;
    int performed_by = BY_NONE;
    int atomic = -1;  // index into atomics_ for an atomic
  };
  struct WordValue {
    u64 value = 0;
    int poison = 0;
    u64 initial = 0;  // before the first atomic
  };

  std::vector<Atomic> atomics_;
  std::map<int, int> atomic_open_;     // slice*256+txn to atomics_ index
  std::map<int, int> far_open_;        // home txn to atomics_ index
  std::map<u64, int> atomic_pending_;  // granule to atomics outstanding
  std::set<u64> unsettled_;            // granules whose data atomics are changing
  std::set<u64> atomic_granules_;
  std::map<u64, WordValue> words_;     // expected value of each atomic word, by 8-byte address
  std::vector<Fence> fences_;
  std::map<int, int> fence_open_;      // slice*256+txn to fences_ index
  std::vector<Write> writes_;
  std::map<int, u64> error_expected_;  // slice*256+txn of requests that must get SRSP_ERROR
  std::map<int, u64> refused_repeats_; // granule of each repeat refused with code 6, until its SRSP_ERROR is taken
  bool float_host_checked_ = false;

  // Home order of each granule that atomics touch, replayed at the end
  enum { EV_WRITE, EV_START, EV_END, EV_FAR };
  struct AtomicEvent {
    int kind = EV_WRITE;
    Data data;
    bool has_data = false;
    int atomic = -1;
    u64 result = 0;
    int poison = 0;
    u64 cycle = 0;
  };
  struct AtomicHistory {
    std::vector<AtomicEvent> events;
    std::vector<int> ports[NUM_SLICES];  // atomics_ indices in port order
    bool line_held = false;
  };
  std::map<u64, AtomicHistory> histories_;
  void atomic_write(u64 granule, const Data& data);
  void atomic_line_start(int txn);
  bool atomic_line_end(u64 granule, const Data* data);
  void bind_acquisition(int req_key);
  void replay_atomics(u64 granule, AtomicHistory& history);
  void rebind_far(int index, u64 result, int poison);
  void sreq_other(int slice, const SReq& flit);
  bool srsp_other(int slice, const SRsp& flit);
  void performed(u64 granule, u64 before, int by);
  void fence_offered(Fence& fence);

  struct Granule {
    int slice_state = GS_I;  // shadow of the owning slice
    int home_state = GS_I;   // shadow of the agent at the home
    bool dirty_pending = false;
    bool dirtied = false;
    int valid_sends = 0;
    int home_active = -1;    // agent txn at the home
    int snoop = -1;          // home snoop outstanding
    bool wb_pending = false;
    bool evict_pending = false;
    int claims = 0;          // dirty data the agent took from the slice and still owes
    u64 dropped = 0;         // cycle of the slice's last Evict or WriteBackFull
    bool dir_kept = false;   // directory still S after a timed-out CleanUnique dropped the slice's copy
  };

  Env& env_;
  std::map<u64, Data> latest_;
  std::map<u64, Granule> granules_;
  std::map<int, SliceReq> slice_reqs_;            // key slice*256+txn
  std::map<int, SReq> wb_first_beat_;             // per slice
  std::map<int, HomeTxn> home_txns_;              // by tracker txn
  std::map<int, int> dbid_to_txn_;                // CompData or Comp dbid awaiting CompAck
  std::map<int, int> wdata_dbid_to_txn_;          // DBIDResp dbid awaiting WriteData
  std::map<int, HomeSnoop> snoops_;               // by home snoop txn
  std::map<int, Message> messages_;               // key slice*1024+id
  std::map<int, SRsp> srsp_first_beat_;           // per slice
  std::deque<int> held_[3];                       // RetryAck order per credit type
  int grants_[3] = {};                            // PCrdGrants received
  int no_retry_sends_[3] = {};                    // sends with AllowRetry 0
  int dat_snoop_ = -1;                            // TXDAT granule in progress
  int dat_wdata_ = -1;
  int dat_beat_next_ = 0;
  std::set<int> acks_;                            // CompAck dbids
  std::map<u64, int> wb_claims_;                  // granule to claimed writebacks not yet sent
  long offered_granule_[NUM_SLICES];              // granule of the response valid at each port, -1 for none
  std::map<int, HomeTxn> acked_fills_;            // reads whose CompAck left before the slice took the fill, by slice request

  Granule& g(u64 granule) { return granules_[granule]; }
  int slice_req_for(u64 granule, int slice) const;
  bool refused_repeat_for(u64 granule, int slice) const;
  void close_epoch(u64 granule, const char* why);
  void data_sent(u64 granule, const Data& data, const char* what);
  void check_snoop_answer(int txn, bool with_data, int state, const Data* data);
  const HomeTxn* fill_of(int req_key, const SliceReq& req);
};

}  // namespace tb
