// gsc_sim: runs one top-level test of gsc_core
#include <verilated.h>

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <string>

#include "Vgsc_tb_top.h"
#include "gsc_bench.h"
#include "gsc_tests.h"

#ifndef GSC_CASES_DIR
#define GSC_CASES_DIR "dv/tests/cases"
#endif

namespace {

void usage() {
  std::printf("usage: gsc_sim --test NAME [--seed N] [--reduced] [--cases DIR] [--verbose] [--trace] [--list] [--rams]\n");
}

}  // namespace

int main(int argc, char** argv) {
  gsc::SimOptions options;
  options.cases_dir = GSC_CASES_DIR;
  bool list = false;
  bool rams = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg == "--test" && i + 1 < argc) options.test = argv[++i];
    else if (arg == "--seed" && i + 1 < argc) options.seed = std::strtoull(argv[++i], nullptr, 0);
    else if (arg == "--cases" && i + 1 < argc) options.cases_dir = argv[++i];
    else if (arg == "--reduced") options.reduced = true;
    else if (arg == "--verbose") options.verbose = true;
    else if (arg == "--trace") options.trace = true;
    else if (arg == "--list") list = true;
    else if (arg == "--rams") rams = true;
    else if (arg.rfind("+", 0) == 0) continue;
    else {
      usage();
      return 2;
    }
  }
  if (list) {
    for (const auto& name : gsc::test_names(options)) std::printf("%s\n", name.c_str());
    return 0;
  }
  if (rams && options.test.empty()) options.test = "launch_error";
  if (options.test.empty()) {
    usage();
    return 2;
  }
  if (!gsc::test_exists(options.test, options)) {
    std::printf("FAIL %s: no such test or kernel\n", options.test.c_str());
    return 1;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->randSeed(static_cast<int>(options.seed & 0x7fffffff));
  context->randReset(gsc::test_random_init(options.test) ? 2 : 0);

  // A failed assertion is reported as a test failure instead of ending the run
  context->fatalOnError(false);

  std::unique_ptr<Vgsc_tb_top> top;
  gsc::Bench* bench_seen = nullptr;
  bool design_error = false;
  gsc::Bench::Driver driver;
  // From a random start the core's internal reset reaches its flops only at
  // a clock edge in reset, so an assertion at the first edges would check
  // random state. The assertions stay off for the first two edges in reset,
  // the same settle the harness gives the ports, or until an edge out of it.
  constexpr unsigned kSettleEdges = 2;
  unsigned reset_edges = 0;
  bool asserting = false;
  context->assertOn(false);
  driver.tick = [&] {
    if (!asserting && (top->rst_ni || reset_edges >= kSettleEdges)) {
      context->assertOn(true);
      asserting = true;
    }
    reset_edges += !top->rst_ni;
    top->clk = 1;
    top->eval();
    context->timeInc(1);
    top->clk = 0;
    top->eval();
    context->timeInc(1);
    if (context->gotError() && !design_error && bench_seen) {
      design_error = true;
      bench_seen->error("an assertion or $error fired in the design (see the messages above)");
    }
  };
  // rst_ni moves in a time step of its own, between the low phase and the
  // next edge, so its fall is seen before any edge
  driver.set_reset_n = [&](bool value) {
    top->rst_ni = value;
    top->eval();
    context->timeInc(1);
  };

  int code = 1;
  try {
    gsc::Bench bench(options.seed, driver);
    bench_seen = &bench;
    bench.l2.config().trace = options.trace;
    bench.monitor.verbose = options.trace;
    top = std::make_unique<Vgsc_tb_top>(context.get(), "gsc_tb_top");
    // rst_ni starts high and falls before the first clock edge, because the
    // flops reset on that falling edge. Low from time 0 it has no edge, and a
    // random initial state would survive into reset.
    top->clk = 0;
    top->rst_ni = 1;
    top->eval();
    context->timeInc(1);
    if (!bench.initialized()) {
      std::printf("FAIL %s: the testbench never called gsc_tb_init\n", options.test.c_str());
      return 1;
    }
    if (options.reduced != (bench.num_slices() == 2)) {
      std::printf("FAIL %s: --reduced %s but the model was built with %u slices\n", options.test.c_str(),
                  options.reduced ? "given" : "not given", bench.num_slices());
      return 1;
    }
    if (rams) {
      for (const auto& ram : gsc::ram_instances()) std::printf("%s %d x %d\n", ram.path.c_str(), ram.depth, ram.width);
      return 0;
    }
    code = gsc::run_test(bench, options);
    top->final();
  } catch (const std::exception& error) {
    std::printf("FAIL %s seed %llu: %s\n", options.test.c_str(), static_cast<unsigned long long>(options.seed),
                error.what());
    code = 1;
  }
  return code;
}
