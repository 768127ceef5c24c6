#include <memory>
#include <type_traits>
#include <vector>

#include "Vrpf_top.h"
#include "flits.h"
#include "verilated.h"

namespace tb {

// PORT COPIES
// Scalar ports are at most 64 bits, wider ones are word arrays with a Words
// count. The test is on that member rather than Verilator's own type trait, so
// the other simulator's headers build too.
template <typename Port, typename = void>
struct IsWide : std::false_type {};
template <typename Port>
struct IsWide<Port, std::void_t<decltype(Port::Words)>> : std::true_type {};

template <typename Port>
static void write_port(Port& port, const std::vector<u32>& words) {
  if constexpr (IsWide<Port>::value) {
    for (size_t index = 0; index < Port::Words; index++) port[index] = index < words.size() ? words[index] : 0;
  } else {
    u64 value = words[0] | (words.size() > 1 ? u64(words[1]) << 32 : 0);
    port = static_cast<Port>(value);
  }
}

template <typename Port>
static std::vector<u32> read_port(const Port& port) {
  std::vector<u32> words;
  if constexpr (IsWide<Port>::value) {
    for (size_t index = 0; index < Port::Words; index++) words.push_back(port[index]);
  } else {
    u64 value = port;
    words.push_back(u32(value));
    words.push_back(u32(value >> 32));
  }
  words.resize(words.size() + Bits::MAX_WORDS, 0);
  return words;
}

static void put_bits(std::vector<u32>& words, int lo, const Bits& bits, int width) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    u32 mask = 1u << (pos & 31);
    if ((bits.word[bit >> 5] >> (bit & 31)) & 1)
      words[pos >> 5] |= mask;
    else
      words[pos >> 5] &= ~mask;
  }
}

static Bits get_bits(const std::vector<u32>& words, int lo, int width) {
  Bits bits;
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    if ((words[pos >> 5] >> (pos & 31)) & 1) bits.word[bit >> 5] |= 1u << (bit & 31);
  }
  return bits;
}

template <typename Flit>
static std::vector<u32> pack_array(const Flit* flits) {
  std::vector<u32> words((Flit::WIDTH * NUM_SLICES + 31) / 32 + 1, 0);
  for (int slice = 0; slice < NUM_SLICES; slice++) {
    Bits bits;
    flits[slice].pack(bits);
    put_bits(words, slice * Flit::WIDTH, bits, Flit::WIDTH);
  }
  return words;
}

template <typename Flit>
static void unpack_array(const std::vector<u32>& words, Flit* flits) {
  for (int slice = 0; slice < NUM_SLICES; slice++) flits[slice] = Flit::unpack(get_bits(words, slice * Flit::WIDTH, Flit::WIDTH));
}

template <typename Flit>
static std::vector<u32> pack_one(const Flit& flit) {
  Bits bits;
  flit.pack(bits);
  return std::vector<u32>(bits.word, bits.word + Bits::MAX_WORDS);
}

template <typename Flit>
static Flit unpack_one(const std::vector<u32>& words) {
  return Flit::unpack(get_bits(words, 0, Flit::WIDTH));
}

static u32 bitmask(const bool* bits) {
  u32 mask = 0;
  for (int slice = 0; slice < NUM_SLICES; slice++) mask |= u32(bits[slice]) << slice;
  return mask;
}

static void unmask(u32 mask, bool* bits) {
  for (int slice = 0; slice < NUM_SLICES; slice++) bits[slice] = (mask >> slice) & 1;
}

#if VM_COVERAGE
// COVERAGE
// The file is named by +verilator+coverage+file+ on the command line.
static void write_coverage(void* context) { static_cast<VerilatedContext*>(context)->coveragep()->write(); }
#endif

class VerilatedTop : public Dut {
 public:
  VerilatedTop(int argc, char** argv) {
    context_ = std::make_unique<VerilatedContext>();
    context_->commandArgs(argc, argv);
    top_ = std::make_unique<Vrpf_top>(context_.get(), "top");
    top_->i_clk = 0;
    top_->i_rst_n = 1;
    top_->eval();
#if VM_COVERAGE
    // A failed assertion exits through the simulator's own exit path, so the
    // counts are written there too and a failing run still reports what it ran.
    Verilated::addExitCb(write_coverage, context_.get());
#endif
  }
  ~VerilatedTop() override {
    top_->final();
#if VM_COVERAGE
    Verilated::removeExitCb(write_coverage, context_.get());
    write_coverage(context_.get());
#endif
  }
  const char* name() const override { return "rpf_top"; }

  void eval(const AgentIn& in, AgentOut& out) override {
    Vrpf_top& top = *top_;
    top.i_clk = 0;
    top.i_rst_n = in.rst_n;
    top.i_sreq_valid = bitmask(in.sreq_valid);
    write_port(top.i_sreq, pack_array(in.sreq));
    top.i_srsp_ready = bitmask(in.srsp_ready);
    top.i_ssnp_ready = bitmask(in.ssnp_ready);
    top.i_ssnp_rsp_valid = bitmask(in.ssnp_rsp_valid);
    write_port(top.i_ssnp_rsp, pack_array(in.ssnp_rsp));
    top.i_txreq_lcrd = in.txreq_lcrd;
    top.i_txrsp_lcrd = in.txrsp_lcrd;
    top.i_txdat_lcrd = in.txdat_lcrd;
    top.i_rxsnp_valid = in.rxsnp_valid;
    write_port(top.i_rxsnp, pack_one(in.rxsnp));
    top.i_rxrsp_valid = in.rxrsp_valid;
    write_port(top.i_rxrsp, pack_one(in.rxrsp));
    top.i_rxdat_valid = in.rxdat_valid;
    write_port(top.i_rxdat, pack_one(in.rxdat));
    top.i_psel = in.psel;
    top.i_penable = in.penable;
    top.i_pwrite = in.pwrite;
    top.i_paddr = in.paddr;
    top.i_pwdata = in.pwdata;
    top.i_pstrb = in.pstrb;
    top.i_pprot = in.pprot;
    top.eval();
    context_->timeInc(1);

    unmask(top.o_sreq_ready, out.sreq_ready);
    unmask(top.o_srsp_valid, out.srsp_valid);
    unpack_array(read_port(top.o_srsp), out.srsp);
    unmask(top.o_ssnp_valid, out.ssnp_valid);
    unpack_array(read_port(top.o_ssnp), out.ssnp);
    unmask(top.o_ssnp_rsp_ready, out.ssnp_rsp_ready);
    out.txreq_valid = top.o_txreq_valid;
    out.txreq = unpack_one<FReq>(read_port(top.o_txreq));
    out.txrsp_valid = top.o_txrsp_valid;
    out.txrsp = unpack_one<FTxRsp>(read_port(top.o_txrsp));
    out.txdat_valid = top.o_txdat_valid;
    out.txdat = unpack_one<FDat>(read_port(top.o_txdat));
    out.rxsnp_lcrd = top.o_rxsnp_lcrd;
    out.rxrsp_lcrd = top.o_rxrsp_lcrd;
    out.rxdat_lcrd = top.o_rxdat_lcrd;
    out.pready = top.o_pready;
    out.prdata = top.o_prdata;
    out.pslverr = top.o_pslverr;
    out.irq = top.o_irq;
  }

  void tick() override {
    top_->i_clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void assertions(bool on) override { context_->assertOn(on); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vrpf_top> top_;
};

std::unique_ptr<Dut> make_rtl_dut(int argc, char** argv) { return std::unique_ptr<Dut>(new VerilatedTop(argc, argv)); }

}  // namespace tb
