// Work-distributor model: CTA launch with random gaps, completion reports
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "gsc_ports.h"

namespace gsc {

struct Report {
  Done done;
  uint64_t cycle;
};

class Distributor {
 public:
  explicit Distributor(uint64_t seed) : rng_(seed) {}

  void push(const DescBits& desc) { queue_.push_back(desc); }
  void clear_queue() {
    queue_.clear();
    valid_ = false;
    gap_ = 0;
  }
  void set_max_gap(unsigned cycles) { max_gap_ = cycles; }
  void set_done_ready_pct(unsigned pct) { done_ready_pct_ = pct; }

  // Called at every clock edge with the outputs sampled before it
  void step(bool cta_ready, bool done_valid, const Done& done, uint64_t cycle);
  bool cta_valid() const { return valid_; }
  const DescBits& desc() const { return queue_.front(); }
  bool done_ready() const { return done_ready_; }

  // rst_ni asserted: accepted CTAs lose their reports
  void reset();

  // Forgets launched and reported CTAs, so the next run may reuse their ids
  void clear_history() {
    accepted_.clear();
    open_.clear();
    reports_.clear();
  }

  bool queue_empty() const { return queue_.empty(); }
  bool all_reported() const { return queue_.empty() && open_.empty(); }
  unsigned open_count() const { return static_cast<unsigned>(open_.size()); }
  const std::map<uint32_t, Report>& reports() const { return reports_; }
  const std::map<uint32_t, uint64_t>& accepted() const { return accepted_; }
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  void error(uint64_t cycle, const std::string& text);

  std::mt19937_64 rng_;
  std::deque<DescBits> queue_;
  unsigned max_gap_ = 8;
  unsigned done_ready_pct_ = 70;
  unsigned gap_ = 0;
  bool valid_ = false;
  bool done_ready_ = false;
  bool held_done_ = false;
  Done last_done_;

  std::map<uint32_t, uint64_t> accepted_;  // cta_id to accept cycle
  std::map<uint32_t, bool> open_;          // accepted and not yet reported
  std::map<uint32_t, Report> reports_;
  std::vector<std::string> errors_;
};

}  // namespace gsc
