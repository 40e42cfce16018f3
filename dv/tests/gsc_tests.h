// Top-level tests of gsc_core
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gsc_bench.h"

namespace gsc {

struct SimOptions {
  std::string test;
  uint64_t seed = 1;
  bool reduced = false;
  std::string cases_dir;
  bool verbose = false;
  bool trace = false;
};

// A test name is a registered name or case:KERNEL with optional @ variants,
// for example case:int_alu@gang=4@l2=wbp
bool test_exists(const std::string& test, const SimOptions& options);
bool test_random_init(const std::string& test);
std::vector<std::string> test_names(const SimOptions& options);

// Prints PASS or FAIL and returns the exit code
int run_test(Bench& bench, const SimOptions& options);

}  // namespace gsc
