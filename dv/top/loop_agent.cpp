#include <cmath>
#include <deque>
#include <map>
#include <memory>
#include <set>

#include "atomic.h"
#include "bench.h"

namespace tb {

// Deliberate faults for the checker self-test, chosen with +loop_fault=N:
// 1 answers every snoop from the directory, 2 sends WriteData valid after a
// snoop took the data, 3 sends CompAck before the slice accepts the fill,
// 4 sends a lost CleanUnique unconverted, 5 returns a wrong atomic result,
// 6 completes releases without waiting for their writes, 7 gives the first
// RX credits in the cycle initialisation ends instead of two cycles later,
// 8 counts a writeback whose data a recall took as performed at its own
// completion, 9 stamps writes at admission instead of the ingress handshake,
// 10 leaves a write accepted in the release's own cycle uncovered, 11 accepts
// a fifth fence of a stream, 12 completes acquires and device-scope releases
// ahead of earlier fences of their stream, 13 completes fences of all streams
// in one order, 14 makes a release wait for later writes of its stream too.
// Atomic unit: 15 answers a snoop to a held line from the directory and keeps
// the line, 16 returns the new value of a near atomic instead of the old one,
// 17 sends an acquisition or far atomic without recalling the slice's copy,
// 18 sends a slice request for a held line without writing the line back,
// 19 swaps two queued atomics of one port, 20 leaves the directory unchanged
// after an atomic's recall, 21 counts a snoop during an acquisition as a
// loss, 22 executes one near atomic every four cycles instead of one per
// cycle. Fences again: 23 performs a write taken by a snoop when its
// SnpRespData is queued, not sent. Floating-point atomics: 24 takes float
// minimum and maximum from the C library (fmin, fmax), 25 leaves NaN results
// as the host makes them instead of canonical. 26 counts refused writes
// (reserved codes, wrong ports) as writes that never perform.
int loop_fault = 0;

// Ends initialisation two cycles before INIT_CYCLES, so the harness is not
// tied to the limit.
constexpr int LOOP_INIT_END = INIT_CYCLES - 2;

// Agent for testing the models without the RTL. Its directory has no capacity
// limit, so it recalls only for atomics. Atomics run near in a line of their
// own, with no limit on lines, and far after two losses in a row.
constexpr int LOOP_ACQUIRE = 100;  // request opcode of an acquisition
class LoopAgent : public Dut {
 public:
  const char* name() const override { return "loop agent"; }
  void eval(const AgentIn& in, AgentOut& out) override;
  void tick() override;

 private:
  struct Req {
    int slice = 0, op = 0, txn = 0;
    u64 granule = 0;
    Data data;
    int phase = 0;  // 0 unchecked, 1 at the home, 2 response queued, 3 waiting for the home to finish
    int tracker = -1;
    bool lost = false;
    SReq flit;        // atomic fields
    u64 ingress = 0;
    bool performed = false;
    std::vector<std::shared_ptr<Req>> inherited;  // writes whose data this writeback took over
  };
  struct FenceReq {
    int slice = 0, txn = 0, stream = 0, kind = 0, scope = 0;
    u64 ingress = 0;
  };
  struct Tracker {
    int op = 0;
    u64 granule = 0;
    std::shared_ptr<Req> req;
    int beats = 0;
    Data fill;
    int state = 0;
    int dbid = 0;
    bool claim_valid = false;
    bool dbid_seen = false;
    bool held = false;
  };
  struct Snoop {
    int op = 0, txn = 0;
    u64 granule = 0;
    int beats = 0;
    SSnpRsp first;
    Data data;
  };
  struct AtomicLine {
    Data data;
    bool dirty = false;
  };

  AgentIn in_;
  AgentOut out_;
  int init_ = 0;
  std::map<u64, int> dir_;
  std::map<u64, std::deque<std::shared_ptr<Req>>> chain_;
  std::map<int, Tracker> trackers_;
  std::map<int, Snoop> snoops_;  // by snoop tracker 0..31
  std::deque<int> txreq_q_;      // tracker ids, reissues flagged by held
  std::deque<FTxRsp> txrsp_q_;
  std::deque<int> txrsp_ack_;  // tracker freed by each queued CompAck
  std::deque<FDat> txdat_q_;
  std::deque<u64> txdat_granule_;  // granule of each snoop data flit, NO_GRANULE for WriteData
  std::map<u64, int> snoop_data_out_;  // SnpRespData queued and not yet sent, per granule
  std::map<u64, std::vector<std::shared_ptr<Req>>> after_snoop_data_;
  std::map<u64, std::shared_ptr<Req>> recall_writeback_;  // recall writeback waiting for its Comp
  std::deque<std::shared_ptr<Req>> port_q_[NUM_SLICES];  // accepted, not yet admitted
  int pending_reads_ = 0;  // read-class requests admitted without a tracker
  std::shared_ptr<Req> wb_req_[NUM_SLICES];  // writeback between its two beats
  int fences_open_[16] = {};  // accepted, SRSP_FENCE not yet taken
  std::map<int, int> fence_stream_;  // slice*256+txn to stream
  std::deque<SRsp> srsp_q_[NUM_SLICES];
  std::deque<SSnp> ssnp_q_[NUM_SLICES];
  std::map<int, std::shared_ptr<Req>> awaiting_accept_;  // slice*256+txn
  std::deque<int> held_[3];
  std::set<int> reissue_;
  int bank_[3] = {};
  int tx_credits_[3] = {};
  int rx_return_[3] = {};
  int rx_initial_[3] = {};
  std::vector<u64> deferred_;  // chains to check after a snoop ends
  std::map<int, u64> recalls_;  // recall message id to granule
  std::deque<std::shared_ptr<Req>> writes_;  // writebacks and atomics in ingress order
  std::deque<FenceReq> fences_[16];
  u64 now_ = 0;
  SReq wb_first_[NUM_SLICES];
  SSnpRsp recall_first_[NUM_SLICES];
  bool wb_half_[NUM_SLICES] = {};
  std::map<u64, AtomicLine> lines_;
  int atomics_open_[NUM_SLICES] = {};  // until the slice accepts the result
  std::deque<FSnp> held_snoops_;       // snoops that wait for a recall answer
  std::map<u64, bool> release_snoops_;
  std::map<u64, int> losses_;
  std::set<u64> far_;
  u64 next_near_ = 0;

