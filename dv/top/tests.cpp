#include "tests.h"

#include "atomic.h"
#include "error_log.h"

#include <algorithm>
#include <cinttypes>
#include <set>

namespace tb {

std::map<std::string, TestInfo>& test_registry() {
  static std::map<std::string, TestInfo> registry;
  return registry;
}

// ADDRESSES
u64 region_number(int region) { return 0x12000 + u64(region); }

u64 region_base(int region) { return region_number(region) << 11; }

u64 granule_in(u64 region, int slice, int index) {
  int found = 0;
  for (int gidx = 0; gidx < 32; gidx++) {
    u64 granule = (region << 5) | u64(gidx);
    if (owner_slice(granule) == slice && found++ == index) return granule;
  }
  return 0;
}

u64 granule_on(int slice, int region, int index) { return granule_in(region_number(region), slice, index); }

// Regions that share one directory set and directory slice
std::vector<u64> conflict_regions(int set, int count) {
  std::vector<u64> regions;
  int dslice = -1;
  for (u64 tag = 0x300; int(regions.size()) < count; tag++) {
    u64 region = (tag << 7) | u64(set);
    if (dslice < 0) dslice = dslice_of_region(region);
    if (dslice_of_region(region) == dslice) regions.push_back(region);
  }
  return regions;
}

// HELPERS
void start(Bench& b) {
  b.ref.cfg.snoop_bound = 2 * (1 + b.slices[0]->cfg.answer_delay_max) + 1032;
  b.run(INIT_CYCLES + 24);
}

void issue(Bench& b, int slice, int op, u64 granule) {
  Slice& s = *b.slices[slice];
  bool ok = false;
  switch (op) {
    case SREQ_READ_SHARED: ok = s.read_shared(granule); break;
    case SREQ_READ_UNIQUE: ok = s.read_unique(granule); break;
    case SREQ_CLEAN_UNIQUE: ok = s.clean_unique(granule); break;
    case SREQ_WRITEBACK: ok = s.writeback(granule); break;
    case SREQ_EVICT: ok = s.evict(granule); break;
  }
  if (!ok)
    b.env.error("test: slice %d cannot issue %s for granule %" PRIx64 " (state %s)", slice, sreq_name(op), granule,
                gstate_name(s.state(granule)));
}

bool settle(Bench& b, int limit) { return b.drain(limit); }

bool atomics_answered(Bench& b) {
  for (auto& slice : b.slices)
    if (slice->atomics_outstanding()) return false;
  return true;
}

void use_atomics(Bench& b) {
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
}

void take_lines(Bench& b, const std::vector<u64>& granules) {
  b.run_until([&] { return atomics_answered(b); }, 40000, "atomic results");
  for (u64 granule : granules) b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
  settle(b, 40000);
}

void raw_writeback(Bench& b, int slice, u64 granule) {
  const Data& data = b.ref.latest(granule);
  for (int beat = 0; beat < 2; beat++) {
    SReq flit;
    flit.op = SREQ_WRITEBACK;
    flit.txn = 255;
    flit.addr = granule << 6;
    flit.beat = beat;
    flit.poison = (data.poison >> (4 * beat)) & 15;
    for (int word = 0; word < BEAT_WORDS; word++) flit.data[word] = data.word[4 * beat + word];
    b.slices[slice]->raw_request(flit, false);
  }
}

void expect_state(Bench& b, int slice, u64 granule, int state) {
  if (b.slices[slice]->state(granule) != state)
    b.env.error("test: slice %d holds granule %" PRIx64 " %s, expected %s", slice, granule,
                gstate_name(b.slices[slice]->state(granule)), gstate_name(state));
}

void tap(Bench& b, Tap& record) {
  auto previous = b.monitor;
  b.monitor = [&b, &record, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid) {
      record.txreq.push_back(out.txreq);
      record.txreq_cycle.push_back(b.env.cycle);
    }
    if (out.txrsp_valid) {
      record.txrsp.push_back(out.txrsp);
      record.txrsp_cycle.push_back(b.env.cycle);
    }
    if (out.txdat_valid) record.txdat.push_back(out.txdat);
    if (in.rxrsp_valid) record.rxrsp.push_back(in.rxrsp);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (out.ssnp_valid[slice] && in.ssnp_ready[slice]) {
        record.messages.push_back(out.ssnp[slice]);
        record.message_slice.push_back(slice);
        record.message_cycle.push_back(b.env.cycle);
      }
  };
}

// SNOOPS
static TestRegistration snoop_miss("snoop_miss", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  for (int index = 0; index < 12; index++) b.home.raw_snoop(index % 3, granule_on(index % 8, 40 + index));
  settle(b);
  if (!record.messages.empty()) b.env.error("test: a snoop that misses the directory reached a slice");
  if (record.txrsp.size() != 12 || !record.txdat.empty())
    b.env.error("test: expected 12 SnpResp and no data, saw %zu SnpResp and %zu data flits", record.txrsp.size(),
                record.txdat.size());
  for (const FTxRsp& flit : record.txrsp)
    if (flit.op != FTXRSP_SNP_RESP || flit.state != GS_I) b.env.error("test: miss answered op %d state %d", flit.op, flit.state);
  b.flush_and_check();
});

static void forward_case(Bench& b, bool dirty, int snoop_op) {
  start(b);
  Tap record;
  tap(b, record);
  u64 granule = granule_on(3, 1);
  issue(b, 3, dirty ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, granule);
  settle(b);
  if (dirty) b.slices[3]->store(granule);
  b.slices[3]->cfg.keep_shared_prob = 1;
  b.home.raw_snoop(snoop_op, granule);
  settle(b);
  if (record.messages.size() != 1 || record.messages[0].op != snoop_op || record.message_slice[0] != 3)
    b.env.error("test: expected one %s to slice 3, saw %zu messages", fsnp_name(snoop_op), record.messages.size());
  if (dirty != !record.txdat.empty()) b.env.error("test: SnpRespData expected %d, saw %zu data flits", dirty, record.txdat.size());
  expect_state(b, 3, granule, snoop_op == FSNP_SHARED ? GS_S : GS_I);
  b.flush_and_check();
}

static TestRegistration snoop_fwd_clean("snoop_fwd_clean", [](Bench& b) { forward_case(b, false, FSNP_SHARED); });
static TestRegistration snoop_fwd_clean_unique("snoop_fwd_clean_unique", [](Bench& b) { forward_case(b, false, FSNP_UNIQUE); });
static TestRegistration snoop_fwd_dirty_shared("snoop_fwd_dirty_shared", [](Bench& b) { forward_case(b, true, FSNP_SHARED); });
static TestRegistration snoop_fwd_dirty_invalid("snoop_fwd_dirty_invalid",
                                                [](Bench& b) { forward_case(b, true, FSNP_CLEAN_INVALID); });

// SLICE REQUEST FLOWS
static TestRegistration read_flow("read_flow", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 2, 0));
    issue(b, slice, SREQ_READ_UNIQUE, granule_on(slice, 2, 1));
  }
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    if (b.slices[slice]->state(granule_on(slice, 2, 0)) == GS_I) b.env.error("test: slice %d ReadShared not filled", slice);
    expect_state(b, slice, granule_on(slice, 2, 1), GS_U);
  }
  if (record.count_txreq(FREQ_READ_SHARED) != 8 || record.count_txreq(FREQ_READ_UNIQUE) != 8)
    b.env.error("test: expected 8 ReadShared and 8 ReadUnique at the home");
  int acks = int(std::count_if(record.txrsp.begin(), record.txrsp.end(), [](const FTxRsp& f) { return f.op == FTXRSP_COMP_ACK; }));
  if (acks != 16) b.env.error("test: expected 16 CompAck, saw %d", acks);
  for (int slice = 0; slice < NUM_SLICES; slice++) b.home.cpu_request(slice % 2, Home::CPU_READ, granule_on(slice, 2, 1));
  settle(b);
  b.flush_and_check();
});

static TestRegistration upgrade_flow("upgrade_flow", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(5, 3);
  issue(b, 5, SREQ_READ_SHARED, granule);
  settle(b);
  expect_state(b, 5, granule, GS_S);
  issue(b, 5, SREQ_CLEAN_UNIQUE, granule);
  settle(b);
  expect_state(b, 5, granule, GS_U);
  if (record.count_txreq(FREQ_CLEAN_UNIQUE) != 1) b.env.error("test: CleanUnique not sent to the home");
  b.slices[5]->store(granule);
  b.home.cpu_request(0, Home::CPU_READ, granule);
  settle(b);
  b.flush_and_check();
});

static TestRegistration writeback_flow("writeback_flow", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  std::vector<u64> granules;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    granules.push_back(granule_on(slice, 4));
    issue(b, slice, SREQ_READ_UNIQUE, granules.back());
  }
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.slices[slice]->store(granules[slice]);
    issue(b, slice, SREQ_WRITEBACK, granules[slice]);
  }
  settle(b);
  if (record.count_txreq(FREQ_WRITEBACK) != 8) b.env.error("test: expected 8 WriteBackFull at the home");
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    b.home.cpu_request(0, Home::CPU_READ, granules[slice]);
    expect_state(b, slice, granules[slice], GS_I);
  }
  settle(b);
  b.flush_and_check();
});

static TestRegistration clean_evict_flow("clean_evict_flow", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  u64 granule = granule_on(2, 5);
  issue(b, 2, SREQ_READ_SHARED, granule);
  settle(b);
  issue(b, 2, SREQ_EVICT, granule);
  settle(b);
  if (record.count_txreq(FREQ_EVICT)) b.env.error("test: Evict sent to the home without EVICT_TO_HOME");
  size_t before = record.messages.size();
  b.home.raw_snoop(FSNP_UNIQUE, granule);
  settle(b);
  if (record.messages.size() != before) b.env.error("test: snoop after a completed Evict was forwarded");
  b.flush_and_check();
});

