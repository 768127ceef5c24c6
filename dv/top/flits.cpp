#include "flits.h"

#include <cstdio>

namespace tb {

// NAMES
const char* gstate_name(int s) {
  static const char* names[] = {"I", "S", "U", "?"};
  return names[s & 3];
}

const char* sreq_name(int op) {
  static const char* names[] = {"ReadShared", "ReadUnique", "CleanUnique", "WriteBackFull",
                                "Evict",      "Atomic",     "Fence",       "reserved"};
  return names[op & 7];
}

const char* srsp_name(int op) {
  static const char* names[] = {"SRSP_DATA",  "SRSP_COMP",  "SRSP_WB_COMP", "SRSP_ATOMIC",
                                "SRSP_FENCE", "SRSP_ERROR", "op6",          "op7"};
  return names[op & 7];
}

const char* ssnp_name(int op) {
  static const char* names[] = {"SSNP_SHARED", "SSNP_UNIQUE", "SSNP_CLEAN_INVALID", "SSNP_RECALL"};
  return names[op & 3];
}

const char* freq_name(int op) {
  static const char* names[] = {"ReadShared", "ReadUnique", "CleanUnique", "WriteBackFull",
                                "Evict",      "Atomic",     "op6",         "op7"};
  return names[op & 7];
}

const char* fsnp_name(int op) {
  static const char* names[] = {"SnpShared", "SnpUnique", "SnpCleanInvalid", "op3"};
  return names[op & 3];
}

const char* frxrsp_name(int op) {
  static const char* names[] = {"Comp", "CompFailed", "DBIDResp", "RetryAck", "PCrdGrant", "op5", "op6", "op7"};
  return names[op & 7];
}

// DATA
bool Data::operator==(const Data& other) const {
  if (poison != other.poison) return false;
  for (int w = 0; w < WORDS; w++)
    if (!((poison >> w) & 1) && word[w] != other.word[w]) return false;
  return true;
}

std::string Data::str() const {
  char text[256];
  snprintf(text, sizeof text, "[%016llx %016llx .. %016llx poison %02x]", (unsigned long long)word[0],
           (unsigned long long)word[1], (unsigned long long)word[7], poison);
  return text;
}

// BIT FIELDS
u64 Bits::get(int lo, int width) const {
  u64 value = 0;
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    if ((word[pos >> 5] >> (pos & 31)) & 1) value |= 1ull << bit;
  }
  return value;
}

void Bits::put(int lo, int width, u64 value) {
  for (int bit = 0; bit < width; bit++) {
    int pos = lo + bit;
    u32 mask = 1u << (pos & 31);
    if ((value >> bit) & 1)
      word[pos >> 5] |= mask;
    else
      word[pos >> 5] &= ~mask;
  }
}

int Bits::parity(int lo, int hi) const {
  int result = 0;
  for (int pos = lo; pos <= hi; pos++) result ^= (word[pos >> 5] >> (pos & 31)) & 1;
  return result;
}

int word_parity(u64 word) { return __builtin_parityll(word); }

static void put_data(Bits& bits, int lo, const u64* data) {
  for (int w = 0; w < BEAT_WORDS; w++) bits.put(lo + 64 * w, 64, data[w]);
}

static void get_data(const Bits& bits, int lo, u64* data) {
  for (int w = 0; w < BEAT_WORDS; w++) data[w] = bits.get(lo + 64 * w, 64);
}

// SLICE FLITS
void SReq::pack(Bits& bits) const {
  bits.put(328, 3, op);
  bits.put(320, 8, txn);
  bits.put(272, 48, addr);
  bits.put(268, 4, aop);
  bits.put(267, 1, asize);
  bits.put(263, 4, stream);
  bits.put(262, 1, fence_kind);
  bits.put(261, 1, fence_scope);
  bits.put(260, 1, beat);
  bits.put(256, 4, poison);
  put_data(bits, 0, data);
}

