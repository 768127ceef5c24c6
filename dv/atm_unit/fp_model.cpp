#include <cstdint>
#include <cstring>

#define CANON32 0x7fc00000u
#define CANON64 0x7ff8000000000000ull

static float as_float(uint32_t bits) {
  float value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint32_t float_bits(float value) {
  uint32_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static double as_double(uint64_t bits) {
  double value;
  memcpy(&value, &bits, sizeof value);
  return value;
}

static uint64_t double_bits(double value) {
  uint64_t bits;
  memcpy(&bits, &value, sizeof bits);
  return bits;
}

static int nan32(uint32_t bits) { return (bits & 0x7f800000u) == 0x7f800000u && (bits & 0x007fffffu); }

static int nan64(uint64_t bits) {
  return (bits & 0x7ff0000000000000ull) == 0x7ff0000000000000ull && (bits & 0x000fffffffffffffull);
}

extern "C" {

// ADD
// The host rounds to nearest even and keeps subnormals. A NaN sum is made canonical.
uint32_t tb_fadd32(uint32_t a, uint32_t b) {
  float sum = as_float(a) + as_float(b);
  uint32_t bits = float_bits(sum);
  return nan32(bits) ? CANON32 : bits;
}

uint64_t tb_fadd64(uint64_t a, uint64_t b) {
  double sum = as_double(a) + as_double(b);
  uint64_t bits = double_bits(sum);
  return nan64(bits) ? CANON64 : bits;
}

// MINIMUM AND MAXIMUM
// minimumNumber and maximumNumber of IEEE 754-2019, 9.6: a NaN operand gives the other operand,
// two NaNs give a NaN (here the canonical one), and -0 is below +0. Equal values other than zeros
// have equal encodings, so either operand may be returned for them.
uint32_t tb_fminmax32(uint32_t a, uint32_t b, int max) {
  float x = as_float(a);
  float y = as_float(b);
  if (nan32(a) && nan32(b)) return CANON32;
  if (nan32(a)) return b;
  if (nan32(b)) return a;
  if (x < y) return max ? b : a;
  if (y < x) return max ? a : b;
  if ((a ^ b) & 0x80000000u) return ((a & 0x80000000u) != 0) == !max ? a : b;
  return a;
}

uint64_t tb_fminmax64(uint64_t a, uint64_t b, int max) {
  double x = as_double(a);
  double y = as_double(b);
  const uint64_t sign = 0x8000000000000000ull;
  if (nan64(a) && nan64(b)) return CANON64;
  if (nan64(a)) return b;
  if (nan64(b)) return a;
  if (x < y) return max ? b : a;
  if (y < x) return max ? a : b;
  if ((a ^ b) & sign) return ((a & sign) != 0) == !max ? a : b;
  return a;
}

}
