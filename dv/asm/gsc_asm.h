// Greta-SC assembler and disassembler
#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

namespace gsc {

struct AsmResult {
  bool ok;
  std::string error;
  std::vector<uint64_t> code;
  std::map<std::string, uint32_t> labels;
};

AsmResult assemble(const std::string& source, uint32_t base_pc);
std::string disassemble(uint64_t instr, uint32_t pc);

}  // namespace gsc