// CLEANUNIQUE AGAINST A SNOOP
// The CleanUnique is held under Retry while a CPU write invalidates the copy,
// so it must be reissued as ReadUnique.
static TestRegistration cu_lost_held("cleanunique_lost_while_held", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(6, 6);
  issue(b, 6, SREQ_READ_SHARED, granule);
  settle(b);
  b.home.cfg.retry_prob = 1;
  b.home.cfg.grant_delay_min = b.home.cfg.grant_delay_max = 400;
  bool fired = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (!fired && in.rxrsp_valid && in.rxrsp.op == FRXRSP_RETRY_ACK) {
      fired = true;
      b.home.cfg.retry_prob = 0;
      b.home.cpu_request(1, Home::CPU_WRITE, granule, FSNP_UNIQUE);
    }
  };
  issue(b, 6, SREQ_CLEAN_UNIQUE, granule);
  settle(b);
  if (!fired) b.env.error("test: the CleanUnique was never retried");
  if (record.count_txreq(FREQ_READ_UNIQUE) != 1) b.env.error("test: held CleanUnique not reissued as ReadUnique");
  expect_state(b, 6, granule, GS_U);
  b.flush_and_check();
});

// The home orders a CPU write ahead of a CleanUnique already sent, so it must
// answer CompFailed and the agent must follow with ReadUnique.
static TestRegistration cu_compfailed("cleanunique_compfailed", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(1, 7);
  issue(b, 1, SREQ_READ_SHARED, granule);
  settle(b);
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && out.txreq.op == FREQ_CLEAN_UNIQUE) b.home.cpu_request(0, Home::CPU_WRITE, granule, FSNP_UNIQUE);
  };
  issue(b, 1, SREQ_CLEAN_UNIQUE, granule);
  settle(b);
  int failed = int(std::count_if(record.rxrsp.begin(), record.rxrsp.end(), [](const FRxRsp& f) { return f.op == FRXRSP_COMP_FAILED; }));
  if (failed != 1) b.env.error("test: expected one CompFailed, saw %d", failed);
  if (record.count_txreq(FREQ_READ_UNIQUE) != 1) b.env.error("test: no ReadUnique after CompFailed");
  expect_state(b, 1, granule, GS_U);
  b.flush_and_check();
});

// Snoop and CleanUnique at offsets from -6 to +12 cycles, both cases allowed
static TestRegistration cu_sweep("cleanunique_race_sweep", [](Bench& b) {
  start(b);
  b.home.cfg.unique_on_shared_prob = 0;
  for (int offset = -6; offset <= 12; offset++) {
    u64 granule = granule_on(4, 8 + offset + 6);
    issue(b, 4, SREQ_READ_SHARED, granule);
    settle(b);
    if (offset < 0) b.home.cpu_request(0, Home::CPU_WRITE, granule, FSNP_UNIQUE);
    b.run(std::max(0, -offset));
    issue(b, 4, b.slices[4]->state(granule) == GS_S ? SREQ_CLEAN_UNIQUE : SREQ_READ_UNIQUE, granule);
    b.run(std::max(0, offset));
    if (offset >= 0) b.home.cpu_request(0, Home::CPU_WRITE, granule, FSNP_CLEAN_INVALID);
    settle(b);
  }
  b.flush_and_check();
});

// WRITEBACK AGAINST A SNOOP
static void writeback_race(Bench& b, int when) {
  start(b);
  Tap record;
  tap(b, record);
  u64 granule = granule_on(7, 9);
  issue(b, 7, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[7]->store(granule);
  bool fired = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (fired) return;
    bool trigger = (when == 1 && out.txreq_valid && out.txreq.op == FREQ_WRITEBACK) ||
                   (when == 2 && in.rxrsp_valid && in.rxrsp.op == FRXRSP_DBID_RESP);
    if (trigger) {
      fired = true;
      b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
    }
  };
  if (when == 0) b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_UNIQUE);
  issue(b, 7, SREQ_WRITEBACK, granule);
  settle(b);
  if (when && !fired) b.env.error("test: trigger for the snoop never seen");
  int data_flits = 0, valid_flits = 0;
  for (const FDat& flit : record.txdat) {
    data_flits++;
    valid_flits += flit.data_valid;
  }
  if (valid_flits != 2) b.env.error("test: dirty data left %d times (beats with data_valid %d)", valid_flits / 2, valid_flits);
  if (when == 1) {
    int snp_data = int(std::count_if(record.txdat.begin(), record.txdat.end(), [](const FDat& f) { return f.op == FDAT_SNP_RESP_DATA; }));
    if (snp_data != 2) b.env.error("test: snoop before DBIDResp not answered with SnpRespData from the claim");
  }
  if (when == 2 && !record.messages.empty()) b.env.error("test: snoop after the writeback reached the slice");
  b.flush_and_check();
}

static TestRegistration wb_snoop_before_check("writeback_snoop_before_check", [](Bench& b) { writeback_race(b, 0); });
static TestRegistration wb_snoop_before_dbid("writeback_snoop_before_dbid", [](Bench& b) { writeback_race(b, 1); });
static TestRegistration wb_snoop_after_dbid("writeback_snoop_after_dbid", [](Bench& b) { writeback_race(b, 2); });

// WRITEBACK AFTER A SHARED SNOOP
// Slice 7's WriteBackFull of G and a SnpShared of G arrive together, so the
// snoop is forwarded before the writeback's check, and slice 7 answers S with
// the dirty data. The check then finds G S and must leave it I with nothing
// sent to the home. A later SnpCleanInvalid is answered from the directory,
// and a recall that held G S at the check sends slice 7 no message for it.
namespace {

constexpr int WRITER = 7, MARKER_SLICE = 4;

// Port events of G in one round, in harness cycles, 0 while not seen
struct ShareRound {
  u64 granule = 0;
  u64 marker = 0;            // granule of G's region on slice 4, recalled with G
  int write_txn = -1;
  u64 write_accepted = 0;
  int shared_txn = -1;       // home snoop txns
  int probe_txn = -1;
  int shared_id = -1;
  u64 shared_message = 0;    // SSNP_SHARED to slice 7
  u64 answer_last = 0;
  bool answer_dirty = false;
  int answer_state = -1;
  std::vector<u64> shared_data;  // SnpRespData beats of the SnpShared
  int shared_data_state = -1;
  int shared_plain = 0;      // SnpResp of the SnpShared
  u64 wb_comp_valid = 0;
  u64 wb_comp = 0;           // SRSP_WB_COMP taken
  u64 marker_recall = 0;     // recall message of the marker
  u64 recall_message = 0;    // first recall message of G
  std::vector<u64> message_cycles;  // every message for G
  std::vector<int> message_ops;
  int writebacks_sent = 0;   // WriteBackFull of G on TXREQ
  int probe_op = -1, probe_state = -1, probe_data = 0;
};

void watch_share(Bench& b, ShareRound& round) {
  auto previous = b.monitor;
  b.monitor = [&b, &round, previous](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    u64 now = b.env.cycle;
    u64 granule = round.granule;
    const SReq& request = in.sreq[WRITER];
    if (in.sreq_valid[WRITER] && out.sreq_ready[WRITER] && request.op == SREQ_WRITEBACK && request.beat == 0 &&
        granule_of(request.addr) == granule) {
      round.write_accepted = now;
      round.write_txn = request.txn;
    }
    if (in.rxsnp_valid && in.rxsnp.granule == granule) {
      bool shared = in.rxsnp.op == FSNP_SHARED;
      round.shared_txn = shared ? in.rxsnp.txn : -1;
      if (!shared) round.probe_txn = in.rxsnp.txn;
    }

    // Slice ports
    if (out.ssnp_valid[WRITER] && in.ssnp_ready[WRITER] && out.ssnp[WRITER].granule == granule) {
      int op = out.ssnp[WRITER].op;
      round.message_cycles.push_back(now);
      round.message_ops.push_back(op);
      if (op == SSNP_SHARED && !round.shared_message) {
        round.shared_message = now;
        round.shared_id = out.ssnp[WRITER].id;
      }
      if (op == SSNP_RECALL && !round.recall_message) round.recall_message = now;
    }
    if (round.marker && !round.marker_recall && out.ssnp_valid[MARKER_SLICE] && in.ssnp_ready[MARKER_SLICE] &&
        out.ssnp[MARKER_SLICE].op == SSNP_RECALL && out.ssnp[MARKER_SLICE].granule == round.marker)
      round.marker_recall = now;
    const SSnpRsp& answer = in.ssnp_rsp[WRITER];
    if (in.ssnp_rsp_valid[WRITER] && out.ssnp_rsp_ready[WRITER] && round.shared_message && !round.answer_last &&
        answer.id == round.shared_id && (!answer.dirty || answer.beat == 1)) {
      round.answer_last = now;
      round.answer_dirty = answer.dirty;
      round.answer_state = answer.state;
    }
    if (out.srsp_valid[WRITER] && out.srsp[WRITER].op == SRSP_WB_COMP && out.srsp[WRITER].txn == round.write_txn &&
        round.write_accepted && !round.wb_comp) {
      if (!round.wb_comp_valid) round.wb_comp_valid = now;
      if (in.srsp_ready[WRITER]) round.wb_comp = now;
    }

    // Fabric ports
    if (out.txreq_valid && out.txreq.op == FREQ_WRITEBACK && granule_of(out.txreq.addr) == granule) round.writebacks_sent++;
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA) {
      if (out.txdat.txn == round.shared_txn) {
        round.shared_data.push_back(now);
        round.shared_data_state = out.txdat.state;
      }
      if (out.txdat.txn == round.probe_txn) round.probe_data++;
    }
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP) {
      if (out.txrsp.txn == round.shared_txn) round.shared_plain++;
      if (out.txrsp.txn == round.probe_txn) {
        round.probe_op = out.txrsp.op;
        round.probe_state = out.txrsp.state;
      }
    }
  };
}