  void do_reset();
  int atomics_queued(u64 granule);
  void execute(const std::shared_ptr<Req>& req, AtomicLine& line);
  void write_line_back(u64 granule);
  u64 faulty_float(const SReq& atomic, u64 old);
  int alloc_tracker();
  void check(u64 granule);
  void snoop_in(const FSnp& flit);
  void answer_snoop(int id, int state, bool dirty, const Data& data);
  void perform(const std::shared_ptr<Req>& req);
  void perform_after_snoop_data(u64 granule, const std::shared_ptr<Req>& req);
  bool lost_write(const std::shared_ptr<Req>& req);
  int reads_in_use() const;
  // Atomics wait in the atomic unit, so only their acquisitions and far sends take a read entry.
  static bool read_class(int op) { return op == SREQ_READ_SHARED || op == SREQ_READ_UNIQUE || op == SREQ_CLEAN_UNIQUE; }
  static constexpr u64 NO_GRANULE = ~0ull;
};

std::unique_ptr<Dut> make_loop_agent() { return std::unique_ptr<Dut>(new LoopAgent); }

void LoopAgent::do_reset() {
  *this = LoopAgent();
}

int LoopAgent::alloc_tracker() {
  for (int id = 0; id < NUM_TRACKERS; id++)
    if (!trackers_.count(id)) return id;
  return -1;
}

void LoopAgent::eval(const AgentIn& in, AgentOut& out) {
  in_ = in;
  out = AgentOut();
  if (!in.rst_n || init_ < LOOP_INIT_END) {
    out_ = out;
    return;
  }
  size_t fences_taken[16] = {};
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    const SReq& flit = in.sreq[slice];
    bool fence = in.sreq_valid[slice] && flit.op == SREQ_FENCE;
    out.sreq_ready[slice] = !(fence && fences_open_[flit.stream] + fences_taken[flit.stream] >= 4 && loop_fault != 11);
    if (fence && out.sreq_ready[slice]) fences_taken[flit.stream]++;
    out.ssnp_rsp_ready[slice] = true;
    if (!srsp_q_[slice].empty()) {
      out.srsp_valid[slice] = true;
      out.srsp[slice] = srsp_q_[slice].front();
    }
    if (!ssnp_q_[slice].empty()) {
      out.ssnp_valid[slice] = true;
      out.ssnp[slice] = ssnp_q_[slice].front();
    }
  }
  if (!txreq_q_.empty() && tx_credits_[0] > 0) {
    int id = txreq_q_.front();
    Tracker& trk = trackers_[id];
    FReq flit;
    flit.op = trk.op;
    flit.txn = id;
    flit.addr = trk.granule << 6;
    flit.allow_retry = 1;
    if (reissue_.count(id)) {
      flit.allow_retry = 0;
    } else if (bank_[pcrd_type_of(trk.op)] > 0) {
      flit.allow_retry = 0;
    }
    if (trk.op == FREQ_CLEAN_UNIQUE && trk.req && trk.req->lost && loop_fault != 4) flit.op = FREQ_READ_UNIQUE;
    if (trk.op == FREQ_ATOMIC) {
      const SReq& atomic = trk.req->flit;
      u64 mask = atomic.asize ? ~0ull : 0xFFFFFFFFull;
      flit.addr = atomic.addr;
      flit.aop = atomic.aop;
      flit.asize = atomic.asize;
      flit.operand = atomic.data[0] & mask;
      flit.compare = atomic.aop == AOP_CAS ? atomic.data[1] & mask : 0;
    }
    flit.set_parity();
    out.txreq_valid = true;
    out.txreq = flit;
  }
  if (!txrsp_q_.empty() && tx_credits_[1] > 0) {
    out.txrsp_valid = true;
    out.txrsp = txrsp_q_.front();
  }
  if (!txdat_q_.empty() && tx_credits_[2] > 0) {
    out.txdat_valid = true;
    out.txdat = txdat_q_.front();
  }
  for (int ch = 0; ch < 3; ch++) {
    static const int initial[3] = {RXSNP_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
    bool credits_open = init_ >= LOOP_INIT_END + 2 || loop_fault == 7;
    bool give = credits_open && (rx_initial_[ch] < initial[ch] || rx_return_[ch] > 0);
    (ch == 0 ? out.rxsnp_lcrd : ch == 1 ? out.rxrsp_lcrd : out.rxdat_lcrd) = give;
  }
  out_ = out;
}

void LoopAgent::tick() {
  const AgentIn& in = in_;
  const AgentOut& out = out_;
  if (!in.rst_n) {
    do_reset();
    return;
  }
  bool credits_in[3] = {in.txreq_lcrd, in.txrsp_lcrd, in.txdat_lcrd};
  if (init_ < LOOP_INIT_END) {
    init_++;
    for (int ch = 0; ch < 3; ch++) tx_credits_[ch] += credits_in[ch];
    return;
  }
  if (init_ < LOOP_INIT_END + 2) init_++;

  // Credits
  bool given[3] = {out.rxsnp_lcrd, out.rxrsp_lcrd, out.rxdat_lcrd};
  for (int ch = 0; ch < 3; ch++)
    if (given[ch]) {
      static const int initial[3] = {RXSNP_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
      if (rx_initial_[ch] < initial[ch])
        rx_initial_[ch]++;
      else
        rx_return_[ch]--;
    }

  // TX flits
  if (out.txreq_valid) {
    tx_credits_[0]--;
    int id = txreq_q_.front();
    txreq_q_.pop_front();
    Tracker& trk = trackers_[id];
    if (trk.op == FREQ_CLEAN_UNIQUE && trk.req && trk.req->lost && loop_fault != 4) trk.op = FREQ_READ_UNIQUE;
    if (reissue_.count(id))
      reissue_.erase(id);
    else if (!out.txreq.allow_retry)
      bank_[pcrd_type_of(trk.op)]--;
  }
  if (out.txrsp_valid) {
    tx_credits_[1]--;
    if (txrsp_q_.front().op == FTXRSP_COMP_ACK) {
      u64 granule = trackers_[txrsp_ack_.front()].granule;
      bool acquisition = trackers_[txrsp_ack_.front()].req->op == LOOP_ACQUIRE;
      trackers_.erase(txrsp_ack_.front());
      txrsp_ack_.pop_front();
      if (!acquisition) chain_[granule].pop_front();
      deferred_.push_back(granule);
    }
    txrsp_q_.pop_front();
  }
  if (out.txdat_valid) {
    tx_credits_[2]--;
    u64 granule = txdat_granule_.front();
    if (granule != NO_GRANULE && out.txdat.beat == 1 && --snoop_data_out_[granule] == 0) {
      for (const auto& req : after_snoop_data_[granule]) perform(req);
      after_snoop_data_.erase(granule);
    }
    txdat_q_.pop_front();
    txdat_granule_.pop_front();
  }
  for (int ch = 0; ch < 3; ch++) tx_credits_[ch] += credits_in[ch];

  // Slice responses and snoop messages
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (out.srsp_valid[slice] && in.srsp_ready[slice]) {
      SRsp flit = srsp_q_[slice].front();
      srsp_q_[slice].pop_front();
      if (flit.op == SRSP_ATOMIC) atomics_open_[slice]--;
      if (flit.op == SRSP_FENCE) {
        fences_open_[fence_stream_[slice * 256 + flit.txn]]--;
        fence_stream_.erase(slice * 256 + flit.txn);
      }
      if (flit.last) {
        auto found = awaiting_accept_.find(slice * 256 + flit.txn);
        if (found != awaiting_accept_.end()) {
          auto req = found->second;
          awaiting_accept_.erase(found);
          if (req->tracker >= 0) {
            Tracker& trk = trackers_[req->tracker];
            FTxRsp ack;
            ack.op = FTXRSP_COMP_ACK;
            ack.txn = trk.dbid;
            ack.set_parity();
            txrsp_q_.push_back(ack);
            txrsp_ack_.push_back(req->tracker);
          }
        }
      }
    }
    if (out.ssnp_valid[slice] && in.ssnp_ready[slice]) ssnp_q_[slice].pop_front();
  }

  // Slice requests
  now_++;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (!in.sreq_valid[slice] || !out.sreq_ready[slice]) continue;
    const SReq& flit = in.sreq[slice];
    if (flit.op == SREQ_FENCE) {
      fences_[flit.stream].push_back({slice, flit.txn, flit.stream, flit.fence_kind, flit.fence_scope, now_});
      fences_open_[flit.stream]++;
      fence_stream_[slice * 256 + flit.txn] = flit.stream;
      continue;
    }
    bool second_beat = flit.op == SREQ_WRITEBACK && flit.beat == 1 && wb_req_[slice];
    auto req = second_beat ? wb_req_[slice] : std::make_shared<Req>();
    if (!second_beat) {
      req->slice = slice;
      req->op = flit.op;
      req->txn = flit.txn;
      req->granule = granule_of(flit.addr);
      req->flit = flit;
      req->ingress = now_;
      if (flit.op == SREQ_ATOMIC || flit.op == SREQ_WRITEBACK) writes_.push_back(req);
      // A coherent request on another slice's port is refused, a writeback after its beat 1
      if (flit.op != SREQ_ATOMIC && owner_slice(req->granule) != slice) req->performed = loop_fault != 26;
    }
    // A writeback is stamped at its beat 0 and admitted with its beat 1.
    if (flit.op == SREQ_WRITEBACK && flit.beat == 0) {
      wb_first_[slice] = flit;
      wb_half_[slice] = true;
      wb_req_[slice] = req;
      continue;
    }
    wb_req_[slice] = nullptr;
    if (flit.op != SREQ_ATOMIC && owner_slice(req->granule) != slice) {
      SRsp rsp;
      rsp.op = SRSP_ERROR;
      rsp.txn = flit.txn;
      rsp.last = 1;
      srsp_q_[slice].push_back(rsp);
      continue;
    }
    if (flit.op == SREQ_ATOMIC) {
      bool aligned = flit.asize ? (flit.addr & 7) == 0 : (flit.addr & 3) == 0;
      if (!aligned || flit.aop > AOP_LAST || atomics_open_[slice] >= 4) {
        SRsp rsp;
        rsp.op = SRSP_ERROR;
        rsp.txn = flit.txn;
        rsp.last = 1;
        srsp_q_[slice].push_back(rsp);
        req->performed = loop_fault != 26;
        continue;
      }
      atomics_open_[slice]++;
    }
    if (flit.op == SREQ_WRITEBACK) {
      for (int w = 0; w < BEAT_WORDS; w++) {
        req->data.word[w] = wb_first_[slice].data[w];
        req->data.word[4 + w] = flit.data[w];
      }
      req->data.poison = (wb_first_[slice].poison & 15) | ((flit.poison & 15) << 4);
      wb_half_[slice] = false;
    }
    port_q_[slice].push_back(req);
  }

