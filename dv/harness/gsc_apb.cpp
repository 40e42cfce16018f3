#include "gsc_apb.h"

#include <cstdio>

namespace gsc {

void ApbDriver::step(const ApbRsp& rsp, uint64_t cycle) {
  if (req_.psel && req_.penable) {
    if (rsp.pready) {
      Op op = std::move(queue_.front());
      queue_.pop_front();
      req_ = ApbReq{};
      waited_ = 0;
      if (op.done) op.done({rsp.prdata, rsp.pslverr});
    } else if (++waited_ > wait_limit) {
      char text[96];
      std::snprintf(text, sizeof text, "cycle %llu: APB access to 0x%03x not ready after %u cycles",
                    static_cast<unsigned long long>(cycle), req_.paddr, wait_limit);
      if (errors_.size() < 20) errors_.push_back(text);
      waited_ = 0;
    }
    return;
  }

  if (req_.psel) {
    req_.penable = true;
    return;
  }

  if (!queue_.empty()) {
    const Op& op = queue_.front();
    req_.psel = true;
    req_.penable = false;
    req_.pwrite = op.write;
    req_.paddr = op.addr;
    req_.pwdata = op.write ? op.data : 0;
  }
}

void ApbDriver::reset() {
  if (req_.psel) queue_.pop_front();
  req_ = ApbReq{};
  waited_ = 0;
}

}  // namespace gsc