// The slice model answers from its writeback buffer with I. Slice 7's dirty
// answer is rewritten to S, which a slice may keep for a granule it answers as
// if it still held it.
void keep_shared(Bench& b, ShareRound& round) {
  auto previous = b.pre_drive;
  b.pre_drive = [&round, previous](AgentIn& in) {
    if (previous) previous(in);
    SSnpRsp& answer = in.ssnp_rsp[WRITER];
    if (in.ssnp_rsp_valid[WRITER] && round.shared_message && !round.answer_last && !round.wb_comp &&
        answer.id == round.shared_id && answer.dirty)
      answer.state = GS_S;
  };
}

u64 data_last(const ShareRound& round) { return round.shared_data.size() == 2 ? round.shared_data.back() : 0; }

void print_round(const char* kind, int index, const ShareRound& round) {
  printf("writeback_shared_after_snoop %s %d: WriteBackFull %" PRIu64 ", SSNP_SHARED %" PRIu64 ", answer %s%s %" PRIu64
         ", SnpRespData %" PRIu64 ", SRSP_WB_COMP valid %" PRIu64 " taken %" PRIu64 ", marker recall %" PRIu64
         ", recall of G %" PRIu64 "\n",
         kind, index, round.write_accepted, round.shared_message, round.answer_state >= 0 ? gstate_name(round.answer_state) : "-",
         round.answer_dirty ? " dirty" : "", round.answer_last, data_last(round), round.wb_comp_valid, round.wb_comp,
         round.marker_recall, round.recall_message);
}

// The SnpShared reached slice 7 while the WriteBackFull was outstanding, the
// data left in SnpRespData S, and the writeback went no further
void check_shared(Bench& b, const char* kind, int index, const ShareRound& round) {
  bool window = round.write_accepted && round.shared_message > round.write_accepted && round.wb_comp &&
                round.shared_message < round.wb_comp && round.answer_dirty && round.answer_state == GS_S;
  if (!window)
    b.env.error("test: %s %d, window not reached: SSNP_SHARED of G in cycle %" PRIu64 ", WriteBackFull accepted in %" PRIu64
                ", SRSP_WB_COMP taken in %" PRIu64 ", answer state %d dirty %d",
                kind, index, round.shared_message, round.write_accepted, round.wb_comp, round.answer_state, round.answer_dirty);
  if (round.shared_data.size() != 2 || round.shared_data_state != GS_S || round.shared_plain)
    b.env.error("test: %s %d, SnpShared of G answered with %zu SnpRespData beats in state %d and %d SnpResp, expected SnpRespData S",
                kind, index, round.shared_data.size(), round.shared_data_state, round.shared_plain);
  if (round.writebacks_sent) b.env.error("test: %s %d, WriteBackFull of G sent to the home after the snoop took its data", kind, index);
}

void check_no_late_message(Bench& b, const char* kind, int index, const ShareRound& round) {
  for (size_t message = 0; message < round.message_cycles.size(); message++)
    if (round.wb_comp && round.message_cycles[message] >= round.wb_comp)
      b.env.error("test: %s %d, %s of G to slice %d in cycle %" PRIu64 ", which holds nothing since SRSP_WB_COMP in %" PRIu64,
                  kind, index, ssnp_name(round.message_ops[message]), WRITER, round.message_cycles[message], round.wb_comp);
}

// SnpCleanInvalid of G, answered from the directory
void probe_invalid(Bench& b, const char* kind, int index, ShareRound& round) {
  u32 direct = b.apb_read(REG_PERF_SNP_DIR), forwarded = b.apb_read(REG_PERF_SNP_FWD);
  b.home.raw_snoop(FSNP_CLEAN_INVALID, round.granule);
  settle(b);
  check_no_late_message(b, kind, index, round);
  u32 direct_delta = b.apb_read(REG_PERF_SNP_DIR) - direct, forwarded_delta = b.apb_read(REG_PERF_SNP_FWD) - forwarded;
  if (round.probe_txn < 0 || round.probe_op != FTXRSP_SNP_RESP || round.probe_state != GS_I || round.probe_data)
    b.env.error("test: %s %d, SnpCleanInvalid of G answered op %d state %d with %d data beats, expected SnpResp I", kind, index,
                round.probe_op, round.probe_state, round.probe_data);
  if (direct_delta != 1 || forwarded_delta != 0)
    b.env.error("test: %s %d, SnpCleanInvalid of G raised PERF_SNP_DIR by %u and PERF_SNP_FWD by %u, expected 1 and 0", kind,
                index, direct_delta, forwarded_delta);
}

// G alone in its region, then beside a shared granule of slice 3
void shared_round(Bench& b, int index) {
  ShareRound round;
  round.granule = granule_on(WRITER, 90 + index);
  if (index) issue(b, 3, SREQ_READ_SHARED, granule_on(3, 90 + index));
  issue(b, WRITER, SREQ_READ_UNIQUE, round.granule);
  settle(b);
  b.slices[WRITER]->store(round.granule);

  auto saved_monitor = b.monitor;
  auto saved_drive = b.pre_drive;
  watch_share(b, round);
  keep_shared(b, round);
  b.home.raw_snoop(FSNP_SHARED, round.granule);
  issue(b, WRITER, SREQ_WRITEBACK, round.granule);
  settle(b);
  print_round("round", index, round);
  check_shared(b, "round", index, round);
  probe_invalid(b, "round", index, round);
  b.monitor = saved_monitor;
  b.pre_drive = saved_drive;
}

// VICTIM RECALL BEFORE THE CHECK
// G and a granule of slice 4 are the two present granules of region 0 of a
// set, and ways 1 to 7 hold three each, so a read of region 8 recalls region 0.
// Fillers spend the TXDAT credits, so the SnpRespData waits and holds the
// writeback's check back until the credits return 150 cycles after the answer.
// The victim read is swept so that the recall starts from about 15 cycles
// before the check to 15 after it. A round reaches the window when slice 4's
// recall message comes after the answer and before SRSP_WB_COMP is valid, and
// no message for G comes before SRSP_WB_COMP. The ports do not show whether the
// recall took G before the check itself.
//
// A recall message for G before the check is allowed, because the slice
// answered S and its writeback is still outstanding, but the slice model would
// fail it once its answer had given G up. Slice 7 therefore sends this
// WriteBackFull as a raw request and keeps its line, which answers SSNP_SHARED
// S with the dirty data in place of the writeback buffer. The line outlives
// SRSP_WB_COMP and is dropped at the end of the round with an Evict of a
// granule the agent holds I.
enum class RecallCase { WINDOW, BEFORE_CHECK, AFTER_CHECK };

RecallCase recall_round(Bench& b, int index, int set, int victim_delay) {
  constexpr int CREDIT_DELAY = 150;
  ShareRound round;
  std::vector<u64> regions = conflict_regions(set, 9);
  round.granule = granule_in(regions[0], WRITER, 0);
  round.marker = granule_in(regions[0], MARKER_SLICE, 0);
  issue(b, WRITER, SREQ_READ_UNIQUE, round.granule);
  issue(b, MARKER_SLICE, SREQ_READ_SHARED, round.marker);
  settle(b);

  // Ways 1 to 7, and fillers of slices 0 to 6
  for (int way = 1; way < 8; way++)
    for (int slice : {way % 8, (way + 3) % 8, (way + 5) % 8}) issue(b, slice, SREQ_READ_SHARED, granule_in(regions[way], slice, 0));
  std::vector<u64> fillers;
  for (int filler = 0; filler < 8; filler++) {
    fillers.push_back(granule_on(filler % WRITER, 100 + index, filler / WRITER));
    issue(b, filler % WRITER, SREQ_READ_UNIQUE, fillers.back());
  }
  settle(b);
  b.slices[WRITER]->store(round.granule);
  for (u64 filler : fillers) b.slices[owner_slice(filler)]->store(filler);
  b.home.cfg.hold_credits[2] = true;
  for (u64 filler : fillers) issue(b, owner_slice(filler), SREQ_WRITEBACK, filler);
  b.run_until([&] { return b.home.tx_credits(2) == 0; }, 3000, "TXDAT credits used up");
  b.run(40);

  // Raw WriteBackFull of G, with the SnpShared in its cycle
  raw_writeback(b, WRITER, round.granule);
  auto saved_monitor = b.monitor;
  watch_share(b, round);
  b.home.raw_snoop(FSNP_SHARED, round.granule);
  b.run_until([&] { return round.answer_last != 0; }, 500, "slice 7's answer to the SnpShared");

  u64 answered = b.env.cycle;
  b.run(victim_delay);
  take_victim(b, regions);
  b.run_until([&] { return b.env.cycle >= answered + CREDIT_DELAY; }, CREDIT_DELAY, "the cycle for the credits");
  b.home.cfg.hold_credits[2] = false;
  settle(b, 20000);
  b.monitor = saved_monitor;

  print_round("recall round", index, round);
  check_shared(b, "recall round", index, round);
  check_no_late_message(b, "recall round", index, round);
  if (!round.marker_recall) b.env.error("test: recall round %d, region 0 of set %d was not recalled", index, set);

  // Drop the round's lines, the one left by the raw WriteBackFull included
  for (int way = 1; way < 8; way++)
    for (int slice : {way % 8, (way + 3) % 8, (way + 5) % 8}) issue(b, slice, SREQ_EVICT, granule_in(regions[way], slice, 0));
  issue(b, 5, SREQ_EVICT, granule_in(regions[8], 5, 0));
  if (b.slices[WRITER]->state(round.granule) != GS_I) issue(b, WRITER, SREQ_EVICT, round.granule);
  settle(b);

  if (round.recall_message && round.recall_message < round.wb_comp) return RecallCase::BEFORE_CHECK;
  if (round.marker_recall > round.answer_last && round.marker_recall < round.wb_comp_valid) return RecallCase::WINDOW;
  return RecallCase::AFTER_CHECK;
}

}  // namespace