SReq SReq::unpack(const Bits& bits) {
  SReq flit;
  flit.op = int(bits.get(328, 3));
  flit.txn = int(bits.get(320, 8));
  flit.addr = bits.get(272, 48);
  flit.aop = int(bits.get(268, 4));
  flit.asize = int(bits.get(267, 1));
  flit.stream = int(bits.get(263, 4));
  flit.fence_kind = int(bits.get(262, 1));
  flit.fence_scope = int(bits.get(261, 1));
  flit.beat = int(bits.get(260, 1));
  flit.poison = int(bits.get(256, 4));
  get_data(bits, 0, flit.data);
  return flit;
}

void SRsp::pack(Bits& bits) const {
  bits.put(272, 3, op);
  bits.put(264, 8, txn);
  bits.put(262, 2, state);
  bits.put(261, 1, beat);
  bits.put(260, 1, last);
  bits.put(256, 4, poison);
  put_data(bits, 0, data);
}

SRsp SRsp::unpack(const Bits& bits) {
  SRsp flit;
  flit.op = int(bits.get(272, 3));
  flit.txn = int(bits.get(264, 8));
  flit.state = int(bits.get(262, 2));
  flit.beat = int(bits.get(261, 1));
  flit.last = int(bits.get(260, 1));
  flit.poison = int(bits.get(256, 4));
  get_data(bits, 0, flit.data);
  return flit;
}

void SSnp::pack(Bits& bits) const {
  bits.put(52, 2, op);
  bits.put(42, 10, id);
  bits.put(0, 42, granule);
}

SSnp SSnp::unpack(const Bits& bits) {
  SSnp flit;
  flit.op = int(bits.get(52, 2));
  flit.id = int(bits.get(42, 10));
  flit.granule = bits.get(0, 42);
  return flit;
}

void SSnpRsp::pack(Bits& bits) const {
  bits.put(264, 10, id);
  bits.put(262, 2, state);
  bits.put(261, 1, dirty);
  bits.put(260, 1, beat);
  bits.put(256, 4, poison);
  put_data(bits, 0, data);
}

SSnpRsp SSnpRsp::unpack(const Bits& bits) {
  SSnpRsp flit;
  flit.id = int(bits.get(264, 10));
  flit.state = int(bits.get(262, 2));
  flit.dirty = int(bits.get(261, 1));
  flit.beat = int(bits.get(260, 1));
  flit.poison = int(bits.get(256, 4));
  get_data(bits, 0, flit.data);
  return flit;
}

// FABRIC FLITS
void FReq::pack(Bits& bits) const {
  bits.put(191, 3, op);
  bits.put(183, 8, txn);
  bits.put(135, 48, addr);
  bits.put(134, 1, allow_retry);
  bits.put(130, 4, aop);
  bits.put(129, 1, asize);
  bits.put(65, 64, operand);
  bits.put(1, 64, compare);
  bits.put(0, 1, parity);
}

FReq FReq::unpack(const Bits& bits) {
  FReq flit;
  flit.op = int(bits.get(191, 3));
  flit.txn = int(bits.get(183, 8));
  flit.addr = bits.get(135, 48);
  flit.allow_retry = int(bits.get(134, 1));
  flit.aop = int(bits.get(130, 4));
  flit.asize = int(bits.get(129, 1));
  flit.operand = bits.get(65, 64);
  flit.compare = bits.get(1, 64);
  flit.parity = int(bits.get(0, 1));
  return flit;
}

bool FReq::parity_ok() const {
  Bits bits;
  pack(bits);
  return bits.parity(0, WIDTH - 1) == 0;
}

void FReq::set_parity() {
  Bits bits;
  parity = 0;
  pack(bits);
  parity = bits.parity(1, WIDTH - 1);
}

void FTxRsp::pack(Bits& bits) const {
  bits.put(11, 1, op);
  bits.put(3, 8, txn);
  bits.put(1, 2, state);
  bits.put(0, 1, parity);
}

FTxRsp FTxRsp::unpack(const Bits& bits) {
  FTxRsp flit;
  flit.op = int(bits.get(11, 1));
  flit.txn = int(bits.get(3, 8));
  flit.state = int(bits.get(1, 2));
  flit.parity = int(bits.get(0, 1));
  return flit;
}

