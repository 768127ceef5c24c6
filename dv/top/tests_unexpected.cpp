#include "tests.h"

#include "atomic.h"
#include "error_log.h"

#include <cinttypes>
#include <set>

namespace tb {

// HELPERS
enum Channel { CH_RXSNP, CH_RXRSP, CH_RXDAT };

static ErrorEvent unexpected_event(int txn, int op, int channel) {
  ErrorEvent event;
  event.type = ERR_UNEXPECTED;
  event.unit = UNIT_FABRIC;
  event.syndrome = u32(txn & 0xFF) | u32(op & 7) << 8 | u32(channel) << 12;
  return event;
}

static ErrorEvent slice_event(int type, int port, u32 syndrome, u64 granule) {
  ErrorEvent event;
  event.type = type;
  event.unit = UNIT_XBAR;
  event.instance = port;
  event.syndrome = syndrome;
  event.addr = granule << 6;
  event.check_addr = type == ERR_POISON;
  return event;
}

static void expect_credits_back(Bench& b, const char* when) {
  static const int full[3] = {RXSNP_CREDITS, RXRSP_CREDITS, RXDAT_CREDITS};
  static const char* names[3] = {"RXSNP", "RXRSP", "RXDAT"};
  b.run(16);
  for (int channel = 0; channel < 3; channel++)
    if (b.home.rx_credits(channel) != full[channel])
      b.env.error("test: %s: home holds %d %s credits, expected %d", when, b.home.rx_credits(channel), names[channel],
                  full[channel]);
}

static void expect_addr(Bench& b, const char* when, u64 expected) {
  u64 addr = u64(b.apb_read(REG_ERR_ADDR_LO)) | u64(b.apb_read(REG_ERR_ADDR_HI)) << 32;
  if (addr != expected) b.env.error("test: %s: ERR_ADDR reads %" PRIx64 ", expected %" PRIx64, when, addr, expected);
}

static void rearm(Bench& b, ErrorLog& log) {
  b.apb_write(REG_ERR_INFO, 1);
  log.clear_capture();
}

// Tracker index of the last TXREQ flit for the granule
static int txn_for(const Tap& record, u64 granule) {
  for (size_t index = record.txreq.size(); index-- > 0;)
    if (granule_of(record.txreq[index].addr) == granule) return record.txreq[index].txn;
  return -1;
}

// RESERVED SNOOP OPCODE
// An RXSNP flit with opcode 3 is logged as an unexpected home response and
// answered as SnpCleanInvalid: a dirty copy, a clean copy and a miss.
static TestRegistration unexpected_snoop_opcode("unexpected_snoop_opcode", [](Bench& b) {
  start(b);
  ErrorLog log;
  Tap record;
  tap(b, record);
  std::vector<FSnp> snoops;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.rxsnp_valid) snoops.push_back(in.rxsnp);
  };

