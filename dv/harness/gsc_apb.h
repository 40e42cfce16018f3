// APB3 master driving the register port
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "gsc_ports.h"

namespace gsc {

struct ApbResult {
  uint32_t data;
  bool error;
};

class ApbDriver {
 public:
  using Callback = std::function<void(const ApbResult&)>;

  void read(unsigned addr, Callback done) { queue_.push_back({false, addr, 0, std::move(done)}); }
  void write(unsigned addr, uint32_t data, Callback done = nullptr) {
    queue_.push_back({true, addr, data, std::move(done)});
  }

  // Called at every clock edge with the response sampled before it
  void step(const ApbRsp& rsp, uint64_t cycle);
  const ApbReq& req() const { return req_; }

  void reset();
  bool idle() const { return queue_.empty() && !req_.psel; }
  const std::vector<std::string>& errors() const { return errors_; }
  unsigned wait_limit = 64;

 private:
  struct Op {
    bool write;
    unsigned addr;
    uint32_t data;
    Callback done;
  };

  std::deque<Op> queue_;
  ApbReq req_;
  unsigned waited_ = 0;
  std::vector<std::string> errors_;
};

}  // namespace gsc