  // Admission, in port order, a read-class request only while one of the 60
  // read-class entries is free
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (port_q_[slice].empty()) continue;
    auto req = port_q_[slice].front();
    if (read_class(req->op) && reads_in_use() >= 60) continue;
    port_q_[slice].pop_front();
    if (read_class(req->op)) pending_reads_++;
    if (loop_fault == 9) req->ingress = now_;
    chain_[req->granule].push_back(req);
    check(req->granule);
  }

  // Snoop answers
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (!in.ssnp_rsp_valid[slice]) continue;
    const SSnpRsp& flit = in.ssnp_rsp[slice];
    if (flit.id >= 512) {
      if (flit.dirty && flit.beat == 0) {
        wb_first_[slice].data[0] = 0;
        recall_first_[slice] = flit;
        continue;
      }
      u64 granule = recalls_[flit.id];
      recalls_.erase(flit.id);
      if (loop_fault != 20) dir_[granule] = GS_I;
      release_snoops_[granule] = true;
      if (flit.dirty) {
        // The recalled data goes home ahead of the atomic that needed it.
        auto req = std::make_shared<Req>();
        req->op = SREQ_WRITEBACK;
        req->granule = granule;
        req->slice = -1;
        for (int w = 0; w < BEAT_WORDS; w++) {
          req->data.word[w] = recall_first_[slice].data[w];
          req->data.word[4 + w] = flit.data[w];
        }
        req->data.poison = (recall_first_[slice].poison & 15) | ((flit.poison & 15) << 4);
        int id = alloc_tracker();
        Tracker& trk = trackers_[id];
        trk.op = FREQ_WRITEBACK;
        trk.granule = granule;
        trk.req = req;
        trk.fill = req->data;
        trk.claim_valid = true;
        req->tracker = id;
        req->phase = 1;
        // A slice writeback still waiting in the chain has lost its data to
        // the recall. It completes now and is performed at the recall's Comp.
        auto& chain = chain_[granule];
        for (auto it = chain.begin(); it != chain.end();)
          if ((*it)->op == SREQ_WRITEBACK && (*it)->slice >= 0 && (*it)->phase == 0) {
            SRsp rsp;
            rsp.op = SRSP_WB_COMP;
            rsp.txn = (*it)->txn;
            rsp.last = 1;
            srsp_q_[(*it)->slice].push_back(rsp);
            if (loop_fault == 8)
              (*it)->performed = true;
            else
              req->inherited.push_back(*it);
            it = chain.erase(it);
          } else {
            ++it;
          }
        recall_writeback_[granule] = req;
        chain.push_front(req);
        txreq_q_.push_back(id);
      } else {
        chain_[granule].front()->phase = 0;
      }
      continue;
    }
    Snoop& snoop = snoops_[flit.id];
    if (flit.dirty && flit.beat == 0) {
      snoop.first = flit;
      continue;
    }
    Data data;
    if (flit.dirty) {
      for (int w = 0; w < BEAT_WORDS; w++) {
        data.word[w] = snoop.first.data[w];
        data.word[4 + w] = flit.data[w];
      }
      data.poison = (snoop.first.poison & 15) | ((flit.poison & 15) << 4);
    }
    answer_snoop(flit.id, flit.state, flit.dirty, data);
  }

  // Snoops held behind a recall see its outcome
  if (!release_snoops_.empty()) {
    release_snoops_.clear();
    std::deque<FSnp> held;
    held.swap(held_snoops_);
    for (const FSnp& snoop : held) snoop_in(snoop);
  }

  // Fences complete in ingress order per stream
  while (!writes_.empty() && writes_.front()->performed) writes_.pop_front();
  auto older = [](const FenceReq& first, const FenceReq& second) {
    return first.ingress < second.ingress || (first.ingress == second.ingress && first.slice < second.slice);
  };
  const FenceReq* oldest = nullptr;
  for (auto& stream : fences_)
    if (!stream.empty() && (!oldest || older(stream.front(), *oldest))) oldest = &stream.front();
  for (auto& stream : fences_) {
    for (auto fence_it = stream.begin(); fence_it != stream.end();) {
      const FenceReq& fence = *fence_it;
      bool head = fence_it == stream.begin();
      bool release = fence.kind == 1 && fence.scope == 1;
      bool ready = head ? (loop_fault != 13 || &fence == oldest) : (loop_fault == 12 && !release);
      if (ready && release && loop_fault != 6)
        for (const auto& write : writes_) {
          bool covered = loop_fault == 10 ? write->ingress < fence.ingress : write->ingress <= fence.ingress;
          if (write->flit.stream == fence.stream && (covered || loop_fault == 14) && !write->performed) ready = false;
        }
      if (!ready) {
        if (loop_fault != 12) break;
        ++fence_it;
        continue;
      }
      SRsp rsp;
      rsp.op = SRSP_FENCE;
      rsp.txn = fence.txn;
      rsp.last = 1;
      srsp_q_[fence.slice].push_back(rsp);
      fence_it = stream.erase(fence_it);
      if (loop_fault != 12) break;
    }
  }

  // Chains that wait for a tracker or a snoop
  deferred_.clear();
  for (auto& [granule, chain] : chain_)
    if (!chain.empty() && chain.front()->phase == 0) deferred_.push_back(granule);
  for (u64 granule : deferred_) check(granule);

  // Home responses
  if (in.rxsnp_valid) {
    rx_return_[0]++;
    if (in.rxsnp.parity_ok()) snoop_in(in.rxsnp);
  }
  if (in.rxrsp_valid) {
    rx_return_[1]++;
    const FRxRsp& flit = in.rxrsp;
    if (flit.parity_ok()) {
      if (flit.op == FRXRSP_PCRD_GRANT) {
        if (!held_[flit.pcrd_type].empty()) {
          int id = held_[flit.pcrd_type].front();
          held_[flit.pcrd_type].pop_front();
          reissue_.insert(id);
          txreq_q_.push_back(id);
        } else {
          bank_[flit.pcrd_type]++;
        }
      } else if (trackers_.count(flit.txn)) {
        Tracker& trk = trackers_[flit.txn];
        if (flit.op == FRXRSP_RETRY_ACK) {
          held_[flit.pcrd_type].push_back(flit.txn);
        } else if (flit.op == FRXRSP_COMP_FAILED) {
          trk.op = FREQ_READ_UNIQUE;
          txreq_q_.push_back(flit.txn);
        } else if (flit.op == FRXRSP_DBID_RESP) {
          trk.dbid_seen = true;
          for (int beat = 0; beat < 2; beat++) {
            FDat dat;
            dat.op = FDAT_WRITE_DATA;
            dat.txn = flit.dbid;
            dat.data_valid = trk.claim_valid || loop_fault == 2;
            dat.beat = beat;
            if (trk.claim_valid) {
              dat.poison = (trk.fill.poison >> (4 * beat)) & 15;
              for (int w = 0; w < BEAT_WORDS; w++) dat.data[w] = trk.fill.word[4 * beat + w];
            }
            dat.set_parity();
            txdat_q_.push_back(dat);
            txdat_granule_.push_back(NO_GRANULE);
          }
          trk.claim_valid = false;
        } else if (flit.op == FRXRSP_COMP && trk.op == FREQ_CLEAN_UNIQUE) {
          trk.dbid = flit.dbid;
          dir_[trk.granule] = GS_U;
          SRsp rsp;
          rsp.op = SRSP_COMP;
          rsp.txn = trk.req->txn;
          rsp.state = GS_U;
          rsp.last = 1;
          srsp_q_[trk.req->slice].push_back(rsp);
          awaiting_accept_[trk.req->slice * 256 + trk.req->txn] = trk.req;
        } else if (flit.op == FRXRSP_COMP) {
          u64 granule = trk.granule;
          auto req = trk.req;
          perform(req);
          if (recall_writeback_.count(granule) && recall_writeback_[granule] == req) recall_writeback_.erase(granule);
          if (trk.op == FREQ_ATOMIC) {
            SRsp rsp;
            rsp.op = SRSP_ATOMIC;
            rsp.txn = req->txn;
            rsp.last = 1;
            rsp.data[0] = flit.result + (loop_fault == 5);
            rsp.poison = flit.result_poison;
            srsp_q_[req->slice].push_back(rsp);
          }
          trackers_.erase(flit.txn);
          chain_[granule].pop_front();
          if (req->slice < 0 && !chain_[granule].empty()) chain_[granule].front()->phase = 0;
          if (!atomics_queued(granule)) {
            far_.erase(granule);
            losses_[granule] = 0;
          }
          check(granule);
        }
      }
    }
  }
  if (in.rxdat_valid) {
    rx_return_[2]++;
    const FDat& flit = in.rxdat;
    if (flit.hdr_parity_ok() && trackers_.count(flit.txn)) {
      Tracker& trk = trackers_[flit.txn];
      int bad = flit.bad_data_words();
      for (int w = 0; w < BEAT_WORDS; w++) trk.fill.word[4 * flit.beat + w] = flit.data[w];
      trk.fill.poison |= ((flit.poison | bad) & 15) << (4 * flit.beat);
      trk.state = flit.state;
      trk.dbid = flit.dbid;
      if (++trk.beats == 2 && trk.req->op == LOOP_ACQUIRE) {
        lines_[trk.granule].data = trk.fill;
        lines_[trk.granule].dirty = false;
        chain_[trk.granule].pop_front();
        check(trk.granule);
        FTxRsp ack;
        ack.op = FTXRSP_COMP_ACK;
        ack.txn = trk.dbid;
        ack.set_parity();
        txrsp_q_.push_back(ack);
        txrsp_ack_.push_back(flit.txn);
      } else if (trk.beats == 2) {
        auto req = trk.req;
        dir_[trk.granule] = trk.state;
        for (int beat = 0; beat < 2; beat++) {
          SRsp rsp;
          rsp.op = SRSP_DATA;
          rsp.txn = req->txn;
          rsp.state = trk.state;
          rsp.beat = beat;
          rsp.last = beat;
          rsp.poison = (trk.fill.poison >> (4 * beat)) & 15;
          for (int w = 0; w < BEAT_WORDS; w++) rsp.data[w] = trk.fill.word[4 * beat + w];
          srsp_q_[req->slice].push_back(rsp);
        }
        awaiting_accept_[req->slice * 256 + req->txn] = req;
        if (loop_fault == 3) {
          FTxRsp ack;
          ack.op = FTXRSP_COMP_ACK;
          ack.txn = trk.dbid;
          ack.set_parity();
          txrsp_q_.push_back(ack);
          txrsp_ack_.push_back(req->tracker);
          req->tracker = -1;
        }
      }
    }
  }
}

