#pragma once

#include <cstdint>
#include <cstring>
#include <string>

namespace tb {

using u64 = uint64_t;
using u32 = uint32_t;

// SIZES
constexpr int NUM_SLICES = 8;
constexpr int WORDS = 8;  // 64-bit words per granule
constexpr int BEAT_WORDS = 4;
constexpr int INIT_CYCLES = 130;
constexpr int TX_CREDIT_MAX = 15;
constexpr int RXSNP_CREDITS = 8;
constexpr int RXRSP_CREDITS = 16;
constexpr int RXDAT_CREDITS = 16;
constexpr int NUM_TRACKERS = 64;

// ENCODINGS
enum GState { GS_I = 0, GS_S = 1, GS_U = 2 };
enum SReqOp { SREQ_READ_SHARED, SREQ_READ_UNIQUE, SREQ_CLEAN_UNIQUE, SREQ_WRITEBACK, SREQ_EVICT, SREQ_ATOMIC, SREQ_FENCE, SREQ_RESERVED };
enum SRspOp { SRSP_DATA, SRSP_COMP, SRSP_WB_COMP, SRSP_ATOMIC, SRSP_FENCE, SRSP_ERROR };
enum SSnpOp { SSNP_SHARED, SSNP_UNIQUE, SSNP_CLEAN_INVALID, SSNP_RECALL };
enum FReqOp { FREQ_READ_SHARED, FREQ_READ_UNIQUE, FREQ_CLEAN_UNIQUE, FREQ_WRITEBACK, FREQ_EVICT, FREQ_ATOMIC };
enum FTxRspOp { FTXRSP_SNP_RESP, FTXRSP_COMP_ACK };
enum FDatOp { FDAT_SNP_RESP_DATA, FDAT_WRITE_DATA, FDAT_COMP_DATA };
enum FSnpOp { FSNP_SHARED, FSNP_UNIQUE, FSNP_CLEAN_INVALID };
enum FRxRspOp { FRXRSP_COMP, FRXRSP_COMP_FAILED, FRXRSP_DBID_RESP, FRXRSP_RETRY_ACK, FRXRSP_PCRD_GRANT };
enum PCrdType { PCRD_READ, PCRD_WRITE, PCRD_ATOMIC };

const char* gstate_name(int s);
const char* sreq_name(int op);
const char* srsp_name(int op);
const char* ssnp_name(int op);
const char* freq_name(int op);
const char* fsnp_name(int op);
const char* frxrsp_name(int op);

inline int pcrd_type_of(int freq_op) {
  if (freq_op == FREQ_WRITEBACK || freq_op == FREQ_EVICT) return PCRD_WRITE;
  if (freq_op == FREQ_ATOMIC) return PCRD_ATOMIC;
  return PCRD_READ;
}

// ADDRESS HASHES
inline u64 granule_of(u64 addr) { return (addr >> 6) & ((1ull << 42) - 1); }
inline u64 region_of(u64 granule) { return granule >> 5; }
inline int gidx_of(u64 granule) { return int(granule & 31); }
inline int set_of_region(u64 region) { return int(region & 127); }

inline int owner_slice(u64 granule) {
  u64 line = granule >> 1;
  int folded = 0;
  for (int bit = 0; bit < 41; bit++)
    if ((line >> bit) & 1) folded ^= 1 << (bit % 3);
  return folded;
}

inline int dslice_of_region(u64 region) {
  int folded = 0;
  for (int bit = 0; bit < 37; bit++)
    if ((region >> bit) & 1) folded ^= 1 << (bit % 2);
  return folded;
}

// GRANULE DATA
struct Data {
  u64 word[WORDS] = {};
  uint8_t poison = 0;  // one bit per word

  bool operator==(const Data& other) const;
  bool operator!=(const Data& other) const { return !(*this == other); }
  std::string str() const;
};

// BIT FIELDS
// A flit is held as little-endian 32-bit words, the layout Verilator uses for
// wide ports, so the same buffer can be copied to or from the model.
struct Bits {
  static constexpr int MAX_WORDS = 12;  // 384 bits, enough for one flit
  u32 word[MAX_WORDS] = {};