static TestRegistration wb_shared_after_snoop("writeback_shared_after_snoop", [](Bench& b) {
  start(b);
  for (int index = 0; index < 2; index++) shared_round(b, index);

  // Recall rounds
  b.ref.cfg.snoop_bound = 0;  // TXDAT credits are held back
  b.slices[WRITER]->cfg.keep_shared_prob = 1;
  const int rounds = 36;
  int cases[3] = {};
  for (int index = 0; index < rounds; index++) cases[int(recall_round(b, index, 20 + index, 48 + index % 12))]++;
  printf("writeback_shared_after_snoop: %d of %d recall rounds reached the window, %d recalled G before the check, %d started "
         "after it\n",
         cases[0], rounds, cases[1], cases[2]);
  if (!cases[0]) b.env.error("test: cover not reached: a recall started before SRSP_WB_COMP with no message for G sent");
  b.flush_and_check();
}, false, 100000);

static TestRegistration evict_then_snoop("evict_then_snoop", [](Bench& b) {
  start(b);
  for (int offset = 0; offset < 8; offset++) {
    u64 granule = granule_on(0, 20 + offset);
    issue(b, 0, SREQ_READ_SHARED, granule);
    settle(b);
    issue(b, 0, SREQ_EVICT, granule);
    b.run(offset);
    b.home.raw_snoop(FSNP_UNIQUE, granule);
    settle(b);
    expect_state(b, 0, granule, GS_I);
  }
  b.flush_and_check();
});

// RECALLS
// Nine regions meet in one directory set. The first has one present granule,
// the others two, so the victim is predicted exactly.
static void recall_case(Bench& b, bool traffic) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(17, 9);
  u64 victim = granule_in(regions[0], 2, 0);
  issue(b, 2, SREQ_READ_UNIQUE, victim);
  settle(b);
  b.slices[2]->store(victim);
  for (int way = 1; way < 8; way++) {
    issue(b, way % 8, SREQ_READ_SHARED, granule_in(regions[way], way % 8, 0));
    issue(b, (way + 3) % 8, SREQ_READ_SHARED, granule_in(regions[way], (way + 3) % 8, 1));
    settle(b);
  }
  u64 other = granule_in(regions[0], 5, 2);
  if (traffic) {
    // Fill, clean eviction and writeback of the victim region in flight with the recall
    u64 dirty = granule_in(regions[0], 6, 0);
    issue(b, 6, SREQ_READ_UNIQUE, dirty);
    u64 clean = granule_in(regions[0], 1, 1);
    issue(b, 1, SREQ_READ_SHARED, clean);
    settle(b);
    b.slices[6]->store(dirty);
    issue(b, 6, SREQ_WRITEBACK, dirty);
    issue(b, 1, SREQ_EVICT, clean);
    issue(b, 5, SREQ_READ_SHARED, other);
  }
  issue(b, 0, SREQ_READ_SHARED, granule_in(regions[8], 0, 0));
  settle(b, 20000);
  int recalls = 0;
  for (size_t index = 0; index < record.messages.size(); index++)
    if (record.messages[index].op == SSNP_RECALL) {
      recalls++;
      if (region_of(record.messages[index].granule) != regions[0] && !traffic)
        b.env.error("test: recall of granule %" PRIx64 " outside the predicted victim region", record.messages[index].granule);
    }
  if (!traffic && recalls != 1) b.env.error("test: expected one recall message, saw %d", recalls);
  if (traffic && recalls == 0) b.env.error("test: no recall message");
  if (!traffic) expect_state(b, 2, victim, GS_I);
  if (record.count_txreq(FREQ_WRITEBACK) < 1) b.env.error("test: recalled dirty granule not written back");
  b.flush_and_check();
}

static TestRegistration recall_victim("recall_victim", [](Bench& b) { recall_case(b, false); });
static TestRegistration recall_in_flight("recall_with_traffic", [](Bench& b) { recall_case(b, true); });

// RETRY
static TestRegistration retry_storm("retry_storm", [](Bench& b) {
  start(b);
  b.home.cfg.retry_prob = 0.8;
  b.home.cfg.spare_grant_prob = 0.002;
  b.home.cfg.grant_delay_min = 1;
  b.home.cfg.grant_delay_max = 60;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (int region = 60; region < 64; region++)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_on(slice, region, index));
    s.cfg.request_prob = 0.2;
    s.cfg.store_prob = 0.1;
    s.cfg.capacity = 8;
  }
  b.run(12000);
  if (b.home.retries_sent < 100) b.env.error("test: only %d RetryAcks sent", b.home.retries_sent);
  b.flush_and_check();
});

// PARITY AND POISON
static TestRegistration parity_rxdat_data("parity_rxdat_data", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // error events void the bound
  b.home.corrupt_next(2, false);
  u64 granule = granule_on(3, 10);
  issue(b, 3, SREQ_READ_SHARED, granule);
  settle(b);
  if (b.slices[3]->state(granule) == GS_I) b.env.error("test: fill with a data parity error not delivered");
  b.flush_and_check();
});

static TestRegistration poison_rxdat("poison_rxdat", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // error events void the bound
  b.home.poison_next_compdata(0x21);
  u64 granule = granule_on(4, 11);
  issue(b, 4, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.home.cpu_request(0, Home::CPU_READ, granule);
  settle(b);
  b.flush_and_check();
});

static TestRegistration poison_writeback("poison_slice_writeback", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // error events void the bound
  b.slices[5]->cfg.poison_prob = 0.5;
  u64 granule = granule_on(5, 12);
  issue(b, 5, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[5]->store(granule);
  issue(b, 5, SREQ_WRITEBACK, granule);
  settle(b);
  b.flush_and_check();
});

static TestRegistration poison_snoop_answer("poison_snoop_answer", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // error events void the bound
  b.slices[6]->cfg.poison_prob = 0.5;
  u64 granule = granule_on(6, 13);
  issue(b, 6, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[6]->store(granule);
  b.home.cpu_request(1, Home::CPU_READ, granule, FSNP_SHARED);
  settle(b);
  b.flush_and_check();
});

// A header parity error drops the flit and returns its credit. Recovery needs
// a reset of the agent with its link and slices, after which traffic must run.
static void header_parity(Bench& b, int channel) {
  start(b);
  b.ref.cfg.snoop_bound = 0;  // error events void the bound
  u64 granule = granule_on(2, 14);
  if (channel == 0) {
    b.home.corrupt_next(0, true);
    b.home.raw_snoop(FSNP_UNIQUE, granule);
  } else {
    // A RetryAck carries the RXRSP error, a CompData beat the RXDAT one.
    if (channel == 1) b.home.cfg.retry_prob = 1;
    b.home.corrupt_next(channel, true);
    issue(b, 2, SREQ_READ_SHARED, granule);
  }
  b.run(600);
  b.home.cfg.retry_prob = 0;
  if (b.home.dropped_rx != 1) b.env.error("test: expected one flit with a header parity error, sent %d", b.home.dropped_rx);
  static const int full[3] = {RXSNP_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
  if (b.home.rx_credits(channel) != full[channel])
    b.env.error("test: home holds %d credits of channel %d after the drop, expected %d", b.home.rx_credits(channel), channel,
                full[channel]);
  b.reset(3);
  start(b);
  issue(b, 2, SREQ_READ_SHARED, granule_on(2, 15));
  b.home.raw_snoop(FSNP_SHARED, granule_on(3, 15));
  settle(b);
  b.flush_and_check();
}

static TestRegistration parity_hdr_rxsnp("parity_hdr_rxsnp", [](Bench& b) { header_parity(b, 0); });
static TestRegistration parity_hdr_rxrsp("parity_hdr_rxrsp", [](Bench& b) { header_parity(b, 1); });
static TestRegistration parity_hdr_rxdat("parity_hdr_rxdat", [](Bench& b) { header_parity(b, 2); });

// RESET
static TestRegistration reset_mid_traffic("reset_mid_traffic", [](Bench& b) {
  start(b);
  for (int round = 0; round < 3; round++) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      Slice& s = *b.slices[slice];
      s.cfg.pool.clear();
      for (int region = 70; region < 74; region++)
        for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_on(slice, region, index));
      s.cfg.request_prob = 0.3;
      s.cfg.store_prob = 0.2;
      s.cfg.capacity = 8;
    }
    b.home.cfg.cpu_pool.clear();
    for (int region = 70; region < 74; region++) b.home.cfg.cpu_pool.push_back(granule_on(round, region, 1));
    b.home.cfg.cpu_prob = 0.05;
    b.run(1500 + 700 * round);
    b.reset(1 + round * 3);
    start(b);
  }
  b.flush_and_check();
});

