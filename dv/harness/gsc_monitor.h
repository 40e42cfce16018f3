// Retirement, register-write and gang invariants, and the per-thread shadow state
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "gsc_ports.h"

namespace gsc {

struct ThreadTrace {
  std::array<uint32_t, 64> regs{};
  uint64_t retired = 0;
  uint32_t last_pc = 0;
  uint64_t exit_cycle = 0;
  bool started = false;
  bool exited = false;
};

struct CtaTrace {
  uint32_t cta_id = 0;
  unsigned cta_slot = 0;
  uint32_t entry_pc = 0;
  uint32_t threads = 0;
  std::vector<ThreadTrace> thread;
  std::array<unsigned, kMaxSlices> warps_per_slice{};
  std::map<unsigned, unsigned> tid_base;  // warp_t to thread index of lane 0
  unsigned warps = 0;
  unsigned smem_base = 0;  // first 1 KB granule
  uint64_t first_init = 0;
  bool reported = false;
};

struct WarpSlot {
  bool valid = false;
  uint32_t cta_id = 0;
  unsigned cta_slot = 0;
  unsigned tid_base = 0;
  unsigned live = 0;
  unsigned gang = 0;
  unsigned row_base = 0;
  unsigned row_count = 0;
};

class Monitor {
 public:
  using CodeFetch = std::function<uint64_t(uint32_t pc)>;

  Monitor(unsigned num_slices, CodeFetch fetch) : num_slices_(num_slices), fetch_(std::move(fetch)) {}

  void warp_init(const WarpInit& init, const CtaInfo& info, uint64_t cycle);
  void issue(unsigned slice, const Issue& issue, uint64_t cycle);
  void reg_write(unsigned slice, unsigned bank, const RegWrite& write, uint64_t cycle);
  void end_cycle(uint64_t cycle);
  void cta_reported(uint32_t cta_id);
  void reset();
  void clear_traces() {
    reset();
    ctas_.clear();
    for (auto& count : max_resident_) count = 0;
  }
  bool verbose = false;
  bool check_write_cta = false;  // a write's CTA slot must be that of the row's warp

  const CtaTrace* trace(uint32_t cta_id) const;
  const std::map<uint32_t, CtaTrace>& traces() const { return ctas_; }
  const WarpSlot& warp(unsigned slice, unsigned slot) const { return slots_[slice][slot]; }

  // Resident narrow warps per slice, counted from placement to report
  unsigned resident(unsigned slice) const { return resident_[slice]; }
  unsigned max_resident(unsigned slice) const { return max_resident_[slice]; }
  uint64_t slice_issues() const { return slice_issues_; }
  uint64_t lane_issues() const { return lane_issues_; }
  uint64_t last_issue_cycle() const { return last_issue_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  void error(uint64_t cycle, const std::string& text);

  unsigned num_slices_;
  CodeFetch fetch_;
  std::map<uint32_t, CtaTrace> ctas_;
  std::array<std::array<WarpSlot, kMaxSlots>, kMaxSlices> slots_{};
  std::array<Issue, kMaxSlices> cycle_issue_{};
  std::array<unsigned, kMaxSlices> resident_{};
  std::array<unsigned, kMaxSlices> max_resident_{};
  uint64_t slice_issues_ = 0;
  uint64_t lane_issues_ = 0;
  uint64_t last_issue_ = 0;
  unsigned wrong_cta_writes_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace gsc
