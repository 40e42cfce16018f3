// AXI4 L2 model: sparse memory, random latency, reordering and error responses
#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "gsc_ports.h"

namespace gsc {

struct L2Config {
  unsigned latency = 200;        // mean cycles from address to first response
  unsigned jitter = 40;          // latency is uniform in latency +- jitter
  unsigned write_latency = 0;    // mean cycles from the last W beat to B, the read latency when 0
  unsigned ar_ready_pct = 85;    // chance of ready on each address and data channel
  unsigned aw_ready_pct = 85;
  unsigned w_ready_pct = 85;
  unsigned r_valid_pct = 90;     // chance of offering a due response beat
  unsigned b_valid_pct = 90;
  unsigned random_error_ppm = 0; // chance per transaction of SLVERR
  bool interleave = true;        // interleave read beats of different IDs
  bool ready_held = true;        // RREADY and BREADY must be high while a response is offered
  bool trace = false;            // print every address and the last beat of every burst
  bool keep_log = false;         // keep every AR, AW and R beat in the transfer log
};

struct L2ErrorRegion {
  uint32_t base, size;
  unsigned resp;
  bool on_read, on_write, on_fetch;
};

// Channels a scripted stall window can hold
enum L2Channel : unsigned {
  kL2Ar = 1u << 0,
  kL2Aw = 1u << 1,
  kL2W = 1u << 2,
  kL2R = 1u << 3,
  kL2B = 1u << 4,
};

// From start to end (exclusive) the channels in the mask stop: AR, AW and W
// keep READY low, R and B offer no new response. The first request seen
// waiting on each address channel, and the first W beat, are kept for the test.
struct L2Stall {
  uint64_t start = 0, end = 0;
  unsigned channels = 0;
  bool ar_waited = false, aw_waited = false, w_waited = false;
  uint32_t ar_addr = 0, aw_addr = 0;
  uint32_t w_addr = 0;  // AWADDR of the burst whose beat waits
  uint64_t ar_wait_cycle = 0, aw_wait_cycle = 0, w_wait_cycle = 0;
};

// One accepted transfer: an AR or AW address, or an R beat (beat 0 to 3 of
// the burst at addr)
struct L2Transfer {
  uint64_t cycle = 0;
  char channel = 0;  // 'A' for AR, 'W' for AW, 'R' for an R beat
  unsigned id = 0;
  uint32_t addr = 0;
  unsigned beat = 0;
};

struct L2Stats {
  uint64_t reads = 0, writes = 0, read_beats = 0, write_beats = 0, error_responses = 0;
  unsigned max_reads_outstanding = 0;
  unsigned max_writes_outstanding = 0;
  uint64_t first_write_beat = 0, last_write_beat = 0;  // cycles of the first and last W transfer
  uint64_t last_response = 0;                          // cycle of the last R beat or B transfer
};

class AxiL2 {
 public:
  explicit AxiL2(uint64_t seed);

  L2Config& config() { return config_; }
  const L2Stats& stats() const { return stats_; }
  const std::vector<L2Transfer>& transfers() const { return transfers_; }
  void clear_transfers() { transfers_.clear(); }

  uint32_t read32(uint32_t addr) const;
  void write32(uint32_t addr, uint32_t value);
  const std::map<uint32_t, uint32_t>& words() const { return memory_; }
  void add_error_region(const L2ErrorRegion& region) { regions_.push_back(region); }
  void clear_memory() {
    memory_.clear();
    regions_.clear();
    forbidden_.clear();
    slow_lines_.clear();
  }

  void stall(uint64_t start, uint64_t end, unsigned channels) {
    stall_ = L2Stall{};
    stall_.start = start;
    stall_.end = end;
    stall_.channels = channels;
  }
  const L2Stall& stall_window() const { return stall_; }

  // Reads and writes of this line take the given cycles on top of the latency
  void slow_line(uint32_t addr, unsigned cycles) { slow_lines_[addr / 128] = cycles; }

  // A word that no W beat may carry a strobe for
  void forbid_write(uint32_t addr) { forbidden_.insert(addr & ~3u); }

  // Starts a new epoch of traffic, as when the core behind the link is reset
  // alone. Every transaction still open is an orphan, and none of them may
  // be answered later.
  void new_epoch(uint64_t cycle);
  unsigned epoch() const { return epoch_; }

  // Takes the request sampled before a clock edge and returns the response
  // driven after it
  AxiRsp step(const AxiReq& req, uint64_t cycle);

  // rst_ni asserted: every open transaction is dropped, memory is kept
  void reset();

  bool idle() const;
  unsigned reads_outstanding() const { return static_cast<unsigned>(reads_.size()); }
  bool write_open(uint32_t addr) const {
    for (const auto& write : writes_)
      if (write.ax.addr / 128 == addr / 128) return true;
    return false;
  }
  bool read_open(uint32_t addr) const {
    for (const auto& read : reads_)
      if (read.ax.addr / 128 == addr / 128) return true;
    return false;
  }
  unsigned writes_outstanding() const;
  const std::vector<std::string>& errors() const { return errors_; }

 private:
  struct Read {
    AxiAx ax;
    unsigned epoch;
    uint64_t due;
    unsigned resp;
    unsigned beats_sent = 0;
    bool fetch;
  };
  struct Write {
    AxiAx ax;
    unsigned epoch;
    unsigned beats = 0;
    bool complete = false;
    unsigned resp = 0;
    uint64_t due = 0;
  };
  struct Beat {
    Line data;
    uint32_t strb;
    bool last;
  };

  void error(uint64_t cycle, const std::string& text);
  unsigned pick_resp(uint32_t addr, bool write, bool fetch);
  bool latency_roll(uint64_t cycle, unsigned latency, uint64_t& due);
  void accept_read(const AxiAx& ax, uint64_t cycle);
  void accept_write(const AxiAx& ax, uint64_t cycle);
  void absorb_beats(uint64_t cycle);
  void check_stable(const AxiReq& req, uint64_t cycle);
  bool stalled(unsigned channel, uint64_t cycle) const {
    return (stall_.channels & channel) && cycle >= stall_.start && cycle < stall_.end;
  }
  bool percent(unsigned pct) { return std::uniform_int_distribution<unsigned>(0, 99)(rng_) < pct; }

  L2Config config_;
  L2Stats stats_;
  std::vector<L2Transfer> transfers_;
  std::mt19937_64 rng_;
  std::map<uint32_t, uint32_t> memory_;
  std::vector<L2ErrorRegion> regions_;
  std::set<uint32_t> forbidden_;
  std::map<uint32_t, unsigned> slow_lines_;
  L2Stall stall_;
  unsigned epoch_ = 0;
  std::vector<std::string> errors_;

  std::vector<Read> reads_;       // accepted, data not yet fully accepted
  std::deque<Write> writes_;      // accepted AW in order, until B is accepted
  std::deque<Beat> early_beats_;  // W beats ahead of their AW
  int active_read_ = -1;          // index in reads_ of the burst on R

  AxiReq last_req_;
  AxiRsp driven_;
  bool have_last_ = false;
  bool waiting_ar_ = false;
  bool waiting_aw_ = false;
  bool waiting_w_ = false;
};

}  // namespace gsc