// Requests and a snoop waiting during initialisation, the request transfers in cycle E
static TestRegistration first_cycle("access_first_cycle", [](Bench& b) {
  for (int round = 0; round < 2; round++) {
    long transfer = -1;
    auto previous = b.monitor;
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (transfer < 0 && in.sreq_valid[0] && out.sreq_ready[0]) transfer = b.current();
    };
    issue(b, 0, SREQ_READ_SHARED, granule_on(0, 30 + round));
    b.run(INIT_CYCLES + 4);
    if (b.init_end() < 0 || transfer != b.init_end())
      b.env.error("test: request waiting in initialisation transferred in cycle %ld, initialisation ended in cycle %ld",
                  transfer, b.init_end());
    b.monitor = previous;
    b.home.raw_snoop(FSNP_SHARED, granule_on(1, 30 + round));
    settle(b);
    b.reset(round ? 1 : 6);
  }
  start(b);
  issue(b, 0, SREQ_READ_SHARED, granule_on(0, 32));
  settle(b);
  b.flush_and_check();
});

// RANDOM
struct RandomMix {
  int regions = 6;
  int cycles = 20000;
  double backpressure = 0;
  double retry = 0;
  bool conflict_set = false;
  int resets = 0;
  double poison = 0;
  double cpu = 0.02;
  int latency = 96;
  int jitter = 0;
};

static void random_test(Bench& b, const RandomMix& mix) {
  start(b);
  std::vector<u64> regions;
  if (mix.conflict_set)
    regions = conflict_regions(33, mix.regions);
  else
    for (int region = 0; region < mix.regions; region++) regions.push_back(region_number(100 + region));
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region : regions)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_in(region, slice, index));
    s.cfg.request_prob = 0.25;
    s.cfg.store_prob = 0.15;
    s.cfg.capacity = 6 + slice;
    s.cfg.sreq_valid_prob = 1 - mix.backpressure;
    s.cfg.srsp_ready_prob = 1 - mix.backpressure;
    s.cfg.ssnp_ready_prob = 1 - mix.backpressure;
    s.cfg.answer_delay_max = mix.backpressure > 0 ? 12 : 4;
    s.cfg.poison_prob = mix.poison;
  }
  for (u64 region : regions)
    for (int index = 0; index < 32; index += 3) b.home.cfg.cpu_pool.push_back((region << 5) | u64(index));
  b.home.cfg.cpu_prob = mix.cpu;
  b.home.cfg.retry_prob = mix.retry;
  b.home.cfg.spare_grant_prob = mix.retry > 0 ? 0.001 : 0;
  b.home.cfg.latency = mix.latency;
  b.home.cfg.latency_jitter = mix.jitter;
  b.home.cfg.poison_prob = mix.poison / 4;
  b.home.cfg.rx_gap_prob = mix.backpressure / 2;
  if (mix.backpressure > 0) b.home.cfg.credit_delay_max = 12;
  // The answer bound 2R + 1032 holds only while slices take messages at once and nothing errs.
  if (mix.backpressure > 0 || mix.poison > 0) b.ref.cfg.snoop_bound = 0;

  int slices = mix.resets + 1;
  for (int part = 0; part < slices; part++) {
    b.run(mix.cycles / slices);
    if (part + 1 < slices) {
      b.reset(1 + int(b.env.rng.range(0, 5)));
      start(b);
      for (int slice = 0; slice < NUM_SLICES; slice++) {
        b.slices[slice]->cfg.request_prob = 0.25;
        b.slices[slice]->cfg.store_prob = 0.15;
      }
      b.home.cfg.cpu_prob = mix.cpu;
    }
  }
  b.flush_and_check(60000);
}

static TestRegistration random_basic("random_basic", [](Bench& b) { random_test(b, RandomMix()); }, false, 400000);
static TestRegistration random_backpressure("random_backpressure", [](Bench& b) {
  RandomMix mix;
  mix.backpressure = 0.4;
  mix.jitter = 40;
  random_test(b, mix);
}, false, 400000);
static TestRegistration random_retry("random_retry", [](Bench& b) {
  RandomMix mix;
  mix.retry = 0.3;
  mix.latency = 30;
  mix.jitter = 60;
  random_test(b, mix);
}, false, 400000);
static TestRegistration random_recall("random_recall", [](Bench& b) {
  RandomMix mix;
  mix.conflict_set = true;
  mix.regions = 12;
  mix.latency = 40;
  random_test(b, mix);
}, false, 400000);
static TestRegistration random_reset("random_reset", [](Bench& b) {
  RandomMix mix;
  mix.resets = 3;
  mix.backpressure = 0.2;
  random_test(b, mix);
}, false, 400000);
static TestRegistration random_poison("random_poison", [](Bench& b) {
  RandomMix mix;
  mix.poison = 0.05;
  mix.cpu = 0.05;
  random_test(b, mix);
}, false, 400000);

// TARGETS
// Snoops to untouched granules, one per cycle while the home holds a credit
static void snoop_latency_target(Bench& b, bool mixed) {
  start(b);
  std::set<u64> miss;
  if (mixed) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      Slice& s = *b.slices[slice];
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_on(slice, 200, index));
      s.cfg.request_prob = 0.2;
      s.cfg.capacity = 4;
    }
    for (int index = 0; index < 32; index++) b.home.cfg.cpu_pool.push_back((region_number(200) << 5) | u64(index));
    b.home.cfg.cpu_prob = 0.2;
    b.home.cfg.extra_snoop_prob = 1;
    b.run(600);
  }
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
  printf("%s snoop_miss_latency_max %d cycles over %d snoops (limit 8)\n", mixed ? "mixed" : "alone", worst, count);
  if (count != 400) b.env.error("test: %d of 400 miss snoops answered", count);
  if (worst > 8) b.env.error("test: directory-miss snoop latency %d cycles, the specification's limit is 8", worst);
  b.flush_and_check();
}

static TestRegistration perf_snoop_miss("perf_snoop_miss", [](Bench& b) { snoop_latency_target(b, false); });
static TestRegistration perf_snoop_miss_mixed("perf_snoop_miss_mixed", [](Bench& b) { snoop_latency_target(b, true); });

// READ LIFETIME
// Port events of one ReadShared, linked by slice txn, tracker index and dbid
struct ReadTrace {
  u64 request = 0;
  u64 txreq = 0;
  u64 first_beat = 0;
  u64 response = 0;
  u64 accepted = 0;
  u64 ack = 0;
};

class ReadLifetime {
 public:
  void observe(u64 cycle, const AgentIn& in, const AgentOut& out) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && in.sreq[slice].op == SREQ_READ_SHARED) {
        size_t index = traces_.size();
        traces_.push_back(ReadTrace());
        traces_[index].request = cycle;
        by_granule_[granule_of(in.sreq[slice].addr)] = index;
        by_slice_txn_[slice * 256 + in.sreq[slice].txn] = index;
      }
      const SRsp& rsp = out.srsp[slice];
      auto found = by_slice_txn_.find(slice * 256 + rsp.txn);
      if (out.srsp_valid[slice] && rsp.op == SRSP_DATA && found != by_slice_txn_.end()) {
        ReadTrace& trace = traces_[found->second];
        if (!trace.response) trace.response = cycle;
        if (in.srsp_ready[slice] && rsp.last) {
          trace.accepted = cycle;
          by_slice_txn_.erase(found);
        }
      }
    }

    if (out.txreq_valid && out.txreq.op == FREQ_READ_SHARED) {
      auto found = by_granule_.find(granule_of(out.txreq.addr));
      if (found != by_granule_.end()) {
        traces_[found->second].txreq = cycle;
        by_entry_[out.txreq.txn] = found->second;
        by_granule_.erase(found);
      }
    }

    if (in.rxdat_valid && in.rxdat.op == FDAT_COMP_DATA) {
      auto found = by_entry_.find(in.rxdat.txn);
      if (found != by_entry_.end()) {
        ReadTrace& trace = traces_[found->second];
        if (!trace.first_beat) trace.first_beat = cycle;
        by_dbid_[in.rxdat.dbid] = found->second;
      }
    }

    if (out.txrsp_valid && out.txrsp.op == FTXRSP_COMP_ACK) {
      auto found = by_dbid_.find(out.txrsp.txn);
      if (found != by_dbid_.end()) {
        size_t index = found->second;
        traces_[index].ack = cycle;
        by_dbid_.erase(found);
        for (auto entry = by_entry_.begin(); entry != by_entry_.end(); ++entry)
          if (entry->second == index) {
            by_entry_.erase(entry);
            break;
          }
      }
    }
  }

  // Means over the reads whose TXREQ flit is inside the window. Admission and
  // the completion update do not show at the ports, so the first segment
  // includes the wait in the ingress queue, and the update is inside the third.
  // The entries left over hold reads before their TXREQ flit, or are idle.
  void print(u64 begin, u64 end, int read_entries) const {
    double sum[6] = {};
    u64 count = 0, acks = 0;
    for (const ReadTrace& trace : traces_) {
      if (trace.ack >= begin && trace.ack < end) acks++;
      if (trace.txreq < begin || trace.txreq >= end || !trace.ack) continue;
      sum[0] += double(trace.txreq - trace.request);
      sum[1] += double(trace.first_beat - trace.txreq);
      sum[2] += double(trace.response - trace.first_beat);
      sum[3] += double(trace.accepted - trace.response);
      sum[4] += double(trace.ack - trace.accepted);
      sum[5] += double(trace.ack - trace.txreq);
      count++;
    }
    if (!count || !acks) {
      printf("  read lifetime: no complete read in the window\n");
      return;
    }
    static const char* const names[6] = {
        "request handshake to TXREQ flit (ingress wait, admission, check)",
        "TXREQ flit to first CompData beat",
        "first CompData beat to first SRSP_DATA beat (fill, completion update, egress)",
        "first SRSP_DATA beat to acceptance of the last",
        "acceptance to CompAck on TXRSP",
        "TXREQ flit to CompAck",
    };
    printf("  read lifetime at the ports, mean cycles over %" PRIu64 " reads:\n", count);
    for (int segment = 0; segment < 6; segment++) printf("    %-80s %6.1f\n", names[segment], sum[segment] / double(count));
    // Each cycle of lifetime holds this many entries at the measured rate.
    double rate = double(acks) / double(end - begin);
    printf("  CompAcks per cycle %.3f, so %.1f read entries cover TXREQ flit to CompAck and %.1f remain for the rest\n",
           rate, rate * sum[5] / double(count), double(read_entries) - rate * sum[5] / double(count));
  }

 private:
  std::vector<ReadTrace> traces_;
  std::map<u64, size_t> by_granule_;
  std::map<int, size_t> by_slice_txn_;
  std::map<int, size_t> by_entry_;
  std::map<int, size_t> by_dbid_;
};

