// Runs a kernel case file through the model and prints the outcome
#include <cstdio>
#include <cstring>
#include <fstream>
#include <sstream>

#include "../asm/gsc_asm.h"
#include "gsc_case.h"
#include "gsc_model.h"

namespace {

const char* status_name(gsc::Status status) {
  static const char* const names[] = {"ok", "fault", "killed", "launch-error", "aborted"};
  return names[int(status)];
}

}  // namespace

int main(int argc, char** argv) {
  bool show_regs = false, show_memory = false;
  const char* path = nullptr;
  for (int i = 1; i < argc; i++) {
    if (!std::strcmp(argv[i], "-r")) show_regs = true;
    else if (!std::strcmp(argv[i], "-m")) show_memory = true;
    else path = argv[i];
  }
  if (!path) {
    std::fprintf(stderr, "usage: gsc_run [-r] [-m] case.s\n");
    return 2;
  }

  std::ifstream file(path);
  std::stringstream text;
  text << file.rdbuf();
  std::string source = text.str();
  gsc::CaseHeader header;
  std::string error = gsc::parse_case_header(source, header);
  if (!error.empty()) {
    std::fprintf(stderr, "%s: %s\n", path, error.c_str());
    return 1;
  }
  gsc::AsmResult code = gsc::assemble(source, gsc::kCaseCodeBase);
  if (!code.ok) {
    std::fprintf(stderr, "%s: %s\n", path, code.error.c_str());
    return 1;
  }

  int failures = 0;
  for (bool merge : header.merge) {
    gsc::ModelConfig config;
    config.merge_en = merge;
    gsc::Model model(config);
    model.memory().load64(gsc::kCaseCodeBase, code.code);
    for (const gsc::ErrorRegion& region : header.errors) model.add_error_region(region);
    for (unsigned cta = 0; cta < header.ctas; cta++) {
      gsc::CtaResult result = model.run_cta(gsc::case_desc(header, cta));
      uint64_t retired = 0;
      for (uint64_t count : result.retired) retired += count;
      std::printf("merge=%d cta=%u status=%s retired=%llu", merge, cta, status_name(result.status),
                  static_cast<unsigned long long>(retired));
      if (result.has_error)
        std::printf(" error cls=%u thread=%u warp=%u lane=%u syndrome=0x%x pc=0x%x addr=0x%x resp=%u",
                    result.first_error.cls, result.first_error.thread, result.first_error.warp,
                    result.first_error.lane, result.first_error.syndrome, result.first_error.pc,
                    result.first_error.addr, result.first_error.resp);
      if (!model.diagnostic().empty()) std::printf(" (%s)", model.diagnostic().c_str());
      std::printf("\n");
      if (result.status != header.expect) failures++;
      if (show_regs)
        for (size_t t = 0; t < result.regs.size(); t++) {
          std::printf("  t%-4zu ret=%-6llu%s", t, static_cast<unsigned long long>(result.retired[t]),
                      result.halted[t] ? " H" : "  ");
          for (unsigned r = 0; r < header.regs && r < 64; r++)
            std::printf(" %08x", result.regs[t][r]);
          std::printf("\n");
        }
    }
    if (show_memory)
      for (const auto& [addr, value] : model.memory().words())
        if (addr >= gsc::kCaseParamBase) std::printf("  [%08x] %08x\n", addr, value);
  }
  return failures ? 1 : 0;
}
