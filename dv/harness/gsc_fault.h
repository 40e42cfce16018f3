// Bit flips in the RAM models and flop arrays built with GSC_FAULT_INJECT
#pragma once

#include <cstdint>
#include <random>
#include <set>
#include <string>
#include <utility>
#include <vector>

namespace gsc {

struct RamInstance {
  std::string path;
  int depth;
  int width;
  void* scope;
  // A flop array, which flip_random leaves alone
  bool flops;
};

const std::vector<RamInstance>& ram_instances();

struct Flip {
  uint64_t cycle;
  unsigned ram;
  int row;
  int bit;
};

class FaultInjector {
 public:
  explicit FaultInjector(uint64_t seed) : rng_(seed) {}

  void flip(unsigned ram, int row, int bit, uint64_t cycle);

  // One single-bit flip in a RAM row not flipped before, weighted by RAM size
  bool flip_random(uint64_t cycle);

  const std::vector<Flip>& log() const { return log_; }

 private:
  std::mt19937_64 rng_;
  std::set<std::pair<unsigned, int>> touched_;
  std::vector<Flip> log_;
};

}  // namespace gsc
