#pragma once

#include "flits.h"

namespace tb {

enum AtomicOp { AOP_ADD, AOP_SMIN, AOP_SMAX, AOP_UMIN, AOP_UMAX, AOP_AND, AOP_OR, AOP_XOR, AOP_SWAP, AOP_CAS };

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
  }
  return old;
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
