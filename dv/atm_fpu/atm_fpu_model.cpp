#include <algorithm>
#include <cfenv>
#include <cfloat>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstring>
#include <vector>

#include "svdpi.h"

// Every float sum below must round once to binary32 or binary64, which holds only when the
// compiler evaluates float and double in their own precision (SSE2, not x87).
#if !defined(FLT_EVAL_METHOD) || FLT_EVAL_METHOD != 0
#error "the reference model needs FLT_EVAL_METHOD 0"
#endif
#if defined(__FAST_MATH__)
#error "the reference model must not be built with -ffast-math"
#endif

namespace {

// FORMATS
struct Format {
  int fraction;  // stored fraction bits
  int exponent;  // exponent field bits
  uint64_t mask;  // bits of the format in the 64-bit word
  uint64_t quiet_nan;
};

const Format BINARY32 = {23, 8, 0xFFFFFFFFull, 0x7FC00000ull};
const Format BINARY64 = {52, 11, ~0ull, 0x7FF8000000000000ull};

const Format &format_of(int is_double) { return is_double ? BINARY64 : BINARY32; }

uint64_t sign_bit(const Format &f) { return 1ull << (f.fraction + f.exponent); }
uint64_t max_exponent(const Format &f) { return (1ull << f.exponent) - 1; }
uint64_t fraction_mask(const Format &f) { return (1ull << f.fraction) - 1; }
int precision(const Format &f) { return f.fraction + 1; }
int bias(const Format &f) { return (1 << (f.exponent - 1)) - 1; }

uint64_t make(const Format &f, uint64_t sign, uint64_t exponent, uint64_t fraction) {
  return (sign ? sign_bit(f) : 0) | ((exponent & max_exponent(f)) << f.fraction) |
         (fraction & fraction_mask(f));
}

uint64_t sign_of(const Format &f, uint64_t bits) { return (bits & sign_bit(f)) ? 1 : 0; }
uint64_t exponent_of(const Format &f, uint64_t bits) {
  return (bits >> f.fraction) & max_exponent(f);
}
uint64_t fraction_of(const Format &f, uint64_t bits) { return bits & fraction_mask(f); }

bool is_nan(const Format &f, uint64_t bits) {
  return exponent_of(f, bits) == max_exponent(f) && fraction_of(f, bits) != 0;
}
bool is_signaling(const Format &f, uint64_t bits) {
  return is_nan(f, bits) && !(bits & (1ull << (f.fraction - 1)));
}
bool is_inf(const Format &f, uint64_t bits) {
  return exponent_of(f, bits) == max_exponent(f) && fraction_of(f, bits) == 0;
}
bool is_zero(const Format &f, uint64_t bits) { return (bits & ~sign_bit(f) & f.mask) == 0; }
bool is_subnormal(const Format &f, uint64_t bits) {
  return exponent_of(f, bits) == 0 && fraction_of(f, bits) != 0;
}
bool is_finite(const Format &f, uint64_t bits) { return exponent_of(f, bits) != max_exponent(f); }

// Exponent for alignment, with subnormals at the smallest normal exponent
int64_t scale(const Format &f, uint64_t bits) {
  uint64_t exponent = exponent_of(f, bits);
  return exponent == 0 ? 1 : static_cast<int64_t>(exponent);
}

// HOST ARITHMETIC
float to_float(uint64_t bits) {
  uint32_t word = static_cast<uint32_t>(bits);
  float value;
  std::memcpy(&value, &word, sizeof value);
  return value;
}

double to_double(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint64_t from_float(float value) {
  uint32_t word;
  std::memcpy(&word, &value, sizeof word);
  return word;
}

uint64_t from_double(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint64_t canonical(const Format &f, uint64_t bits) { return is_nan(f, bits) ? f.quiet_nan : bits; }

uint64_t add(const Format &f, uint64_t a, uint64_t b) {
  volatile float sum32;
  volatile double sum64;
  if (&f == &BINARY32) {
    sum32 = to_float(a) + to_float(b);
    return canonical(f, from_float(sum32));
  }
  sum64 = to_double(a) + to_double(b);
  return canonical(f, from_double(sum64));
}

// Rounding error of a + b, exact by the TwoSum algorithm when the sum is finite
uint64_t add_error(const Format &f, uint64_t a, uint64_t b, uint64_t sum) {
  if (&f == &BINARY32) {
    volatile float x = to_float(a), y = to_float(b), s = to_float(sum);
    volatile float y_part = s - x;
    volatile float x_part = s - y_part;
    volatile float error = (x - x_part) + (y - y_part);
    return from_float(error);
  }
  volatile double x = to_double(a), y = to_double(b), s = to_double(sum);
  volatile double y_part = s - x;
  volatile double x_part = s - y_part;
  volatile double error = (x - x_part) + (y - y_part);
  return from_double(error);
}

// Distance from a finite nonzero value to its neighbour on the side of a sign
uint64_t gap(const Format &f, uint64_t bits, uint64_t toward_sign) {
  if (&f == &BINARY32) {
    float value = to_float(bits);
    float next = std::nextafter(value, toward_sign ? -INFINITY : INFINITY);
    return from_float(std::fabs(next - value));
  }
  double value = to_double(bits);
  double next = std::nextafter(value, toward_sign ? -INFINITY : INFINITY);
  return from_double(std::fabs(next - value));
}

// minimumNumber and maximumNumber of IEEE 754-2019 (5.3.1). The comparison orders -0 below +0,
// and a NaN operand gives the other operand.
uint64_t min_max(const Format &f, uint64_t a, uint64_t b, bool maximum) {
  bool a_nan = is_nan(f, a), b_nan = is_nan(f, b);
  if (a_nan && b_nan) return f.quiet_nan;
  if (a_nan) return b;
  if (b_nan) return a;
  bool a_below;
  if (is_zero(f, a) && is_zero(f, b)) {
    a_below = sign_of(f, a) > sign_of(f, b);
  } else if (&f == &BINARY32) {
    a_below = to_float(a) < to_float(b);
  } else {
    a_below = to_double(a) < to_double(b);
  }
  return (a_below != maximum) ? a : b;
}

// CLASSES OF THE ADD
enum AddClass {
  ADD_ZERO_SAME,
  ADD_ZERO_OPPOSITE,
  ADD_CANCEL_ZERO,
  ADD_SUBNORMAL_BOTH,
  ADD_SUBNORMAL_ONE,
  ADD_SUBNORMAL_RESULT,
  ADD_MIN_NORMAL,
  ADD_MAX_NORMAL,
  ADD_TIE_DOWN,
  ADD_TIE_UP,
  ADD_ROUND_CARRY,
  ADD_MASSIVE_0,
  ADD_MASSIVE_1,
  ADD_STICKY,
  ADD_OVERFLOW,
  ADD_INF_INF,
  ADD_INF_MINUS_INF,
  ADD_INF_FINITE,
  ADD_QNAN_A,
  ADD_SNAN_A,
  ADD_QNAN_B,
  ADD_SNAN_B,
  ADD_NAN_BOTH,
  ADD_CLASSES
};

uint32_t add_classes(const Format &f, uint64_t a, uint64_t b) {
  uint32_t hit = 0;
  auto mark = [&hit](int item) { hit |= 1u << item; };
  uint64_t sum = add(f, a, b);
  bool a_nan = is_nan(f, a), b_nan = is_nan(f, b);
  bool a_finite = is_finite(f, a), b_finite = is_finite(f, b);
  bool subtract = sign_of(f, a) != sign_of(f, b);
  uint64_t max_normal = make(f, 0, max_exponent(f) - 1, fraction_mask(f));
  uint64_t min_normal = make(f, 0, 1, 0);

  if (a_nan && b_nan) mark(ADD_NAN_BOTH);
  if (a_nan && !b_nan) mark(is_signaling(f, a) ? ADD_SNAN_A : ADD_QNAN_A);
  if (b_nan && !a_nan) mark(is_signaling(f, b) ? ADD_SNAN_B : ADD_QNAN_B);
  if (a_nan || b_nan) return hit;

  if (is_inf(f, a) && is_inf(f, b)) mark(subtract ? ADD_INF_MINUS_INF : ADD_INF_INF);
  if (is_inf(f, a) != is_inf(f, b)) mark(ADD_INF_FINITE);
  if (!a_finite || !b_finite) return hit;

  if (is_zero(f, a) && is_zero(f, b)) mark(subtract ? ADD_ZERO_OPPOSITE : ADD_ZERO_SAME);
  if (subtract && !is_zero(f, a) && is_zero(f, sum)) mark(ADD_CANCEL_ZERO);
  if (is_subnormal(f, a) && is_subnormal(f, b)) mark(ADD_SUBNORMAL_BOTH);
  if (is_subnormal(f, a) != is_subnormal(f, b) && !is_zero(f, a) && !is_zero(f, b))
    mark(ADD_SUBNORMAL_ONE);
  if (exponent_of(f, a) != 0 && exponent_of(f, b) != 0 && is_subnormal(f, sum))
    mark(ADD_SUBNORMAL_RESULT);
  for (uint64_t value : {a, b, sum}) {
    if ((value & ~sign_bit(f)) == min_normal) mark(ADD_MIN_NORMAL);
    if ((value & ~sign_bit(f)) == max_normal) mark(ADD_MAX_NORMAL);
  }
  if (!is_finite(f, sum)) {
    mark(ADD_OVERFLOW);
    return hit;
  }
  if (is_zero(f, a) || is_zero(f, b)) return hit;

  int64_t distance = scale(f, a) - scale(f, b);
  if (distance < 0) distance = -distance;
  if (distance > precision(f) + 1) mark(ADD_STICKY);
  if (subtract && distance <= 1 && !is_zero(f, sum)) {
    int64_t shift = std::max(scale(f, a), scale(f, b)) - scale(f, sum);
    if (shift >= precision(f) / 2) mark(distance == 0 ? ADD_MASSIVE_0 : ADD_MASSIVE_1);
  }

  uint64_t error = add_error(f, a, b, sum);
  if (!is_zero(f, error)) {
    uint64_t toward = sign_of(f, error);
    uint64_t spacing = gap(f, sum, toward);
    uint64_t twice_error = add(f, error & ~sign_bit(f), error & ~sign_bit(f));
    // The exact sum lay halfway between the result and its neighbour on the error's side.
    if (twice_error == spacing) mark(toward == sign_of(f, sum) ? ADD_TIE_DOWN : ADD_TIE_UP);
    // A power of two reached from below by rounding has a larger exponent than the exact sum.
    if (fraction_of(f, sum) == 0 && toward != sign_of(f, sum)) mark(ADD_ROUND_CARRY);
  }
  return hit;
}

// CLASSES OF MINIMUM AND MAXIMUM
enum MinMaxClass {
  MM_ZEROS,
  MM_EQUAL,
  MM_NAN_OLD,
  MM_NAN_OPERAND,
  MM_SNAN,
  MM_NAN_BOTH,
  MM_MIXED_SIGN,
  MM_BOTH_NEGATIVE,
  MM_INF,
  MM_SUBNORMAL,
  MM_CLASSES
};

uint32_t min_max_classes(const Format &f, uint64_t old, uint64_t operand) {
  uint32_t hit = 0;
  auto mark = [&hit](int item) { hit |= 1u << item; };
  bool old_nan = is_nan(f, old), operand_nan = is_nan(f, operand);
  if (old_nan && operand_nan) return 1u << MM_NAN_BOTH;
  if (old_nan) mark(MM_NAN_OLD);
  if (operand_nan) mark(MM_NAN_OPERAND);
  if ((old_nan && is_signaling(f, old)) || (operand_nan && is_signaling(f, operand))) mark(MM_SNAN);
  if (old_nan || operand_nan) return hit;
  if (is_zero(f, old) && is_zero(f, operand) && old != operand) mark(MM_ZEROS);
  if (old == operand && !is_zero(f, old)) mark(MM_EQUAL);
  if (sign_of(f, old) != sign_of(f, operand) && !is_zero(f, old) && !is_zero(f, operand))
    mark(MM_MIXED_SIGN);
  if (sign_of(f, old) && sign_of(f, operand) && old != operand) mark(MM_BOTH_NEGATIVE);
  if (is_inf(f, old) || is_inf(f, operand)) mark(MM_INF);
  if (is_subnormal(f, old) || is_subnormal(f, operand)) mark(MM_SUBNORMAL);
  return hit;
}

// RANDOM OPERANDS
uint64_t random_state = 1;

uint64_t next_random() {
  // splitmix64
  uint64_t z = (random_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

uint64_t below(uint64_t limit) { return next_random() % limit; }

std::vector<uint64_t> specials(const Format &f) {
  uint64_t top = max_exponent(f), all = fraction_mask(f), quiet = 1ull << (f.fraction - 1);
  std::vector<uint64_t> values;
  for (uint64_t sign = 0; sign < 2; sign++) {
    values.push_back(make(f, sign, 0, 0));
    values.push_back(make(f, sign, 0, 1));
    values.push_back(make(f, sign, 0, all));
    values.push_back(make(f, sign, 0, quiet));
    values.push_back(make(f, sign, 1, 0));
    values.push_back(make(f, sign, 1, 1));
    values.push_back(make(f, sign, top - 1, all));
    values.push_back(make(f, sign, top - 1, all - 1));
    values.push_back(make(f, sign, bias(f), 0));
    values.push_back(make(f, sign, bias(f), 1));
    values.push_back(make(f, sign, bias(f) - 1, all));
    values.push_back(make(f, sign, top, 0));
    values.push_back(make(f, sign, top, quiet));
    values.push_back(make(f, sign, top, quiet | 0x5));
    values.push_back(make(f, sign, top, 1));
    values.push_back(make(f, sign, top, quiet - 1));
  }
  return values;
}

uint64_t random_operand(const Format &f) {
  uint64_t sign = below(2), fraction = next_random() & fraction_mask(f);
  uint64_t top = max_exponent(f);
  switch (below(5)) {
    case 0:
      return make(f, sign, below(4), fraction);
    case 1:
      return make(f, sign, top - 1 - below(3), fraction);
    default:
      return make(f, sign, below(top + 1), fraction);
  }
}

// Operand pairs biased toward the add's corners, the first with no relation to the second
void random_pair(const Format &f, uint64_t *a, uint64_t *b) {
  static const std::vector<uint64_t> special32 = specials(BINARY32), special64 = specials(BINARY64);
  const std::vector<uint64_t> &special = (&f == &BINARY32) ? special32 : special64;
  uint64_t top = max_exponent(f), all = fraction_mask(f);
  int64_t ea;
  *a = random_operand(f);
  ea = static_cast<int64_t>(exponent_of(f, *a));
  switch (below(10)) {
    case 0:
      *b = next_random() & f.mask;
      break;
    case 1: {
      // exponent near the other operand's
      int64_t eb = ea + static_cast<int64_t>(below(7)) - 3;
      if (below(3) == 0) eb = ea + static_cast<int64_t>(below(2 * precision(f) + 9)) - precision(f) - 4;
      eb = std::max<int64_t>(0, std::min<int64_t>(eb, top - 1));
      *b = make(f, below(2), eb, next_random());
      break;
    }
    case 2: {
      // cancellation: the other operand negated and moved a little, exponent 0 or 1 away
      uint64_t nudge = next_random() & ((1ull << below(12)) - 1);
      uint64_t sign = sign_of(f, *a) ^ (below(8) != 0);
      ea = std::max<int64_t>(2, std::min<int64_t>(ea, top - 1));
      if (below(2) == 0) {
        *a = make(f, sign_of(f, *a), ea, fraction_of(f, *a));
        *b = make(f, sign, ea, fraction_of(f, *a) + nudge);
      } else {
        *a = make(f, sign_of(f, *a), ea, next_random() & ((1ull << below(12)) - 1));
        *b = make(f, sign, ea - 1, all - nudge);
      }
      break;
    }
    case 3: {
      // the other operand ends exactly at half the first's last place, or one place past it
      int64_t distance = 1 + static_cast<int64_t>(below(f.fraction));
      int64_t eb = ea - distance;
      if (eb < 1) eb = 1;
      uint64_t fraction = next_random() & all & ~((1ull << distance) - 1);
      fraction |= 1ull << (distance - 1);
      if (below(4) == 0) fraction ^= 1;
      *a = make(f, sign_of(f, *a), std::max<int64_t>(ea, 1), fraction_of(f, *a) | (below(3) == 0 ? all : 0));
      *b = make(f, below(2), eb, fraction);
      break;
    }
    case 4:
      *b = special[below(special.size())];
      break;
    case 5:
      *b = make(f, below(2), below(3), next_random());
      *a = make(f, below(2), below(3), next_random());
      break;
    case 6:
      *b = make(f, below(2), top - 1 - below(2), next_random());
      *a = make(f, below(2), top - 1 - below(2), next_random());
      break;
    default:
      *b = random_operand(f);
      break;
  }
  if (below(16) == 0) std::swap(*a, *b);
  if (below(32) == 0) *a = special[below(special.size())];
}

// DIRECTED PAIRS
std::vector<std::pair<uint64_t, uint64_t>> directed(const Format &f) {
  std::vector<std::pair<uint64_t, uint64_t>> pairs;
  uint64_t top = max_exponent(f), all = fraction_mask(f), quiet = 1ull << (f.fraction - 1);
  int p = precision(f);
  uint64_t one = make(f, 0, bias(f), 0);
  std::vector<uint64_t> values = specials(f);
  for (uint64_t x : values)
    for (uint64_t y : values) pairs.push_back({x, y});

  auto add_pair = [&pairs](uint64_t x, uint64_t y) {
    pairs.push_back({x, y});
    pairs.push_back({y, x});
  };
  // ties and carries at the last place
  add_pair(one, make(f, 0, bias(f) - p, 0));
  add_pair(make(f, 0, bias(f), 1), make(f, 0, bias(f) - p, 0));
  add_pair(one, make(f, 1, bias(f) - p - 1, 0));
  add_pair(make(f, 0, bias(f), all), make(f, 0, bias(f) - p, 0));
  add_pair(make(f, 0, bias(f), all), make(f, 0, bias(f) - p, 1));
  add_pair(make(f, 1, bias(f) + 5, all), make(f, 1, bias(f) + 5 - p, 0));
  add_pair(make(f, 0, 3, 3), make(f, 0, 1, 2));
  // cancellation
  add_pair(make(f, 0, bias(f), 0x35), make(f, 1, bias(f), 0x35));
  add_pair(make(f, 0, bias(f), 0x35), make(f, 1, bias(f), 0x34));
  add_pair(one, make(f, 1, bias(f) - 1, all));
  add_pair(make(f, 0, 2, 0), make(f, 1, 1, all));
  add_pair(make(f, 0, 1, 1), make(f, 1, 1, 0));
  add_pair(make(f, 0, 2, 0), make(f, 1, 1, 5));
  add_pair(make(f, 0, top - 1, all), make(f, 1, top - 1, all));
  add_pair(make(f, 0, 0, 7), make(f, 1, 0, 7));
  // subnormals
  add_pair(make(f, 0, 0, all), make(f, 0, 0, 1));
  add_pair(make(f, 0, 0, all), make(f, 0, 0, all));
  add_pair(make(f, 1, 0, quiet), make(f, 0, 0, 3));
  add_pair(make(f, 0, 1, 0), make(f, 1, 0, 1));
  // only the sticky bit of the smaller operand remains
  add_pair(one, make(f, 0, bias(f) - p - 2, 0));
  add_pair(one, make(f, 1, bias(f) - p - 2, all));
  add_pair(one, make(f, 0, 0, 1));
  add_pair(make(f, 1, top - 1, 0), make(f, 0, 1, 0));
  // overflow and its edge
  add_pair(make(f, 0, top - 1, all), make(f, 0, top - 1 - p, 0));
  add_pair(make(f, 0, top - 1, all), make(f, 0, top - 1 - p, all));
  add_pair(make(f, 1, top - 1, all), make(f, 1, top - 1, 0));
  add_pair(make(f, 0, top - 1, 0), make(f, 0, top - 1, 0));
  return pairs;
}

const std::vector<std::pair<uint64_t, uint64_t>> &directed_of(const Format &f) {
  static const std::vector<std::pair<uint64_t, uint64_t>> pairs32 = directed(BINARY32),
                                                           pairs64 = directed(BINARY64);
  return (&f == &BINARY32) ? pairs32 : pairs64;
}

}  // namespace

// DPI FUNCTIONS
extern "C" {

// Refuses a host whose float environment would change the reference values.
int fpu_model_init(int seed) {
  random_state = static_cast<uint64_t>(seed) * 0x2545F4914F6CDD1Dull + 1;
  if (std::fegetround() != FE_TONEAREST) {
    std::printf("FAIL model: rounding mode is not round to nearest\n");
    return 0;
  }
  volatile float tiny32 = FLT_MIN;
  volatile double tiny64 = DBL_MIN;
  volatile float half32 = tiny32 * 0.5f;
  volatile double half64 = tiny64 * 0.5;
  volatile float sum32 = half32 + half32;
  if (half32 == 0.0f || half64 == 0.0 || sum32 != tiny32 ||
      from_float(half32) != 0x00400000ull) {
    std::printf("FAIL model: subnormals are flushed to zero\n");
    return 0;
  }
  volatile float third = 1.0f / 3.0f;
  if (from_float(third) != 0x3EAAAAABull) {
    std::printf("FAIL model: binary32 division does not round to binary32\n");
    return 0;
  }
  return 1;
}

uint64_t fpu_add(uint64_t a, uint64_t b, int is_double) {
  const Format &f = format_of(is_double);
  return add(f, a & f.mask, b & f.mask);
}

uint64_t fpu_min(uint64_t a, uint64_t b, int is_double) {
  const Format &f = format_of(is_double);
  return min_max(f, a & f.mask, b & f.mask, false);
}

uint64_t fpu_max(uint64_t a, uint64_t b, int is_double) {
  const Format &f = format_of(is_double);
  return min_max(f, a & f.mask, b & f.mask, true);
}

int fpu_add_classes(uint64_t a, uint64_t b, int is_double) {
  const Format &f = format_of(is_double);
  return static_cast<int>(add_classes(f, a & f.mask, b & f.mask));
}

int fpu_min_max_classes(uint64_t old, uint64_t operand, int is_double) {
  const Format &f = format_of(is_double);
  return static_cast<int>(min_max_classes(f, old & f.mask, operand & f.mask));
}

void fpu_random_pair(int is_double, uint64_t *a, uint64_t *b) {
  random_pair(format_of(is_double), a, b);
}

uint64_t fpu_random_bits() { return next_random(); }

int fpu_directed_count(int is_double) {
  return static_cast<int>(directed_of(format_of(is_double)).size());
}

void fpu_directed_pair(int index, int is_double, uint64_t *a, uint64_t *b) {
  const auto &pairs = directed_of(format_of(is_double));
  *a = pairs[index].first;
  *b = pairs[index].second;
}
}
