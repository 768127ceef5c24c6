#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cstring>

namespace tb {

void Env::error(const char* format, ...) {
  errors++;
  if (errors > max_errors) return;
  char text[4096];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("ERROR %s cycle %" PRIu64 ": %s\n", test.c_str(), cycle, text);
}

void Env::note(const char* format, ...) {
  if (!verbose) return;
  char text[4096];
  va_list args;
  va_start(args, format);
  vsnprintf(text, sizeof text, format, args);
  va_end(args);
  printf("  %" PRIu64 ": %s\n", cycle, text);
}

Bench::Bench(Env& env_in, Dut& dut_in) : env(env_in), dut(dut_in), ref(env_in), home(env_in, ref), audit(env_in) {
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    slices.emplace_back(new Slice(env, ref, slice));
    slices.back()->audit = &audit;
  }
  home.reset();
  ref.initial_value = [this](u64 granule) { return home.memory(granule); };
}

void Bench::cycle() {
  if (env.cycle >= watchdog) {
    if (env.cycle == watchdog) env.error("bench: watchdog, test still running after %" PRIu64 " cycles", watchdog);
    env.cycle++;
    return;
  }

  // Cycle numbers after reset: cycle 0 is the first one whose closing edge samples the reset high.
  bool rst_n = !force_reset_;
  if (!rst_n) {
    quiet_ = reset_seen_ && !last_rst_n_;
    current_ = -1;
    init_end_ = -1;
    reset_seen_ = true;
  } else if (reset_seen_) {
    current_ = last_rst_n_ ? current_ + 1 : 0;
    quiet_ = false;
    if (current_ == 0) home.release(env.cycle);
  }

  in = AgentIn();
  in.rst_n = rst_n;
  if (rst_n && reset_seen_) {
    for (auto& slice : slices) slice->step();
    home.step();
    for (auto& slice : slices) slice->drive(in);
    home.drive(in);
  }
  if (pre_drive) pre_drive(in);

  dut.eval(in, out);
  check_outputs();
  if (in.psel && in.penable && out.pready)
    env.note("APB %s %03x data %08x", in.pwrite ? "write" : "read", in.paddr, in.pwrite ? in.pwdata : out.prdata);
  if (out.irq != last_out_.irq) env.note("o_irq %d", out.irq);
  if (monitor) monitor(in, out);

  if (rst_n && reset_seen_) {
    for (int slice = 0; slice < NUM_SLICES; slice++) ref.srsp_offered(slice, out.srsp_valid[slice] ? &out.srsp[slice] : nullptr);
    for (auto& slice : slices) slice->observe(in, out);
    // A CompAck ends its transaction in time for a TXREQ of the same cycle.
    if (out.txrsp_valid) ref.txrsp(out.txrsp);
    if (out.txreq_valid) ref.txreq(out.txreq);
    if (out.txdat_valid) ref.txdat(out.txdat);
    if (in.rxsnp_valid) ref.rxsnp(in.rxsnp);
    if (in.rxrsp_valid) ref.rxrsp(in.rxrsp);
    if (in.rxdat_valid) ref.rxdat(in.rxdat);
    home.observe(in, out);
  }
  ref.end_of_cycle();
  if (out.irq) irq_cycles++;

  dut.tick();
  if (!rst_n && assert_from_reset && ++reset_edges_ == assert_from_reset) dut.assertions(true);
  last_out_ = out;
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    last_srsp_ready_[slice] = in.srsp_ready[slice];
    last_ssnp_ready_[slice] = in.ssnp_ready[slice];
  }
  last_rst_n_ = rst_n;
  env.cycle++;
}

