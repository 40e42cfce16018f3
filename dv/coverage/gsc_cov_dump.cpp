// Coverage counts of one simulation go to GSC_COV_DIR, one file per process
#include <verilated.h>
#include <verilated_cov.h>

#include <chrono>
#include <cstdlib>
#include <string>
#include <unistd.h>

// The generated main of a --binary build writes the counts again after the
// final blocks, so we point the context's own file name here as well, or it
// would leave coverage.dat in the working folder.
extern "C" void gsc_cov_write() {
  const char* dir = std::getenv("GSC_COV_DIR");
  if (!dir || !*dir) return;
  VerilatedContext* context = Verilated::threadContextp();
  const long long now = std::chrono::steady_clock::now().time_since_epoch().count();
  // Process numbers wrap within a long run, so the time goes into the name too
  context->coverageFilename(std::string(dir) + "/" + std::to_string(getpid()) + "_" +
                            std::to_string(now) + ".dat");
  context->coveragep()->write(context->coverageFilename().c_str());
}