  struct Case {
    const char* name;
    int slice;
    int read;
    bool store;
    bool rearm;
  } cases[] = {
      {"dirty copy", 3, SREQ_READ_UNIQUE, true, true},
      {"clean copy", 5, SREQ_READ_SHARED, false, true},
      {"miss", 6, -1, false, false},
      {"miss with VALID set", 1, -1, false, true},
  };
  for (const Case& c : cases) {
    u64 granule = granule_on(c.slice, 91);
    if (c.read >= 0) {
      issue(b, c.slice, c.read, granule);
      settle(b);
      if (c.store) b.slices[c.slice]->store(granule);
    }
    size_t first_message = record.messages.size(), first_rsp = record.txrsp.size(), first_dat = record.txdat.size();
    b.home.raw_snoop(3, granule);
    settle(b);
    if (snoops.empty() || snoops.back().op != 3 || snoops.back().granule != granule) {
      b.env.error("test: %s: the opcode 3 snoop was not seen on RXSNP", c.name);
      return;
    }
    int txn = snoops.back().txn;

    int messages = 0;
    for (size_t index = first_message; index < record.messages.size(); index++) {
      if (record.messages[index].granule != granule) continue;
      messages++;
      if (record.messages[index].op != SSNP_CLEAN_INVALID || record.message_slice[index] != c.slice)
        b.env.error("test: %s: %s sent to slice %d, expected SSNP_CLEAN_INVALID to slice %d", c.name,
                    ssnp_name(record.messages[index].op), record.message_slice[index], c.slice);
    }
    if (messages != (c.read >= 0 ? 1 : 0))
      b.env.error("test: %s: %d messages for the granule, expected %d", c.name, messages, c.read >= 0 ? 1 : 0);
    expect_state(b, c.slice, granule, GS_I);
    int answers = 0, data_beats = 0;
    for (size_t index = first_rsp; index < record.txrsp.size(); index++)
      if (record.txrsp[index].op == FTXRSP_SNP_RESP && record.txrsp[index].txn == txn) {
        answers++;
        if (record.txrsp[index].state != GS_I) b.env.error("test: %s: SnpResp keeps %d", c.name, record.txrsp[index].state);
      }
    for (size_t index = first_dat; index < record.txdat.size(); index++)
      if (record.txdat[index].op == FDAT_SNP_RESP_DATA && record.txdat[index].txn == txn) {
        data_beats++;
        if (record.txdat[index].state != GS_I)
          b.env.error("test: %s: SnpRespData keeps %d", c.name, record.txdat[index].state);
      }
    if (c.store ? (data_beats != 2 || answers) : (data_beats || answers != 1))
      b.env.error("test: %s: answered with %d SnpResp and %d SnpRespData beats, expected %s", c.name, answers, data_beats,
                  c.store ? "two data beats" : "one SnpResp I");

    log.log(unexpected_event(txn, 3, CH_RXSNP));
    log.check(b, c.name);
    if (c.rearm) rearm(b, log);
  }
  expect_credits_back(b, "after the snoops");
  b.flush_and_check();
});

// CREDIT TYPE 3
// A PCrdGrant of type 3 while a read is held under Retry must not reissue it,
// and a RetryAck of type 3 naming a read that waits for CompData must not hold
// it. Both are dropped, and both reads complete.
static TestRegistration unexpected_pcrd_type("unexpected_pcrd_type", [](Bench& b) {
  start(b);
  ErrorLog log;
  Tap record;
  tap(b, record);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.retry_prob = 1;
  b.home.cfg.grant_delay_min = 400;
  b.home.cfg.grant_delay_max = 400;
  u64 held = granule_on(2, 92);
  issue(b, 2, SREQ_READ_SHARED, held);
  b.run_until([&] { return b.home.retries_sent > 0; }, 500, "RetryAck of the first read");
  b.home.cfg.retry_prob = 0;
  b.run(20);
  u64 refused = b.env.cycle;

  FRxRsp grant;
  grant.op = FRXRSP_PCRD_GRANT;
  grant.pcrd_type = 3;
  grant.txn = 0x2A;
  b.home.raw_response(grant);
  b.run(40);
  log.log(unexpected_event(0x2A, FRXRSP_PCRD_GRANT, CH_RXRSP));
  log.check(b, "PCrdGrant of type 3");
  rearm(b, log);

  b.home.cfg.latency = 300;
  u64 waiting = granule_on(4, 92);
  issue(b, 4, SREQ_READ_SHARED, waiting);
  b.run_until([&] { return txn_for(record, waiting) >= 0; }, 500, "ReadShared of the second read");
  int txn = txn_for(record, waiting);
  FRxRsp retry;
  retry.op = FRXRSP_RETRY_ACK;
  retry.pcrd_type = 3;
  retry.txn = txn;
  b.home.raw_response(retry);
  b.run(40);
  log.log(unexpected_event(txn, FRXRSP_RETRY_ACK, CH_RXRSP));
  log.check(b, "RetryAck of type 3 naming a waiting read");

  settle(b, 5000);
  expect_state(b, 2, held, GS_S);
  expect_state(b, 4, waiting, GS_S);
  for (size_t index = 0; index < record.txreq.size(); index++)
    if (record.txreq_cycle[index] > refused && record.txreq[index].allow_retry == 0 &&
        record.txreq_cycle[index] < refused + 300)
      b.env.error("test: txn %d reissued in cycle %" PRIu64 ", before the home granted a credit", record.txreq[index].txn,
                  record.txreq_cycle[index]);
  if (record.count_txreq(FREQ_READ_SHARED) != 3)
    b.env.error("test: %d ReadShared flits, expected the held read twice and the waiting one once",
                record.count_txreq(FREQ_READ_SHARED));
  expect_credits_back(b, "after the reads");
  log.check(b, "after the reads");
  b.flush_and_check();
});

