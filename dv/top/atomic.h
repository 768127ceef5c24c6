#pragma once

#include <cfloat>
#include <cmath>
#include <cstring>
#include <limits>

#include "env.h"
#include "flits.h"

namespace tb {

enum AtomicOp {
  AOP_ADD, AOP_SMIN, AOP_SMAX, AOP_UMIN, AOP_UMAX, AOP_AND, AOP_OR, AOP_XOR, AOP_SWAP, AOP_CAS,
  AOP_FADD, AOP_FMIN, AOP_FMAX
};
constexpr int AOP_LAST = AOP_FMAX;  // 13 to 15 are reserved

// FLOATING POINT
// Expected values come from the host's own binary32 and binary64 arithmetic,
// which must round each operation to its format. The build uses no fast-math
// and no flush to zero, and atomic_float_self_check() catches a host that does.
static_assert(std::numeric_limits<float>::is_iec559 && std::numeric_limits<double>::is_iec559, "host floats are not IEEE 754");
static_assert(FLT_EVAL_METHOD == 0, "host evaluates float arithmetic in a wider format");

constexpr u64 CANONICAL_NAN32 = 0x7FC00000ull;
constexpr u64 CANONICAL_NAN64 = 0x7FF8000000000000ull;

inline float float_of(u64 bits) {
  uint32_t narrow = uint32_t(bits);
  float value;
  memcpy(&value, &narrow, sizeof value);
  return value;
}
inline double double_of(u64 bits) {
  double value;
  memcpy(&value, &bits, sizeof value);
  return value;
}
inline u64 bits_of(float value) {
  uint32_t narrow;
  memcpy(&narrow, &value, sizeof narrow);
  return narrow;
}
inline u64 bits_of(double value) {
  u64 bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

// Addition, rounded to nearest even by the host
template <typename F>
u64 float_add(u64 old, u64 operand, u64 canonical) {
  F a, b;
  if constexpr (sizeof(F) == 4) {
    a = float_of(old);
    b = float_of(operand);
  } else {
    a = double_of(old);
    b = double_of(operand);
  }
  F sum = a + b;
  return sum != sum ? canonical : bits_of(sum);
}

// minimumNumber and maximumNumber of IEEE 754-2019. Unlike fmin and fmax, -0
// orders below +0, a single NaN gives the other input bit for bit, and two
// NaNs give the canonical NaN.
template <typename F>
u64 float_min_max(u64 old, u64 operand, bool maximum, u64 canonical) {
  F a, b;
  if constexpr (sizeof(F) == 4) {
    a = float_of(old);
    b = float_of(operand);
  } else {
    a = double_of(old);
    b = double_of(operand);
  }
  bool a_nan = a != a, b_nan = b != b;
  if (a_nan && b_nan) return canonical;
  if (a_nan) return operand;
  if (b_nan) return old;
  if (a == b) {
    // Equal values have one encoding, except the two zeros
    bool a_negative = std::signbit(a), b_negative = std::signbit(b);
    if (a_negative == b_negative) return old;
    return (a_negative != maximum) ? old : operand;
  }
  return ((a < b) != maximum) ? old : operand;
}

// New value of a 32- or 64-bit operand, as the atomic operation table defines it
inline u64 atomic_apply(int aop, int asize, u64 old, u64 operand, u64 compare) {
  u64 mask = asize ? ~0ull : 0xFFFFFFFFull;
  old &= mask;
  operand &= mask;
  compare &= mask;
  auto as_signed = [&](u64 value) -> int64_t {
    return asize ? int64_t(value) : int64_t(int32_t(uint32_t(value)));
  };
  switch (aop) {
    case AOP_ADD: return (old + operand) & mask;
    case AOP_SMIN: return as_signed(operand) < as_signed(old) ? operand : old;
    case AOP_SMAX: return as_signed(operand) > as_signed(old) ? operand : old;
    case AOP_UMIN: return operand < old ? operand : old;
    case AOP_UMAX: return operand > old ? operand : old;
    case AOP_AND: return old & operand;
    case AOP_OR: return old | operand;
    case AOP_XOR: return old ^ operand;
    case AOP_SWAP: return operand;
    case AOP_CAS: return old == compare ? operand : old;
    case AOP_FADD: return asize ? float_add<double>(old, operand, CANONICAL_NAN64) : float_add<float>(old, operand, CANONICAL_NAN32);
    case AOP_FMIN:
    case AOP_FMAX: {
      bool maximum = aop == AOP_FMAX;
      return asize ? float_min_max<double>(old, operand, maximum, CANONICAL_NAN64)
                   : float_min_max<float>(old, operand, maximum, CANONICAL_NAN32);
    }
  }
  return old;
}

// Sums worked out by hand that a flush to zero, a wider format or another
// rounding mode would change. Returns the first row the host gets wrong, or -1.
inline int atomic_float_self_check() {
  struct Row {
    int asize;
    u64 a, b, sum;
  };
  static const Row rows[] = {
      {0, 0x00000001, 0x00000001, 0x00000002},                  // subnormals kept
      {0, 0x00000001, 0x00000000, 0x00000001},                  // subnormal operand not read as zero
      {0, 0x3F800000, 0x33800000, 0x3F800000},                  // 1 + 2^-24, tie to even below
      {0, 0x3F800001, 0x33800000, 0x3F800002},                  // tie to even above
      {0, 0x3F800000, 0xBF800000, 0x00000000},                  // x + -x is +0
      {0, 0x7F7FFFFF, 0x7F7FFFFF, 0x7F800000},                  // overflow to infinity
      {1, 0x0000000000000001, 0x0000000000000001, 0x0000000000000002},
      {1, 0x3FF0000000000000, 0x3CA0000000000000, 0x3FF0000000000000},  // 1 + 2^-53
      {1, 0x3FF0000000000001, 0x3CA0000000000000, 0x3FF0000000000002},
      {1, 0x8000000000000000, 0x8000000000000000, 0x8000000000000000},  // -0 + -0
  };
  for (size_t index = 0; index < sizeof rows / sizeof rows[0]; index++) {
    const Row& row = rows[index];
    u64 sum = row.asize ? float_add<double>(row.a, row.b, CANONICAL_NAN64) : float_add<float>(row.a, row.b, CANONICAL_NAN32);
    if (sum != row.sum) return int(index);
  }
  return -1;
}

// Operands for the random mixes: a quarter are special values of the format,
// the rest small multiples of 1/8 so that sums stay exact for a while.
inline u64 float_operand(Rng& rng, int asize) {
  static const u64 special32[] = {0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7FC01234,
                                  0x7F800001, 0x00000001, 0x807FFFFF, 0x7F7FFFFF, 0xFF7FFFFF, 0x3F800000};
  static const u64 special64[] = {0x0000000000000000, 0x8000000000000000, 0x7FF0000000000000, 0xFFF0000000000000,
                                  0x7FF8000000000000, 0x7FF8000000001234, 0x7FF0000000000001, 0x0000000000000001,
                                  0x800FFFFFFFFFFFFF, 0x7FEFFFFFFFFFFFFF, 0xFFEFFFFFFFFFFFFF, 0x3FF0000000000000};
  if (rng.chance(0.25)) return asize ? special64[rng.range(0, 11)] : special32[rng.range(0, 11)];
  double value = rng.range(-4000, 4000) / 8.0;
  return asize ? bits_of(value) : bits_of(float(value));
}

// The atomic's field of a 64-bit memory word: 32-bit atomics use the half named by addr[2]
inline u64 atomic_field(u64 word, u64 addr, int asize) {
  if (asize) return word;
  return (addr & 4) ? word >> 32 : word & 0xFFFFFFFFull;
}

inline u64 atomic_merge(u64 word, u64 addr, int asize, u64 value) {
  if (asize) return value;
  if (addr & 4) return (word & 0xFFFFFFFFull) | (value << 32);
  return (word & 0xFFFFFFFF00000000ull) | (value & 0xFFFFFFFFull);
}

}  // namespace tb