// Head of a granule chain
void LoopAgent::check(u64 granule) {
  auto& chain = chain_[granule];
  for (const auto& [id, snoop] : snoops_)
    if (snoop.granule == granule) return;
  while (!chain.empty() && chain.front()->phase == 0) {
    auto req = chain.front();
    int slice = req->slice;
    int state = dir_[granule];
    SRsp rsp;
    rsp.txn = req->txn;
    rsp.last = 1;
    if (req->op == SREQ_EVICT || (req->op == SREQ_WRITEBACK && state != GS_U)) {
      // A writeback whose data a snoop took is checked once that SnpRespData has left
      if (req->op == SREQ_WRITEBACK && snoop_data_out_[granule] > 0 && loop_fault != 23) return;
      if (req->op == SREQ_EVICT || !lost_write(req)) req->performed = true;
      dir_[granule] = GS_I;
      rsp.op = req->op == SREQ_EVICT ? SRSP_COMP : SRSP_WB_COMP;
      srsp_q_[slice].push_back(rsp);
      chain.pop_front();
      continue;
    }
    auto line = lines_.find(granule);
    if (req->op != SREQ_ATOMIC && slice >= 0 && line != lines_.end() && loop_fault != 18) {
      for (const auto& [id, trk] : trackers_)
        if (trk.granule == granule) return;
      write_line_back(granule);
      return;
    }
    if (req->op == SREQ_ATOMIC && !far_.count(granule) && line != lines_.end()) {
      if (now_ < next_near_) return;
      next_near_ = now_ + (loop_fault == 22 ? 4 : 1);
      if (loop_fault == 19 && chain.size() > 1 && chain[1]->op == SREQ_ATOMIC && chain[1]->slice == slice) {
        auto second = chain[1];
        chain.erase(chain.begin() + 1);
        execute(second, line->second);
      }
      execute(req, line->second);
      chain.pop_front();
      if (!atomics_queued(granule)) losses_[granule] = 0;
      continue;
    }
    if (req->op == SREQ_ATOMIC && (state == GS_I || loop_fault == 17) && !far_.count(granule)) {
      int reads = 0;
      for (const auto& [index, trk] : trackers_) reads += trk.op != FREQ_WRITEBACK;
      if (reads >= 60) return;
      int id = alloc_tracker();
      if (id < 0) return;
      auto acquire = std::make_shared<Req>();
      acquire->op = LOOP_ACQUIRE;
      acquire->slice = -1;
      acquire->granule = granule;
      acquire->phase = 1;
      acquire->tracker = id;
      chain.push_front(acquire);
      Tracker& trk = trackers_[id];
      trk.op = FREQ_READ_UNIQUE;
      trk.granule = granule;
      trk.req = acquire;
      txreq_q_.push_back(id);
      return;
    }
    if (req->op == SREQ_ATOMIC) {
      if (state != GS_I && !(loop_fault == 17 && far_.count(granule))) {
        int id = 512 + gidx_of(granule);
        while (recalls_.count(id)) id += 32;
        recalls_[id] = granule;
        SSnp message;
        message.op = SSNP_RECALL;
        message.id = id;
        message.granule = granule;
        ssnp_q_[owner_slice(granule)].push_back(message);
        req->phase = 4;
        return;
      }
      if (req->flit.poison & 3) {
        rsp.op = SRSP_ATOMIC;
        rsp.poison = 1;
        srsp_q_[slice].push_back(rsp);
        req->performed = true;
        chain.pop_front();
        continue;
      }
    }
    int reads = 0;
    for (const auto& [index, trk] : trackers_) reads += trk.op != FREQ_WRITEBACK;
    if (req->op != SREQ_WRITEBACK && reads >= 60) return;
    int id = alloc_tracker();
    if (id < 0) return;
    Tracker& trk = trackers_[id];
    trk.granule = granule;
    trk.req = req;
    req->tracker = id;
    req->phase = 1;
    if (read_class(req->op)) pending_reads_--;
    if (req->op == SREQ_WRITEBACK) {
      dir_[granule] = GS_I;
      trk.op = FREQ_WRITEBACK;
      trk.fill = req->data;
      trk.claim_valid = true;
      rsp.op = SRSP_WB_COMP;
      srsp_q_[slice].push_back(rsp);
    } else if (req->op == SREQ_ATOMIC) {
      trk.op = FREQ_ATOMIC;
    } else if (req->op == SREQ_CLEAN_UNIQUE) {
      trk.op = state == GS_S ? FREQ_CLEAN_UNIQUE : FREQ_READ_UNIQUE;
    } else {
      trk.op = req->op == SREQ_READ_SHARED ? FREQ_READ_SHARED : FREQ_READ_UNIQUE;
    }
    txreq_q_.push_back(id);
    return;
  }
}