// RESERVED RXRSP OPCODES
// Opcodes 5 to 7, one naming a read that waits for CompData, one an idle entry
// and one an index above 63. Each is dropped and logged, and the read completes.
static TestRegistration unexpected_rxrsp_opcode("unexpected_rxrsp_opcode", [](Bench& b) {
  start(b);
  ErrorLog log;
  Tap record;
  tap(b, record);
  b.home.cfg.latency = 400;
  u64 granule = granule_on(1, 93);
  issue(b, 1, SREQ_READ_UNIQUE, granule);
  b.run_until([&] { return txn_for(record, granule) >= 0; }, 500, "ReadUnique");
  int txn = txn_for(record, granule);
  int names[3] = {txn, txn ^ 0x20, 0xC5};
  for (int op = 5; op <= 7; op++) {
    FRxRsp flit;
    flit.op = op;
    flit.txn = names[op - 5];
    flit.dbid = 0x11 * op;
    flit.pcrd_type = op & 3;
    flit.result = 0x0123456789ABCDEFull * u64(op);
    b.home.raw_response(flit);
    b.run(30);
    log.log(unexpected_event(flit.txn, op, CH_RXRSP));
    char when[48];
    snprintf(when, sizeof when, "RXRSP opcode %d", op);
    log.check(b, when);
    if (op == 6) rearm(b, log);
  }
  settle(b, 5000);
  expect_state(b, 1, granule, GS_U);
  expect_credits_back(b, "after the read");
  b.slices[1]->store(granule);
  b.flush_and_check();
});

// POISONED FAR ATOMIC RESULT
// The home holds the granule poisoned in every word, and snoops take the
// atomic line until the granule goes far. Every Comp of a far atomic then
// carries result_poison. The capture is rearmed between two such Comps, and
// CNT_POISON must equal the poisoned flits seen at the ports. The flit has no
// address, so ERR_ADDR reads zero.
static TestRegistration poison_rxrsp_far_atomic("poison_rxrsp_far_atomic", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  b.home.cfg.latency = 20;
  Tap record;
  tap(b, record);
  u64 granule = granule_on(4, 94);
  u64 addr = (granule << 6) | 0x20;  // word 0 of beat 1, so both readings of the syndrome's word mask give bit 0
  int poisoned = 0, far_poisoned = 0;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    if (in.rxdat_valid && in.rxdat.hdr_parity_ok() && in.rxdat.op == FDAT_COMP_DATA && in.rxdat.poison) poisoned++;
    if (in.rxrsp_valid && in.rxrsp.parity_ok() && in.rxrsp.op == FRXRSP_COMP && in.rxrsp.result_poison) {
      poisoned++;
      far_poisoned++;
    }
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && in.sreq[slice].poison) poisoned++;
      if (in.ssnp_rsp_valid[slice] && out.ssnp_rsp_ready[slice] && in.ssnp_rsp[slice].poison) poisoned++;
    }
  };
  b.home.poison_next_compdata(0xFF);
  issue(b, 4, SREQ_READ_SHARED, granule);
  settle(b);

  auto keep_busy = [&] {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (slice != 4 && b.slices[slice]->atomics_outstanding() < 4) b.slices[slice]->atomic(addr, AOP_ADD, 1, b.env.rng.next());
  };
  for (int cycle = 0; cycle < 6000 && !record.count_txreq(FREQ_ATOMIC); cycle++) {
    keep_busy();
    if (cycle % 25 == 10) b.home.cpu_request(cycle % 2, Home::CPU_READ, granule, FSNP_UNIQUE);
    b.run(1);
  }
  if (!record.count_txreq(FREQ_ATOMIC)) {
    b.env.error("test: no far atomic after 6,000 cycles of snoops taking the line with atomics queued");
    return;
  }

  // Rearm just after one poisoned Comp, so that the next one is captured
  auto run_to_comp = [&](int limit) {
    int seen = far_poisoned;
    for (int cycle = 0; cycle < limit && far_poisoned == seen; cycle++) {
      keep_busy();
      b.run(1);
    }
    return far_poisoned > seen;
  };
  if (!run_to_comp(2000)) b.env.error("test: no far atomic Comp with result_poison");
  b.run(2);
  b.apb_write(REG_ERR_INFO, 1);
  if (!run_to_comp(2000)) b.env.error("test: no far atomic Comp with result_poison after the rearm");
  b.run(32);
  u32 info = b.apb_read(REG_ERR_INFO);
  u32 expected = 1u | u32(ERR_POISON) << 4 | u32(UNIT_FABRIC) << 8;
  if ((info & ~2u) != expected) b.env.error("test: ERR_INFO reads %08x, expected %08x with any OVERFLOW", info, expected);
  u32 syndrome = b.apb_read(REG_ERR_SYNDROME);
  if (syndrome != 0x11) b.env.error("test: ERR_SYNDROME reads %08x, expected 00000011 (word 0, source RXRSP)", syndrome);
  expect_addr(b, "poisoned far atomic result", 0);

  take_lines(b, {granule});
  b.monitor = previous;
  u32 count = b.apb_read(0x08C);
  printf("poisoned flits at the ports %d, of them far atomic Comps %d, CNT_POISON %u\n", poisoned, far_poisoned, count);
  if (count != u32(poisoned)) b.env.error("test: CNT_POISON reads %u, the ports carried %d poisoned flits", count, poisoned);
  if (!(b.apb_read(REG_IRQ_RAW) & (1u << IRQ_POISON))) b.env.error("test: IRQ_RAW.POISON not set");
  b.flush_and_check(40000);
}, false, 100000);