// ReadShared streams from all slices with clean evictions at capacity
static TestRegistration perf_read_bw("perf_read_bw", [](Bench& b) {
  start(b);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.beat_swap_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (int region = 0; region < 600; region++)
      for (int index = 0; index < 4; index++) s.cfg.pool.push_back(granule_on(slice, 300 + region, index));
    s.cfg.request_prob = 1;
    s.cfg.unique_prob = 0;
    s.cfg.upgrade_prob = 0;
    s.cfg.drop_prob = 0;
    s.cfg.capacity = 32;
    s.cfg.max_outstanding = 16;
    s.cfg.evict_oldest = 1;
    s.cfg.sequential = true;
  }
  u64 first = 0;
  ReadLifetime lifetime;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    for (int slice = 0; slice < NUM_SLICES && !first; slice++)
      if (in.sreq_valid[slice] && out.sreq_ready[slice]) first = b.env.cycle;
    lifetime.observe(b.env.cycle, in, out);
  };
  b.run(12500);
  b.monitor = previous;
  u64 begin = first + 2000, end = begin + 10000;
  u64 busy = 0;
  for (u64 cycle : b.home.rxdat_cycles)
    if (cycle >= begin && cycle < end) busy++;
  double share = double(busy) / 10000.0;
  printf("read_bandwidth %.3f of RXDAT cycles over 10000 cycles (limit 0.90)\n", share);
  u64 starved = 0, open_sum = 0, samples = 0;
  for (u64 cycle : b.home.rxdat_no_credit) starved += cycle >= begin && cycle < end;
  for (size_t index = 0; index < b.home.reads_open.size(); index++) {
    open_sum += b.home.reads_open[index];
    samples++;
  }
  printf("  RXDAT beats waiting for a credit in %" PRIu64 " cycles, %.1f agent transactions open at the home on average\n",
         starved, samples ? double(open_sum) / double(samples) : 0.0);
  const int read_entries = 60;  // tracker entries open to reads
  lifetime.print(begin, end, read_entries);
  if (!first || share < 0.90) b.env.error("test: coherent read bandwidth %.3f, the specification's limit is 0.90", share);
  b.flush_and_check(80000);
}, false, 300000);

}  // namespace tb

namespace tb {

// Evicts go to the home on a writeback-class entry once EVICT_TO_HOME is set
static TestRegistration evict_to_home("evict_to_home", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.apb_write(0x020, 0x00001001);
  b.ref.cfg.evict_to_home = true;
  for (int slice = 0; slice < NUM_SLICES; slice++) issue(b, slice, SREQ_READ_SHARED, granule_on(slice, 16));
  settle(b);
  for (int slice = 0; slice < NUM_SLICES; slice++) issue(b, slice, SREQ_EVICT, granule_on(slice, 16));
  settle(b);
  int evicts = record.count_txreq(FREQ_EVICT);
  if (evicts != NUM_SLICES) b.env.error("test: expected %d Evicts at the home, saw %d", NUM_SLICES, evicts);
  for (size_t index = 0; index < record.txreq.size(); index++)
    if (record.txreq[index].op == FREQ_EVICT && !record.txreq[index].allow_retry)
      b.env.error("test: first send of an Evict without AllowRetry");
  b.apb_write(0x020, 0x00001000);
  b.flush_and_check();
});

}  // namespace tb

namespace tb {

// An APB read waiting in its access phase through initialisation completes in cycle E
static TestRegistration apb_first_cycle("apb_first_cycle", [](Bench& b) {
  for (int round = 0; round < 2; round++) {
    long ready = -1;
    u32 data = 0;
    long setup = round ? 64 : 0;
    b.pre_drive = [&](AgentIn& in) {
      if (b.current() < setup || ready >= 0) return;
      in.psel = true;
      in.penable = b.current() > setup;
      in.paddr = 0x000;
    };
    b.monitor = [&](const AgentIn& in, const AgentOut& out) {
      if (in.penable && out.pready && ready < 0) {
        ready = b.current();
        data = out.prdata;
      }
    };
    b.run(INIT_CYCLES + 6);
    b.pre_drive = nullptr;
    b.monitor = nullptr;
    if (b.init_end() < 0 || ready != b.init_end())
      b.env.error("test: APB read stalled by initialisation completed in cycle %ld, initialisation ended in cycle %ld",
                  ready, b.init_end());
    if (data != 0x00525046) b.env.error("test: ID read at the end of initialisation gave %08x", data);
    bool error = true;
    u32 status = b.apb_read(0x010, &error);
    if (error || !(status & 1)) b.env.error("test: STATUS reads %08x after initialisation", status);
    b.reset(round ? 2 : 1);
  }
});

}  // namespace tb

namespace tb {

// PENDING: ATOMIC UNIT
// 64 ADD atomics with distinct one-bit operands from all ports to one word,
// starting with the owning slice holding the granule dirty.
static void atomic_add_storm(Bench& b, bool snoops) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  u64 granule = granule_on(3, 50);
  u64 addr = (granule << 6) | 0x18;
  issue(b, 3, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[3]->store(granule);
  int next_bit = 0;
  int losses = 0;
  while (next_bit < 64 || !atomics_answered(b)) {
    for (int slice = 0; slice < NUM_SLICES && next_bit < 64; slice++)
      if (b.slices[slice]->atomics_outstanding() < 4 && b.slices[slice]->atomic(addr, AOP_ADD, 1, 1ull << next_bit))
        next_bit++;
    if (snoops && b.env.rng.chance(0.05) && losses < 40) {
      b.home.cpu_request(losses % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
      losses++;
    }
    b.run(1);
    if (b.env.cycle > 100000) break;
  }
  b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_SHARED);
  settle(b);
  b.flush_and_check();
}

static TestRegistration atomic_near_add("atomic_near_add", [](Bench& b) { atomic_add_storm(b, false); }, true);
static TestRegistration atomic_far_mode("atomic_far_mode", [](Bench& b) { atomic_add_storm(b, true); }, true);

// Every operation and size from one port, one at a time, so each result is predicted
static TestRegistration atomic_ops_exact("atomic_ops_exact", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.atomic_exact = true;
  b.ref.cfg.allow_far_atomics = true;
  u64 granule = granule_on(5, 51);
  for (int step = 0; step < 120; step++) {
    int aop = step % 10;
    int asize = (step / 10) % 2;
    int word = step % 8;
    u64 addr = (granule << 6) | u64(word * 8) | (asize ? 0 : u64((step / 20) % 2) * 4);
    u64 operand = b.env.rng.next();
    u64 compare = step % 3 == 0 ? b.ref.latest(granule).word[word] : b.env.rng.next();
    if (!asize) compare = (addr & 4) ? compare >> 32 : compare;
    int poison = step % 17 == 5 ? 1 : step % 23 == 7 ? 2 : 0;
    b.slices[step % 8]->atomic(addr, aop, asize, operand, compare, poison);
    b.run_until([&] { return b.slices[step % 8]->atomics_outstanding() == 0; }, 5000, "atomic result");
  }
  b.home.cpu_request(0, Home::CPU_READ, granule, FSNP_SHARED);
  settle(b);
  b.flush_and_check();
}, true);

// PENDING: FENCE ENGINE
// Writebacks on stream 3 from seven ports, then a system release on stream 3
// from the eighth, with a slow home and a late Comp so the releases wait for
// Comp, not for WriteData. The other fence tests are in tests_fence.cpp.
static TestRegistration fence_release("fence_release", [](Bench& b) {
  start(b);
  b.ref.cfg.atomics = true;
  b.ref.cfg.snoop_bound = 0;
  std::vector<u64> granules;
  for (int slice = 0; slice < 7; slice++) {
    b.slices[slice]->cfg.write_stream = 3;
    granules.push_back(granule_on(slice, 53));
    issue(b, slice, SREQ_READ_UNIQUE, granules.back());
  }
  settle(b);
  b.home.cfg.latency = 300;
  b.home.cfg.write_comp_delay = 120;
  for (int round = 0; round < 3; round++) {
    for (int slice = 0; slice < 7; slice++) {
      b.slices[slice]->store(granules[slice]);
      b.slices[slice]->writeback(granules[slice]);
    }
    b.run(2);
    if (!b.slices[7]->fence(3, 1, 1) || !b.slices[7]->fence(3, 0, 1) || !b.slices[6]->fence(4, 1, 0))
      b.env.error("test: a slice could not queue its fence");
    settle(b, 20000);
    for (int slice = 0; slice < 7; slice++) issue(b, slice, SREQ_READ_UNIQUE, granules[slice]);
    settle(b);
  }
  printf("fence_release: %d releases waited for a write (%d on Comp), %d fences completed\n",
         b.ref.fence_stats.releases_waiting, b.ref.fence_stats.waited_comp, b.ref.fence_stats.completed);
  if (b.ref.fence_stats.waited_comp < 3) b.env.error("test: only %d of 3 releases waited for a Comp", b.ref.fence_stats.waited_comp);
  if (b.ref.fence_stats.completed != 9) b.env.error("test: %d of 9 fences completed", b.ref.fence_stats.completed);
  b.flush_and_check();
}, true);

}  // namespace tb