void LoopAgent::snoop_in(const FSnp& flit) {
  u64 granule = flit.granule;
  for (const auto& [message, recalled] : recalls_)
    if (recalled == granule) {
      held_snoops_.push_back(flit);
      return;
    }
  int id = -1;
  for (int slot = 0; slot < 32 && id < 0; slot++)
    if (!snoops_.count(slot)) id = slot;
  Snoop& snoop = snoops_[id];
  snoop.op = flit.op;
  snoop.txn = flit.txn;
  snoop.granule = granule;
  auto line = lines_.find(granule);
  if (line != lines_.end() && loop_fault != 15) {
    AtomicLine taken = line->second;
    lines_.erase(line);
    if (atomics_queued(granule) && ++losses_[granule] >= 2) far_.insert(granule);
    answer_snoop(id, GS_I, taken.dirty, taken.data);
    return;
  }
  if (loop_fault == 21)
    for (const auto& [index, trk] : trackers_)
      if (trk.granule == granule && trk.req && trk.req->op == LOOP_ACQUIRE && ++losses_[granule] >= 2) far_.insert(granule);
  if (dir_[granule] != GS_I && loop_fault != 1) {
    SSnp message;
    message.op = flit.op;
    message.id = id;
    message.granule = granule;
    ssnp_q_[owner_slice(granule)].push_back(message);
    return;
  }
  for (auto& [tracker, trk] : trackers_)
    if (trk.granule == granule && trk.op == FREQ_WRITEBACK && trk.claim_valid && !trk.dbid_seen) {
      trk.claim_valid = false;
      answer_snoop(id, GS_I, true, trk.fill);
      if (trk.req) perform_after_snoop_data(granule, trk.req);
      return;
    }
  answer_snoop(id, GS_I, false, Data());
}

