#include "home.h"

#include <cinttypes>

#include "atomic.h"

namespace tb {

enum Phase { P_QUEUED, P_WAIT, P_SNOOP, P_ACK, P_WDATA, P_DONE };

static Data initial_data(u64 granule) {
  Data data;
  for (int w = 0; w < WORDS; w++) data.word[w] = (granule << 8) ^ (0x5a5a000000000000ull + w) ^ 0x1000000000000000ull;
  return data;
}

Home::Line& Home::line(u64 granule) {
  auto found = lines_.find(granule);
  if (found != lines_.end()) return found->second;
  Line& fresh = lines_[granule];
  fresh.mem = initial_data(granule);
  if (!ref_.has_latest(granule)) ref_.set_latest(granule, fresh.mem);
  return fresh;
}

Data& Home::memory(u64 granule) { return line(granule).mem; }
int Home::cpu_state(int cpu, u64 granule) { return line(granule).cpu[cpu]; }
int Home::agent_state(u64 granule) { return line(granule).agent; }

Data Home::fresh_data(u64 granule, int cpu) {
  Data data;
  serial_++;
  for (int w = 0; w < WORDS; w++) data.word[w] = (u64(0xC0 + cpu) << 56) ^ (serial_ << 20) ^ (granule << 3) ^ u64(w);
  return data;
}

// LIFECYCLE
void Home::reset() {
  // The link reset drops every transaction with the agent and every credit.
  // CPU transactions in flight are dropped too and the CPUs keep their copies.
  txns_.clear();
  agent_txn_.clear();
  dbids_.clear();
  snoops_.clear();
  rxsnp_q_.clear();
  rxrsp_q_.clear();
  late_comps_.clear();
  rxdat_q_.clear();
  raw_snoops_.clear();
  grants_due_.clear();
  free_dbids_.clear();
  free_snoop_ids_.clear();
  for (int id = 0; id < 256; id++) {
    free_dbids_.insert(id);
    free_snoop_ids_.insert(id);
  }
  for (int ch = 0; ch < 3; ch++) {
    rx_credits_[ch] = 0;
    tx_held_[ch] = 0;
    tx_returns_[ch].clear();
    held_[ch].clear();
    drove_[ch] = lcrd_[ch] = false;
  }
  dat_beat_next_ = 0;
  for (auto& [granule, state] : lines_) {
    state.agent = GS_I;
    state.queue.clear();
    state.snoop = -1;
    bool cpu_owned = false;
    for (int cpu = 0; cpu < cfg.cpus; cpu++)
      if (state.cpu_dirty[cpu]) {
        ref_.set_latest(granule, state.cpu_data[cpu]);
        cpu_owned = true;
      }
    if (!cpu_owned) ref_.set_latest(granule, state.mem);
  }
  credit_reset_ = env_.cycle;
}

int Home::rx_credits(int channel) const { return rx_credits_[channel]; }

bool Home::idle() const {
  return txns_.empty() && snoops_.empty() && rxsnp_q_.empty() && rxrsp_q_.empty() && late_comps_.empty() && rxdat_q_.empty() &&
         raw_snoops_.empty() && held_[0].empty() && held_[1].empty() && held_[2].empty() && grants_due_.empty();
}

std::string Home::pending_summary() const {
  std::string text;
  char row[200];
  for (const auto& [id, txn] : txns_) {
    snprintf(row, sizeof row, "  home %s %d op %d granule %" PRIx64 " phase %d due %" PRIu64 "\n", txn.cpu ? "cpu" : "agent txn",
             txn.who, txn.op, txn.granule, txn.phase, txn.due);
    text += row;
  }
  for (int type = 0; type < 3; type++)
    if (!held_[type].empty()) {
      snprintf(row, sizeof row, "  home holds %zu retried requests of type %d\n", held_[type].size(), type);
      text += row;
    }
  return text;
}

// STIMULUS
void Home::cpu_request(int cpu, int op, u64 granule, int snoop_op) {
  Txn txn;
  txn.cpu = true;
  txn.who = cpu;
  txn.op = op;
  txn.granule = granule;
  txn.snoop_op = snoop_op;
  int id = new_txn(txn);
  line(granule).queue.push_back(id);
}

void Home::raw_snoop(int op, u64 granule) { raw_snoops_.push_back({op, granule}); }

void Home::corrupt_next(int channel, bool header) {
  if (header)
    corrupt_header_[channel]++;
  else
    corrupt_data_++;
}

int Home::new_txn(const Txn& txn) {
  int id = next_id_++;
  txns_[id] = txn;
  return id;
}

// PER-CYCLE WORK
void Home::step() {
  u64 now = env_.cycle;

  // Random CPU traffic
  if (!cfg.cpu_pool.empty() && env_.rng.chance(cfg.cpu_prob)) {
    u64 granule = cfg.cpu_pool[env_.rng.range(0, int(cfg.cpu_pool.size()) - 1)];
    Line& state = line(granule);
    if (state.queue.size() < 2) {
      int cpu = env_.rng.range(0, cfg.cpus - 1);
      int pick = env_.rng.range(0, 9);
      int op = pick < 4 ? CPU_READ : pick < 7 ? CPU_WRITE : pick < 9 ? CPU_ATOMIC_ADD : CPU_FLUSH;
      if (op == CPU_READ && state.cpu[cpu] != GS_I) op = CPU_FLUSH;
      cpu_request(cpu, op, granule);
    }
  }

  // Raw snoops, one per cycle while the granule has no snoop
  if (!raw_snoops_.empty()) {
    auto [op, granule] = raw_snoops_.front();
    Line& state = line(granule);
    if (state.snoop < 0 && !free_snoop_ids_.empty()) {
      raw_snoops_.pop_front();
      send_snoop(op, granule, -1);
    }
  }

  // Writeback Comps whose delay has run out
  while (!late_comps_.empty() && late_comps_.begin()->first <= now) {
    auto [comp, id] = late_comps_.begin()->second;
    late_comps_.erase(late_comps_.begin());
    send_rsp(comp);
    finish(id);
  }

  // Credit grants for Retry-held requests
  while (!grants_due_.empty() && grants_due_.front().first <= now) {
    int type = grants_due_.front().second;
    grants_due_.pop_front();
    FRxRsp grant;
    grant.op = FRXRSP_PCRD_GRANT;
    grant.pcrd_type = type;
    send_rsp(grant);
    grants_sent++;
  }
  if (env_.rng.chance(cfg.spare_grant_prob)) {
    FRxRsp grant;
    grant.op = FRXRSP_PCRD_GRANT;
    grant.pcrd_type = env_.rng.range(0, 1);
    send_rsp(grant);
    grants_sent++;
  }

  // Granule queues
  for (auto& [granule, state] : lines_)
    if (!state.queue.empty()) advance(state, granule);
}

void Home::advance(Line& state, u64 granule) {
  int id = state.queue.front();
  Txn& txn = txns_[id];
  u64 now = env_.cycle;

  if (txn.phase == P_QUEUED) {
    start(txn, state);
    return;
  }
  if (txn.phase == P_SNOOP || txn.phase == P_ACK || txn.phase == P_WDATA || now < txn.due) return;

  if (txn.cpu) {
    int cpu = txn.who;
    env_.note("home: CPU %d op %d granule %" PRIx64 " agent %s", cpu, txn.op, granule, gstate_name(state.agent));
    switch (txn.op) {
      case CPU_READ:
        if (state.cpu[cpu] != GS_I) {
          ref_.cpu_read(granule, state.cpu_dirty[cpu] ? state.cpu_data[cpu] : state.mem, "CPU read of its own copy");
          break;
        }
        pull_cpus(state, granule, cpu, false);
        ref_.cpu_read(granule, state.mem, "CPU read");
        state.cpu[cpu] = GS_S;
        break;
      case CPU_WRITE: {
        pull_cpus(state, granule, cpu, true);
        Data data = fresh_data(granule, cpu);
        ref_.cpu_write(granule, data);
        state.cpu[cpu] = GS_U;
        state.cpu_dirty[cpu] = true;
        state.cpu_data[cpu] = data;
        break;
      }
      case CPU_ATOMIC_ADD: {
        pull_cpus(state, granule, -1, true);
        ref_.cpu_read(granule, state.mem, "CPU atomic");
        Data data = state.mem;
        data.word[0] += 0x101;
        state.mem = data;
        ref_.cpu_write(granule, data);
        break;
      }
      case CPU_FLUSH:
        if (state.cpu_dirty[cpu]) state.mem = state.cpu_data[cpu];
        state.cpu[cpu] = GS_I;
        state.cpu_dirty[cpu] = false;
        break;
    }
    finish(id);
    return;
  }

  // Agent request after the home latency
  if (txn.op == FREQ_WRITEBACK && cfg.hold_write && cfg.hold_write(granule)) return;
  FRxRsp rsp;
  rsp.txn = txn.who;
  env_.note("home: agent %s txn %d granule %" PRIx64, freq_name(txn.op), txn.who, granule);
  switch (txn.op) {
    case FREQ_READ_SHARED: {
      pull_cpus(state, granule, -1, false);
      bool shared = false;
      for (int cpu = 0; cpu < cfg.cpus; cpu++) shared = shared || state.cpu[cpu] != GS_I;
      int grant = (!shared && env_.rng.chance(cfg.unique_on_shared_prob)) ? GS_U : GS_S;
      send_compdata(txn, state, grant);
      break;
    }
    case FREQ_READ_UNIQUE:
      pull_cpus(state, granule, -1, true);
      send_compdata(txn, state, GS_U);
      break;
    case FREQ_CLEAN_UNIQUE:
      if (state.agent == GS_I) {
        rsp.op = FRXRSP_COMP_FAILED;
        send_rsp(rsp);
        finish(id);
        return;
      }
      pull_cpus(state, granule, -1, true);
      txn.dbid = *free_dbids_.begin();
      free_dbids_.erase(free_dbids_.begin());
      dbids_[txn.dbid] = id;
      rsp.op = FRXRSP_COMP;
      rsp.dbid = txn.dbid;
      send_rsp(rsp);
      state.agent = GS_U;
      txn.phase = P_ACK;
      break;
    case FREQ_WRITEBACK:
      txn.dbid = *free_dbids_.begin();
      free_dbids_.erase(free_dbids_.begin());
      dbids_[txn.dbid] = id;
      rsp.op = FRXRSP_DBID_RESP;
      rsp.dbid = txn.dbid;
      send_rsp(rsp);
      txn.phase = P_WDATA;
      break;
    case FREQ_EVICT:
      rsp.op = FRXRSP_COMP;
      send_rsp(rsp);
      state.agent = GS_I;
      finish(id);
      break;
    case FREQ_ATOMIC: {
      // Far atomic at memory, after every CPU copy has been taken back
      pull_cpus(state, granule, -1, true);
      const FReq& req = txn.req;
      if (req.aop > AOP_LAST) env_.error("home: far atomic to %" PRIx64 " with reserved aop %d", req.addr, req.aop);
      int word = int((req.addr >> 3) & 7);
      u64 old = atomic_field(state.mem.word[word], req.addr, req.asize);
      u64 value = atomic_apply(req.aop, req.asize, old, req.operand, req.compare);
      rsp.op = FRXRSP_COMP;
      rsp.result = old;
      rsp.result_poison = (state.mem.poison >> word) & 1;
      ref_.far_executed(txn.who, old, rsp.result_poison);
      state.mem.word[word] = atomic_merge(state.mem.word[word], req.addr, req.asize, value);
      send_rsp(rsp);
      finish(id);
      break;
    }
    default:
      env_.error("home: agent request opcode %d not modelled", txn.op);
      finish(id);
      break;
  }
}

void Home::start(Txn& txn, Line& state) {
  u64 now = env_.cycle;
  if (!txn.cpu) {
    // The latency counts from the TXREQ flit, so an idle granule answers in exactly cfg.latency cycles.
    int jitter = cfg.latency_jitter ? env_.rng.range(0, cfg.latency_jitter) : 0;
    txn.due = std::max(txn.due, now - 1) + u64(cfg.latency + jitter);
    txn.phase = P_WAIT;
    return;
  }
  txn.due = now + u64(cfg.cpu_latency);
  txn.phase = P_WAIT;
  if (txn.op == CPU_FLUSH) return;

  int snoop_op = txn.snoop_op;
  if (snoop_op < 0) {
    bool needed = txn.op == CPU_READ ? state.agent == GS_U : state.agent != GS_I;
    if (needed || env_.rng.chance(cfg.extra_snoop_prob)) {
      if (txn.op == CPU_READ)
        snoop_op = env_.rng.chance(0.7) ? FSNP_SHARED : env_.rng.range(FSNP_UNIQUE, FSNP_CLEAN_INVALID);
      else
        snoop_op = env_.rng.range(FSNP_UNIQUE, FSNP_CLEAN_INVALID);
    }
  } else if (txn.op != CPU_READ && snoop_op == FSNP_SHARED && state.agent != GS_I) {
    snoop_op = FSNP_UNIQUE;
  }
  if (snoop_op >= 0) {
    if (free_snoop_ids_.empty() || state.snoop >= 0) {
      txn.phase = P_QUEUED;
      return;
    }
    int id = state.queue.front();
    txn.phase = P_SNOOP;
    send_snoop(snoop_op, txn.granule, id);
  }
}

void Home::finish(int id) {
  Txn& txn = txns_[id];
  Line& state = line(txn.granule);
  if (!state.queue.empty() && state.queue.front() == id) state.queue.pop_front();
  if (!txn.cpu) agent_txn_.erase(txn.who);
  if (txn.dbid >= 0) {
    dbids_.erase(txn.dbid);
    free_dbids_.insert(txn.dbid);
  }
  txns_.erase(id);
}

// CPU copies give way to the agent or to another CPU
void Home::pull_cpus(Line& state, u64 granule, int keep_cpu, bool invalidate) {
  for (int cpu = 0; cpu < cfg.cpus; cpu++) {
    if (cpu == keep_cpu) continue;
    if (state.cpu_dirty[cpu]) {
      state.mem = state.cpu_data[cpu];
      state.cpu_dirty[cpu] = false;
    }
    if (invalidate)
      state.cpu[cpu] = GS_I;
    else if (state.cpu[cpu] == GS_U)
      state.cpu[cpu] = GS_S;
  }
  if (keep_cpu >= 0 && invalidate && state.cpu_dirty[keep_cpu]) {
    state.mem = state.cpu_data[keep_cpu];
    state.cpu_dirty[keep_cpu] = false;
  }
  (void)granule;
}

// SNOOPS
void Home::send_snoop(int op, u64 granule, int txn_id) {
  Line& state = line(granule);
  int id = *free_snoop_ids_.begin();
  free_snoop_ids_.erase(free_snoop_ids_.begin());
  Snoop snoop;
  snoop.op = op;
  snoop.granule = granule;
  snoop.txn_id = txn_id;
  snoops_[id] = snoop;
  state.snoop = id;
  FSnp flit;
  flit.op = op;
  flit.txn = id;
  flit.granule = granule;
  flit.set_parity();
  env_.note("home: %s txn %d granule %" PRIx64, fsnp_name(op), id, granule);
  rxsnp_q_.push_back({env_.cycle, flit});
  snoops_sent++;
}

void Home::snoop_done(int id) {
  Snoop& snoop = snoops_[id];
  Line& state = line(snoop.granule);
  state.agent = snoop.state;
  state.snoop = -1;
  if (snoop.txn_id >= 0 && txns_.count(snoop.txn_id)) txns_[snoop.txn_id].phase = P_WAIT;
  snoops_.erase(id);
  free_snoop_ids_.insert(id);
}

// RX FLITS
void Home::send_rsp(FRxRsp flit, u64 delay) {
  flit.set_parity();
  rxrsp_q_.push_back({env_.cycle + delay, flit});
}

void Home::send_compdata(Txn& txn, Line& state, int grant) {
  if (ref_.settled(txn.granule) && (!ref_.has_latest(txn.granule) || state.mem != ref_.latest(txn.granule)))
    env_.error("home: memory of granule %" PRIx64 " is %s, latest write %s", txn.granule, state.mem.str().c_str(),
               ref_.latest(txn.granule).str().c_str());
  txn.dbid = *free_dbids_.begin();
  free_dbids_.erase(free_dbids_.begin());
  dbids_[txn.dbid] = agent_txn_[txn.who];

  int poison = poison_next_;
  poison_next_ = 0;
  for (int w = 0; w < WORDS; w++)
    if (env_.rng.chance(cfg.poison_prob)) poison |= 1 << w;
  if (poison) {
    state.mem.poison |= poison;
    ref_.set_latest(txn.granule, state.mem);
  }

  FDat beats[2];
  for (int beat = 0; beat < 2; beat++) {
    FDat& flit = beats[beat];
    flit.op = FDAT_COMP_DATA;
    flit.txn = txn.who;
    flit.dbid = txn.dbid;
    flit.state = grant;
    flit.data_valid = 1;
    flit.beat = beat;
    flit.poison = (state.mem.poison >> (4 * beat)) & 15;
    for (int w = 0; w < BEAT_WORDS; w++) flit.data[w] = state.mem.word[4 * beat + w];
    flit.set_parity();
    bool flip = corrupt_data_ > 0 && beat == 1;
    for (int w = 0; w < BEAT_WORDS; w++)
      if (flip || env_.rng.chance(cfg.data_parity_prob)) {
        flit.data_parity ^= 1 << w;
        flip = false;
      }
    if (corrupt_data_ > 0 && beat == 1) corrupt_data_--;
  }
  bool swap = env_.rng.chance(cfg.beat_swap_prob);
  rxdat_q_.push_back({env_.cycle, beats[swap ? 1 : 0]});
  rxdat_q_.push_back({env_.cycle + u64(cfg.second_beat_delay), beats[swap ? 0 : 1]});
  state.agent = grant;
  txn.phase = P_ACK;
}

void Home::drive(AgentIn& in) {
  u64 now = env_.cycle;
  bool live = now >= cycle0_;
  for (int ch = 0; ch < 3; ch++) drove_[ch] = false;

  // TX credits, one per cycle per channel
  bool* lcrd[3] = {&in.txreq_lcrd, &in.txrsp_lcrd, &in.txdat_lcrd};
  for (int ch = 0; ch < 3; ch++) {
    lcrd_[ch] = false;
    if (!live) continue;
    if (tx_returns_[ch].empty() && tx_held_[ch] == 0 && now == cycle0_ + u64(cfg.credit_start))
      for (int credit = 0; credit < TX_CREDIT_MAX; credit++) tx_returns_[ch].insert(now);
    auto first = tx_returns_[ch].begin();
    if (first != tx_returns_[ch].end() && *first <= now && !cfg.hold_credits[ch]) {
      tx_returns_[ch].erase(first);
      *lcrd[ch] = true;
      lcrd_[ch] = true;
    }
  }

  if (!live || env_.rng.chance(cfg.rx_gap_prob)) return;

  if (!rxsnp_q_.empty() && rxsnp_q_.front().at <= now && rx_credits_[0] > 0) {
    in.rxsnp_valid = true;
    in.rxsnp = rxsnp_q_.front().flit;
    if (corrupt_header_[0]) {
      in.rxsnp.parity ^= 1;
      corrupt_header_[0]--;
    }
    drove_[0] = true;
  }
  if (!rxrsp_q_.empty() && rxrsp_q_.front().at <= now && rx_credits_[1] > 0) {
    in.rxrsp_valid = true;
    in.rxrsp = rxrsp_q_.front().flit;
    if (corrupt_header_[1]) {
      in.rxrsp.parity ^= 1;
      corrupt_header_[1]--;
    }
    drove_[1] = true;
  }
  if (!rxdat_q_.empty() && rxdat_q_.front().at <= now && rx_credits_[2] == 0) rxdat_no_credit.push_back(now);
  reads_open.push_back(int(agent_txn_.size()));
  if (!rxdat_q_.empty() && rxdat_q_.front().at <= now && rx_credits_[2] > 0) {
    in.rxdat_valid = true;
    in.rxdat = rxdat_q_.front().flit;
    if (corrupt_header_[2]) {
      in.rxdat.hdr_parity ^= 1;
      corrupt_header_[2]--;
    }
    drove_[2] = true;
  }
}

void Home::observe(const AgentIn& in, const AgentOut& out) {
  // RX flits leave with a credit each
  if (drove_[0]) {
    rxsnp_q_.pop_front();
    rx_credits_[0]--;
    if (!in.rxsnp.parity_ok()) dropped_rx++;
  }
  if (drove_[1]) {
    rxrsp_q_.pop_front();
    rx_credits_[1]--;
    if (!in.rxrsp.parity_ok()) dropped_rx++;
  }
  if (drove_[2]) {
    rxdat_q_.pop_front();
    rx_credits_[2]--;
    rxdat_valid_cycles++;
    rxdat_cycles.push_back(env_.cycle);
    if (!in.rxdat.hdr_parity_ok()) dropped_rx++;
  }

  // TX flits spend a credit each
  bool valid[3] = {out.txreq_valid, out.txrsp_valid, out.txdat_valid};
  static const char* names[3] = {"TXREQ", "TXRSP", "TXDAT"};
  for (int ch = 0; ch < 3; ch++) {
    if (!valid[ch]) continue;
    if (tx_held_[ch] <= 0)
      env_.error("home: %s flit without a link credit", names[ch]);
    else
      tx_held_[ch]--;
    tx_returns_[ch].insert(env_.cycle + u64(env_.rng.range(cfg.credit_delay_min, cfg.credit_delay_max)));
  }
  for (int ch = 0; ch < 3; ch++)
    if (lcrd_[ch]) tx_held_[ch]++;

  if (out.txreq_valid) receive_txreq(out.txreq);
  if (out.txrsp_valid) receive_txrsp(out.txrsp);
  if (out.txdat_valid) receive_txdat(out.txdat);

  // RX credits returned by the agent
  bool returned[3] = {out.rxsnp_lcrd, out.rxrsp_lcrd, out.rxdat_lcrd};
  static const int limit[3] = {RXSNP_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
  static const char* rx_names[3] = {"RXSNP", "RXRSP", "RXDAT"};
  for (int ch = 0; ch < 3; ch++)
    if (returned[ch] && ++rx_credits_[ch] > limit[ch])
      env_.error("home: agent returned more %s credits than it has (%d)", rx_names[ch], rx_credits_[ch]);
}

// TX FLITS
void Home::receive_txreq(const FReq& flit) {
  if (!first_txreq_cycle) first_txreq_cycle = env_.cycle;
  if (!flit.parity_ok()) return;
  int type = pcrd_type_of(flit.op);
  if (flit.allow_retry && env_.rng.chance(cfg.retry_prob)) {
    FRxRsp retry;
    retry.op = FRXRSP_RETRY_ACK;
    retry.txn = flit.txn;
    retry.pcrd_type = type;
    send_rsp(retry, 1);
    held_[type].push_back(flit);
    retries_sent++;
    grants_due_.push_back({env_.cycle + u64(env_.rng.range(cfg.grant_delay_min, cfg.grant_delay_max)), type});
    return;
  }
  if (!flit.allow_retry) {
    // A reissue matches a held request by txn, or spends a banked grant.
    for (auto it = held_[type].begin(); it != held_[type].end(); ++it)
      if (it->txn == flit.txn) {
        held_[type].erase(it);
        break;
      }
  }
  if (agent_txn_.count(flit.txn)) {
    env_.error("home: agent txn %d reused while its transaction is open", flit.txn);
    return;
  }
  Txn txn;
  txn.who = flit.txn;
  txn.op = flit.op;
  txn.granule = granule_of(flit.addr);
  txn.addr = flit.addr;
  txn.req = flit;
  txn.due = env_.cycle;
  int id = new_txn(txn);
  agent_txn_[flit.txn] = id;
  line(txn.granule).queue.push_back(id);
}

void Home::receive_txrsp(const FTxRsp& flit) {
  if (flit.op == FTXRSP_SNP_RESP) {
    auto found = snoops_.find(flit.txn);
    if (found == snoops_.end()) {
      env_.error("home: SnpResp for snoop %d not outstanding", flit.txn);
      return;
    }
    found->second.state = flit.state;
    snoop_done(flit.txn);
    return;
  }
  auto found = dbids_.find(flit.txn);
  if (found == dbids_.end() || !txns_.count(found->second) || txns_[found->second].phase != P_ACK) {
    env_.error("home: CompAck for dbid %d not expected", flit.txn);
    return;
  }
  finish(found->second);
}

void Home::receive_txdat(const FDat& flit) {
  if (flit.op == FDAT_SNP_RESP_DATA) {
    auto found = snoops_.find(flit.txn);
    if (found == snoops_.end()) {
      env_.error("home: SnpRespData for snoop %d not outstanding", flit.txn);
      return;
    }
    Snoop& snoop = found->second;
    for (int w = 0; w < BEAT_WORDS; w++) snoop.data.word[4 * flit.beat + w] = flit.data[w];
    snoop.data.poison |= (flit.poison & 15) << (4 * flit.beat);
    snoop.state = flit.state;
    if (++snoop.beats < 2) return;
    line(snoop.granule).mem = snoop.data;
    env_.note("home: SnpRespData granule %" PRIx64 " %s", snoop.granule, snoop.data.str().c_str());
    snoop_done(flit.txn);
    return;
  }
  auto found = dbids_.find(flit.txn);
  if (flit.op != FDAT_WRITE_DATA || found == dbids_.end() || !txns_.count(found->second) ||
      txns_[found->second].phase != P_WDATA) {
    env_.error("home: TXDAT op %d txn %d not expected", flit.op, flit.txn);
    return;
  }
  Txn& txn = txns_[found->second];
  for (int w = 0; w < BEAT_WORDS; w++) txn.wdata.word[4 * flit.beat + w] = flit.data[w];
  txn.wdata.poison |= (flit.poison & 15) << (4 * flit.beat);
  txn.wvalid = flit.data_valid;
  if (++txn.wbeats < 2) return;
  Line& state = line(txn.granule);
  if (txn.wvalid) {
    if (state.agent != GS_U) env_.error("home: WriteData with data from an agent that holds %s", gstate_name(state.agent));
    state.mem = txn.wdata;
  }
  state.agent = GS_I;
  FRxRsp comp;
  comp.op = FRXRSP_COMP;
  comp.txn = txn.who;
  // A long delay must not hold up the flits queued behind the Comp, and the
  // transaction keeps its granule until the Comp is sent.
  if (cfg.write_comp_delay > 2) {
    late_comps_.insert({env_.cycle + u64(cfg.write_comp_delay), {comp, found->second}});
    return;
  }
  send_rsp(comp, 2);
  finish(found->second);
}

void Home::check_memory() {
  for (auto& [granule, state] : lines_) {
    Data value = state.mem;
    for (int cpu = 0; cpu < cfg.cpus; cpu++)
      if (state.cpu_dirty[cpu]) value = state.cpu_data[cpu];
    if (ref_.has_latest(granule) && ref_.settled(granule) && value != ref_.latest(granule))
      env_.error("home: final memory of granule %" PRIx64 " is %s, latest write %s", granule, value.str().c_str(),
                 ref_.latest(granule).str().c_str());
  }
}

}  // namespace tb