namespace tb {

// TIMEOUTS
// The home answers 5,000 cycles late, so the tracker timer (reset threshold 256,
// that is 4,096 cycles) fires first. The late CompData is then acknowledged and
// given back with Evict (S) or WriteBackFull (U).
static void tracker_timeout(Bench& b, bool unique) {
  start(b);
  Tap record;
  tap(b, record);
  b.ref.cfg.timeouts = true;
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.latency = 5000;
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(4, 57);
  long sent = -1, completed = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && sent < 0) sent = b.current();
    if (out.srsp_valid[4] && in.srsp_ready[4] && out.srsp[4].op == SRSP_DATA && completed < 0) completed = b.current();
  };
  issue(b, 4, unique ? SREQ_READ_UNIQUE : SREQ_READ_SHARED, granule);
  b.run_until([&] { return b.ref.timeout_fills > 0; }, 6000, "timeout completion");
  long delay = completed - sent;
  printf("tracker timeout after %ld cycles (threshold 256, window 4080 to 4112)\n", delay);
  if (delay < 16 * 256 - 16 || delay > 16 * 256 + 16 + 4)
    b.env.error("test: tracker timeout fired %ld cycles after TXREQ, window 4080 to 4112", delay);
  if (b.slices[4]->state(granule) != GS_I) b.env.error("test: slice installed a timed-out fill");
  int expected_op = unique ? FREQ_WRITEBACK : FREQ_EVICT;
  b.run_until([&] { return record.count_txreq(expected_op) > 0; }, 8000, "give-back of the late CompData");
  settle(b, 8000);
  if (record.count_txreq(expected_op) != 1)
    b.env.error("test: late CompData not given back with %s", freq_name(expected_op));
  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  b.home.cfg.latency = 96;
  issue(b, 4, SREQ_READ_SHARED, granule_on(4, 58));
  settle(b);
  b.flush_and_check();
}

static TestRegistration tracker_timeout_shared("tracker_timeout_shared", [](Bench& b) { tracker_timeout(b, false); }, false, 60000);
static TestRegistration tracker_timeout_unique("tracker_timeout_unique", [](Bench& b) { tracker_timeout(b, true); }, false, 60000);

// A CleanUnique answered 5,000 cycles late. The slice drops its S copy at the
// timeout and the late Comp is given back with Evict. The directory keeps S, so
// a later snoop must still be forwarded to the slice.
static TestRegistration tracker_timeout_upgrade("tracker_timeout_upgrade", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(4, 59);
  issue(b, 4, SREQ_READ_SHARED, granule);
  settle(b);
  expect_state(b, 4, granule, GS_S);

  b.ref.cfg.timeouts = true;
  b.home.cfg.latency = 5000;
  long sent = -1, completed = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (out.txreq_valid && out.txreq.op == FREQ_CLEAN_UNIQUE && sent < 0) sent = b.current();
    if (out.srsp_valid[4] && in.srsp_ready[4] && out.srsp[4].op == SRSP_DATA && completed < 0) completed = b.current();
  };
  issue(b, 4, SREQ_CLEAN_UNIQUE, granule);
  b.run_until([&] { return b.ref.timeout_fills > 0; }, 6000, "timeout completion");
  long delay = completed - sent;
  printf("tracker timeout after %ld cycles (threshold 256, window 4080 to 4112)\n", delay);
  if (sent < 0 || delay < 16 * 256 - 16 || delay > 16 * 256 + 16 + 4)
    b.env.error("test: upgrade timeout fired %ld cycles after TXREQ, window 4080 to 4112", delay);
  expect_state(b, 4, granule, GS_I);
  b.run_until([&] { return record.count_txreq(FREQ_EVICT) > 0; }, 8000, "give-back of the late Comp");
  settle(b, 8000);
  if (record.count_txreq(FREQ_EVICT) != 1) b.env.error("test: late Comp not given back with Evict");

  // Snoop after the give-back
  b.home.cfg.latency = 96;
  size_t before = record.messages.size();
  b.home.raw_snoop(FSNP_SHARED, granule);
  settle(b);
  bool forwarded = false;
  for (size_t index = before; index < record.messages.size(); index++)
    forwarded = forwarded || (record.messages[index].granule == granule && record.message_slice[index] == 4);
  if (!forwarded) b.env.error("test: snoop of granule %" PRIx64 " not forwarded to slice 4 after the timed-out CleanUnique", granule);

  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  issue(b, 4, SREQ_READ_SHARED, granule_on(4, 58));
  settle(b);
  b.flush_and_check();
}, false, 60000);

// The slice answers a forwarded snoop 5,000 cycles late, so the snoop timer fires
static TestRegistration snoop_timeout("snoop_timeout", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.ref.cfg.timeouts = true;
  b.ref.cfg.snoop_bound = 0;
  u64 granule = granule_on(6, 59);
  issue(b, 6, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[6]->store(granule);
  b.slices[6]->cfg.answer_delay_min = b.slices[6]->cfg.answer_delay_max = 5000;
  long sent = -1, answered = -1;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.rxsnp_valid && sent < 0) sent = b.current();
    if (out.txdat_valid && answered < 0) answered = b.current();
  };
  b.home.raw_snoop(FSNP_UNIQUE, granule);
  b.run_until([&] { return b.ref.timeout_snoops > 0; }, 6000, "snoop timeout answer");
  long delay = answered - sent;
  printf("snoop timeout after %ld cycles (threshold 256, window 4080 to 4112)\n", delay);
  if (delay < 16 * 256 - 16 || delay > 16 * 256 + 16 + 4)
    b.env.error("test: snoop timeout answered %ld cycles after RXSNP, window 4080 to 4112", delay);
  b.run_until([&] { return !b.slices[6]->answers_pending(); }, 3000, "late slice answer");
  b.run(50);
  b.reset(2);
  start(b);
  b.ref.cfg.timeouts = false;
  b.slices[6]->cfg.answer_delay_min = 0;
  b.slices[6]->cfg.answer_delay_max = 4;
  issue(b, 6, SREQ_READ_SHARED, granule_on(6, 60));
  b.home.raw_snoop(FSNP_SHARED, granule_on(6, 60));
  settle(b);
  b.flush_and_check();
}, false, 60000);

}  // namespace tb

namespace tb {

// PROTOCOL MODEL COUNTEREXAMPLES
// Each case of the protocol model becomes a test. Region 0 of a conflict set
// holds granule A on slice 0, and regions 1 to 7 fill the other ways with two
// granules each, so a read of region 8 makes region 0 the victim.
void fill_set(Bench& b, const std::vector<u64>& regions) {
  for (int way = 1; way < 8; way++) {
    issue(b, way % 8, SREQ_READ_SHARED, granule_in(regions[way], way % 8, 0));
    issue(b, (way + 3) % 8, SREQ_READ_SHARED, granule_in(regions[way], (way + 3) % 8, 1));
    settle(b);
  }
}

void take_victim(Bench& b, const std::vector<u64>& regions) {
  issue(b, 5, SREQ_READ_SHARED, granule_in(regions[8], 5, 0));
}

int count_for(const Tap& record, int op, u64 granule, u64* first_cycle) {
  int count = 0;
  for (size_t index = 0; index < record.txreq.size(); index++)
    if (record.txreq[index].op == op && granule_of(record.txreq[index].addr) == granule) {
      if (!count && first_cycle) *first_cycle = record.txreq_cycle[index];
      count++;
    }
  return count;
}

// Calls the action once, in the cycle a message of the given opcode for the
// granule transfers to its slice, before the slice sees it.
void on_message(Bench& b, u64 granule, int op, std::function<void()> action) {
  auto previous = b.monitor;
  auto fired = std::make_shared<bool>(false);
  b.monitor = [&b, granule, op, action, previous, fired](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    int slice = owner_slice(granule);
    if (!*fired && out.ssnp_valid[slice] && in.ssnp_ready[slice] && out.ssnp[slice].granule == granule &&
        out.ssnp[slice].op == op) {
      *fired = true;
      action();
    }
  };
}

// Claimed writeback placed behind a read that still owes CompAck
static TestRegistration model_cex_1("model_cex_1", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  std::vector<u64> regions = conflict_regions(40, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  fill_set(b, regions);
  b.ref.cfg.snoop_bound = 0;  // the bound assumes TXRSP credits keep coming

  // Spend the agent's TXRSP credits on snoop answers, so the CompAck stays owed
  b.home.cfg.hold_credits[1] = true;
  for (int index = 0; b.home.tx_credits(1) > 0 && index < 40; index++) {
    b.home.raw_snoop(FSNP_SHARED, granule_on(index % 8, 500 + index));
    b.run(4);
  }
  b.run(20);
  if (b.home.tx_credits(1) != 0) b.env.error("test: the agent still holds %d TXRSP credits", b.home.tx_credits(1));
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  b.run_until([&] { return b.slices[0]->state(granule) == GS_U; }, 1000, "fill of A");
  b.slices[0]->store(granule);
  take_victim(b, regions);
  b.run(600);
  if (count_for(record, FREQ_WRITEBACK, granule))
    b.env.error("test: WriteBackFull of A sent while its ReadUnique still owes CompAck");

  // Every region of the set still held by a slice must be in the directory.
  for (int way = 1; way < 8; way++) b.home.raw_snoop(FSNP_SHARED, granule_in(regions[way], way % 8, 0));
  b.run(200);
  b.home.cfg.hold_credits[1] = false;
  b.home.cfg.credit_start = 0;
  settle(b, 20000);
  if (count_for(record, FREQ_WRITEBACK, granule) != 1) b.env.error("test: expected exactly one WriteBackFull of A");
  b.flush_and_check();
}, false, 80000);

// Clean-eviction notice overtaking the slice's snoop answer
static TestRegistration model_cex_2("model_cex_2", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  u64 granule = granule_on(0, 61);
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[0]->store(granule);
  b.slices[0]->cfg.keep_shared_prob = 1;
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 12;
  bool answered = false;
  on_message(b, granule, SSNP_SHARED, [&] { answered = true; });
  bool evicted = false;
  b.pre_drive = [&](AgentIn&) {
    if (answered && !evicted) evicted = b.slices[0]->evict(granule);
  };
  b.home.cpu_request(1, Home::CPU_READ, granule, FSNP_SHARED);
  settle(b);
  b.pre_drive = nullptr;
  if (!evicted) b.env.error("test: the Evict of A was never issued");
  int data_beats = 0;
  for (const FDat& flit : record.txdat) data_beats += flit.op == FDAT_SNP_RESP_DATA;
  if (data_beats != 2) b.env.error("test: expected one SnpRespData for A, saw %d beats", data_beats);
  size_t before = record.messages.size();
  b.home.raw_snoop(FSNP_UNIQUE, granule);
  settle(b);
  if (record.messages.size() != before) b.env.error("test: A is not I in the directory after the Evict");
  b.flush_and_check();
});

