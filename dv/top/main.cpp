#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tests.h"

namespace tb {
#ifdef TB_RTL
std::unique_ptr<Dut> make_rtl_dut(int argc, char** argv);
#else
std::unique_ptr<Dut> make_loop_agent();
extern int loop_fault;
#endif
}  // namespace tb

using namespace tb;

static const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = strlen(name);
  for (int index = 1; index < argc; index++)
    if (!strncmp(argv[index], name, length)) return argv[index] + length;
  return nullptr;
}

int main(int argc, char** argv) {
  if (plusarg(argc, argv, "+list")) {
    for (const auto& [name, info] : test_registry()) printf("%s%s\n", name.c_str(), info.pending ? " pending" : "");
    return 0;
  }
  const char* name = plusarg(argc, argv, "+test=");
  if (!name || !test_registry().count(name)) {
    fprintf(stderr, "usage: %s +test=NAME [+seed=N] [+verbose] | +list\n", argv[0]);
    return 2;
  }
  const char* seed_text = plusarg(argc, argv, "+seed=");

  Env env;
  env.test = name;
  env.rng.seed(seed_text ? strtoull(seed_text, nullptr, 0) : 1);
  env.verbose = plusarg(argc, argv, "+verbose") != nullptr;

#ifdef TB_RTL
  auto dut = make_rtl_dut(argc, argv);
#else
  if (const char* fault = plusarg(argc, argv, "+loop_fault=")) loop_fault = atoi(fault);
  auto dut = make_loop_agent();
#endif
  const TestInfo& info = test_registry()[name];
  Bench bench(env, *dut);
  bench.watchdog = info.watchdog;
  if (const char* edges = plusarg(argc, argv, "+assert_after_reset=")) {
    bench.assert_from_reset = atoi(edges);
    dut->assertions(false);
  }
  bench.reset();
  info.body(bench);
  if (env.cycle > bench.watchdog) env.errors++;

  bool pass = env.errors == 0;
  printf("%s %s seed %s (%s, %llu cycles, %d errors)\n", pass ? "PASS" : "FAIL", name, seed_text ? seed_text : "1",
         dut->name(), (unsigned long long)env.cycle, env.errors);
  return pass ? 0 : 1;
}
