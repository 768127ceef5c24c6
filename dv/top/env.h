#pragma once

#include <cstdarg>
#include <cstdio>
#include <random>
#include <string>

#include "flits.h"

namespace tb {

class Rng {
 public:
  explicit Rng(u64 seed = 1) : engine_(seed) {}
  void seed(u64 seed) { engine_.seed(seed); }
  u64 next() { return engine_(); }
  int range(int lo, int hi) { return lo + int(next() % u64(hi - lo + 1)); }  // inclusive
  bool chance(double probability) { return probability > 0 && double(next() % 1000000) < probability * 1e6; }

 private:
  std::mt19937_64 engine_;
};

// Shared context of one run: clock, random source and the error log.
struct Env {
  u64 cycle = 0;  // harness cycle, counted from the start of the run
  Rng rng;
  int errors = 0;
  int max_errors = 20;
  bool verbose = false;
  std::string test;

  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void note(const char* format, ...) __attribute__((format(printf, 2, 3)));
};

}  // namespace tb
