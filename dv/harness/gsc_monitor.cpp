#include "gsc_monitor.h"

#include <cstdio>

#include "gsc_bits.h"

namespace gsc {

namespace {

constexpr unsigned kOpBra = 0x60;
constexpr unsigned kOpExit = 0x62;

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

unsigned opcode_of(uint64_t instr) { return static_cast<unsigned>((instr >> 56) & 0x7f); }

uint32_t branch_target(uint32_t pc, uint64_t instr) {
  int16_t offset = static_cast<int16_t>((instr >> 16) & 0xffff);
  return pc + static_cast<uint32_t>(8 * static_cast<int32_t>(offset));
}

}  // namespace

void Monitor::error(uint64_t cycle, const std::string& text) {
  if (errors_.size() < 50) errors_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void Monitor::warp_init(const WarpInit& init, const CtaInfo& info, uint64_t cycle) {
  unsigned slice = init.warp >> 5;
  unsigned slot = init.warp & 31;
  if (slice >= num_slices_) {
    error(cycle, "warp placed in slice " + std::to_string(slice) + " of a " + std::to_string(num_slices_) +
                     "-slice build");
    return;
  }
  if (!info.valid) error(cycle, "warp placed for CTA slot " + std::to_string(init.cta) + " whose cta_info is not valid");

  CtaTrace& cta = ctas_[info.cta_id];
  if (cta.warps == 0) {
    cta.cta_id = info.cta_id;
    cta.cta_slot = init.cta;
    cta.entry_pc = init.pc;
    cta.threads = info.threads;
    cta.thread.assign(info.threads, ThreadTrace{});
    cta.first_init = cycle;
    cta.smem_base = info.smem_base;
  } else if (cta.reported) {
    error(cycle, "warp placed for CTA " + std::to_string(info.cta_id) + " after its completion report");
  }
  if (init.pc != cta.entry_pc) error(cycle, "warp of CTA " + std::to_string(info.cta_id) + " starts at " +
                                                hex(init.pc) + ", not the entry " + hex(cta.entry_pc));
  if (init.tid_base % kLanes) error(cycle, "tid_base " + std::to_string(init.tid_base) + " is not a multiple of 8");
  for (unsigned lane = 0; lane < kLanes; lane++) {
    bool should_live = init.tid_base + lane < cta.threads;
    if (((init.live >> lane) & 1u) != static_cast<unsigned>(should_live))
      error(cycle, "warp at tid_base " + std::to_string(init.tid_base) + " of CTA " + std::to_string(info.cta_id) +
                       " has live mask " + hex(init.live) + " for " + std::to_string(cta.threads) + " threads");
  }

  if (verbose)
    std::printf("%8llu warp_init slice %u slot %u CTA %u (slot %u) tid_base %u live 0x%x rows %u+%u\n",
                static_cast<unsigned long long>(cycle), slice, slot, info.cta_id, init.cta, init.tid_base, init.live,
                init.row_base, init.row_count);
  WarpSlot& entry = slots_[slice][slot];
  if (entry.valid) resident_[slice]--;  // previous CTA freed before its report was taken
  entry.valid = true;
  entry.cta_id = info.cta_id;
  entry.cta_slot = init.cta;
  entry.tid_base = init.tid_base;
  entry.live = init.live;
  entry.gang = init.gang;
  entry.row_base = init.row_base;
  entry.row_count = init.row_count;
  cta.tid_base[init.warp] = init.tid_base;
  cta.warps++;
  cta.warps_per_slice[slice]++;
  resident_[slice]++;
  if (resident_[slice] > max_resident_[slice]) max_resident_[slice] = resident_[slice];
}

void Monitor::issue(unsigned slice, const Issue& issue, uint64_t cycle) {
  cycle_issue_[slice] = issue;
  if (!issue.valid) return;
  slice_issues_++;
  lane_issues_ += popcount8(issue.mask);
  if (verbose)
    std::printf("%8llu issue slice %u slot %u pc 0x%x mask 0x%x op 0x%x group 0x%x\n",
                static_cast<unsigned long long>(cycle), slice, issue.slot, issue.pc, issue.mask, issue.op, issue.group);
  last_issue_ = cycle;

  const WarpSlot& entry = slots_[slice][issue.slot];
  if (!entry.valid) {
    error(cycle, "issue at " + hex(issue.pc) + " for slot " + std::to_string(issue.slot) + " of slice " +
                     std::to_string(slice) + ", which holds no warp");
    return;
  }
  if (issue.mask & ~entry.live) error(cycle, "issue mask " + hex(issue.mask) + " outside live lanes " + hex(entry.live));
  if (issue.invalid) error(cycle, "invalid instruction issued at " + hex(issue.pc));

  uint64_t instr = fetch_(issue.pc);
  if (opcode_of(instr) != issue.op)
    error(cycle, "issued opcode " + hex(issue.op) + " at " + hex(issue.pc) + ", memory holds " + hex(opcode_of(instr)));

  CtaTrace& cta = ctas_[entry.cta_id];
  for (unsigned lane = 0; lane < kLanes; lane++) {
    if (!((issue.mask >> lane) & 1u)) continue;
    unsigned tid = entry.tid_base + lane;
    if (tid >= cta.thread.size()) continue;
    ThreadTrace& thread = cta.thread[tid];
    std::string who = "thread " + std::to_string(tid) + " of CTA " + std::to_string(entry.cta_id);
    if (thread.exited) {
      error(cycle, who + " issued " + hex(issue.pc) + " after its exit");
      continue;
    }
    if (!thread.started) {
      if (issue.pc != cta.entry_pc) error(cycle, who + " first issued " + hex(issue.pc) + ", not the entry PC");
    } else {
      uint64_t last = fetch_(thread.last_pc);
      bool next = issue.pc == thread.last_pc + 8;
      bool taken = opcode_of(last) == kOpBra && issue.pc == branch_target(thread.last_pc, last);
      if (!next && !taken)
        error(cycle, who + " issued " + hex(issue.pc) + " after " + hex(thread.last_pc) + ", off its path");
    }
    thread.started = true;
    thread.last_pc = issue.pc;
    thread.retired++;
    if (issue.op == kOpExit) {
      thread.exited = true;
      thread.exit_cycle = cycle;
    }
  }
}

void Monitor::reg_write(unsigned slice, unsigned bank, const RegWrite& write, uint64_t cycle) {
  if (!write.valid) return;
  if ((write.rd + write.slot) % kBanks != bank)
    error(cycle, "r" + std::to_string(write.rd) + " of slot " + std::to_string(write.slot) + " written in bank " +
                     std::to_string(bank));
  const WarpSlot& entry = slots_[slice][write.slot];
  if (!entry.valid) {
    error(cycle, "register write to slot " + std::to_string(write.slot) + " of slice " + std::to_string(slice) +
                     ", which holds no warp");
    return;
  }
  if (check_write_cta && write.cta != entry.cta_slot && wrong_cta_writes_++ < 2)
    error(cycle, "r" + std::to_string(write.rd) + " of slot " + std::to_string(write.slot) + " of slice " +
                     std::to_string(slice) + " written by CTA slot " + std::to_string(write.cta) +
                     ", the row belongs to CTA slot " + std::to_string(entry.cta_slot));
  CtaTrace& cta = ctas_[entry.cta_id];
  if (verbose)
    std::printf("%8llu write slice %u bank %u slot %u r%u mask 0x%x lane0 0x%x\n",
                static_cast<unsigned long long>(cycle), slice, bank, write.slot, write.rd, write.mask, write.data[0]);
  for (unsigned lane = 0; lane < kLanes; lane++) {
    if (!((write.mask >> lane) & 1u)) continue;
    unsigned tid = entry.tid_base + lane;
    if (tid >= cta.thread.size()) continue;
    cta.thread[tid].regs[write.rd] = write.data[lane];
  }
}

void Monitor::end_cycle(uint64_t cycle) {
  for (unsigned slice = 0; slice < num_slices_; slice++) {
    const Issue& issue = cycle_issue_[slice];
    if (!issue.valid || popcount8(issue.group) < 2) continue;
    if (!((issue.group >> slice) & 1u)) error(cycle, "slice " + std::to_string(slice) + " issued for group " +
                                                         hex(issue.group) + " that excludes it");
    for (unsigned member = 0; member < num_slices_; member++) {
      if (!((issue.group >> member) & 1u)) continue;
      const Issue& other = cycle_issue_[member];
      if (!other.valid || other.slot != issue.slot || other.pc != issue.pc || other.group != issue.group)
        error(cycle, "gang group " + hex(issue.group) + " at " + hex(issue.pc) + " did not issue as one in slice " +
                         std::to_string(member));
      else if (slots_[member][other.slot].cta_id != slots_[slice][issue.slot].cta_id)
        error(cycle, "gang group " + hex(issue.group) + " mixes CTAs");
    }
  }
  for (auto& issue : cycle_issue_) issue.valid = false;
}

void Monitor::cta_reported(uint32_t cta_id) {
  auto found = ctas_.find(cta_id);
  if (found == ctas_.end()) return;
  found->second.reported = true;
  for (unsigned slice = 0; slice < num_slices_; slice++) {
    for (auto& entry : slots_[slice]) {
      if (entry.valid && entry.cta_id == cta_id) {
        entry.valid = false;
        resident_[slice]--;
      }
    }
  }
}

void Monitor::reset() {
  for (auto& slice : slots_)
    for (auto& entry : slice) entry.valid = false;
  for (auto& count : resident_) count = 0;
  for (auto& issue : cycle_issue_) issue.valid = false;
  for (auto& cta : ctas_) cta.second.reported = true;
}

const CtaTrace* Monitor::trace(uint32_t cta_id) const {
  auto found = ctas_.find(cta_id);
  return found == ctas_.end() ? nullptr : &found->second;
}

}  // namespace gsc