// HEADER PARITY SYNDROME
// A stray Comp with bad parity on RXRSP, then after a reset a CompData beat
// with bad parity on RXDAT. ERR_SYNDROME holds the channel.
static TestRegistration parity_hdr_syndrome("parity_hdr_syndrome", [](Bench& b) {
  start(b);
  b.ref.cfg.snoop_bound = 0;
  for (int channel = CH_RXRSP; channel <= CH_RXDAT; channel++) {
    ErrorLog log;
    b.home.corrupt_next(channel, true);
    if (channel == CH_RXRSP) {
      FRxRsp stray;
      stray.op = FRXRSP_COMP;
      stray.txn = 70;
      b.home.raw_response(stray);
    } else {
      issue(b, 2, SREQ_READ_SHARED, granule_on(2, 95));
    }
    b.run(300);
    ErrorEvent header;
    header.type = ERR_HDR_PARITY;
    header.unit = UNIT_FABRIC;
    header.syndrome = u32(channel);
    log.log(header);
    log.check(b, channel == CH_RXRSP ? "header parity on RXRSP" : "header parity on RXDAT");
    expect_addr(b, "header parity", 0);
    expect_credits_back(b, "after the drop");
    b.reset(3);
    start(b);
  }
  issue(b, 2, SREQ_READ_SHARED, granule_on(2, 96));
  settle(b);
  b.flush_and_check();
});

// RXDAT OPCODES OTHER THAN COMPDATA
static TestRegistration unexpected_rxdat_opcode("unexpected_rxdat_opcode", [](Bench& b) {
  start(b);
  ErrorLog log;
  Tap record;
  tap(b, record);
  b.home.cfg.latency = 500;
  b.home.cfg.unique_on_shared_prob = 0;
  u64 granule = granule_on(1, 97);
  issue(b, 1, SREQ_READ_SHARED, granule);
  b.run_until([&] { return txn_for(record, granule) >= 0; }, 500, "ReadShared");
  int txn = txn_for(record, granule);

  struct Case {
    int op, txn, beat;
    bool rearm;
    const char* name;
  } cases[] = {
      {FDAT_SNP_RESP_DATA, 5, 0, true, "SnpRespData naming an idle entry"},
      {FDAT_WRITE_DATA, txn, 0, true, "WriteData naming a read that waits for CompData"},
      {3, 0xD0, 1, true, "reserved opcode 3 naming entry 208"},
      {FDAT_SNP_RESP_DATA, txn, 1, false, "SnpRespData naming the waiting read, VALID set"},
  };
  for (const Case& c : cases) {
    FDat flit;
    flit.op = c.op;
    flit.txn = c.txn;
    flit.dbid = 0x33;
    flit.state = GS_U;
    flit.data_valid = 1;
    flit.beat = c.beat;
    for (int word = 0; word < BEAT_WORDS; word++) flit.data[word] = b.env.rng.next();
    b.home.raw_data(flit);
    b.run(30);
    log.log(unexpected_event(c.txn, c.op, CH_RXDAT));
    log.check(b, c.name);
    expect_addr(b, c.name, 0);
    if (c.rearm) rearm(b, log);
  }
  settle(b, 5000);
  expect_state(b, 1, granule, GS_S);
  expect_credits_back(b, "after the read");
  log.check(b, "after the read");
  b.flush_and_check();
});

