#include "gsc_fault.h"

#include <svdpi.h>

extern "C" void gsc_ram_flip(int row, int bit_index);

namespace gsc {

namespace {
std::vector<RamInstance>& registry() {
  static std::vector<RamInstance> instances;
  return instances;
}
}  // namespace

const std::vector<RamInstance>& ram_instances() { return registry(); }

void FaultInjector::flip(unsigned ram, int row, int bit, uint64_t cycle) {
  const RamInstance& instance = registry().at(ram);
  svSetScope(static_cast<svScope>(instance.scope));
  gsc_ram_flip(row, bit);
  touched_.insert({ram, row});
  log_.push_back({cycle, ram, row, bit});
}

bool FaultInjector::flip_random(uint64_t cycle) {
  const auto& rams = registry();
  auto bits = [](const RamInstance& ram) {
    return ram.flops ? uint64_t{0} : static_cast<uint64_t>(ram.depth) * static_cast<uint64_t>(ram.width);
  };
  uint64_t total = 0;
  for (const auto& ram : rams) total += bits(ram);
  if (total == 0) return false;
  for (int attempt = 0; attempt < 64; attempt++) {
    uint64_t pick = std::uniform_int_distribution<uint64_t>(0, total - 1)(rng_);
    unsigned index = 0;
    while (pick >= bits(rams[index])) {
      pick -= bits(rams[index]);
      index++;
    }
    int row = static_cast<int>(pick / static_cast<uint64_t>(rams[index].width));
    int bit = static_cast<int>(pick % static_cast<uint64_t>(rams[index].width));
    if (touched_.count({index, row})) continue;
    flip(index, row, bit, cycle);
    return true;
  }
  return false;
}

}  // namespace gsc

extern "C" void gsc_ram_register(const char* path, int depth, int width) {
  gsc::registry().push_back({path, depth, width, svGetScope(), false});
}

extern "C" void gsc_flops_register(const char* path, int depth, int width) {
  gsc::registry().push_back({path, depth, width, svGetScope(), true});
}
