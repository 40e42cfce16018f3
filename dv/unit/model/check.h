// Pass and fail counting for the model self-tests
#pragma once

#include <cstdio>
#include <string>

namespace check {

inline int passed = 0;
inline int failed = 0;

inline void expect(bool ok, const std::string& what) {
  if (ok) {
    passed++;
  } else {
    failed++;
    if (failed <= 50) std::printf("FAIL %s\n", what.c_str());
  }
}

inline std::string hex(unsigned long long value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", value);
  return buffer;
}

}  // namespace check

void test_assembler();
void test_model();
void test_cases(const std::string& directory);
void test_random_divergence();