// FIRST ERROR OF ONE CYCLE ACROSS SLICE PORTS
// A poison event on a low port and protocol errors (type 8) on higher ports
// transfer in one cycle, so the protocol error of the lowest of those ports is
// captured. Before each round, events on single ports move any rotating
// priority. The ports show only transfers, so events are taken to be of one
// cycle when their flits transfer in one cycle.
static TestRegistration first_error_slice_ports("first_error_slice_ports", [](Bench& b) {
  start(b);
  use_atomics(b);
  b.ref.cfg.snoop_bound = 0;
  ErrorLog log;
  std::vector<long> transfer(NUM_SLICES, -1);
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (in.sreq_valid[slice] && out.sreq_ready[slice] && transfer[slice] < 0) transfer[slice] = long(b.env.cycle);
  };
  auto reserved = [&](int port) {
    SReq flit;
    flit.op = SREQ_RESERVED;
    flit.txn = 220;
    flit.addr = granule_on(port, 98) << 6;
    b.slices[port]->raw_request(flit, false);
    return slice_event(ERR_PROTOCOL, port, 2, 0);
  };

  struct Round {
    int poison_port;  // -1 for none
    bool writeback;   // poisoned writeback beats, else an atomic with a poisoned operand
    std::vector<int> protocol_ports;
    std::vector<std::vector<int>> warmup;  // ports of earlier events, one group per cycle
  } rounds[] = {
      {2, true, {6}, {}},
      {0, true, {7}, {{7}, {1}, {6}, {2}}},
      {1, false, {4, 7}, {{5}, {0}, {3}}},
      {3, true, {5}, {{4}, {6, 7}}},
      {-1, false, {3, 5}, {{4}}},
      {-1, false, {1, 6}, {{2}, {7}, {0, 4}}},
      {5, false, {6}, {{6}, {5}}},
      {4, true, {5, 6, 7}, {{5}, {6}, {7}}},
  };
  int index = 0;
  std::vector<u64> atomic_granules;
  for (const Round& round : rounds) {
    char when[80];
    u64 granule = 0;
    if (round.poison_port >= 0) {
      granule = granule_on(round.poison_port, 100 + index);
      if (round.writeback) {
        issue(b, round.poison_port, SREQ_READ_UNIQUE, granule);
        settle(b);
        b.slices[round.poison_port]->cfg.poison_prob = 1;
        b.slices[round.poison_port]->store(granule);
        b.slices[round.poison_port]->cfg.poison_prob = 0;
      }
    }

    for (const std::vector<int>& group : round.warmup) {
      std::vector<ErrorEvent> events;
      for (int port : group) events.push_back(reserved(port));
      b.run(24);
      log.log(events);
    }
    b.run(24);
    rearm(b, log);

    std::fill(transfer.begin(), transfer.end(), -1);
    std::vector<ErrorEvent> events;
    for (int port : round.protocol_ports) events.push_back(reserved(port));
    if (round.poison_port >= 0) {
      if (round.writeback) {
        issue(b, round.poison_port, SREQ_WRITEBACK, granule);
        events.push_back(slice_event(ERR_POISON, round.poison_port, 0x2F, granule));
      } else {
        b.slices[round.poison_port]->atomic((granule << 6) | 8, AOP_ADD, 1, 0x40 + u64(index), 0, 1);
        atomic_granules.push_back(granule);
        events.push_back(slice_event(ERR_POISON, round.poison_port, 0x21, granule));
      }
    }
    b.run(12);
    long cycle = transfer[round.protocol_ports[0]];
    std::vector<int> ports = round.protocol_ports;
    if (round.poison_port >= 0) ports.push_back(round.poison_port);
    for (int port : ports)
      if (transfer[port] != cycle || cycle < 0)
        b.env.error("test: round %d: port %d transferred in cycle %ld, port %d in %ld", index, port, transfer[port],
                    round.protocol_ports[0], cycle);
    log.log(events);
    if (round.poison_port >= 0 && round.writeback) log.log(slice_event(ERR_POISON, round.poison_port, 0x2F, granule));
    b.run(200);
    // OVERFLOW is not specified for the other events of the captured cycle.
    if (!log.overflow) log.overflow = b.apb_read(REG_ERR_INFO) & 2;
    snprintf(when, sizeof when, "round %d, events of one cycle", index);
    log.check(b, when);

    log.log(reserved(round.protocol_ports[0]));
    b.run(24);
    snprintf(when, sizeof when, "round %d, a later event", index);
    log.check(b, when);
    if (round.poison_port >= 0 && !round.writeback) b.run_until([&] { return atomics_answered(b); }, 5000, "atomic result");
    index++;
  }
  b.monitor = previous;
  take_lines(b, atomic_granules);
  b.flush_and_check();
}, false, 120000);