  u64 get(int lo, int width) const;
  void put(int lo, int width, u64 value);
  int parity(int lo, int hi) const;  // XOR of bits hi down to lo
};

// SLICE FLITS
struct SReq {
  int op = 0, txn = 0;
  u64 addr = 0;
  int aop = 0, asize = 0, stream = 0, fence_kind = 0, fence_scope = 0, beat = 0, poison = 0;
  u64 data[BEAT_WORDS] = {};
  static constexpr int WIDTH = 331;
  void pack(Bits& bits) const;
  static SReq unpack(const Bits& bits);
};

struct SRsp {
  int op = 0, txn = 0, state = 0, beat = 0, last = 0, poison = 0;
  u64 data[BEAT_WORDS] = {};
  static constexpr int WIDTH = 275;
  void pack(Bits& bits) const;
  static SRsp unpack(const Bits& bits);
};

struct SSnp {
  int op = 0, id = 0;
  u64 granule = 0;
  static constexpr int WIDTH = 54;
  void pack(Bits& bits) const;
  static SSnp unpack(const Bits& bits);
};

struct SSnpRsp {
  int id = 0, state = 0, dirty = 0, beat = 0, poison = 0;
  u64 data[BEAT_WORDS] = {};
  static constexpr int WIDTH = 274;
  void pack(Bits& bits) const;
  static SSnpRsp unpack(const Bits& bits);
};

// FABRIC FLITS
// Parity fields are carried as given, so a test can send a wrong one.
struct FReq {
  int op = 0, txn = 0;
  u64 addr = 0;
  int allow_retry = 0, aop = 0, asize = 0;
  u64 operand = 0, compare = 0;
  int parity = 0;
  static constexpr int WIDTH = 194;
  void pack(Bits& bits) const;
  static FReq unpack(const Bits& bits);
  bool parity_ok() const;
  void set_parity();
};

struct FTxRsp {
  int op = 0, txn = 0, state = 0, parity = 0;
  static constexpr int WIDTH = 12;
  void pack(Bits& bits) const;
  static FTxRsp unpack(const Bits& bits);
  bool parity_ok() const;
  void set_parity();
};

struct FDat {
  int op = 0, txn = 0, dbid = 0, state = 0, data_valid = 0, beat = 0, hdr_parity = 0, poison = 0;
  u64 data[BEAT_WORDS] = {};
  int data_parity = 0;
  static constexpr int WIDTH = 287;
  void pack(Bits& bits) const;
  static FDat unpack(const Bits& bits);
  bool hdr_parity_ok() const;
  int bad_data_words() const;  // mask of words whose parity fails
  void set_parity();
};

struct FSnp {
  int op = 0, txn = 0;
  u64 granule = 0;
  int parity = 0;
  static constexpr int WIDTH = 53;
  void pack(Bits& bits) const;
  static FSnp unpack(const Bits& bits);
  bool parity_ok() const;
  void set_parity();
};

struct FRxRsp {
  int op = 0, txn = 0, dbid = 0, pcrd_type = 0;
  u64 result = 0;
  int result_poison = 0, parity = 0;
  static constexpr int WIDTH = 87;
  void pack(Bits& bits) const;
  static FRxRsp unpack(const Bits& bits);
  bool parity_ok() const;
  void set_parity();
};

int word_parity(u64 word);

// AGENT PORTS
struct AgentIn {
  bool rst_n = false;
  bool sreq_valid[NUM_SLICES] = {};
  SReq sreq[NUM_SLICES];
  bool srsp_ready[NUM_SLICES] = {};
  bool ssnp_ready[NUM_SLICES] = {};
  bool ssnp_rsp_valid[NUM_SLICES] = {};
  SSnpRsp ssnp_rsp[NUM_SLICES];
  bool txreq_lcrd = false, txrsp_lcrd = false, txdat_lcrd = false;
  bool rxsnp_valid = false;
  FSnp rxsnp;
  bool rxrsp_valid = false;
  FRxRsp rxrsp;
  bool rxdat_valid = false;
  FDat rxdat;
  bool psel = false, penable = false, pwrite = false;
  u32 paddr = 0, pwdata = 0, pstrb = 0, pprot = 0;
};

struct AgentOut {
  bool sreq_ready[NUM_SLICES] = {};
  bool srsp_valid[NUM_SLICES] = {};
  SRsp srsp[NUM_SLICES];
  bool ssnp_valid[NUM_SLICES] = {};
  SSnp ssnp[NUM_SLICES];
  bool ssnp_rsp_ready[NUM_SLICES] = {};
  bool txreq_valid = false;
  FReq txreq;
  bool txrsp_valid = false;
  FTxRsp txrsp;
  bool txdat_valid = false;
  FDat txdat;
  bool rxsnp_lcrd = false, rxrsp_lcrd = false, rxdat_lcrd = false;
  bool pready = false, pslverr = false, irq = false;
  u32 prdata = 0;
};

// Device under test: eval() settles the outputs of the current cycle from the
// inputs, tick() applies the rising edge that closes it.
class Dut {
 public:
  virtual ~Dut() = default;
  virtual void eval(const AgentIn& in, AgentOut& out) = 0;
  virtual void tick() = 0;
  virtual const char* name() const = 0;
  virtual void assertions(bool on) { (void)on; }
};

}  // namespace tb