void LoopAgent::answer_snoop(int id, int state, bool dirty, const Data& data) {
  Snoop snoop = snoops_[id];
  snoops_.erase(id);
  deferred_.push_back(snoop.granule);
  if (snoop.op != FSNP_SHARED) state = GS_I;
  dir_[snoop.granule] = state;
  if (state == GS_I)
    for (auto& req : chain_[snoop.granule])
      if (req->op == SREQ_CLEAN_UNIQUE) req->lost = true;
  if (!dirty) {
    FTxRsp rsp;
    rsp.op = FTXRSP_SNP_RESP;
    rsp.txn = snoop.txn;
    rsp.state = state;
    rsp.set_parity();
    txrsp_q_.push_back(rsp);
    return;
  }
  for (int beat = 0; beat < 2; beat++) {
    FDat dat;
    dat.op = FDAT_SNP_RESP_DATA;
    dat.txn = snoop.txn;
    dat.state = state;
    dat.data_valid = 1;
    dat.beat = beat;
    dat.poison = (data.poison >> (4 * beat)) & 15;
    for (int w = 0; w < BEAT_WORDS; w++) dat.data[w] = data.word[4 * beat + w];
    dat.set_parity();
    txdat_q_.push_back(dat);
    txdat_granule_.push_back(snoop.granule);
  }
  snoop_data_out_[snoop.granule]++;
}

