// Warp slot and register row reuse under a busy core
#include "gsc_tests.h"

#include "gsc_test_support.h"

namespace gsc {

namespace {

constexpr uint32_t kKernelSpacing = 0x400;  // code bytes given to each kernel
constexpr uint32_t kTripWord = 0xfff0;      // background trip count, from the parameter address
constexpr uint32_t kInnerWord = 0xfff4;     // background inner loop count
constexpr unsigned kIdShift = 11;           // a short thread stores ctaid << 11 | tid at param + 4 * tid
constexpr unsigned kBackgroundCtas = 2;
constexpr unsigned kBusyCycles = 20000;  // planned run of the looping background CTA
constexpr unsigned kBusyRate = 33;       // its instructions per hundred cycles in a slice, as runs showed
constexpr unsigned kPoolSize = 1000;
constexpr int64_t kFreshLimit = 128;  // cycles from a holder's report to a placement that count as freshly freed
constexpr unsigned kFreshNeeded = 5;

const char* const kShortKernels[] = {"reuse_straight", "reuse_branch", "reuse_barrier", "reuse_memory", "reuse_exit"};
constexpr unsigned kKernelCount = sizeof kShortKernels / sizeof kShortKernels[0];

struct ShortCta {
  CtaDesc desc;
  unsigned kernel = 0;
};

// Where each CTA was first placed and which CTAs held its warp slots and
// register rows before it, told from the monitor
struct Placement {
  uint64_t cycle = 0;
  bool busy = false;  // no background CTA had reported
  std::map<uint32_t, std::pair<unsigned, unsigned>> slot_holders;  // CTA to one {slice, slot} it held
  std::set<uint32_t> row_holders;
};

class ReuseTracker {
 public:
  explicit ReuseTracker(Bench& bench) : bench_(bench) {}

  // Runs after every cycle and catches each warp placed in it
  void sample(uint64_t cycle, bool busy) {
    for (unsigned slice = 0; slice < bench_.num_slices(); slice++) {
      for (unsigned slot = 0; slot < bench_.warps_per_slice(); slot++) {
        const WarpSlot& warp = bench_.monitor.warp(slice, slot);
        Holder& holder = slots_[slice][slot];
        if (!warp.valid || (holder.valid && holder.cta == warp.cta_id && holder.tid_base == warp.tid_base))
          continue;
        Placement& placement = placements_[warp.cta_id];
        if (!placement.cycle) {
          placement.cycle = cycle;
          placement.busy = busy;
        }
        if (holder.valid && holder.cta != warp.cta_id) placement.slot_holders.insert({holder.cta, {slice, slot}});
        for (unsigned row = warp.row_base; row < warp.row_base + warp.row_count && row < kRows; row++) {
          Holder& owner = rows_[slice][row];
          if (owner.valid && owner.cta != warp.cta_id) placement.row_holders.insert(owner.cta);
          owner = {true, warp.cta_id, warp.tid_base};
        }
        holder = {true, warp.cta_id, warp.tid_base};
      }
    }
  }

  const std::map<uint32_t, Placement>& placements() const { return placements_; }

 private:
  static constexpr unsigned kRows = 256;
  struct Holder {
    bool valid = false;
    uint32_t cta = 0;
    unsigned tid_base = 0;
  };

