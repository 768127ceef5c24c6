#pragma once

#include <deque>
#include <map>
#include <set>
#include <vector>

#include "env.h"
#include "flits.h"
#include "ref.h"

namespace tb {

// Recall messages that found their slice holding the granule I with nothing in
// flight. Uncorrectable-error recovery sends a message for every granule of the
// region, less those a forwarded snoop has already taken, so once an injection
// has been armed such a message is kept until its recall shows whether it
// reached more than half of the region. A victim is the way with the fewest
// present granules, so its recall rarely reaches that many.
class RecallAudit {
 public:
  static constexpr int RECOVERY_MESSAGES = 17;
  explicit RecallAudit(Env& env) : env_(env) {}
  bool recovery_possible = false;  // an injection was armed since the last reset

  void message(int slice, const SSnp& flit, bool unexpected);
  void answered(int slice, int id);
  void finish();  // every recall has ended
  void reset();

 private:
  struct Sent {
    int slice = 0;
    int id = 0;
    u64 granule = 0;
    u64 cycle = 0;
    u64 answered = 0;       // 0 while the answer is outstanding
    bool suspect = false;   // to a granule held I, kept for the recall's count
  };
  struct Recall {
    u64 region = 0;
    std::vector<Sent> sent;
    bool recovery = false;  // reached more than half of the region
  };
  Env& env_;
  std::map<int, Recall> recalls_;  // by recall entry
  void close(const Recall& recall);
  void split(Recall& recall, int index);
  static int reached(const std::vector<Sent>& sent);  // granules of the region with a message
};

// One GPU L2 slice as the agent sees it: a finite set of coherent granules,
// a writeback buffer and the slice rules of the port.
class Slice {
 public:
  struct Config {
    int capacity = 64;            // granules held, fills in flight included
    int max_outstanding = 16;
    double request_prob = 0;      // per cycle, a random request from the pool
    double store_prob = 0;        // per cycle, a store to a held U granule
    double upgrade_prob = 0.2;    // a request is an upgrade of a held S granule
    double unique_prob = 0.3;     // a read asks for U
    double drop_prob = 0.05;      // a request is a voluntary eviction
    double sreq_valid_prob = 1;   // backpressure on each channel
    double srsp_ready_prob = 1;
    double ssnp_ready_prob = 1;
    int answer_delay_min = 0;
    int answer_delay_max = 4;
    double keep_shared_prob = 0.5;
    double poison_prob = 0;       // a stored word is poisoned
    double evict_oldest = 0;      // at capacity, evict the oldest clean granule only
    bool sequential = false;      // walk the pool in order instead of at random
    int write_stream = 0;         // fence stream of writebacks
    bool hold_requests = false;   // present no new request flit
    std::vector<u64> pool;
  } cfg;

  Slice(Env& env, Ref& ref, int id) : env_(env), ref_(ref), id_(id) {}
  RecallAudit* audit = nullptr;

  void step();
  void drive(AgentIn& in);
  void observe(const AgentIn& in, const AgentOut& out);
  void reset();

  // Directed requests, refused (false) when the slice rules forbid them now
  bool read_shared(u64 granule);
  bool read_unique(u64 granule);
  bool clean_unique(u64 granule);
  bool writeback(u64 granule);
  bool evict(u64 granule);
  bool store(u64 granule);
  bool raw_request(const SReq& flit, bool two_beats);  // no slice-rule checks
  bool atomic(u64 addr, int aop, int asize, u64 operand, u64 compare = 0, int poison = 0, int stream = 0);
  bool fence(int stream, int kind, int scope);
  int atomics_outstanding() const { return atomics_out_; }
  bool atomic_pending(u64 granule) const;
  int fences_outstanding() const { return fences_out_; }
  int atomic_results = 0;
  std::vector<u64> result_cycles;
  void flush();  // give up every granule
  void drop(u64 granule) { cache_.erase(granule); }  // a line the agent no longer tracks, kept by a raw writeback

  int state(u64 granule) const;
  bool dirty(u64 granule) const;
  bool busy(u64 granule) const { return pending_.count(granule) != 0; }
  bool idle() const;
  bool answers_pending() const { return !answers_.empty(); }
  int held() const { return int(cache_.size()); }
  int errors_seen = 0;  // SRSP_ERROR responses
  int fills = 0;
  u64 last_fill_cycle = 0;

  // Breaks a slice rule once: the next message for the granule, while it is
  // held S, is answered I with this data marked dirty. The agent takes such an
  // answer as clean (code 10), so the reference model is given it clean.
  void answer_dirty_once(u64 granule, const Data& data);
  struct DirtyOnce {
    bool armed = false;
    u64 granule = 0;
    Data data;
    int message_op = -1;  // message that got the answer
    int message_id = -1;
    u64 taken = 0;        // cycle the agent took its last beat, 0 before
  } dirty_once;

 private:
  struct Line {
    int state = GS_I;
    bool dirty = false;
    Data data;
    u64 used = 0;
  };
  struct Pending {
    int op = 0;
    int txn = 0;
    u64 granule = 0;
  };
  struct Answer {
    u64 at = 0;
    SSnpRsp flit[2];
    int beats = 1;
    bool broken = false;  // the answer of answer_dirty_once
  };

  Env& env_;
  Ref& ref_;
  int id_;
  std::map<u64, Line> cache_;
  std::map<u64, Data> wb_buffer_;     // dirty data until SRSP_WB_COMP
  std::map<u64, bool> wb_given_;      // a message took the buffered data
  std::set<u64> late_recall_;         // held I, and a recall message may still come
  std::map<u64, Pending> pending_;    // by granule
  std::map<int, u64> txn_granule_;    // by txn
  std::map<int, int> txn_other_;      // atomics and fences, by txn
  std::map<int, u64> atomic_granule_; // granule of each outstanding atomic, by txn
  int atomics_out_ = 0;
  int fences_out_ = 0;
  std::deque<SReq> sreq_q_;
  bool sreq_presented_ = false;
  std::deque<Answer> answers_;
  int answer_beat_ = 0;
  SRsp fill_first_;
  bool fill_half_ = false;
  int next_txn_ = 0;
  size_t next_pool_ = 0;
  u64 serial_ = 0;
  bool srsp_ready_ = false;
  bool ssnp_ready_ = false;
  bool sreq_valid_ = false;
  bool ssnp_rsp_valid_ = false;

  int alloc_txn();
  bool issue(int op, u64 granule);
  int fills_in_flight() const;
  bool make_room();
  void random_request();
  void answer(const SSnp& message);
  void complete(const SRsp& flit);
};

}  // namespace tb