// CleanUnique admitted between an invalidating snoop's lookup and its outcome
static TestRegistration model_cex_3("model_cex_3", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(0, 62);
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 6;
  on_message(b, granule, SSNP_UNIQUE, [&] {
    if (!b.slices[0]->clean_unique(granule)) b.env.error("test: CleanUnique of A refused");
  });
  b.home.cpu_request(1, Home::CPU_WRITE, granule, FSNP_UNIQUE);
  settle(b);
  if (count_for(record, FREQ_READ_UNIQUE, granule) != 1) b.env.error("test: the upgrade did not go as ReadUnique");
  expect_state(b, 0, granule, GS_U);
  b.flush_and_check();
});

// CleanUnique checked after a recall has taken its shared copy. In the first
// variant the upgrade is admitted during the recall, in the second after it.
static void cex_upgrade_after_recall(Bench& b, bool after) {
  start(b);
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  std::vector<u64> regions = conflict_regions(after ? 45 : 44, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b);
  fill_set(b, regions);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 8;
  on_message(b, granule, SSNP_RECALL, [&] {
    if (!b.slices[0]->clean_unique(granule)) b.env.error("test: CleanUnique of A refused");
    b.slices[0]->cfg.hold_requests = after;
  });
  take_victim(b, regions);
  if (after) {
    b.run_until([&] { return b.slices[0]->cfg.hold_requests; }, 3000, "recall of A");
    b.run_until([&] { return !b.slices[0]->answers_pending(); }, 3000, "answer to the recall");
    b.run(100);
    b.slices[0]->cfg.hold_requests = false;
  }
  settle(b, 20000);
  if (count_for(record, FREQ_CLEAN_UNIQUE, granule)) b.env.error("test: CleanUnique of A sent after the recall took A");
  if (count_for(record, FREQ_READ_UNIQUE, granule) != 1) b.env.error("test: the upgrade did not go as ReadUnique");
  expect_state(b, 0, granule, GS_U);
  b.flush_and_check();
}

static TestRegistration model_cex_4("model_cex_4", [](Bench& b) { cex_upgrade_after_recall(b, true); });
static TestRegistration model_cex_4_during("model_cex_4_during", [](Bench& b) { cex_upgrade_after_recall(b, false); });

// Read overtaking a recall answer that carries dirty data
static TestRegistration model_cex_5("model_cex_5", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  std::vector<u64> regions = conflict_regions(48, 9);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[0]->store(granule);
  fill_set(b, regions);
  b.slices[0]->cfg.answer_delay_min = b.slices[0]->cfg.answer_delay_max = 10;
  bool recalled = false, requested = false;
  on_message(b, granule, SSNP_RECALL, [&] { recalled = true; });
  b.pre_drive = [&](AgentIn&) {
    if (recalled && !requested) requested = b.slices[0]->read_shared(granule);
  };
  take_victim(b, regions);
  settle(b, 20000);
  b.pre_drive = nullptr;
  if (!requested) b.env.error("test: the ReadShared of A was never issued");
  u64 writeback = 0, read = 0;
  if (count_for(record, FREQ_WRITEBACK, granule, &writeback) != 1 || count_for(record, FREQ_READ_SHARED, granule, &read) != 1)
    b.env.error("test: expected one WriteBackFull and one ReadShared of A");
  else if (writeback > read)
    b.env.error("test: ReadShared of A sent in cycle %" PRIu64 " before the WriteBackFull in %" PRIu64, read, writeback);
  b.flush_and_check();
});

// Directory operations a few cycles apart on one set. A fill allocates region
// R0; snoops to R1 and to the filled granule of R0, or a writeback of it,
// follow at once. Swept over the delay after the CompAck.
static TestRegistration model_cex_7("model_cex_7", [](Bench& b) {
  start(b);
  for (int variant = 0; variant < 2; variant++)
    for (int delay = 0; delay < 4; delay++) {
      std::vector<u64> regions = conflict_regions(60 + variant * 8 + delay, 2);
      u64 filled = (regions[0] << 5) | 1, other = regions[1] << 5;
      int slice = owner_slice(filled);
      int countdown = -1;
      auto previous = b.monitor;
      b.monitor = [&](const AgentIn& in, const AgentOut& out) {
        if (previous) previous(in, out);
        if (out.srsp_valid[slice] && in.srsp_ready[slice] && out.srsp[slice].op == SRSP_DATA && out.srsp[slice].last) {
          b.home.raw_snoop(FSNP_SHARED, other);
          if (variant == 1) countdown = delay;
        }
        if (variant == 0 && out.txrsp_valid && out.txrsp.op == FTXRSP_COMP_ACK) countdown = delay;
      };
      b.pre_drive = [&](AgentIn&) {
        if (countdown < 0 || countdown-- > 0) return;
        if (variant == 0) {
          b.home.raw_snoop(FSNP_SHARED, filled);
        } else {
          b.slices[slice]->store(filled);
          b.slices[slice]->writeback(filled);
        }
      };
      issue(b, slice, SREQ_READ_UNIQUE, filled);
      settle(b);
      b.monitor = previous;
      b.pre_drive = nullptr;
    }
  b.flush_and_check();
});

// A recall operation against a snoop per returned credit and request checks on
// the same directory slice. The read that needs the victim must complete.
static TestRegistration model_cex_8("model_cex_8", [](Bench& b) {
  start(b);
  std::vector<u64> regions = conflict_regions(56, 9);
  int dslice = dslice_of_region(regions[0]);
  u64 granule = granule_in(regions[0], 0, 0);
  issue(b, 0, SREQ_READ_UNIQUE, granule);
  settle(b);
  b.slices[0]->store(granule);
  fill_set(b, regions);
  int snoops = 0;
  for (u64 region = 0x40000; snoops < 3000; region++)
    if (dslice_of_region(region) == dslice) {
      b.home.raw_snoop(snoops % 3, (region << 5) | u64(snoops % 32));
      snoops++;
    }
  for (int slice = 1; slice < NUM_SLICES; slice++) {
    Slice& s = *b.slices[slice];
    for (u64 region = 0x50000; s.cfg.pool.size() < 64; region++)
      if (dslice_of_region(region) == dslice) s.cfg.pool.push_back(granule_in(region, slice, 0));
    s.cfg.request_prob = 1;
    s.cfg.capacity = 4;
  }
  b.run(200);
  u64 target = granule_in(regions[8], 0, 0);
  issue(b, 0, SREQ_READ_SHARED, target);
  b.run_until([&] { return b.slices[0]->state(target) != GS_I; }, 4000, "read that needs the victim, under snoop load");
  b.run(500);
  b.flush_and_check(80000);
}, false, 150000);

// Needs the atomic unit: CleanUnique chained behind an atomic acquisition
static TestRegistration model_cex_6("model_cex_6", [](Bench& b) {
  start(b);
  Tap record;
  tap(b, record);
  b.ref.cfg.atomics = true;
  b.ref.cfg.allow_far_atomics = true;
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(0, 63);
  issue(b, 0, SREQ_READ_SHARED, granule);
  settle(b);
  b.slices[1]->atomic(granule << 6, AOP_ADD, 1, 1);
  b.run(2);
  issue(b, 0, SREQ_CLEAN_UNIQUE, granule);
  settle(b, 20000);
  if (count_for(record, FREQ_CLEAN_UNIQUE, granule)) b.env.error("test: CleanUnique of A sent after the acquisition took A");
  expect_state(b, 0, granule, GS_U);
  b.flush_and_check();
}, true);

}  // namespace tb
