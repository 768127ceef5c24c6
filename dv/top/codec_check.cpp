#include <cstdio>
#include <random>
#include <vector>

#include "Vtb_codec.h"
#include "flits.h"
#include "verilated.h"

using namespace tb;

template <typename Port>
static Bits from_port(const Port& port) {
  Bits bits;
  if constexpr (VlIsVlWide<Port>::value) {
    for (size_t index = 0; index < Port::Words; index++) bits.word[index] = port[index];
  } else {
    u64 value = port;
    bits.word[0] = u32(value);
    bits.word[1] = u32(value >> 32);
  }
  return bits;
}

static u64 cut(u64 value, int lo, int width) { return (value >> lo) & ((width == 64) ? ~0ull : ((1ull << width) - 1)); }

static int failures = 0;

template <typename Flit>
static void compare(const char* name, const Flit& expected, const Bits& packed) {
  Bits mine;
  expected.pack(mine);
  for (int bit = 0; bit < Flit::WIDTH; bit++)
    if (mine.get(bit, 1) != packed.get(bit, 1)) {
      if (failures++ < 10) printf("ERROR codec: %s bit %d differs from the package layout\n", name, bit);
      return;
    }
  Flit round = Flit::unpack(packed);
  Bits again;
  round.pack(again);
  for (int bit = 0; bit < Flit::WIDTH; bit++)
    if (again.get(bit, 1) != packed.get(bit, 1)) {
      if (failures++ < 10) printf("ERROR codec: %s does not survive unpack and pack at bit %d\n", name, bit);
      return;
    }
}

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto top = std::make_unique<Vtb_codec>(context.get());
  std::mt19937_64 rng(7);

  for (int trial = 0; trial < 2000; trial++) {
    u64 a = rng(), b = rng(), c = rng();
    u64 data[4] = {rng(), rng(), rng(), rng()};
    top->i_a = a;
    top->i_b = b;
    top->i_c = c;
    for (int w = 0; w < 4; w++) {
      top->i_data[2 * w] = u32(data[w]);
      top->i_data[2 * w + 1] = u32(data[w] >> 32);
    }
    top->eval();

    SReq sreq;
    sreq.op = int(cut(a, 0, 3));
    sreq.txn = int(cut(a, 3, 8));
    sreq.addr = cut(b, 0, 48);
    sreq.aop = int(cut(a, 11, 4));
    sreq.asize = int(cut(a, 15, 1));
    sreq.stream = int(cut(a, 16, 4));
    sreq.fence_kind = int(cut(a, 20, 1));
    sreq.fence_scope = int(cut(a, 21, 1));
    sreq.beat = int(cut(a, 22, 1));
    sreq.poison = int(cut(a, 23, 4));
    for (int w = 0; w < 4; w++) sreq.data[w] = data[w];
    compare("sreq_t", sreq, from_port(top->o_sreq));

    SRsp srsp;
    srsp.op = int(cut(a, 0, 3));
    srsp.txn = int(cut(a, 3, 8));
    srsp.state = int(cut(a, 11, 2));
    srsp.beat = int(cut(a, 13, 1));
    srsp.last = int(cut(a, 14, 1));
    srsp.poison = int(cut(a, 15, 4));
    for (int w = 0; w < 4; w++) srsp.data[w] = data[w];
    compare("srsp_t", srsp, from_port(top->o_srsp));

    SSnp ssnp;
    ssnp.op = int(cut(a, 0, 2));
    ssnp.id = int(cut(a, 2, 10));
    ssnp.granule = cut(b, 0, 42);
    compare("ssnp_t", ssnp, from_port(top->o_ssnp));

    SSnpRsp answer;
    answer.id = int(cut(a, 0, 10));
    answer.state = int(cut(a, 10, 2));
    answer.dirty = int(cut(a, 12, 1));
    answer.beat = int(cut(a, 13, 1));
    answer.poison = int(cut(a, 14, 4));
    for (int w = 0; w < 4; w++) answer.data[w] = data[w];
    compare("ssnp_rsp_t", answer, from_port(top->o_ssnp_rsp));

    FReq freq;
    freq.op = int(cut(a, 0, 3));
    freq.txn = int(cut(a, 3, 8));
    freq.addr = cut(b, 0, 48);
    freq.allow_retry = int(cut(a, 11, 1));
    freq.aop = int(cut(a, 12, 4));
    freq.asize = int(cut(a, 16, 1));
    freq.operand = c;
    freq.compare = data[0];
    freq.parity = int(cut(a, 17, 1));
    compare("freq_t", freq, from_port(top->o_freq));

    FTxRsp txrsp;
    txrsp.op = int(cut(a, 0, 1));
    txrsp.txn = int(cut(a, 1, 8));
    txrsp.state = int(cut(a, 9, 2));
    txrsp.parity = int(cut(a, 11, 1));
    compare("ftxrsp_t", txrsp, from_port(top->o_ftxrsp));

    FDat dat;
    dat.op = int(cut(a, 0, 2));
    dat.txn = int(cut(a, 2, 8));
    dat.dbid = int(cut(a, 10, 8));
    dat.state = int(cut(a, 18, 2));
    dat.data_valid = int(cut(a, 20, 1));
    dat.beat = int(cut(a, 21, 1));
    dat.hdr_parity = int(cut(a, 22, 1));
    dat.poison = int(cut(a, 23, 4));
    for (int w = 0; w < 4; w++) dat.data[w] = data[w];
    dat.data_parity = int(cut(a, 27, 4));
    compare("fdat_t", dat, from_port(top->o_fdat));

    FSnp snp;
    snp.op = int(cut(a, 0, 2));
    snp.txn = int(cut(a, 2, 8));
    snp.granule = cut(b, 0, 42);
    snp.parity = int(cut(a, 10, 1));
    compare("fsnp_t", snp, from_port(top->o_fsnp));

    FRxRsp rxrsp;
    rxrsp.op = int(cut(a, 0, 3));
    rxrsp.txn = int(cut(a, 3, 8));
    rxrsp.dbid = int(cut(a, 11, 8));
    rxrsp.pcrd_type = int(cut(a, 19, 2));
    rxrsp.result = c;
    rxrsp.result_poison = int(cut(a, 21, 1));
    rxrsp.parity = int(cut(a, 22, 1));
    compare("frxrsp_t", rxrsp, from_port(top->o_frxrsp));
  }
  top->final();
  printf("%s codec_check (2000 random flits of each type)\n", failures ? "FAIL" : "PASS");
  return failures ? 1 : 0;
}
