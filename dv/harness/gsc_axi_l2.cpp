#include "gsc_axi_l2.h"

#include <algorithm>
#include <cstdio>
#include <sstream>

namespace gsc {

namespace {

constexpr unsigned kLineBytes = 128;
constexpr unsigned kBeatBytes = 32;
constexpr unsigned kBurstIncr = 1;
constexpr unsigned kBeatSize = 5;
constexpr unsigned kLastFillId = 67;
constexpr unsigned kFillIdBase = 64;
constexpr unsigned kSlverr = 2;

std::string hex(uint64_t value) {
  std::ostringstream out;
  out << "0x" << std::hex << value;
  return out.str();
}

uint32_t line_of(uint32_t addr) { return addr / kLineBytes; }

}  // namespace

AxiL2::AxiL2(uint64_t seed) : rng_(seed) {}

uint32_t AxiL2::read32(uint32_t addr) const {
  auto found = memory_.find(addr & ~3u);
  return found == memory_.end() ? 0 : found->second;
}

void AxiL2::write32(uint32_t addr, uint32_t value) { memory_[addr & ~3u] = value; }

void AxiL2::error(uint64_t cycle, const std::string& text) {
  if (errors_.size() < 50) errors_.push_back("cycle " + std::to_string(cycle) + ": AXI " + text);
}

unsigned AxiL2::pick_resp(uint32_t addr, bool write, bool fetch) {
  for (const auto& region : regions_) {
    bool hit = line_of(addr) >= line_of(region.base) && line_of(addr) < line_of(region.base + region.size - 1) + 1;
    bool kind = write ? region.on_write : (fetch ? region.on_fetch : region.on_read);
    if (hit && kind) return region.resp;
  }
  if (config_.random_error_ppm && std::uniform_int_distribution<unsigned>(0, 999999)(rng_) < config_.random_error_ppm)
    return kSlverr;
  return 0;
}

bool AxiL2::latency_roll(uint64_t cycle, unsigned latency, uint64_t& due) {
  int low = static_cast<int>(latency) - static_cast<int>(config_.jitter);
  int high = static_cast<int>(latency + config_.jitter);
  due = cycle + static_cast<uint64_t>(std::max(1, std::uniform_int_distribution<int>(low, high)(rng_)));
  return true;
}

void AxiL2::accept_read(const AxiAx& ax, uint64_t cycle) {
  if (ax.burst != kBurstIncr || ax.len != 3 || ax.size != kBeatSize)
    error(cycle, "read is not a 4-beat INCR burst of 32 bytes (len " + std::to_string(ax.len) + ", size " +
                     std::to_string(ax.size) + ", burst " + std::to_string(ax.burst) + ")");
  if (ax.addr % kLineBytes) error(cycle, "read address " + hex(ax.addr) + " is not line aligned");
  if (ax.id > kLastFillId) error(cycle, "read ID " + std::to_string(ax.id) + " is outside 0 to 67");
  if (ax.lock || ax.cache || ax.prot || ax.qos) error(cycle, "AR lock, cache, prot or qos not zero");
  for (const auto& write : writes_)
    if (line_of(write.ax.addr) == line_of(ax.addr))
      error(cycle, "read of line " + hex(ax.addr) + " issued before an earlier write to it was answered");

  if (config_.trace) std::printf("%8llu AR id %u addr 0x%x\n", static_cast<unsigned long long>(cycle), ax.id, ax.addr);
  if (config_.keep_log) transfers_.push_back({cycle, 'A', ax.id, ax.addr, 0});
  Read read;
  read.ax = ax;
  read.epoch = epoch_;
  read.fetch = ax.id >= kFillIdBase;
  read.resp = pick_resp(ax.addr, false, read.fetch);
  latency_roll(cycle, config_.latency, read.due);
  auto slow = slow_lines_.find(line_of(ax.addr));
  if (slow != slow_lines_.end()) read.due += slow->second;
  reads_.push_back(read);
  stats_.reads++;
  stats_.max_reads_outstanding = std::max(stats_.max_reads_outstanding, static_cast<unsigned>(reads_.size()));
}

void AxiL2::accept_write(const AxiAx& ax, uint64_t cycle) {
  if (ax.burst != kBurstIncr || ax.size != kBeatSize || ax.len != 3)
    error(cycle, "write is not a 4-beat INCR burst of 32 bytes (len " + std::to_string(ax.len) + ", size " +
                     std::to_string(ax.size) + ")");
  if (ax.addr % kLineBytes) error(cycle, "write address " + hex(ax.addr) + " is not line aligned");
  if (ax.id != 0) error(cycle, "write ID " + std::to_string(ax.id) + " is not the write ID 0");
  if (ax.lock || ax.cache || ax.prot || ax.qos) error(cycle, "AW lock, cache, prot or qos not zero");
  for (const auto& read : reads_)
    if (line_of(read.ax.addr) == line_of(ax.addr))
      error(cycle, "write to line " + hex(ax.addr) + " issued while a read of it is outstanding");

  if (config_.trace) std::printf("%8llu AW addr 0x%x\n", static_cast<unsigned long long>(cycle), ax.addr);
  if (config_.keep_log) transfers_.push_back({cycle, 'W', ax.id, ax.addr, 0});
  Write write;
  write.ax = ax;
  write.epoch = epoch_;
  writes_.push_back(write);
  stats_.writes++;
  stats_.max_writes_outstanding = std::max(stats_.max_writes_outstanding, writes_outstanding());
}

unsigned AxiL2::writes_outstanding() const { return static_cast<unsigned>(writes_.size()); }

void AxiL2::absorb_beats(uint64_t cycle) {
  for (auto& write : writes_) {
    if (early_beats_.empty()) return;
    if (write.complete) continue;
    while (!early_beats_.empty() && !write.complete) {
      Beat beat = early_beats_.front();
      early_beats_.pop_front();
      uint32_t base = write.ax.addr + write.beats * kBeatBytes;
      bool final_beat = write.beats == write.ax.len;
      if (beat.last != final_beat) error(cycle, "WLAST on beat " + std::to_string(write.beats) + " of a burst of " +
                                                    std::to_string(write.ax.len + 1));
      if (write.beats == 0) write.resp = pick_resp(write.ax.addr, true, false);
      for (unsigned word = 0; word < 8; word++)
        if (((beat.strb >> (4 * word)) & 0xfu) && forbidden_.count(base + 4 * word))
          error(cycle, "store to " + hex(base + 4 * word) + ", which must never reach the L2");
      if (write.resp == 0) {
        for (unsigned word = 0; word < 8; word++) {
          unsigned strobes = (beat.strb >> (4 * word)) & 0xfu;
          if (!strobes) continue;
          uint32_t addr = base + 4 * word;
          uint32_t value = read32(addr);
          for (unsigned byte = 0; byte < 4; byte++)
            if (strobes & (1u << byte))
              value = (value & ~(0xffu << (8 * byte))) | (beat.data[word] & (0xffu << (8 * byte)));
          write32(addr, value);
        }
      }
      write.beats++;
      if (final_beat) {
        write.complete = true;
        latency_roll(cycle, config_.write_latency ? config_.write_latency : config_.latency, write.due);
        auto slow = slow_lines_.find(line_of(write.ax.addr));
        if (slow != slow_lines_.end()) write.due += slow->second;
      }
    }
  }
}

// A request left waiting at the last edge must be offered again unchanged
void AxiL2::check_stable(const AxiReq& req, uint64_t cycle) {
  if (!have_last_) return;
  if (waiting_ar_ && (!req.ar_valid || !(req.ar == last_req_.ar))) error(cycle, "AR dropped or changed before ARREADY");
  if (waiting_aw_ && (!req.aw_valid || !(req.aw == last_req_.aw))) error(cycle, "AW dropped or changed before AWREADY");
  if (waiting_w_ && (!req.w_valid || req.w_data != last_req_.w_data || req.w_strb != last_req_.w_strb ||
                     req.w_last != last_req_.w_last))
    error(cycle, "W dropped or changed before WREADY");
}

AxiRsp AxiL2::step(const AxiReq& req, uint64_t cycle) {
  check_stable(req, cycle);
  if (config_.ready_held && driven_.r_valid && !req.r_ready) error(cycle, "RREADY low while R is offered");
  if (config_.ready_held && driven_.b_valid && !req.b_ready) error(cycle, "BREADY low while B is offered");

  // Transfers at this edge
  if (req.ar_valid && driven_.ar_ready) accept_read(req.ar, cycle);
  if (req.aw_valid && driven_.aw_ready) accept_write(req.aw, cycle);
  if (req.w_valid && driven_.w_ready) {
    early_beats_.push_back({req.w_data, req.w_strb, req.w_last});
    if (!stats_.write_beats) stats_.first_write_beat = cycle;
    stats_.last_write_beat = cycle;
    stats_.write_beats++;
  }
  absorb_beats(cycle);

  if (driven_.r_valid && req.r_ready) {
    Read& read = reads_[static_cast<size_t>(active_read_)];
    if (config_.keep_log) transfers_.push_back({cycle, 'R', read.ax.id, read.ax.addr, read.beats_sent});
    read.beats_sent++;
    stats_.read_beats++;
    stats_.last_response = cycle;
    if (config_.trace && read.beats_sent == read.ax.len + 1)
      std::printf("%8llu R  id %u addr 0x%x done, resp %u\n", static_cast<unsigned long long>(cycle), read.ax.id,
                  read.ax.addr, read.resp);
    if (read.beats_sent == read.ax.len + 1) {
      reads_.erase(reads_.begin() + active_read_);
      active_read_ = -1;
    } else if (config_.interleave) {
      active_read_ = -1;
    }
    driven_.r_valid = false;
  }
  if (driven_.b_valid && req.b_ready) {
    writes_.pop_front();
    stats_.last_response = cycle;
    driven_.b_valid = false;
  }

  // Read data: a held beat stays; otherwise the oldest due read of a random ID
  AxiRsp next = driven_;
  if (!next.r_valid) {
    if (active_read_ < 0) {
      std::vector<int> eligible;
      std::vector<unsigned> seen;
      for (size_t i = 0; i < reads_.size(); i++) {
        unsigned id = reads_[i].ax.id;
        if (std::find(seen.begin(), seen.end(), id) != seen.end()) continue;
        seen.push_back(id);
        if (reads_[i].due <= cycle) eligible.push_back(static_cast<int>(i));
      }
      if (!eligible.empty())
        active_read_ = eligible[std::uniform_int_distribution<size_t>(0, eligible.size() - 1)(rng_)];
    }
    if (active_read_ >= 0 && !stalled(kL2R, cycle) && percent(config_.r_valid_pct)) {
      const Read& read = reads_[static_cast<size_t>(active_read_)];
      if (read.epoch != epoch_ && read.beats_sent == 0)
        error(cycle, "read ID " + std::to_string(read.ax.id) + " of " + hex(read.ax.addr) +
                         " from before the local reset answered after it");
      uint32_t base = read.ax.addr + read.beats_sent * kBeatBytes;
      next.r_valid = true;
      next.r_id = read.ax.id;
      next.r_resp = read.resp;
      next.r_last = read.beats_sent == read.ax.len;
      for (unsigned word = 0; word < 8; word++) next.r_data[word] = read32(base + 4 * word);
      if (read.resp) stats_.error_responses += next.r_last;
    }
  }

  // Write responses leave in order
  if (!next.b_valid && !writes_.empty() && writes_.front().complete && writes_.front().due <= cycle &&
      !stalled(kL2B, cycle) && percent(config_.b_valid_pct)) {
    if (writes_.front().epoch != epoch_)
      error(cycle, "write to " + hex(writes_.front().ax.addr) + " from before the local reset answered after it");
    next.b_valid = true;
    next.b_id = writes_.front().ax.id;
    next.b_resp = writes_.front().resp;
    if (next.b_resp) stats_.error_responses++;
  }

  next.ar_ready = percent(config_.ar_ready_pct) && !stalled(kL2Ar, cycle + 1);
  next.aw_ready = percent(config_.aw_ready_pct) && !stalled(kL2Aw, cycle + 1);
  next.w_ready = percent(config_.w_ready_pct) && !stalled(kL2W, cycle + 1);

  // Requests left waiting inside the window
  if (stalled(kL2Ar, cycle) && req.ar_valid && !driven_.ar_ready && !stall_.ar_waited) {
    stall_.ar_waited = true;
    stall_.ar_addr = req.ar.addr;
    stall_.ar_wait_cycle = cycle;
  }
  if (stalled(kL2Aw, cycle) && req.aw_valid && !driven_.aw_ready && !stall_.aw_waited) {
    stall_.aw_waited = true;
    stall_.aw_addr = req.aw.addr;
    stall_.aw_wait_cycle = cycle;
  }
  if (stalled(kL2W, cycle) && req.w_valid && !driven_.w_ready && !stall_.w_waited) {
    stall_.w_waited = true;
    stall_.w_wait_cycle = cycle;
    stall_.w_addr = req.aw.addr;
    for (const auto& write : writes_)
      if (!write.complete) {
        stall_.w_addr = write.ax.addr;
        break;
      }
  }

  waiting_ar_ = req.ar_valid && !driven_.ar_ready;
  waiting_aw_ = req.aw_valid && !driven_.aw_ready;
  waiting_w_ = req.w_valid && !driven_.w_ready;
  last_req_ = req;
  have_last_ = true;
  driven_ = next;
  return next;
}

void AxiL2::new_epoch(uint64_t cycle) {
  if (!reads_.empty() || !writes_.empty() || !early_beats_.empty())
    error(cycle, std::to_string(reads_.size()) + " reads, " + std::to_string(writes_.size()) + " writes and " +
                     std::to_string(early_beats_.size()) + " W beats left open at the local reset");
  epoch_++;
}

void AxiL2::reset() {
  reads_.clear();
  writes_.clear();
  early_beats_.clear();
  active_read_ = -1;
  driven_ = AxiRsp{};
  have_last_ = false;
}

bool AxiL2::idle() const { return reads_.empty() && writes_.empty() && early_beats_.empty(); }

}  // namespace gsc
