// Greta-SC instruction-level SIMT reference model
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <set>
#include <string>
#include <vector>

namespace gsc {

struct ModelConfig {
  unsigned num_slices = 4, warps_per_slice = 32;
  bool merge_en = true, loadsplit_en = true, precise = true;
  bool trace_pcs = false;  // fills CtaResult::warp_pcs
};

struct CtaDesc {
  uint32_t entry_pc = 0, cta_id = 0, threads = 0, regs = 0, smem_bytes = 0, gang_size = 1,
           param_addr = 0;
  bool invalidate = false;
};

enum class Status : uint8_t { Ok = 0, Fault = 1, Killed = 2, LaunchError = 3, Aborted = 4 };

// cls holds an err_class_e value and thread the index in the CTA of the lane
// named. warp is the narrow warp within the CTA that the record names (the
// group's member 0 for a joined gang) and lane is numbered within that group.
struct ErrorRecord {
  uint8_t cls = 0;
  uint32_t thread = 0;
  uint32_t pc = 0;
  uint32_t addr = 0;
  uint8_t resp = 0;
  uint32_t warp = 0;
  uint8_t lane = 0;
  uint8_t syndrome = 0;
};

// Launch reason bits of a LAUNCH record's syndrome
constexpr uint8_t kLaunchThreads = 1u << 0;
constexpr uint8_t kLaunchRegs = 1u << 1;
constexpr uint8_t kLaunchGang = 1u << 2;
constexpr uint8_t kLaunchSmem = 1u << 3;
constexpr uint8_t kLaunchFit = 1u << 4;

struct CtaResult {
  uint32_t cta_id;
  Status status;
  bool has_error;
  ErrorRecord first_error;
  std::vector<ErrorRecord> halts;  // the record of every halting group, in the model's order
  std::vector<std::array<uint32_t, 64>> regs;
  std::vector<uint64_t> retired;
  std::vector<uint8_t> halted;
  uint64_t load_splits = 0;  // ganged loads that split by the L1 residency of their lines
  std::vector<std::set<uint32_t>> warp_pcs;  // PCs each narrow warp retired, with trace_pcs
};

class Memory {
 public:
  uint32_t read32(uint32_t addr) const;
  void write32(uint32_t addr, uint32_t value);
  void load(uint32_t addr, const std::vector<uint32_t>& words);
  void load64(uint32_t addr, const std::vector<uint64_t>& instrs);
  const std::map<uint32_t, uint32_t>& words() const;

 private:
  std::map<uint32_t, uint32_t> words_;
};

// A double-bit error planted in one CTA. A register error sits in one
// thread's lane from the moment that thread retires after_pc until the
// register is written again. A shared error sits in one word from placement
// until a store writes the word.
struct Poison {
  uint32_t cta_id;
  bool shared;
  uint32_t thread;
  unsigned reg;
  uint32_t after_pc;
  uint32_t smem_addr;
};

// A double-bit error that the LSU finds on the way of one global access: in
// the target row of a load (TARGET_UNCORRECTED) or in the write data of a
// store (WDATA_UNCORRECTED). It hits the occurrence-th issue (from 0) of the
// instruction at pc by the group that holds thread. The access retires, writes
// nothing and the CTA is killed. The record's RAM location and syndrome come
// from the testbench.
struct LsuError {
  uint32_t cta_id = 0;
  uint8_t cls = 0;
  uint32_t pc = 0;
  uint32_t thread = 0;
  unsigned occurrence = 0;
};

struct ErrorRegion {
  uint32_t base, size;
  uint8_t resp;
  bool on_read, on_write, on_fetch;
};

class Model {
 public:
  explicit Model(const ModelConfig& config);
  Memory& memory();
  void add_error_region(const ErrorRegion& region);
  void add_poison(const Poison& poison);
  void add_lsu_error(const LsuError& error);
  CtaResult run_cta(const CtaDesc& desc);

  // Why the last run ended Aborted (a register past the count or the step limit)
  const std::string& diagnostic() const { return diagnostic_; }

 private:
  ModelConfig config_;
  Memory memory_;
  std::vector<ErrorRegion> regions_;
  std::vector<Poison> poisons_;
  std::vector<LsuError> lsu_errors_;
  std::string diagnostic_;
};

}  // namespace gsc
