// Kernel case files: header fields and the standard launch setup
#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "gsc_model.h"

namespace gsc {

constexpr uint32_t kCaseCodeBase = 0x00001000u;
constexpr uint32_t kCaseParamBase = 0x00100000u;
constexpr uint32_t kCaseParamStride = 0x00010000u;

struct CaseHeader {
  unsigned threads = 0, regs = 0, gang = 1, smem = 0, ctas = 1;
  std::vector<bool> merge{true};  // one run per policy listed
  std::vector<bool> loadsplit{true};
  bool lsplit_count = false;      // PERF_LSPLITS checked against the model
  Status expect = Status::Ok;
  std::vector<ErrorRegion> errors;
  std::string perf;
};

// Parses the first line of a case file; returns an empty string or an error
std::string parse_case_header(const std::string& source, CaseHeader& header);

CtaDesc case_desc(const CaseHeader& header, unsigned cta);

}  // namespace gsc