bool FTxRsp::parity_ok() const {
  Bits bits;
  pack(bits);
  return bits.parity(0, WIDTH - 1) == 0;
}

void FTxRsp::set_parity() {
  Bits bits;
  parity = 0;
  pack(bits);
  parity = bits.parity(1, WIDTH - 1);
}

void FDat::pack(Bits& bits) const {
  bits.put(285, 2, op);
  bits.put(277, 8, txn);
  bits.put(269, 8, dbid);
  bits.put(267, 2, state);
  bits.put(266, 1, data_valid);
  bits.put(265, 1, beat);
  bits.put(264, 1, hdr_parity);
  bits.put(260, 4, poison);
  put_data(bits, 4, data);
  bits.put(0, 4, data_parity);
}

FDat FDat::unpack(const Bits& bits) {
  FDat flit;
  flit.op = int(bits.get(285, 2));
  flit.txn = int(bits.get(277, 8));
  flit.dbid = int(bits.get(269, 8));
  flit.state = int(bits.get(267, 2));
  flit.data_valid = int(bits.get(266, 1));
  flit.beat = int(bits.get(265, 1));
  flit.hdr_parity = int(bits.get(264, 1));
  flit.poison = int(bits.get(260, 4));
  get_data(bits, 4, flit.data);
  flit.data_parity = int(bits.get(0, 4));
  return flit;
}

bool FDat::hdr_parity_ok() const {
  Bits bits;
  pack(bits);
  return (bits.parity(265, 286) ^ bits.parity(260, 263) ^ hdr_parity) == 0;
}

int FDat::bad_data_words() const {
  int mask = 0;
  for (int w = 0; w < BEAT_WORDS; w++)
    if (word_parity(data[w]) != ((data_parity >> w) & 1)) mask |= 1 << w;
  return mask;
}

void FDat::set_parity() {
  Bits bits;
  pack(bits);
  hdr_parity = bits.parity(265, 286) ^ bits.parity(260, 263);
  data_parity = 0;
  for (int w = 0; w < BEAT_WORDS; w++) data_parity |= word_parity(data[w]) << w;
}

void FSnp::pack(Bits& bits) const {
  bits.put(51, 2, op);
  bits.put(43, 8, txn);
  bits.put(1, 42, granule);
  bits.put(0, 1, parity);
}

FSnp FSnp::unpack(const Bits& bits) {
  FSnp flit;
  flit.op = int(bits.get(51, 2));
  flit.txn = int(bits.get(43, 8));
  flit.granule = bits.get(1, 42);
  flit.parity = int(bits.get(0, 1));
  return flit;
}

bool FSnp::parity_ok() const {
  Bits bits;
  pack(bits);
  return bits.parity(0, WIDTH - 1) == 0;
}

void FSnp::set_parity() {
  Bits bits;
  parity = 0;
  pack(bits);
  parity = bits.parity(1, WIDTH - 1);
}

void FRxRsp::pack(Bits& bits) const {
  bits.put(84, 3, op);
  bits.put(76, 8, txn);
  bits.put(68, 8, dbid);
  bits.put(66, 2, pcrd_type);
  bits.put(2, 64, result);
  bits.put(1, 1, result_poison);
  bits.put(0, 1, parity);
}

FRxRsp FRxRsp::unpack(const Bits& bits) {
  FRxRsp flit;
  flit.op = int(bits.get(84, 3));
  flit.txn = int(bits.get(76, 8));
  flit.dbid = int(bits.get(68, 8));
  flit.pcrd_type = int(bits.get(66, 2));
  flit.result = bits.get(2, 64);
  flit.result_poison = int(bits.get(1, 1));
  flit.parity = int(bits.get(0, 1));
  return flit;
}

bool FRxRsp::parity_ok() const {
  Bits bits;
  pack(bits);
  return bits.parity(0, WIDTH - 1) == 0;
}

void FRxRsp::set_parity() {
  Bits bits;
  parity = 0;
  pack(bits);
  parity = bits.parity(1, WIDTH - 1);
}

}  // namespace tb
