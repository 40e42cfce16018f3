#include <cstdio>
#include <string>

#include "check.h"

int main(int argc, char** argv) {
  std::string cases = argc > 1 ? argv[1] : "dv/tests/cases";
  test_assembler();
  test_model();
  test_random_divergence();
  test_cases(cases);
  std::printf("%d passed, %d failed\n", check::passed, check::failed);
  return check::failed ? 1 : 0;
}
