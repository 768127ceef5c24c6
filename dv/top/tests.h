#pragma once

#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

namespace tb {

struct TestInfo {
  std::function<void(Bench&)> body;
  bool pending = false;  // exercises a unit that is specified but not built
  u64 watchdog = 200000;
};

std::map<std::string, TestInfo>& test_registry();

struct TestRegistration {
  TestRegistration(const char* name, std::function<void(Bench&)> body, bool pending = false, u64 watchdog = 200000) {
    test_registry()[name] = {body, pending, watchdog};
  }
};

// Addresses used by the tests
u64 granule_on(int slice, int region, int index = 0);  // index-th granule of region owned by slice
u64 region_base(int region);
u64 region_number(int region);
u64 granule_in(u64 region, int slice, int index);
std::vector<u64> conflict_regions(int set, int count);  // regions of one directory set and slice

// Steps shared by the test files
void start(Bench& b);  // through initialisation, with the snoop answer bound set
void issue(Bench& b, int slice, int op, u64 granule);
bool settle(Bench& b, int limit = 5000);
void on_message(Bench& b, u64 granule, int op, std::function<void()> action);

}  // namespace tb