// FENCE BOOKKEEPING
void LoopAgent::perform(const std::shared_ptr<Req>& req) {
  req->performed = true;
  for (const auto& write : req->inherited) write->performed = true;
}

void LoopAgent::perform_after_snoop_data(u64 granule, const std::shared_ptr<Req>& req) {
  if (snoop_data_out_[granule] > 0 && loop_fault != 23)
    after_snoop_data_[granule].push_back(req);
  else
    perform(req);
}

// A writeback checked after its data left. Returns true when the write is
// performed later, by the snoop data still queued or by the recall's Comp.
bool LoopAgent::lost_write(const std::shared_ptr<Req>& req) {
  u64 granule = req->granule;
  auto recall = recall_writeback_.find(granule);
  if (recall != recall_writeback_.end() && loop_fault != 8) {
    recall->second->inherited.push_back(req);
    return true;
  }
  if (snoop_data_out_[granule] > 0 && loop_fault != 23) {
    after_snoop_data_[granule].push_back(req);
    return true;
  }
  return false;
}

int LoopAgent::reads_in_use() const {
  int reads = pending_reads_;
  for (const auto& [id, trk] : trackers_) reads += trk.op != FREQ_WRITEBACK;
  return reads;
}

}  // namespace tb

namespace tb {

int LoopAgent::atomics_queued(u64 granule) {
  int count = 0;
  for (const auto& req : chain_[granule]) count += req->op == SREQ_ATOMIC;
  return count;
}

void LoopAgent::execute(const std::shared_ptr<Req>& req, AtomicLine& line) {
  const SReq& atomic = req->flit;
  int word = int((atomic.addr >> 3) & 7);
  u64 old = atomic_field(line.data.word[word], atomic.addr, atomic.asize);
  int poisoned = (line.data.poison >> word) & 1;
  u64 value = atomic_apply(atomic.aop, atomic.asize, old, atomic.data[0], atomic.data[1]);
  if ((loop_fault == 24 && (atomic.aop == AOP_FMIN || atomic.aop == AOP_FMAX)) ||
      (loop_fault == 25 && atomic.aop >= AOP_FADD))
    value = faulty_float(atomic, old);
  line.data.word[word] = atomic_merge(line.data.word[word], atomic.addr, atomic.asize, value);
  int add = (atomic.poison & 1) | (atomic.aop == AOP_CAS ? (atomic.poison >> 1) & 1 : 0);
  line.data.poison |= add << word;
  line.dirty = true;
  SRsp rsp;
  rsp.op = SRSP_ATOMIC;
  rsp.txn = req->txn;
  rsp.last = 1;
  rsp.data[0] = loop_fault == 16 ? value : old;
  rsp.poison = poisoned;
  srsp_q_[req->slice].push_back(rsp);
  req->performed = true;
}

// Float results of planted faults 24 and 25
u64 LoopAgent::faulty_float(const SReq& atomic, u64 old) {
  u64 mask = atomic.asize ? ~0ull : 0xFFFFFFFFull;
  u64 operand = atomic.data[0] & mask;
  bool old_nan, operand_nan;
  if (atomic.asize) {
    double a = double_of(old), b = double_of(operand);
    if (loop_fault == 24) return bits_of(atomic.aop == AOP_FMIN ? std::fmin(a, b) : std::fmax(a, b));
    if (atomic.aop == AOP_FADD) return bits_of(a + b);
    old_nan = a != a;
    operand_nan = b != b;
  } else {
    float a = float_of(old), b = float_of(operand);
    if (loop_fault == 24) return bits_of(atomic.aop == AOP_FMIN ? std::fmin(a, b) : std::fmax(a, b));
    if (atomic.aop == AOP_FADD) return bits_of(a + b);
    old_nan = a != a;
    operand_nan = b != b;
  }
  if (old_nan && operand_nan) return old;
  return atomic_apply(atomic.aop, atomic.asize, old, operand, 0);
}

// The line goes home ahead of the slice request that needs it
void LoopAgent::write_line_back(u64 granule) {
  AtomicLine line = lines_[granule];
  lines_.erase(granule);
  auto req = std::make_shared<Req>();
  req->op = SREQ_WRITEBACK;
  req->granule = granule;
  req->slice = -1;
  req->data = line.data;
  int id = alloc_tracker();
  Tracker& trk = trackers_[id];
  trk.op = FREQ_WRITEBACK;
  trk.granule = granule;
  trk.req = req;
  trk.fill = line.data;
  trk.claim_valid = true;
  req->tracker = id;
  req->phase = 1;
  chain_[granule].push_front(req);
  txreq_q_.push_back(id);
}

}  // namespace tb
