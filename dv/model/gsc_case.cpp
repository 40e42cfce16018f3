#include "gsc_case.h"

#include <sstream>

namespace gsc {

namespace {

bool to_number(const std::string& text, uint64_t& value) {
  try {
    size_t used = 0;
    value = std::stoull(text, &used, 0);
    return used == text.size();
  } catch (...) {
    return false;
  }
}

}  // namespace

std::string parse_case_header(const std::string& source, CaseHeader& header) {
  std::string first = source.substr(0, source.find('\n'));
  if (first.empty() || first[0] != '#') return "first line is not a header";
  std::istringstream fields(first.substr(1));
  std::string field;
  bool seen_threads = false, seen_regs = false;
  while (fields >> field) {
    size_t equals = field.find('=');
    if (equals == std::string::npos) return "bad header field '" + field + "'";
    std::string key = field.substr(0, equals), value = field.substr(equals + 1);
    uint64_t number = 0;

    if (key == "merge") {
      if (value == "1") header.merge = {true};
      else if (value == "0") header.merge = {false};
      else if (value == "both") header.merge = {true, false};
      else return "bad merge value '" + value + "'";
    } else if (key == "lsplit") {
      header.lsplit_count = true;
      if (value == "1") header.loadsplit = {true};
      else if (value == "0") header.loadsplit = {false};
      else if (value == "both") header.loadsplit = {true, false};
      else return "bad lsplit value '" + value + "'";
    } else if (key == "expect") {
      if (value == "ok") header.expect = Status::Ok;
      else if (value == "fault") header.expect = Status::Fault;
      else if (value == "killed") header.expect = Status::Killed;
      else return "bad expect value '" + value + "'";
    } else if (key == "perf") {
      header.perf = value;
    } else if (key == "error") {
      std::vector<std::string> parts;
      std::istringstream items(value);
      std::string item;
      while (std::getline(items, item, ':')) parts.push_back(item);
      uint64_t base, size, resp;
      if (parts.size() != 4 || !to_number(parts[0], base) || !to_number(parts[1], size) ||
          !to_number(parts[2], resp))
        return "bad error region '" + value + "'";
      ErrorRegion region{uint32_t(base), uint32_t(size), uint8_t(resp), false, false, false};
      for (char flag : parts[3]) {
        if (flag == 'r') region.on_read = true;
        else if (flag == 'w') region.on_write = true;
        else if (flag == 'f') region.on_fetch = true;
        else return "bad error region flags '" + parts[3] + "'";
      }
      header.errors.push_back(region);
    } else {
      if (!to_number(value, number)) return "bad number in '" + field + "'";
      if (key == "threads") header.threads = unsigned(number), seen_threads = true;
      else if (key == "regs") header.regs = unsigned(number), seen_regs = true;
      else if (key == "gang") header.gang = unsigned(number);
      else if (key == "smem") header.smem = unsigned(number);
      else if (key == "ctas") header.ctas = unsigned(number);
      else return "unknown header field '" + key + "'";
    }
  }
  if (!seen_threads || !seen_regs) return "header needs threads and regs";
  return "";
}

CtaDesc case_desc(const CaseHeader& header, unsigned cta) {
  CtaDesc desc;
  desc.entry_pc = kCaseCodeBase;
  desc.cta_id = cta;
  desc.threads = header.threads;
  desc.regs = header.regs;
  desc.smem_bytes = header.smem;
  desc.gang_size = header.gang;
  desc.param_addr = kCaseParamBase + cta * kCaseParamStride;
  return desc;
}

}  // namespace gsc