// DIRTY ANSWER TO A MESSAGE WITH NO LINE
// Slice 3 holds a granule S and answers one message for it I with dirty data
// in a pattern no write uses. The agent reserved no line for that message, so
// it logs code 10, drops both beats and takes the answer as clean. The first
// round answers a forwarded SnpUnique while snoop data, writeback data and
// fills of other granules wait in lines (TXDAT credits held, fills taken
// slowly). The second answers a victim recall message next to the recall of a
// dirty granule of the same region. The pattern must never reach a port.
static Data stray_pattern(u64 granule) {
  Data data;
  for (int w = 0; w < WORDS; w++) data.word[w] = 0xD1D7000000000000ull ^ (granule << 8) ^ u64(w);
  return data;
}

static ErrorEvent dirty_no_line(int unit, u64 granule) {
  ErrorEvent event;
  event.type = ERR_PROTOCOL;
  event.unit = unit;
  event.syndrome = PROTOCOL_DIRTY_NO_LINE;
  event.addr = granule << 6;
  return event;
}

static TestRegistration slice_dirty_answer_no_line("slice_dirty_answer_no_line", [](Bench& b) {
  constexpr int BROKEN = 3;
  start(b);
  b.ref.cfg.snoop_bound = 0;  // code 10 puts the slice outside the bound's assumption on R
  b.apb_write(reg::SNP_TIMEOUT, 0);  // snoop and write data wait for TXDAT credits
  b.apb_write(reg::TRK_TIMEOUT, 0);
  b.home.cfg.unique_on_shared_prob = 0;
  b.home.cfg.extra_snoop_prob = 0;
  ErrorLog log;
  Tap record;
  tap(b, record);
  Slice& slice = *b.slices[BROKEN];
  std::vector<int> others;
  for (int port = 0; port < NUM_SLICES; port++)
    if (port != BROKEN) others.push_back(port);

  // Stray pattern at the data ports, beats of other granules held in lines, and the snoop of G
  std::set<u64> stray;
  int answer_beats = 0, snoop_beats = 0, wb_beats = 0, write_beats = 0, fill_beats = 0, taken_beats = 0;
  u64 target = 0;
  int snoop_txn = -1, snoop_state = -1, snoop_data = 0;
  bool snoop_answered = false;
  auto previous = b.monitor;
  b.monitor = [&](const AgentIn& in, const AgentOut& out) {
    if (previous) previous(in, out);
    auto scan = [&](const u64* data, const char* where) {
      for (int w = 0; w < BEAT_WORDS; w++)
        if (stray.count(data[w])) b.env.error("test: stray pattern %016" PRIx64 " on %s", data[w], where);
    };
    if (out.txdat_valid) {
      scan(out.txdat.data, "TXDAT");
      snoop_beats += out.txdat.op == FDAT_SNP_RESP_DATA;
      write_beats += out.txdat.op == FDAT_WRITE_DATA;
    }
    if (in.rxdat_valid) {
      scan(in.rxdat.data, "RXDAT");
      fill_beats += in.rxdat.op == FDAT_COMP_DATA;
    }
    for (int port = 0; port < NUM_SLICES; port++) {
      if (out.srsp_valid[port]) scan(out.srsp[port].data, "a slice response");
      taken_beats += out.srsp_valid[port] && in.srsp_ready[port] && out.srsp[port].op == SRSP_DATA;
      wb_beats += in.sreq_valid[port] && out.sreq_ready[port] && in.sreq[port].op == SREQ_WRITEBACK;
      answer_beats += port != BROKEN && in.ssnp_rsp_valid[port] && out.ssnp_rsp_ready[port] && in.ssnp_rsp[port].dirty;
    }

    if (in.rxsnp_valid && in.rxsnp.granule == target && snoop_txn < 0) snoop_txn = in.rxsnp.txn;
    if (snoop_txn < 0 || snoop_answered) return;
    if (out.txrsp_valid && out.txrsp.op == FTXRSP_SNP_RESP && out.txrsp.txn == snoop_txn) {
      snoop_state = out.txrsp.state;
      snoop_answered = true;
    }
    if (out.txdat_valid && out.txdat.op == FDAT_SNP_RESP_DATA && out.txdat.txn == snoop_txn) {
      snoop_state = out.txdat.state;
      snoop_answered = ++snoop_data == 2;
    }
  };
  auto arm = [&](u64 granule) {
    Data pattern = stray_pattern(granule);
    stray.insert(pattern.word, pattern.word + WORDS);
    slice.answer_dirty_once(granule, pattern);
  };

  // SNOOP ROUND
  u64 granule = granule_on(BROKEN, 130);
  issue(b, BROKEN, SREQ_READ_SHARED, granule);
  std::vector<u64> earlier, snooped, written, reads;
  for (int port : others) {
    earlier.push_back(granule_on(port, 131));
    if (port != others.back()) snooped.push_back(granule_on(port, 132));
    written.push_back(granule_on(port, 133));
    for (int index = 0; index < 2; index++) reads.push_back(granule_on(port, 134, index));
  }
  for (const std::vector<u64>* group : {&earlier, &snooped, &written})
    for (u64 held : *group) issue(b, owner_slice(held), SREQ_READ_UNIQUE, held);
  settle(b);
  for (const std::vector<u64>* group : {&earlier, &snooped, &written})
    for (u64 held : *group) b.slices[owner_slice(held)]->store(held);

  // Dirty snoops whose lines are free again before G is snooped
  for (u64 held : earlier) b.home.cpu_request(0, Home::CPU_READ, held, FSNP_UNIQUE);
  settle(b);

  // Lines taken by writebacks, fills and snoop data while G is snooped. The WriteData of the
  // writebacks spends the TXDAT credits first, so the snoop data stays in its lines.
  b.home.cfg.hold_credits[2] = true;
  for (int port : others) b.slices[port]->cfg.srsp_ready_prob = 0.05;
  for (u64 held : written) issue(b, owner_slice(held), SREQ_WRITEBACK, held);
  for (u64 fresh : reads) issue(b, owner_slice(fresh), SREQ_READ_SHARED, fresh);
  b.run(140);
  for (u64 held : snooped) b.home.cpu_request(0, Home::CPU_READ, held, FSNP_UNIQUE);
  b.run(40);
  arm(granule);
  target = granule;
  b.home.cpu_request(1, Home::CPU_READ, granule, FSNP_UNIQUE);
  b.run_until([&] { return slice.dirty_once.taken != 0; }, 3000, "dirty answer for G");
  int held_snoop = (answer_beats - snoop_beats) / 2, held_write = (wb_beats - write_beats) / 2;
  int held_fill = (fill_beats - taken_beats) / 2;
  b.run(100);
  b.home.cfg.hold_credits[2] = false;
  for (int port : others) b.slices[port]->cfg.srsp_ready_prob = 1;
  settle(b, 20000);

  if (slice.dirty_once.taken && slice.dirty_once.message_op == SSNP_UNIQUE)
    printf("window: slice %d answered SSNP_UNIQUE id %d of G dirty in cycle %" PRIu64
           ", other granules' data held in lines: %d snoop answers, %d writebacks, %d fills\n",
           BROKEN, slice.dirty_once.message_id, slice.dirty_once.taken, held_snoop, held_write, held_fill);
  else
    b.env.error("test: snoop round, window not reached (dirty answer taken in cycle %" PRIu64 " for message op %d)",
                slice.dirty_once.taken, slice.dirty_once.message_op);
  if (held_snoop + held_write + held_fill == 0) b.env.error("test: snoop round, no other line held data at the dirty answer");
  if (!snoop_answered)
    b.env.error("test: snoop of G not answered");
  else if (snoop_state != GS_I || snoop_data)
    b.env.error("test: snoop of G answered in state %d with %d data beats, expected SnpResp I", snoop_state, snoop_data);
  expect_state(b, BROKEN, granule, GS_I);
  log.log(dirty_no_line(UNIT_SNOOP, granule));
  log.check(b, "snoop round");
  rearm(b, log);

  // RECALL ROUND
  // G and a dirty granule of slice 6 make the region the victim, as every other way holds three.
  std::vector<u64> regions = conflict_regions(45, 9);
  u64 recalled = granule_in(regions[0], BROKEN, 0);
  u64 dirty = granule_in(regions[0], 6, 0);
  issue(b, BROKEN, SREQ_READ_SHARED, recalled);
  issue(b, 6, SREQ_READ_UNIQUE, dirty);
  settle(b);
  b.slices[6]->store(dirty);
  for (int way = 1; way < 8; way++) {
    for (int port : {way % 8, (way + 3) % 8, (way + 5) % 8}) issue(b, port, SREQ_READ_SHARED, granule_in(regions[way], port, 0));
    settle(b);
  }
  arm(recalled);
  size_t first_message = record.messages.size(), first_txreq = record.txreq.size();
  u64 victim_read = granule_in(regions[8], 5, 0);
  take_victim(b, regions);
  for (int port : others)
    if (port != 5) issue(b, port, SREQ_READ_SHARED, granule_on(port, 135));
  b.run_until([&] { return slice.dirty_once.taken != 0; }, 5000, "dirty answer for the recalled granule");
  settle(b, 20000);

  if (slice.dirty_once.taken && slice.dirty_once.message_op == SSNP_RECALL)
    printf("window: slice %d answered recall id %d of granule %" PRIx64 " dirty in cycle %" PRIu64 "\n", BROKEN,
           slice.dirty_once.message_id, recalled, slice.dirty_once.taken);
  else
    b.env.error("test: recall round, window not reached (dirty answer taken in cycle %" PRIu64 " for message op %d)",
                slice.dirty_once.taken, slice.dirty_once.message_op);
  int messages[2] = {};
  for (size_t index = first_message; index < record.messages.size(); index++)
    if (record.messages[index].op == SSNP_RECALL) {
      messages[0] += record.messages[index].granule == recalled;
      messages[1] += record.messages[index].granule == dirty;
    }
  int writebacks[2] = {};
  for (size_t index = first_txreq; index < record.txreq.size(); index++)
    if (record.txreq[index].op == FREQ_WRITEBACK) {
      writebacks[0] += granule_of(record.txreq[index].addr) == recalled;
      writebacks[1] += granule_of(record.txreq[index].addr) == dirty;
    }
  if (messages[0] != 1 || messages[1] != 1)
    b.env.error("test: %d recall messages for G and %d for the dirty granule, expected one each", messages[0], messages[1]);
  if (writebacks[0] || writebacks[1] != 1)
    b.env.error("test: %d WriteBackFull for G and %d for the dirty granule, expected none and one", writebacks[0], writebacks[1]);
  expect_state(b, BROKEN, recalled, GS_I);
  expect_state(b, 6, dirty, GS_I);
  expect_state(b, 5, victim_read, GS_S);
  log.log(dirty_no_line(UNIT_RECALL, recalled));
  log.check(b, "recall round");

  b.flush_and_check();
  for (u64 checked : {granule, recalled})
    for (int w = 0; w < WORDS; w++)
      if (stray.count(b.home.memory(checked).word[w])) b.env.error("test: home memory of %" PRIx64 " holds the stray pattern", checked);
  b.monitor = previous;
}, false, 150000);

}  // namespace tb