// Port checks that need no model
void Bench::check_outputs() {
  long current = current_;

  // End of initialisation
  // E is the first cycle with any o_sreq_ready high. Past INIT_CYCLES it is
  // taken as the current cycle, so the later checks still run.
  if (in.rst_n && reset_seen_ && current >= 0 && init_end_ < 0) {
    bool ready = false;
    for (int slice = 0; slice < NUM_SLICES; slice++) ready = ready || out.sreq_ready[slice];
    if (ready) {
      init_end_ = current;
      printf("bench: initialisation ended in cycle %ld\n", current);
    } else if (current >= INIT_CYCLES) {
      env.error("bench: o_sreq_ready low on every port in cycle %ld, initialisation must end by cycle %d", current,
                INIT_CYCLES);
      init_end_ = current;
    }
  }
  bool initialising = current >= 0 && (init_end_ < 0 || current < init_end_);

  if (quiet_ || initialising) {
    std::string active;
    auto flag = [&](bool value, const char* name) {
      if (value) active += std::string(" ") + name;
    };
    flag(out.txreq_valid, "o_txreq_valid");
    flag(out.txrsp_valid, "o_txrsp_valid");
    flag(out.txdat_valid, "o_txdat_valid");
    flag(out.rxsnp_lcrd, "o_rxsnp_lcrd");
    flag(out.rxrsp_lcrd, "o_rxrsp_lcrd");
    flag(out.rxdat_lcrd, "o_rxdat_lcrd");
    flag(out.pready, "o_pready");
    flag(out.pslverr, "o_pslverr");
    flag(out.irq, "o_irq");
    auto mask = [&](const bool* bits, const char* name) {
      u32 value = 0;
      for (int slice = 0; slice < NUM_SLICES; slice++) value |= u32(bits[slice]) << slice;
      if (value) {
        char text[64];
        snprintf(text, sizeof text, " %s=%02x", name, value);
        active += text;
      }
    };
    mask(out.sreq_ready, "o_sreq_ready");
    mask(out.ssnp_rsp_ready, "o_ssnp_rsp_ready");
    mask(out.srsp_valid, "o_srsp_valid");
    mask(out.ssnp_valid, "o_ssnp_valid");
    if (!active.empty())
      env.error("bench: output active during reset or initialisation (cycle %ld after release):%s", current,
                active.c_str());
  }
  if (!in.rst_n || initialising || init_end_ < 0) return;

  // In service from cycle E
  long since = current - init_end_;
  if (since == 0) {
    for (int slice = 0; slice < NUM_SLICES; slice++)
      if (!out.sreq_ready[slice]) env.error("bench: o_sreq_ready[%d] low in cycle %ld, the end of initialisation", slice, current);
  }
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (!out.ssnp_rsp_ready[slice]) env.error("bench: o_ssnp_rsp_ready[%d] low after initialisation", slice);

  // Initial RX credits, one per cycle from E+2
  if (since < 2 && (out.rxsnp_lcrd || out.rxrsp_lcrd || out.rxdat_lcrd))
    env.error("bench: RX credit in cycle E+%ld (cycle %ld), the first is due in E+2", since, current);
  if (since >= 2 && since < 2 + RXSNP_CREDITS && !out.rxsnp_lcrd)
    env.error("bench: o_rxsnp_lcrd low in cycle E+%ld of the initial credits", since);
  if (since >= 2 && since < 2 + RXRSP_CREDITS && (!out.rxrsp_lcrd || !out.rxdat_lcrd))
    env.error("bench: o_rxrsp_lcrd or o_rxdat_lcrd low in cycle E+%ld of the initial credits", since);

  // Valid held with a stable payload until the transfer
  if (since > 0 && last_rst_n_) {
    for (int slice = 0; slice < NUM_SLICES; slice++) {
      if (last_out_.srsp_valid[slice] && !last_srsp_ready_[slice]) {
        Bits before, now;
        last_out_.srsp[slice].pack(before);
        out.srsp[slice].pack(now);
        if (!out.srsp_valid[slice] || memcmp(before.word, now.word, sizeof now.word))
          env.error("bench: slice %d response valid dropped or payload changed before the transfer", slice);
      }
      if (last_out_.ssnp_valid[slice] && !last_ssnp_ready_[slice]) {
        Bits before, now;
        last_out_.ssnp[slice].pack(before);
        out.ssnp[slice].pack(now);
        if (!out.ssnp_valid[slice] || memcmp(before.word, now.word, sizeof now.word))
          env.error("bench: slice %d snoop valid dropped or payload changed before the transfer", slice);
      }
    }
  }
}

void Bench::run(int cycles) {
  for (int count = 0; count < cycles && env.cycle < watchdog + 1; count++) cycle();
}

bool Bench::run_until(const std::function<bool()>& done, int limit, const char* what) {
  for (int count = 0; count < limit; count++) {
    if (done()) return true;
    if (env.cycle > watchdog) return false;
    cycle();
  }
  if (done()) return true;
  env.error("bench: %s not reached within %d cycles", what, limit);
  return false;
}

