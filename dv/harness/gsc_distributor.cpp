#include "gsc_distributor.h"

namespace gsc {

void Distributor::error(uint64_t cycle, const std::string& text) {
  if (errors_.size() < 50) errors_.push_back("cycle " + std::to_string(cycle) + ": " + text);
}

void Distributor::step(bool cta_ready, bool done_valid, const Done& done, uint64_t cycle) {
  // Launch handshake
  if (valid_ && cta_ready) {
    const DescBits& desc = queue_.front();
    if (accepted_.count(desc.cta_id)) error(cycle, "CTA id " + std::to_string(desc.cta_id) + " launched twice");
    accepted_[desc.cta_id] = cycle;
    open_[desc.cta_id] = true;
    queue_.pop_front();
    valid_ = false;
    gap_ = max_gap_ ? std::uniform_int_distribution<unsigned>(0, max_gap_)(rng_) : 0;
  }

  // Completion handshake
  if (held_done_ && (!done_valid || done.cta_id != last_done_.cta_id || done.status != last_done_.status))
    error(cycle, "completion report dropped or changed before it was accepted");
  if (done_valid && done_ready_) {
    auto open = open_.find(done.cta_id);
    if (open == open_.end()) {
      error(cycle, reports_.count(done.cta_id) ? "second completion report for CTA " + std::to_string(done.cta_id)
                                               : "completion report for CTA " + std::to_string(done.cta_id) +
                                                     " that was never accepted");
    } else {
      open_.erase(open);
      reports_[done.cta_id] = {done, cycle};
    }
  }
  held_done_ = done_valid && !done_ready_;
  last_done_ = done;

  if (!valid_ && !queue_.empty()) {
    if (gap_) gap_--;
    else valid_ = true;
  }
  done_ready_ = std::uniform_int_distribution<unsigned>(0, 99)(rng_) < done_ready_pct_;
}

void Distributor::reset() {
  open_.clear();
  held_done_ = false;
  done_ready_ = false;
}

}  // namespace gsc