  Bench& bench_;
  std::array<std::array<Holder, kMaxSlots>, kMaxSlices> slots_{};
  std::array<std::array<Holder, kRows>, kMaxSlices> rows_{};
  std::map<uint32_t, Placement> placements_;
};

// Cycles from the latest report among the holders to the placement,
// negative when a holder's report was taken after it
int64_t freed_gap(const Bench& bench, uint64_t placed, const std::set<uint32_t>& holders) {
  int64_t gap = INT64_MAX;
  for (uint32_t cta : holders) {
    auto report = bench.distributor.reports().find(cta);
    if (report != bench.distributor.reports().end())
      gap = std::min(gap, static_cast<int64_t>(placed) - static_cast<int64_t>(report->second.cycle));
  }
  return gap;
}

// Widest full gangs first, then lone warps, as placement forms them. Each
// group puts at most one warp in a slice.
unsigned group_count(unsigned warps, unsigned gang) {
  unsigned groups = 0;
  for (unsigned width = gang; width >= 1; width /= 2) {
    groups += warps / width;
    warps %= width;
  }
  return groups;
}

}  // namespace

// Two long background CTAs take all but a few warp slots of every slice and
// most register rows, and loop on ALU work, global loads and stores. Short
// CTAs of random kernel, size, gang, registers and shared memory follow with
// no launch gap, two always queued, so each waits in staging and is placed
// on slots and rows freed a few cycles before. The stream stops once a
// background CTA reports. Every CTA is compared with the model, and every
// short thread's tid and ctaid are checked against its descriptor.
int run_slot_reuse(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  std::mt19937_64 rng(options.seed * 7919 + 11);
  auto pick = [&](unsigned low, unsigned high) { return std::uniform_int_distribution<unsigned>(low, high)(rng); };
  const unsigned slices = bench.num_slices();
  const unsigned slots = bench.warps_per_slice();

  // Every kernel at its own code address
  Scenario scenario;
  scenario.kernel = "slot_reuse";
  std::vector<Kernel> kernels(kKernelCount + 1);
  std::vector<uint32_t> entry(kKernelCount + 1);
  for (unsigned k = 0; k <= kKernelCount; k++) {
    const char* name = k == kKernelCount ? "reuse_busy" : kShortKernels[k];
    if (!test.load_kernel(name, kernels[k])) return test.finish();
    entry[k] = kCaseCodeBase + k * kKernelSpacing;
    std::ifstream file(options.cases_dir + "/" + name + ".s");
    std::stringstream source;
    source << file.rdbuf();
    AsmResult code = assemble(source.str(), entry[k]);
    if (!code.ok || code.code.size() * 8 > kKernelSpacing) {
      test.fail(name, "a kernel of at most " + std::to_string(kKernelSpacing / 8) + " instructions",
                code.ok ? std::to_string(code.code.size()) : code.error);
      return test.finish();
    }
    kernels[k].code = code.code;
    scenario.code.resize((entry[k] - kCaseCodeBase) / 8, 0);
    scenario.code.insert(scenario.code.end(), code.code.begin(), code.code.end());
  }
  const Kernel& busy_kernel = kernels[kKernelCount];

  // Background: all but `spare` slots per slice, leaving 4 to 16 rows per spare slot
  const unsigned spare = pick(1, std::min(4u, slots / 8));
  const unsigned held = slots - spare;
  const unsigned min_rows = (busy_kernel.header.regs + 3) / 4;
  const unsigned busy_rows = std::max(min_rows, std::min(16u, (256 - spare * pick(4, 16)) / held));
  const unsigned free_rows = 256 - held * busy_rows;
  std::vector<unsigned> gangs;
  for (unsigned gang : {1u, 2u, 4u})
    if (gang <= slices) gangs.push_back(gang);

  // CTA 0 is lone warps that fetch and branch all the time, CTA 1 mostly
  // waits on its load and store of every trip
  std::vector<CtaDesc> background;
  std::vector<unsigned> trips, inner;
  const unsigned first_share = pick(held / 3, held - 2);
  for (uint32_t id = 0; id < kBackgroundCtas; id++) {
    CtaDesc desc;
    desc.entry_pc = entry[kKernelCount];
    desc.cta_id = id;
    unsigned share = id == 0 ? first_share : held - first_share;
    desc.threads = share * slices * kLanes;
    desc.regs = std::max(busy_kernel.header.regs, 4 * busy_rows - pick(0, 3));
    desc.gang_size = id == 0 ? 1 : gangs[pick(0, static_cast<unsigned>(gangs.size()) - 1)];
    desc.param_addr = kCaseParamBase + id * kCaseParamStride;
    inner.push_back(id == 0 ? pick(8, 16) : 1);
    trips.push_back(id == 0 ? std::clamp(kBusyCycles * kBusyRate / 100 / (share * (4 * inner[id] + 6)), 2u, 96u)
                            : pick(20, 24));
    scenario.data[desc.param_addr + kTripWord] = trips[id];
    scenario.data[desc.param_addr + kInnerWord] = inner[id];
    background.push_back(desc);
  }

  // The pool of short CTAs, each small enough to fit beside the background.
  // A shape is repeated one to four times in a row, so that a later copy can
  // take exactly the slots of the one before. A quarter of the shapes are
  // lone warps that fill every spare slot.
  std::vector<ShortCta> pool;
  for (uint32_t id = kBackgroundCtas; pool.size() < kPoolSize;) {
    ShortCta cta;
    cta.kernel = pick(0, kKernelCount - 1);
    const CaseHeader& header = kernels[cta.kernel].header;
    CtaDesc& desc = cta.desc;
    desc.entry_pc = entry[cta.kernel];
    bool fill = pick(0, 3) == 0;
    desc.gang_size = fill ? 1 : gangs[pick(0, static_cast<unsigned>(gangs.size()) - 1)];
    desc.threads = fill ? spare * slices * kLanes : pick(0, 2) ? pick(1, 8) : pick(9, 128);
    auto per_slice = [&] {
      unsigned warps = (desc.threads + kLanes - 1) / kLanes;
      return desc.gang_size == 1 ? (warps + slices - 1) / slices : group_count(warps, desc.gang_size);
    };
    while (desc.threads > kLanes && (per_slice() > spare || free_rows / per_slice() * 4 < header.regs))
      desc.threads -= kLanes;
    unsigned most_regs = std::min(64u, free_rows / per_slice() * 4);
    desc.regs = pick(header.regs, std::max(header.regs, most_regs));
    desc.smem_bytes = header.smem ? 1024 * pick(1, 4) : (pick(0, 2) ? 0 : 1024 * pick(1, 4));
    for (unsigned copies = pick(1, 4); copies > 0 && pool.size() < kPoolSize; copies--, id++) {
      desc.cta_id = id;
      desc.param_addr = kCaseParamBase + id * kCaseParamStride;
      pool.push_back(cta);
    }
  }

  scenario.check_write_cta = true;
  test.load_memory(scenario);
  bench.distributor.clear_history();
  bench.distributor.set_max_gap(0);
  bench.monitor.clear_traces();
  bench.monitor.check_write_cta = true;
  bench.reset(10);
  test.setup(scenario.kernel, true);
  test.mark_issue_base();
  RunResult result;
  result.before = test.read_counters();

  for (const auto& desc : background) bench.distributor.push(Test::to_bits(desc));
  ReuseTracker tracker(bench);
  size_t pushed = 0;
  bool stream_open = true;
  bench.every_cycle = [&](uint64_t cycle) {
    bool busy = true;
    for (const auto& desc : background) busy &= !bench.distributor.reports().count(desc.cta_id);
    tracker.sample(cycle, busy);
    stream_open &= busy;
    while (stream_open && pushed < pool.size() &&
           kBackgroundCtas + pushed < bench.distributor.accepted().size() + 2)
      bench.distributor.push(Test::to_bits(pool[pushed++].desc));
  };
  result.completed = test.run_to_completion(scenario.timeout);
  bench.every_cycle = nullptr;
  if (!result.completed)
    test.fail(scenario.kernel, "every CTA reported within " + std::to_string(scenario.timeout) + " cycles",
              std::to_string(bench.distributor.open_count()) + " accepted CTAs open, " +
                  std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
  if (stream_open && pushed == pool.size())
    test.fail(scenario.kernel, "the background still running when the pool of " + std::to_string(kPoolSize) +
                                   " short CTAs is used up", "the pool ran out");
  bench.run(40);
  result.after = test.read_counters();
  result.records = test.drain_records(scenario.kernel);

  // The model runs every CTA that was launched
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, scenario.code);
  for (const auto& [addr, value] : scenario.data) model.memory().write32(addr, value);
  std::vector<ShortCta> launched;
  for (const auto& desc : background) {
    scenario.ctas.push_back(desc);
    launched.push_back({desc, kKernelCount});
  }
  for (size_t i = 0; i < pushed; i++) {
    scenario.ctas.push_back(pool[i].desc);
    launched.push_back(pool[i]);
  }
  for (const auto& cta : launched) {
    result.model[cta.desc.cta_id] = model.run_cta(cta.desc);
    if (result.model[cta.desc.cta_id].status == Status::Aborted)
      test.fail(scenario.kernel, "a model run of CTA " + std::to_string(cta.desc.cta_id), model.diagnostic());
  }

  auto describe_cta = [&](const ShortCta& cta) {
    const char* name = cta.kernel == kKernelCount ? "reuse_busy" : kShortKernels[cta.kernel];
    std::string text = "CTA " + std::to_string(cta.desc.cta_id) + " (" + name + ", " +
                       std::to_string(cta.desc.threads) + " threads, gang " + std::to_string(cta.desc.gang_size) +
                       ", " + std::to_string(cta.desc.regs) + " registers, " +
                       std::to_string(cta.desc.smem_bytes) + " shared bytes)";
    auto found = tracker.placements().find(cta.desc.cta_id);
    if (found == tracker.placements().end()) return text + " never placed";
    const Placement& placement = found->second;
    text += " placed at cycle " + std::to_string(placement.cycle);
    int64_t nearest = INT64_MAX;
    std::string where;
    for (const auto& [holder, slot] : placement.slot_holders) {
      int64_t gap = freed_gap(bench, placement.cycle, {holder});
      if (gap >= nearest) continue;
      nearest = gap;
      where = " on slice " + std::to_string(slot.first) + " slot " + std::to_string(slot.second) + " of CTA " +
              std::to_string(holder) + ", which reported at cycle " +
              std::to_string(static_cast<int64_t>(placement.cycle) - gap);
    }
    text += where;
    return text;
  };

  // Registers, retired counts, status and memory against the model, then
  // tid and ctaid against the descriptor
  unsigned wrong_ids = 0;
  std::set<uint32_t> described;
  for (const auto& cta : launched) {
    Scenario named;
    named.kernel = cta.kernel == kKernelCount ? "reuse_busy" : kShortKernels[cta.kernel];
    bool failed_before = test.failed();
    test.compare_cta(named, cta.desc, result.model[cta.desc.cta_id]);
    if (cta.kernel == kKernelCount) continue;

    const CtaTrace* trace = bench.monitor.trace(cta.desc.cta_id);
    for (uint32_t t = 0; trace && t < cta.desc.threads && t < trace->thread.size(); t++) {
      const ThreadTrace& thread = trace->thread[t];
      uint32_t stored = bench.l2.read32(cta.desc.param_addr + 4 * t);
      uint32_t ids = cta.desc.cta_id << kIdShift | t;
      if (thread.regs[1] == t && thread.regs[2] == cta.desc.cta_id && stored == ids) continue;
      if (wrong_ids++ < 4)
        test.fail(named.kernel,
                  "CTA " + std::to_string(cta.desc.cta_id) + " thread " + std::to_string(t) + " with tid " +
                      std::to_string(t) + " in r1, ctaid " + std::to_string(cta.desc.cta_id) + " in r2 and " +
                      hex(ids) + " stored",
                  "r1 " + hex(thread.regs[1]) + ", r2 " + hex(thread.regs[2]) + ", stored " + hex(stored));
      failed_before = false;
    }
    if (test.failed() && !failed_before && described.size() < 4 && described.insert(cta.desc.cta_id).second)
      test.note("  " + describe_cta(cta));
  }
  if (wrong_ids) test.note(std::to_string(wrong_ids) + " short threads with a wrong tid or ctaid");

  // The CTAs placed shortly before the first harness error, where a debug starts
  for (const auto& text : bench.errors()) {
    if (text.rfind("cycle ", 0) != 0) continue;
    uint64_t at = std::stoull(text.substr(6));
    for (size_t i = 0; i < pushed; i++) {
      auto found = tracker.placements().find(pool[i].desc.cta_id);
      if (found != tracker.placements().end() && found->second.cycle <= at && found->second.cycle + 128 >= at)
        test.note("  before the error at cycle " + std::to_string(at) + ": " + describe_cta(pool[i]));
    }
    break;
  }
  if (result.completed) test.compare_memory(scenario, model);
  test.check_records(scenario, result);
  test.check_counters(scenario, result);

  // The run must have placed enough short CTAs on freshly freed slots or
  // rows while the background still ran, or it tested nothing
  unsigned placed_busy = 0, fresh_slots = 0, fresh_rows = 0, fresh = 0;
  std::vector<int64_t> slot_gaps;
  for (size_t i = 0; i < pushed; i++) {
    auto found = tracker.placements().find(pool[i].desc.cta_id);
    if (found == tracker.placements().end() || !found->second.busy) continue;
    const Placement& placement = found->second;
    std::set<uint32_t> slot_holders;
    for (const auto& holder : placement.slot_holders) slot_holders.insert(holder.first);
    int64_t slot_gap = freed_gap(bench, placement.cycle, slot_holders);
    int64_t row_gap = freed_gap(bench, placement.cycle, placement.row_holders);
    placed_busy++;
    fresh_slots += slot_gap <= kFreshLimit;
    fresh_rows += row_gap <= kFreshLimit;
    fresh += slot_gap <= kFreshLimit || row_gap <= kFreshLimit;
    if (slot_gap != INT64_MAX) slot_gaps.push_back(slot_gap);
  }
  std::sort(slot_gaps.begin(), slot_gaps.end());
  if (options.verbose) {
    for (size_t i = 0; i < pushed; i++) {
      auto found = tracker.placements().find(pool[i].desc.cta_id);
      auto report = bench.distributor.reports().find(pool[i].desc.cta_id);
      if (found == tracker.placements().end() || report == bench.distributor.reports().end()) continue;
      std::printf("%s accepted %llu life %llu\n", describe_cta(pool[i]).c_str(),
                  static_cast<unsigned long long>(bench.distributor.accepted().at(pool[i].desc.cta_id)),
                  static_cast<unsigned long long>(report->second.cycle - found->second.cycle));
    }
    std::map<int64_t, unsigned> histogram;
    for (int64_t gap : slot_gaps) histogram[gap < -16 ? -16 : gap > 256 ? 256 : gap / 8 * 8]++;
    for (const auto& [gap, count] : histogram) std::printf("slot gap %5lld: %u\n", static_cast<long long>(gap), count);
  }
  if (fresh < kFreshNeeded)
    test.fail(scenario.kernel,
              "at least " + std::to_string(kFreshNeeded) + " short CTAs placed beside the background on a slot " +
                  "or row whose last holder reported at most " + std::to_string(kFreshLimit) + " cycles before",
              std::to_string(fresh));

  std::string background_text;
  for (unsigned i = 0; i < kBackgroundCtas; i++) {
    const CtaDesc& desc = background[i];
    auto report = bench.distributor.reports().find(desc.cta_id);
    background_text += std::string(i ? "; " : "") + "CTA " + std::to_string(desc.cta_id) + " of " +
                       std::to_string(desc.threads / kLanes) + " warps in gangs of " +
                       std::to_string(desc.gang_size) + " at " + std::to_string(desc.regs) + " registers, " +
                       std::to_string(trips[i]) + " trips of " + std::to_string(inner[i]) +
                       " inner rounds, reported at cycle " +
                       (report == bench.distributor.reports().end() ? std::string("-")
                                                                    : std::to_string(report->second.cycle));
  }
  std::array<unsigned, kKernelCount> per_kernel{};
  for (size_t i = 0; i < pushed; i++) per_kernel[pool[i].kernel]++;
  std::string kernel_text;
  for (unsigned k = 0; k < kKernelCount; k++)
    kernel_text += std::string(k ? ", " : "") + std::to_string(per_kernel[k]) + " " + kShortKernels[k];
  test.note("slot_reuse: " + std::to_string(spare) + " spare slots per slice, background " + background_text +
            ", " + std::to_string(pushed) +
            " short CTAs (" + kernel_text + "), " + std::to_string(placed_busy) + " placed beside it, " +
            std::to_string(fresh) + " on a slot or row whose holder reported at most " + std::to_string(kFreshLimit) +
            " cycles before (" + std::to_string(fresh_slots) + " on a slot, " + std::to_string(fresh_rows) +
            " on a row), median slot gap " +
            (slot_gaps.empty() ? std::string("-") : std::to_string(slot_gaps[slot_gaps.size() / 2])) + " cycles");
  return test.finish();
}

}  // namespace gsc