void Bench::reset(int cycles) {
  force_reset_ = true;
  for (auto& slice : slices) slice->reset();
  home.reset();
  ref.reset();
  audit.reset();
  run(cycles);
  force_reset_ = false;
}

// R counts four two-beat answers ahead of the message's own in the slice
// model's queue, as a recovery sends four messages to each slice.
void Bench::snoop_bound(Recalls recalls) {
  int delay = 0;
  for (auto& slice : slices) delay = std::max(delay, slice->cfg.answer_delay_max);
  int r = delay + 1 + 8;
  switch (recalls) {
    case Recalls::NONE: ref.cfg.snoop_bound = 2 * r + 1032; break;
    case Recalls::VICTIM: ref.cfg.snoop_bound = 2 * r + 4040; break;
    case Recalls::UNCORRECTABLE: ref.cfg.snoop_bound = 4 * r + 4136; break;
  }
}

void Bench::stop_traffic() {
  for (auto& slice : slices) {
    slice->cfg.request_prob = 0;
    slice->cfg.store_prob = 0;
  }
  home.cfg.cpu_prob = 0;
}

bool Bench::drain(int limit) {
  stop_traffic();
  auto quiet = [&] {
    for (auto& slice : slices)
      if (!slice->idle()) return false;
    return home.idle() && ref.quiet();
  };
  if (run_until(quiet, limit, "drain")) return true;
  printf("pending at the end of the drain:\n%s%s", ref.pending_summary().c_str(), home.pending_summary().c_str());
  return false;
}

void Bench::flush_and_check(int limit) {
  if (!drain(limit)) return;
  for (int round = 0; round < 8; round++) {
    int held = 0;
    for (auto& slice : slices) held += slice->held();
    if (!held) break;
    for (auto& slice : slices) slice->flush();
    if (!drain(limit)) return;
  }
  for (int slice = 0; slice < NUM_SLICES; slice++)
    if (slices[slice]->held()) env.error("bench: slice %d still holds %d granules after the flush", slice, slices[slice]->held());
  ref.final_checks();
  audit.finish();
  home.check_memory();
}

// APB
u32 Bench::apb_read(u32 addr, bool* slverr) {
  u32 data = 0;
  bool error = false;
  int phase = 0;
  auto hook = pre_drive;
  pre_drive = [&](AgentIn& pins) {
    if (hook) hook(pins);
    pins.psel = true;
    pins.penable = phase > 0;
    pins.paddr = addr;
  };
  auto watch = monitor;
  bool done = false;
  monitor = [&](const AgentIn& pins, const AgentOut& outs) {
    if (watch) watch(pins, outs);
    if (phase > 0 && outs.pready) {
      data = outs.prdata;
      error = outs.pslverr;
      done = true;
    }
  };
  for (int count = 0; count < 2000 && !done; count++) {
    cycle();
    phase++;
  }
  if (!done) env.error("bench: APB read of %03x never completed", addr);
  pre_drive = hook;
  monitor = watch;
  if (slverr) *slverr = error;
  return data;
}

void Bench::apb_write(u32 addr, u32 data, u32 strobes, bool* slverr) {
  constexpr u32 INJ_CTRL = 0x0C0;
  if (addr == INJ_CTRL && (data & 1) && (strobes & 1)) audit.recovery_possible = true;
  bool error = false;
  int phase = 0;
  auto hook = pre_drive;
  pre_drive = [&](AgentIn& pins) {
    if (hook) hook(pins);
    pins.psel = true;
    pins.penable = phase > 0;
    pins.pwrite = true;
    pins.paddr = addr;
    pins.pwdata = data;
    pins.pstrb = strobes;
  };
  auto watch = monitor;
  bool done = false;
  monitor = [&](const AgentIn& pins, const AgentOut& outs) {
    if (watch) watch(pins, outs);
    if (phase > 0 && outs.pready) {
      error = outs.pslverr;
      done = true;
    }
  };
  for (int count = 0; count < 2000 && !done; count++) {
    cycle();
    phase++;
  }
  if (!done) env.error("bench: APB write of %03x never completed", addr);
  pre_drive = hook;
  monitor = watch;
  if (slverr) *slverr = error;
}

}  // namespace tb
