#include "gsc_tests.h"

#include "gsc_test_support.h"

namespace gsc {

namespace {

int run_case(Bench& bench, const SimOptions& options, const Variant& variant) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel(variant.kernel, kernel)) return test.finish();
  if (!bench.observed() && (!kernel.header.perf.empty() || variant.single_bit)) {
    test.fail(kernel.name, "a testbench with observation points for this case", "ports only");
    return test.finish();
  }
  if (!apply_l2_profile(bench.l2.config(), variant.l2)) {
    test.fail(kernel.name, "a known L2 profile", variant.l2);
    return test.finish();
  }
  bench.distributor.set_max_gap(variant.gap);

  std::vector<bool> policies = kernel.header.merge;
  if (variant.merge >= 0) policies = {variant.merge != 0};
  std::vector<bool> split_policies = kernel.header.loadsplit;
  if (variant.loadsplit >= 0) split_policies = {variant.loadsplit != 0};
  std::vector<std::pair<bool, bool>> runs;
  for (bool merge : policies)
    for (bool loadsplit : split_policies) runs.push_back({merge, loadsplit});

  std::map<bool, double> utilization;
  for (const auto& [merge, loadsplit] : runs) {
    Scenario scenario = case_scenario(kernel, variant, merge, loadsplit);
    if (!loadsplit) scenario.kernel += "@lsplit=0";
    if (variant.single_bit) {
      scenario.corrected_allowed = true;
      bench.every_cycle = [&bench, &test](uint64_t cycle) {
        if (cycle % 1000 == 0 && bench.initialized() && bench.faults.flip_random(cycle)) test.note_flips();
      };
    }

    // The lane-issue rate is taken once every warp is placed and before the first exit
    Counters window_start, window_end;
    bool windowed = kernel.header.perf == "fma";
    if (windowed) {
      unsigned warps = narrow_warps(scenario.ctas);
      scenario.after_launch = [&] {
        if (!bench.run_until([&] { return placed_warps(bench.monitor) == warps; }, 100000)) return;
        window_start = test.read_counters();
        bench.run_until([&] { return any_exit(bench.monitor); }, kDefaultTimeout);
        window_end = test.read_counters();
      };
    }

    test.mark_issue_base();
    RunResult result;
    test.run(scenario, result);
    bench.every_cycle = nullptr;

    Counters delta = result.after - result.before;
    char text[300];
    std::string label = kernel.name + (policies.size() > 1 ? (merge ? " merge on" : " merge off") : "") +
                        (split_policies.size() > 1 ? (loadsplit ? " load split on" : " load split off") : "");
    std::snprintf(text, sizeof text,
                  "%s: %llu cycles, %llu slice issues, %llu lane issues, %llu gang issues, %llu collector stalls, "
                  "%llu memory stalls, %llu ordered-path holds",
                  label.c_str(), static_cast<unsigned long long>(delta.cycles),
                  static_cast<unsigned long long>(delta.issues), static_cast<unsigned long long>(delta.lanes),
                  static_cast<unsigned long long>(delta.gang), static_cast<unsigned long long>(delta.stalls),
                  static_cast<unsigned long long>(delta.memstalls), static_cast<unsigned long long>(delta.holds));
    if (options.verbose || !kernel.header.perf.empty()) test.note(text);
    if (variant.single_bit)
      test.note(kernel.name + ": " + std::to_string(bench.faults.log().size()) + " bits flipped, " +
                std::to_string(bench.apb_read(kRegRecStatus).data >> 16) + " records dropped");

    if (kernel.header.perf == "fma") {
      Counters window = window_end - window_start;
      double peak = 8.0 * bench.num_slices();
      double rate = window.cycles ? static_cast<double>(window.lanes) / static_cast<double>(window.cycles) : 0.0;
      std::snprintf(text, sizeof text, "lane-issue rate %.2f per cycle over %llu cycles (target %.2f, %.3f of peak)",
                    rate, static_cast<unsigned long long>(window.cycles), 0.85 * peak, rate / peak);
      test.note(text);
      if (rate < 0.85 * peak) test.fail(kernel.name, "lane-issue rate of at least 0.85 of peak", text);
    }
    if (kernel.header.perf == "collector") {
      double share = delta.issues ? static_cast<double>(delta.stalls) / static_cast<double>(delta.issues) : 1.0;
      std::snprintf(text, sizeof text, "collector stalls %.2f%% of issue cycles (target 5%%)", 100.0 * share);
      test.note(text);
      if (share > 0.05) test.fail(kernel.name, "collector stalls at most 5% of issue cycles", text);
    }
    if (delta.issues) utilization[merge] = static_cast<double>(delta.lanes) / (8.0 * static_cast<double>(delta.issues));
  }

  if (kernel.header.perf == "divergence") {
    if (utilization.size() != 2) {
      test.fail(kernel.name, "runs with merge on and off", std::to_string(utilization.size()) + " runs");
    } else {
      double ratio = utilization[false] > 0 ? utilization[true] / utilization[false] : 0.0;
      char text[160];
      std::snprintf(text, sizeof text, "lane utilization %.3f with merge, %.3f without, ratio %.2f (target 1.3)",
                    utilization[true], utilization[false], ratio);
      test.note(text);
      if (ratio < 1.3) test.fail(kernel.name, "utilization ratio of at least 1.3", text);
    }
  }
  return test.finish();
}

// ---------------------------------------------------------------------------
// Launch errors: descriptors that cannot fit in an empty core
// ---------------------------------------------------------------------------

int run_launch_error(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_spin", kernel)) return test.finish();

  unsigned slices = bench.num_slices();
  Scenario scenario;
  scenario.kernel = kernel.name;
  scenario.code = kernel.code;
  auto make = [&](uint32_t id, uint32_t threads, uint32_t regs, uint32_t smem, uint32_t gang) {
    CtaDesc desc;
    desc.entry_pc = kCaseCodeBase;
    desc.cta_id = id;
    desc.threads = threads;
    desc.regs = regs;
    desc.smem_bytes = smem;
    desc.gang_size = gang;
    desc.param_addr = kCaseParamBase + id * kCaseParamStride;
    return desc;
  };
  scenario.ctas = {
      make(0, 1024, 64, 0, 1),      // 128 warps, 16 fit per slice
      make(1, 64, 8, 0, 1),         // fits
      make(2, 0, 8, 0, 1),          // no thread
      make(3, 1024, 8, 0, 1),       // fits in a full build only
      make(4, 64, 65, 0, 1),        // too many registers
      make(5, 64, 0, 0, 1),         // no register
      make(6, 64, 8, 65537, 1),     // more shared memory than the core has
      make(7, 64, 8, 0, 3),         // gang size 3
      make(8, 64, 8, 0, 8),         // gang size 8
      make(9, 64, 8, 0, slices * 2),  // larger than the slice count
      make(10, 32, 8, 1024, 4),     // fits with four slices only
  };
  for (auto& desc : scenario.ctas) desc.param_addr = kCaseParamBase + desc.cta_id * kCaseParamStride;
  bench.distributor.set_done_ready_pct(100);

  RunResult result;
  test.run(scenario, result);
  uint32_t irq_status = bench.apb_read(kRegIrqStatus).data;
  if (!(irq_status & kIrqLaunch)) test.fail(kernel.name, "IRQ_STATUS launch bit set", hex(irq_status));
  bench.apb_write(kRegIrqStatus, irq_status);
  uint32_t cleared = bench.apb_read(kRegIrqStatus).data;
  if (cleared & irq_status) test.fail(kernel.name, "IRQ_STATUS clear after write-one-to-clear", hex(cleared));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Placement against min(slots, 256 / ceil(R / 4)) narrow warps per slice
// ---------------------------------------------------------------------------

int run_placement(Bench& bench, const SimOptions& options, unsigned regs) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_spin", kernel)) return test.finish();

  unsigned rows = (regs + 3) / 4;
  unsigned occupancy = std::min(bench.warps_per_slice(), 256 / rows);
  unsigned full = std::min(1024u, occupancy * bench.num_slices() * 8);
  std::string name = kernel.name + " at " + std::to_string(regs) + " registers";
  test.note(name + ": occupancy " + std::to_string(occupancy) + " narrow warps per slice");

  Scenario scenario;
  scenario.kernel = name;
  scenario.code = kernel.code;
  auto make = [&](uint32_t id, uint32_t threads) {
    CtaDesc desc;
    desc.entry_pc = kCaseCodeBase;
    desc.cta_id = id;
    desc.threads = threads;
    desc.regs = regs;
    desc.param_addr = kCaseParamBase + id * kCaseParamStride;
    return desc;
  };
  scenario.ctas.push_back(make(0, full));
  if (full + 8 <= 1024) scenario.ctas.push_back(make(1, full + 8));  // one warp too many
  scenario.ctas.push_back(make(2, 8));
  bench.distributor.set_done_ready_pct(100);

  RunResult result;
  test.run(scenario, result);

  const CtaTrace* big = bench.monitor.trace(0);
  const CtaTrace* late = bench.monitor.trace(2);
  if (!big || !late) return test.finish();
  if (full == occupancy * bench.num_slices() * 8) {
    for (unsigned slice = 0; slice < bench.num_slices(); slice++)
      if (big->warps_per_slice[slice] != occupancy)
        test.fail(name, std::to_string(occupancy) + " warps in slice " + std::to_string(slice),
                  std::to_string(big->warps_per_slice[slice]));
  }
  for (unsigned slice = 0; slice < bench.num_slices(); slice++)
    if (bench.monitor.max_resident(slice) > occupancy)
      test.fail(name, "at most " + std::to_string(occupancy) + " resident warps in slice " + std::to_string(slice),
                std::to_string(bench.monitor.max_resident(slice)));
  uint64_t last_exit = 0;
  for (const auto& thread : big->thread) last_exit = std::max(last_exit, thread.exit_cycle);
  if (full == occupancy * bench.num_slices() * 8 && late->first_init <= last_exit)
    test.fail(name, "the 8-thread CTA placed after the full CTA exited (cycle " + std::to_string(last_exit) + ")",
              "placed at cycle " + std::to_string(late->first_init));
  return test.finish();
}

// ---------------------------------------------------------------------------
// CTAs whose warps do not fill their last gang, up to the capacity limit: the
// leftover warps are placed as smaller gangs, so one warp under the limit
// fits and one over it is a launch error
// ---------------------------------------------------------------------------

int run_partial_gangs(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_partial_gangs", kernel)) return test.finish();

  const unsigned regs = 40;
  unsigned occupancy = std::min(bench.warps_per_slice(), 256 / ((regs + 3) / 4));
  unsigned capacity = occupancy * bench.num_slices();
  Scenario scenario;
  scenario.kernel = kernel.name;
  scenario.code = kernel.code;
  uint32_t id = 0;
  auto add = [&](unsigned warps, unsigned gang, unsigned short_by) {
    if (gang > bench.num_slices() || warps * 8 - short_by > 1024) return;
    CtaDesc desc;
    desc.entry_pc = kCaseCodeBase;
    desc.cta_id = id;
    desc.threads = warps * 8 - short_by;
    desc.regs = regs;
    desc.gang_size = gang;
    desc.param_addr = kCaseParamBase + id * kCaseParamStride;
    scenario.ctas.push_back(desc);
    id++;
  };
  for (unsigned gang : {4u, 2u}) {
    add(capacity - 1, gang, 2);  // a gang of two and a lone warp, or a lone warp, in the last slot row
    add(capacity + 1, gang, 5);  // one warp over
    add(capacity - 2, gang, 0);
    add(capacity - 3, gang, 7);
    add(capacity, gang, 0);
  }
  bench.distributor.set_done_ready_pct(100);

  RunResult result;
  test.run(scenario, result);
  for (const auto& desc : scenario.ctas)
    test.note(kernel.name + ": CTA " + std::to_string(desc.cta_id) + ", " + std::to_string(desc.threads) +
              " threads in gangs of " + std::to_string(desc.gang_size) + ", model status " +
              std::to_string(static_cast<unsigned>(result.model[desc.cta_id].status)));
  for (unsigned slice = 0; slice < bench.num_slices(); slice++)
    if (bench.monitor.max_resident(slice) > occupancy)
      test.fail(kernel.name, "at most " + std::to_string(occupancy) + " resident warps in slice " + std::to_string(slice),
                std::to_string(bench.monitor.max_resident(slice)));
  return test.finish();
}

// ---------------------------------------------------------------------------
// rst_ni in mid-traffic, then APB and a launch in the first cycle after it
// ---------------------------------------------------------------------------

int run_reset(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "sys_prodcons", false, kernel, first)) return test.finish();

  // Traffic in flight: reads outstanding and warps issuing
  bench.run_until([&] { return bench.l2.reads_outstanding() + bench.l2.writes_outstanding() >= 4; }, 20000);
  bench.run(37);
  test.note("reset with " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
            std::to_string(bench.l2.writes_outstanding()) + " writes outstanding at cycle " +
            std::to_string(bench.cycle()));
  bench.distributor.clear_queue();

  CtaDesc after = case_desc(kernel.header, 100);
  bench.distributor.set_max_gap(0);
  bench.distributor.push(Test::to_bits(after));
  ApbResult id{0, true};
  bool id_done = false;
  uint64_t release = 0;
  bench.apb.read(kRegId, [&](const ApbResult& value) {
    id = value;
    id_done = true;
  });
  bench.reset(6, true);
  release = bench.cycle();
  bench.run_until([&] { return id_done; }, 50);
  if (!id_done || id.data != kIdValue || id.error)
    test.fail(kernel.name, "ID " + hex(kIdValue) + " from the first access after reset",
              id_done ? hex(id.data) : std::string("no completion"));
  else if (bench.cycle() - release > 4)
    test.fail(kernel.name, "the first APB access done within 4 cycles of reset", std::to_string(bench.cycle() - release));

  bool completed = test.run_to_completion(kDefaultTimeout);
  if (!completed) test.fail(kernel.name, "CTA launched after reset completes", "no report");
  auto accepted = bench.distributor.accepted().find(100);
  if (accepted != bench.distributor.accepted().end())
    test.note("launch after reset accepted " + std::to_string(accepted->second - release) + " cycles after release");

  Scenario second = first;
  second.ctas = {after};
  second.compare_all_memory = false;
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, kernel.code);
  CtaResult expected = model.run_cta(after);
  test.compare_cta(second, after, expected);
  test.compare_memory(second, model);
  return test.finish();
}

// ---------------------------------------------------------------------------
// Double-bit error in a register row of a ganged CTA: that CTA is killed
// within 200 cycles of the read, every other CTA exact
// ---------------------------------------------------------------------------

int run_double_bit(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_collector", kernel)) return test.finish();
  Variant variant;
  variant.gang = static_cast<int>(std::min(2u, bench.num_slices()));
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;
  const unsigned kill_limit = 200;
  scenario.not_modelled = {victim};
  int chosen = -1;
  uint64_t flip_cycle = 0;
  uint64_t read_cycle = 0;

  // The first issue of a victim warp that names a register in the flipped row
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    if (chosen < 0 || read_cycle) return;
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    unsigned row = static_cast<unsigned>(chosen);
    if (!warp.valid || warp.cta_id != victim || row < warp.row_base || row >= warp.row_base + warp.row_count) return;
    unsigned offset = row - warp.row_base;
    for (unsigned source : {issue.ra, issue.rb, issue.rc})
      if (source / 4 == offset) read_cycle = cycle;
  };

  // Flip two bits of lane 0 in one row of every register bank. The row holds
  // r16 to r19 of a ganged victim warp and belongs to no other CTA in any
  // slice, so the loop reads it within a few cycles.
  scenario.after_launch = [&] {
    unsigned warps = narrow_warps(scenario.ctas);
    if (!bench.run_until([&] { return placed_warps(bench.monitor) == warps; }, 100000)) return;
    bench.run(500);
    for (unsigned row = 0; row < 256 && chosen < 0; row++) {
      bool used = false, clean = true;
      for (unsigned slice = 0; slice < bench.num_slices(); slice++) {
        for (unsigned slot = 0; slot < kMaxSlots; slot++) {
          const WarpSlot& warp = bench.monitor.warp(slice, slot);
          if (!warp.valid || row < warp.row_base || row >= warp.row_base + warp.row_count) continue;
          if (warp.cta_id == victim) used |= row == warp.row_base + 4 && warp.gang != 0;
          else clean = false;
        }
      }
      if (used && clean) chosen = static_cast<int>(row);
    }
    if (chosen < 0) {
      test.fail(kernel.name, "a register row of a ganged warp held only by CTA 0", "none");
      return;
    }
    unsigned banks = 0;
    const auto& rams = ram_instances();
    for (unsigned ram = 0; ram < rams.size(); ram++) {
      if (rams[ram].depth != 256 || rams[ram].width != static_cast<int>(kLanes * kCodewordBits)) continue;
      bench.faults.flip(ram, chosen, 3, bench.cycle());
      bench.faults.flip(ram, chosen, 7, bench.cycle());
      banks++;
    }
    test.note_flips();
    flip_cycle = bench.cycle();
    test.note("double-bit error in row " + std::to_string(chosen) + " of " + std::to_string(banks) +
              " register banks at cycle " + std::to_string(flip_cycle));
    if (banks != bench.num_slices() * kBanks)
      test.fail(kernel.name, std::to_string(bench.num_slices() * kBanks) + " register banks of 256 x 312",
                std::to_string(banks));
  };

  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;
  if (chosen < 0) return test.finish();
  auto report = bench.distributor.reports().find(victim);
  if (report == bench.distributor.reports().end()) {
    test.fail(kernel.name, "a report for CTA 0", "none");
    return test.finish();
  }
  const Done& done = report->second.done;
  if (done.status != static_cast<unsigned>(Status::Killed))
    test.fail(kernel.name, "CTA 0 KILLED", "status " + std::to_string(done.status));
  if (done.first_error.cls != kErrRfUncorrected)
    test.fail(kernel.name, "CTA 0 first error RF_UNCORRECTED", "class " + std::to_string(done.first_error.cls));
  bool recorded = std::any_of(result.records.begin(), result.records.end(),
                              [](const Record& record) { return record.cls == kErrRfUncorrected; });
  if (!recorded)
    test.fail(kernel.name, "an RF_UNCORRECTED record", std::to_string(result.records.size()) + " records");
  if (!read_cycle) {
    test.fail(kernel.name, "a read of the flipped row by CTA 0", "none seen");
    return test.finish();
  }
  uint64_t delay = report->second.cycle - read_cycle;
  test.note("kill reported " + std::to_string(delay) + " cycles after the first read of the row");
  if (report->second.cycle < read_cycle || delay > kill_limit)
    test.fail(kernel.name, "CTA 0 reported within " + std::to_string(kill_limit) + " cycles of the read at cycle " +
                               std::to_string(read_cycle),
              "reported at cycle " + std::to_string(report->second.cycle));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Local reset with reads outstanding: the core drains AXI, reports every CTA
// ABORTED, then takes a new CTA
// ---------------------------------------------------------------------------

int run_local_reset(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "sys_prodcons", true, kernel, first)) return test.finish();

  if (!bench.run_until([&] { return bench.l2.reads_outstanding() >= 4; }, 50000)) {
    test.fail(kernel.name, "4 reads outstanding", std::to_string(bench.l2.reads_outstanding()));
    return test.finish();
  }
  bench.distributor.clear_queue();
  unsigned outstanding = bench.l2.reads_outstanding();
  uint64_t start = bench.cycle();

  // Every report of the reset must find the L2 idle
  unsigned busy_reports = 0;
  size_t reports_seen = bench.distributor.reports().size();
  bench.every_cycle = [&](uint64_t) {
    size_t reports = bench.distributor.reports().size();
    if (reports != reports_seen && !bench.l2.idle()) busy_reports++;
    reports_seen = reports;
  };
  const uint64_t reset_limit = 30000;
  bench.apb_write(kRegCtrl, kCtrlLocalReset | 0x7);
  uint64_t busy_end = 0;
  bench.run_until(
      [&] {
        if (bench.apb_read(kRegStatus).data & kStatusResetBusy) return false;
        busy_end = bench.cycle();
        return true;
      },
      reset_limit);
  bench.every_cycle = nullptr;
  test.note("local reset with " + std::to_string(outstanding) + " reads outstanding, done after " +
            std::to_string(bench.cycle() - start) + " cycles");
  if (!busy_end) {
    test.fail(kernel.name, "STATUS local reset busy clear within " + std::to_string(reset_limit) + " cycles",
              "still busy, " + std::to_string(bench.distributor.reports().size()) + " reports, " +
                  std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
    return test.finish();
  }
  if (busy_reports) test.fail(kernel.name, "the L2 idle at every report", std::to_string(busy_reports) + " reports");
  if (bench.l2.reads_outstanding() || bench.l2.writes_outstanding())
    test.fail(kernel.name, "no AXI transaction outstanding after the local reset",
              std::to_string(bench.l2.reads_outstanding()) + " reads, " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes");
  for (const auto& entry : bench.distributor.accepted()) {
    auto report = bench.distributor.reports().find(entry.first);
    if (report == bench.distributor.reports().end()) {
      test.fail(kernel.name, "a report for CTA " + std::to_string(entry.first), "none");
      continue;
    }
    unsigned status = report->second.done.status;
    if (status != static_cast<unsigned>(Status::Aborted) && report->second.cycle >= start)
      test.fail(kernel.name, "CTA " + std::to_string(entry.first) + " ABORTED", "status " + std::to_string(status));
  }

  // A fresh CTA after the reset runs exactly
  test.setup(kernel.name, true);
  CtaDesc after = case_desc(kernel.header, 100);
  bench.distributor.push(Test::to_bits(after));
  if (!test.run_to_completion(kDefaultTimeout)) test.fail(kernel.name, "CTA 100 reported", "no report");
  Scenario second = first;
  second.ctas = {after};
  second.compare_all_memory = false;
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, kernel.code);
  CtaResult expected = model.run_cta(after);
  test.compare_cta(second, after, expected);
  test.compare_memory(second, model);
  return test.finish();
}

// ---------------------------------------------------------------------------
// Random error responses: every CTA reports once, nothing hangs
// ---------------------------------------------------------------------------

int run_random_errors(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  bench.l2.config().random_error_ppm = 20000;
  if (!start_traffic(test, bench, "sys_prodcons", false, kernel, first)) return test.finish();
  bool completed = test.run_to_completion(kDefaultTimeout);
  if (!completed) test.fail(kernel.name, "every CTA reported", std::to_string(bench.distributor.open_count()) + " open");
  unsigned faults = 0;
  for (const auto& report : bench.distributor.reports()) {
    unsigned status = report.second.done.status;
    if (status != static_cast<unsigned>(Status::Ok) && status != static_cast<unsigned>(Status::Fault))
      test.fail(kernel.name, "CTA " + std::to_string(report.first) + " OK or FAULT", std::to_string(status));
    faults += status == static_cast<unsigned>(Status::Fault);
  }
  test.note(std::to_string(bench.l2.stats().error_responses) + " error responses, " + std::to_string(faults) +
            " CTAs faulted");
  return test.finish();
}

// ---------------------------------------------------------------------------
// Many CTAs of random size, registers, shared memory and gang size
// ---------------------------------------------------------------------------

int run_mixed(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_mixed", kernel)) return test.finish();
  std::mt19937_64 rng(options.seed * 977 + 5);
  auto pick = [&](unsigned low, unsigned high) { return std::uniform_int_distribution<unsigned>(low, high)(rng); };

  Scenario scenario;
  scenario.kernel = kernel.name;
  scenario.code = kernel.code;
  static const unsigned gangs[] = {1, 2, 4};
  for (uint32_t id = 0; id < 32; id++) {
    CtaDesc desc;
    desc.entry_pc = kCaseCodeBase;
    desc.cta_id = id;
    desc.threads = pick(0, 3) ? pick(1, 96) : pick(97, 512);
    desc.regs = pick(8, 64);
    desc.gang_size = std::min(gangs[pick(0, 2)], bench.num_slices());
    unsigned needed = (desc.threads * 4 + 1023) / 1024 * 1024;
    desc.smem_bytes = std::min(65536u, needed + 1024 * pick(0, 12) + (pick(0, 1) ? pick(0, 1023) : 0));
    desc.param_addr = kCaseParamBase + id * kCaseParamStride;
    scenario.ctas.push_back(desc);
  }
  RunResult result;
  test.run(scenario, result);
  return test.finish();
}

// ---------------------------------------------------------------------------
// Containment: planted double-bit errors, the kill and the drain behind it
// ---------------------------------------------------------------------------


// An error planted in one thread of one CTA, and the instruction that reads it
struct Plant {
  uint32_t cta = 0;
  uint32_t thread = 0;
  bool shared = false;
  unsigned reg = 0;
  uint32_t smem_addr = 0;
  uint32_t consumer_pc = 0;
  std::vector<uint32_t> never_pcs;  // the victim warp never issues these once the error is in place
  unsigned flip_delay = kFlipDelay;
};

// Plants the error through the fault injector and watches the victim. A
// register error goes in flip_delay cycles after the register's write is
// seen, a shared error that long after the CTA's first issue, because its
// granules are zeroed before any warp starts.
class Planter {
 public:
  Planter(Test& test, Bench& bench, const std::string& kernel, const Plant& plant)
      : test_(test), bench_(bench), kernel_(kernel), plant_(plant) {}

  std::function<void(const Planted&)> on_planted;  // the record fields of the error, once placed

  void arm() {
    bench_.write_hook = [this](unsigned slice, const RegWrite& write, uint64_t cycle) {
      if (plant_.shared || due_ || flipped) return;
      const WarpSlot& warp = bench_.monitor.warp(slice, write.slot);
      if (!is_victim(warp) || write.rd != plant_.reg || !((write.mask >> lane()) & 1u)) return;
      slice_ = slice;
      slot_ = write.slot;
      row = static_cast<int>(warp.row_base + plant_.reg / 4);
      due_ = cycle + plant_.flip_delay;
    };
    bench_.issue_hook = [this](unsigned slice, const Issue& issue, uint64_t cycle) { watch(slice, issue, cycle); };
    bench_.every_cycle = [this](uint64_t cycle) {
      if (due_ && !flipped && cycle >= due_) flip(cycle);
    };
  }

  void disarm() {
    bench_.write_hook = nullptr;
    bench_.issue_hook = nullptr;
    bench_.every_cycle = nullptr;
  }

  // The victim CTA reported KILLED with its record and interrupt in time
  void check_kill(const RunResult& result, unsigned cls) {
    if (!flipped) {
      test_.fail(kernel_, "the planted double-bit error", "never placed");
      return;
    }
    if (!read_cycle) {
      test_.fail(kernel_, "an issue of " + hex(plant_.consumer_pc) + " reading the error", "none");
      return;
    }
    uint64_t rise = bench_.irq_rise();
    if (!rise || rise < read_cycle || rise - read_cycle > kKillLimit)
      test_.fail(kernel_, "irq_o within " + std::to_string(kKillLimit) + " cycles of the read at cycle " +
                              std::to_string(read_cycle),
                 rise ? "raised at cycle " + std::to_string(rise) : std::string("never raised"));
    else
      test_.note("kill reported " + std::to_string(rise - read_cycle) + " cycles after the read at cycle " +
                 std::to_string(read_cycle));
    if (last_cta_issue > read_cycle + kKillLimit)
      test_.fail(kernel_, "no issue of CTA " + std::to_string(plant_.cta) + " later than " +
                              std::to_string(kKillLimit) + " cycles after the read",
                 "an issue at cycle " + std::to_string(last_cta_issue));
    const CtaTrace* trace = bench_.monitor.trace(plant_.cta);
    if (!trace) return;

    // The consumer's issuing group names member 0 of a joined gang, which
    // sits at the same slot in the lowest slice of the group
    Record want;
    want.cls = cls;
    want.cta = trace->cta_slot;
    want.pc = plant_.consumer_pc;
    want.syndrome = bench_.syndrome_of({3, 7});
    unsigned first_slice = read_slice;
    if (__builtin_popcount(read_group) > 1) first_slice = read_gang == 2 ? 0 : read_slice & ~1u;
    want.warp = first_slice * kMaxSlots + read_slot;
    want.lane = (read_slice - first_slice) * kLanes + lane();
    want.addr = plant_.shared ? plant_.smem_addr : (plant_.reg + slot_) % kBanks * 256 + static_cast<uint32_t>(row);
    if (std::find(result.records.begin(), result.records.end(), want) == result.records.end()) {
      auto near = std::find_if(result.records.begin(), result.records.end(),
                               [&](const Record& record) { return record.cls == cls && record.cta == want.cta; });
      test_.fail(kernel_, "a record " + describe(want),
                 near == result.records.end() ? std::to_string(result.records.size()) + " records of other classes"
                                              : describe(*near));
    }
    auto report = bench_.distributor.reports().find(plant_.cta);
    if (report != bench_.distributor.reports().end() && !(to_record(report->second.done.first_error) == want))
      test_.fail(kernel_, "first error " + describe(want), describe(to_record(report->second.done.first_error)));
  }

  bool flipped = false;
  uint64_t flip_cycle = 0;
  uint64_t read_cycle = 0;
  unsigned read_group = 0;  // slices of the group that issued the consumer
  unsigned read_slice = 0, read_slot = 0;  // the victim thread's narrow warp at that issue
  unsigned read_gang = 0;                  // its gang width code (0 lone, 1 two, 2 four)
  uint64_t last_cta_issue = 0;
  unsigned reads_at_read = 0;
  int row = -1;
  std::vector<std::pair<uint64_t, unsigned>> cta_issues;  // cycle and opcode of every victim CTA issue

 private:
  unsigned lane() const { return plant_.thread % kLanes; }
  bool is_victim(const WarpSlot& warp) const {
    return warp.valid && warp.cta_id == plant_.cta && warp.tid_base == plant_.thread - lane();
  }

  void watch(unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench_.monitor.warp(slice, issue.slot);
    if (!warp.valid || warp.cta_id != plant_.cta) return;
    last_cta_issue = cycle;
    cta_issues.push_back({cycle, issue.op});
    if (plant_.shared && !due_) due_ = cycle + plant_.flip_delay;
    if (!is_victim(warp) || !flipped || !((issue.mask >> lane()) & 1u)) return;
    if (issue.pc == plant_.consumer_pc && !read_cycle) {
      read_cycle = cycle;
      read_group = issue.group;
      read_slice = slice;
      read_slot = issue.slot;
      read_gang = warp.gang;
      reads_at_read = bench_.l2.reads_outstanding();
    }
    if (std::find(plant_.never_pcs.begin(), plant_.never_pcs.end(), issue.pc) != plant_.never_pcs.end())
      test_.fail(kernel_, "no issue of " + hex(issue.pc) + " by the warp holding the error",
                 "issued at cycle " + std::to_string(cycle));
  }

  void flip(uint64_t cycle) {
    int ram = -1;
    int bit = 0;
    if (plant_.shared) {
      const CtaTrace* trace = bench_.monitor.trace(plant_.cta);
      if (!trace) return;
      unsigned word = trace->smem_base * 256 + plant_.smem_addr / 4;
      ram = smem_ram(word % kSmemBanks);
      row = static_cast<int>(word / kSmemBanks);
    } else {
      ram = regfile_ram(slice_, (plant_.reg + slot_) % kBanks);
      bit = static_cast<int>(lane() * kCodewordBits);
    }
    flipped = true;
    flip_cycle = cycle;
    if (ram < 0) {
      test_.fail(kernel_, plant_.shared ? "the shared-memory bank RAM" : "the register bank RAM", "none found");
      return;
    }
    bench_.faults.flip(static_cast<unsigned>(ram), row, bit + 3, cycle);
    bench_.faults.flip(static_cast<unsigned>(ram), row, bit + 7, cycle);
    test_.note_flips();
    Planted planted;
    planted.syndrome = bench_.syndrome_of({3, 7});
    if (!plant_.shared) {
      planted.has_addr = true;
      planted.addr = (plant_.reg + slot_) % kBanks * 256 + static_cast<uint32_t>(row);
    }
    if (on_planted) on_planted(planted);
  }

  Test& test_;
  Bench& bench_;
  std::string kernel_;
  Plant plant_;
  uint64_t due_ = 0;
  unsigned slice_ = 0;
  unsigned slot_ = 0;
};

// A planted double-bit error and the instruction that consumes it
struct PoisonCase {
  std::string kernel;
  unsigned gang = 1;
  uint32_t thread = 3;
  bool shared = false;
  unsigned writer_op = kOpMovi;  // the last write of r5 before the error goes in
  unsigned writer_nth = 0;
  unsigned consumer_op = kOpFadd;
  unsigned consumer_nth = 0;
  unsigned never = 0;                 // instructions after the consumer that the victim warp never issues
  unsigned flip_delay = kFlipDelay;
  std::vector<uint32_t> stores;       // store offsets from param + 4 * tid that the victim group never writes
  bool split = false;                 // the consumer follows a split load and must issue alone
  bool reuse = false;                 // CTA 1 can only be placed in the victim's freed slots
};

int run_poison(Bench& bench, const SimOptions& options, const PoisonCase& poison_case) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel(poison_case.kernel, kernel)) return test.finish();
  unsigned gang = poison_case.gang;
  if (gang > bench.num_slices()) {
    test.fail(kernel.name, "a build with " + std::to_string(gang) + " slices", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Variant variant;
  variant.gang = static_cast<int>(gang);
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;
  uint32_t thread = poison_case.thread;

  Plant plant;
  plant.cta = victim;
  plant.thread = thread;
  plant.shared = poison_case.shared;
  plant.reg = 5;
  plant.smem_addr = 0x100 + 4 * thread;
  plant.consumer_pc = pc_of(kernel, poison_case.consumer_op, poison_case.consumer_nth);
  plant.flip_delay = poison_case.flip_delay;
  for (unsigned next = 1; next <= poison_case.never; next++) plant.never_pcs.push_back(plant.consumer_pc + 8 * next);
  uint32_t writer_pc = pc_of(kernel, poison_case.writer_op, poison_case.writer_nth);
  scenario.poisons = {Poison{victim, plant.shared, thread, plant.reg, writer_pc, plant.smem_addr}};
  scenario.status_only = {victim};
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;

  // The victim's group never reaches these stores
  const CtaDesc& desc = scenario.ctas[victim];
  unsigned group = kLanes * gang;
  for (uint32_t t = thread / group * group; t < (thread / group + 1) * group && t < desc.threads; t++)
    for (uint32_t offset : poison_case.stores) bench.l2.forbid_write(desc.param_addr + offset + 4 * t);

  scenario.check_lsplits = poison_case.split;

  Planter planter(test, bench, kernel.name, plant);
  planter.on_planted = [&](const Planted& planted) { scenario.planted[victim] = planted; };
  planter.arm();
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, plant.shared ? kErrSmemUncorrected : kErrRfUncorrected);
  if (poison_case.split && planter.read_cycle && __builtin_popcount(planter.read_group) != 1)
    test.fail(kernel.name, "the consumer issued by its member alone, after the load split the gang",
              "issued by slice group " + hex(planter.read_group));
  const CtaTrace* waiting = bench.monitor.trace(1);
  if (poison_case.reuse && (!waiting || waiting->first_init <= planter.read_cycle))
    test.fail(kernel.name, "CTA 1 placed after CTA 0 was killed",
              waiting ? "placed at cycle " + std::to_string(waiting->first_init) : std::string("never placed"));
  return test.finish();
}

PoisonCase fadd_case(unsigned gang, uint32_t thread) {
  PoisonCase poison_case;
  poison_case.kernel = "poison_fadd";
  poison_case.gang = gang;
  poison_case.thread = thread;
  poison_case.never = 2;
  poison_case.stores = {0, 0x800};
  return poison_case;
}

PoisonCase lds_case(unsigned gang) {
  PoisonCase poison_case = fadd_case(gang, 3);
  poison_case.kernel = "poison_lds";
  poison_case.shared = true;
  poison_case.consumer_op = kOpLds;
  return poison_case;
}

// r5 read directly by a store, a branch or a shuffle of a member of a gang of four
PoisonCase ordered_case(const std::string& kernel, unsigned consumer_op, unsigned never,
                        std::vector<uint32_t> stores) {
  PoisonCase poison_case;
  poison_case.kernel = kernel;
  poison_case.gang = 4;
  poison_case.thread = 20;
  poison_case.writer_op = consumer_op == kOpBra ? kOpAnd : kOpAdd;
  poison_case.writer_nth = consumer_op == kOpBra ? 0 : 1;
  poison_case.consumer_op = consumer_op;
  poison_case.never = never;
  poison_case.stores = std::move(stores);
  return poison_case;
}

// The last ALU instruction before the exit consumes the error, and CTA 1 waits for the shared memory
PoisonCase exit_case() {
  PoisonCase poison_case;
  poison_case.kernel = "poison_exit";
  poison_case.writer_op = kOpAdd;
  poison_case.writer_nth = 1;
  poison_case.consumer_op = kOpAdd;
  poison_case.consumer_nth = 2;
  return poison_case;
}

// The error is read a few instructions in, while gangs of CTA 0 are still being placed
PoisonCase early_case() {
  PoisonCase poison_case = fadd_case(4, 3);
  poison_case.kernel = "poison_early";
  poison_case.never = 1;
  poison_case.stores = {0};
  poison_case.flip_delay = 2;
  return poison_case;
}

// The error sits in a member that hit in a split load and is read while the
// members that missed still wait for their lines
PoisonCase split_case(unsigned gang) {
  PoisonCase poison_case;
  poison_case.kernel = "sys_lsplit_kill";
  poison_case.gang = gang;
  poison_case.thread = 11;
  poison_case.never = 2;
  poison_case.stores = {0, 0x100};
  poison_case.split = true;
  return poison_case;
}

// The same in a CTA that fills the core, so CTA 1 waits for its slots
PoisonCase split_reuse_case() {
  PoisonCase poison_case = split_case(4);
  poison_case.kernel = "sys_lsplit_kill_reuse";
  poison_case.stores = {0x8000, 0x9000};
  poison_case.reuse = true;
  return poison_case;
}

// ---------------------------------------------------------------------------
// Two consumed double-bit errors of one CTA read by one instruction: in r5
// and r6 of one lone warp (two banks of a slice), or in r5 of members 1 and 2
// of a gang of four (two slices). Both reads must give their records, and
// the CTA's first error is the record of the earlier cycle, and within one
// cycle that of the lower slice, then the lower bank.
// ---------------------------------------------------------------------------

struct TwoBankPlant {
  uint32_t thread = 0;
  unsigned reg = 0;
  bool written = false, flipped = false;
  unsigned slice = 0, slot = 0;
  int row = -1;
  uint64_t due = 0;
};

int run_dbe_two_banks(Bench& bench, const SimOptions& options, unsigned gang) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("poison_two_banks", kernel)) return test.finish();
  if (gang > bench.num_slices()) {
    test.fail(kernel.name, "a build with " + std::to_string(gang) + " slices", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Variant variant;
  variant.gang = static_cast<int>(gang);
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;
  const uint32_t consumer_pc = pc_of(kernel, kOpFfma);
  std::vector<TwoBankPlant> plants(2);
  if (gang == 1) {
    plants[0].thread = 3;
    plants[0].reg = 5;
    plants[1].thread = 5;
    plants[1].reg = 6;
  } else {
    plants[0].thread = 11;
    plants[0].reg = 5;
    plants[1].thread = 21;
    plants[1].reg = 5;
  }
  for (const TwoBankPlant& plant : plants)
    scenario.poisons.push_back(
        Poison{victim, false, plant.thread, plant.reg, pc_of(kernel, kOpMovi, plant.reg == 5 ? 0 : 1), 0});
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;

  unsigned read_group = 0, read_gang = 0;
  bool consumer_seen = false;
  bench.write_hook = [&](unsigned slice, const RegWrite& write, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, write.slot);
    for (TwoBankPlant& plant : plants) {
      unsigned lane = plant.thread % kLanes;
      if (plant.written || !warp.valid || warp.cta_id != victim || warp.tid_base != plant.thread - lane ||
          write.rd != plant.reg || !((write.mask >> lane) & 1u))
        continue;
      plant.written = true;
      plant.slice = slice;
      plant.slot = write.slot;
      plant.row = static_cast<int>(warp.row_base + plant.reg / 4);
      plant.due = cycle + kFlipDelay;
    }
  };
  bench.every_cycle = [&](uint64_t cycle) {
    for (TwoBankPlant& plant : plants) {
      if (!plant.written || plant.flipped || cycle < plant.due) continue;
      plant.flipped = true;
      int ram = regfile_ram(plant.slice, (plant.reg + plant.slot) % kBanks);
      if (ram < 0) {
        test.fail(kernel.name, "the register bank RAM", "none found");
        continue;
      }
      int bit = static_cast<int>(plant.thread % kLanes * kCodewordBits);
      bench.faults.flip(static_cast<unsigned>(ram), plant.row, bit + 3, cycle);
      bench.faults.flip(static_cast<unsigned>(ram), plant.row, bit + 7, cycle);
      test.note_flips();
    }
  };
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (consumer_seen || !warp.valid || warp.cta_id != victim || issue.pc != consumer_pc) return;
    for (const TwoBankPlant& plant : plants)
      if (!plant.flipped && warp.tid_base == plant.thread - plant.thread % kLanes)
        test.fail(kernel.name, "both errors in place before the FFMA", "thread " + std::to_string(plant.thread) +
                                                                          " unflipped at its issue");
    if (warp.tid_base == plants[0].thread - plants[0].thread % kLanes) {
      consumer_seen = true;
      read_group = issue.group;
      read_gang = warp.gang;
    }
  };

  RunResult result;
  test.run(scenario, result);
  bench.write_hook = nullptr;
  bench.every_cycle = nullptr;
  bench.issue_hook = nullptr;
  const CtaTrace* trace = bench.monitor.trace(victim);
  auto report = bench.distributor.reports().find(victim);
  if (!consumer_seen || !trace || report == bench.distributor.reports().end()) {
    test.fail(kernel.name, "the victim's FFMA issued and its CTA reported", "missing");
    return test.finish();
  }
  if (report->second.done.status != static_cast<unsigned>(Status::Killed))
    test.fail(kernel.name, "CTA 0 KILLED", "status " + std::to_string(report->second.done.status));

  // The expected record of each error, and the one the first error must name
  const Record* first = nullptr;
  std::vector<const Record*> found;
  for (const TwoBankPlant& plant : plants) {
    Record want;
    want.cls = kErrRfUncorrected;
    want.cta = trace->cta_slot;
    want.pc = consumer_pc;
    want.syndrome = bench.syndrome_of({3, 7});
    unsigned first_slice = plant.slice;
    if (__builtin_popcount(read_group) > 1) first_slice = read_gang == 2 ? 0 : plant.slice & ~1u;
    want.warp = first_slice * kMaxSlots + plant.slot;
    want.lane = (plant.slice - first_slice) * kLanes + plant.thread % kLanes;
    want.addr = (plant.reg + plant.slot) % kBanks * 256 + static_cast<uint32_t>(plant.row);
    auto got = std::find(result.records.begin(), result.records.end(), want);
    if (got == result.records.end()) {
      test.fail(kernel.name, "a record " + describe(want), std::to_string(result.records.size()) + " records");
      continue;
    }
    found.push_back(&*got);
  }
  if (found.size() != plants.size()) return test.finish();
  auto key = [&](size_t index) {
    return std::make_tuple(found[index]->stamp, plants[index].slice, (plants[index].reg + plants[index].slot) % kBanks);
  };
  first = key(0) < key(1) ? found[0] : found[1];
  test.note("records stamped " + std::to_string(found[0]->stamp) + " and " + std::to_string(found[1]->stamp) +
            ", slices " + std::to_string(plants[0].slice) + " and " + std::to_string(plants[1].slice) + ", banks " +
            std::to_string((plants[0].reg + plants[0].slot) % kBanks) + " and " +
            std::to_string((plants[1].reg + plants[1].slot) % kBanks));
  if (found[0]->stamp != found[1]->stamp)
    test.fail(kernel.name, "both records found in one cycle", "stamps " + std::to_string(found[0]->stamp) + " and " +
                                                                 std::to_string(found[1]->stamp));
  if (!(to_record(report->second.done.first_error) == *first))
    test.fail(kernel.name, "first error " + describe(*first), describe(to_record(report->second.done.first_error)));
  return test.finish();
}

// ---------------------------------------------------------------------------
// A kill, then quiesce with the killed CTA's destination left pending, then
// resume: the other CTAs finish exactly
// ---------------------------------------------------------------------------

int run_kill_quiesce(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("poison_fadd", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;
  Plant plant;
  plant.cta = victim;
  plant.thread = 3;
  plant.reg = 5;
  plant.consumer_pc = pc_of(kernel, kOpFadd);
  scenario.poisons = {Poison{victim, false, plant.thread, plant.reg, pc_of(kernel, kOpMovi), 0}};
  scenario.status_only = {victim};
  scenario.not_modelled = {victim};
  Planter planter(test, bench, kernel.name, plant);
  planter.on_planted = [&](const Planted& planted) { scenario.planted[victim] = planted; };

  const uint64_t quiesce_limit = 5000;
  scenario.after_launch = [&] {
    if (!bench.run_until([&] { return bench.irq(); }, 20000)) return;
    bench.apb_write(kRegCtrl, kCtrlPolicy | kCtrlQuiesce);
    uint64_t start = bench.cycle();
    uint32_t status = 0;
    while (!(status & kStatusQuiesced) && bench.cycle() - start < quiesce_limit)
      status = bench.apb_read(kRegStatus).data;
    if (!(status & kStatusQuiesced))
      test.fail(kernel.name, "STATUS.quiesced within " + std::to_string(quiesce_limit) + " cycles after the kill",
                "STATUS " + hex(status));
    else if (!bench.l2.idle())
      test.fail(kernel.name, "nothing outstanding on AXI with STATUS.quiesced", "transactions open");
    bench.apb_write(kRegCtrl, kCtrlPolicy);
  };
  planter.arm();
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, kErrRfUncorrected);
  return test.finish();
}

// ---------------------------------------------------------------------------
// A store held behind an older read of its line when its CTA is killed, with
// a younger load of the line from another CTA waiting behind the store
// ---------------------------------------------------------------------------

int run_kill_held_store(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("kill_held_store", kernel)) return test.finish();
  bench.distributor.set_max_gap(0);
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.compare_all_memory = false;
  const uint32_t victim = 0;
  const uint32_t line = 0x100100;

  Plant plant;
  plant.cta = victim;
  plant.thread = 16;
  plant.reg = 9;
  plant.consumer_pc = pc_of(kernel, kOpFadd);
  scenario.poisons = {Poison{victim, false, plant.thread, plant.reg, pc_of(kernel, kOpMovi, 1), 0}};
  scenario.status_only = {victim};
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;
  // The test loads the kernel's memory, which clears this, so it goes in after launch
  scenario.after_launch = [&] {
    bench.l2.forbid_write(line + 4);
    bench.l2.slow_line(line, 3000);
  };

  // The order the test needs: CTA 0's store held, CTA 1's load issued, then the kill
  uint64_t store_issue = 0, load_issue = 0;
  bool read_open = false;
  Planter planter(test, bench, kernel.name, plant);
  planter.on_planted = [&](const Planted& planted) { scenario.planted[victim] = planted; };
  planter.arm();
  auto planter_hook = bench.issue_hook;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    planter_hook(slice, issue, cycle);
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (issue.op == kOpStg && warp.cta_id == victim && !store_issue) store_issue = cycle;
    if (issue.op == 0x50 && warp.cta_id == 1 && !load_issue) load_issue = cycle;
    if (issue.pc == plant.consumer_pc && warp.cta_id == victim) read_open = bench.l2.read_open(line);
  };
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, kErrRfUncorrected);
  test.note("store issued at cycle " + std::to_string(store_issue) + ", younger load at " + std::to_string(load_issue) +
            ", kill read at " + std::to_string(planter.read_cycle));
  if (!store_issue || !load_issue || load_issue <= store_issue || load_issue >= planter.read_cycle || !read_open)
    test.fail(kernel.name, "the store held behind an open read, then the younger load, then the kill",
              read_open ? "another order" : "the older read already answered at the kill");
  return test.finish();
}

// ---------------------------------------------------------------------------
// A kill while the CTA's store is open on AXI and answered SLVERR later: the
// CTA reports KILLED, after the write is answered
// ---------------------------------------------------------------------------

int run_kill_store_error(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_kill_store_error", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.compare_all_memory = false;
  const uint32_t victim = 0;
  const uint32_t line = 0x100100;

  // The model halts warp 0 at the store before it reaches the kill, because
  // it has no time, so CTA 0 is checked here and not against the model
  Plant plant;
  plant.cta = victim;
  plant.thread = 8;
  plant.reg = 9;
  plant.consumer_pc = pc_of(kernel, kOpFadd);
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;
  scenario.allowed_classes = {kErrRfUncorrected, kErrAxiWrite};
  scenario.after_launch = [&] { bench.l2.slow_line(line, 1000); };

  bool write_open = false;
  uint64_t write_answered = 0;
  Planter planter(test, bench, kernel.name, plant);
  planter.arm();
  auto planter_hook = bench.issue_hook;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    planter_hook(slice, issue, cycle);
    if (issue.pc == plant.consumer_pc && bench.monitor.warp(slice, issue.slot).cta_id == victim)
      write_open = bench.l2.write_open(line);
  };
  auto planter_cycle = bench.every_cycle;
  bench.every_cycle = [&](uint64_t cycle) {
    planter_cycle(cycle);
    if (planter.read_cycle && !write_answered && !bench.l2.write_open(line)) write_answered = cycle;
  };
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, kErrRfUncorrected);
  if (!write_open) test.fail(kernel.name, "the store's write open on AXI at the kill", "not open");

  auto report = bench.distributor.reports().find(victim);
  if (report == bench.distributor.reports().end()) return test.finish();
  const Done& done = report->second.done;
  if (done.status != static_cast<unsigned>(Status::Killed) || done.first_error.cls != kErrRfUncorrected ||
      done.first_error.pc != plant.consumer_pc)
    test.fail(kernel.name, "CTA 0 KILLED with first error RF_UNCORRECTED at " + hex(plant.consumer_pc),
              "status " + std::to_string(done.status) + ", class " + std::to_string(done.first_error.cls) + " at " +
                  hex(done.first_error.pc));
  if (!write_answered || report->second.cycle < write_answered)
    test.fail(kernel.name, "CTA 0 reported after its write was answered (cycle " + std::to_string(write_answered) + ")",
              "reported at cycle " + std::to_string(report->second.cycle));
  return test.finish();
}

// ---------------------------------------------------------------------------
// A kill while one of the CTA's warps waits for a slow instruction fill that
// later fails: the next CTA placed in that warp's slot must not see the fill
// ---------------------------------------------------------------------------

int run_kill_fill(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_kill_fill", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.compare_all_memory = false;
  const uint32_t victim = 0;
  const uint32_t far_line = kCaseCodeBase + 0x80;

  // The model fails warp 0's fetch before it reaches the kill, because it
  // has no time, so CTA 0 is checked here and not against the model
  Plant plant;
  plant.cta = victim;
  plant.thread = 8;
  plant.reg = 9;
  plant.consumer_pc = pc_of(kernel, kOpFadd);
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;
  scenario.allowed_classes = {kErrRfUncorrected, kErrAxiFill};
  scenario.after_launch = [&] { bench.l2.slow_line(far_line, 3000); };

  bool fill_seen = false;
  uint64_t fill_answered = 0;
  int waiting_warp = -1;
  Planter planter(test, bench, kernel.name, plant);
  planter.arm();
  auto planter_hook = bench.issue_hook;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    planter_hook(slice, issue, cycle);
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (warp.cta_id == victim && warp.tid_base == 0 && issue.op == kOpBra && waiting_warp < 0)
      waiting_warp = static_cast<int>(slice * kMaxSlots + issue.slot);
  };
  auto planter_cycle = bench.every_cycle;
  bench.every_cycle = [&](uint64_t cycle) {
    planter_cycle(cycle);
    bool open = bench.l2.read_open(far_line);
    if (open) fill_seen = true;
    if (fill_seen && !open && !fill_answered) fill_answered = cycle;
  };
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, kErrRfUncorrected);

  auto report = bench.distributor.reports().find(victim);
  if (report != bench.distributor.reports().end() &&
      (report->second.done.status != static_cast<unsigned>(Status::Killed) ||
       report->second.done.first_error.cls != kErrRfUncorrected))
    test.fail(kernel.name, "CTA 0 KILLED with first error RF_UNCORRECTED",
              "status " + std::to_string(report->second.done.status) + ", class " +
                  std::to_string(report->second.done.first_error.cls));
  const CtaTrace* next = bench.monitor.trace(1);
  if (!next || waiting_warp < 0 || !next->tid_base.count(static_cast<unsigned>(waiting_warp)))
    test.fail(kernel.name, "a warp of CTA 1 placed in the slot of the warp waiting for the fill", "none");
  if (!fill_answered || !next || next->first_init >= fill_answered)
    test.fail(kernel.name, "CTA 1 placed before the failing fill was answered",
              "fill answered at cycle " + std::to_string(fill_answered) + ", CTA 1 placed at cycle " +
                  (next ? std::to_string(next->first_init) : std::string("never")));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Kill drain: CTA 1 waits for the rows and shared memory of CTA 0, which is
// killed with loads, FMAs and reciprocals in flight
// ---------------------------------------------------------------------------

int run_kill_drain(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("kill_drain", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;

  Plant plant;
  plant.cta = victim;
  plant.thread = 3;
  plant.reg = 5;
  plant.consumer_pc = pc_of(kernel, kOpFfma, 1);
  scenario.poisons = {Poison{victim, false, plant.thread, plant.reg, pc_of(kernel, kOpMovi, 1), 0}};
  scenario.status_only = {victim};
  scenario.not_modelled = {victim};
  scenario.check_write_cta = true;

  Planter planter(test, bench, kernel.name, plant);
  planter.on_planted = [&](const Planted& planted) { scenario.planted[victim] = planted; };
  planter.arm();
  RunResult result;
  test.run(scenario, result);
  planter.disarm();
  planter.check_kill(result, kErrRfUncorrected);
  if (!planter.read_cycle) return test.finish();

  // What was in flight when the error was read
  unsigned fma = 0, sfu = 0;
  for (const auto& issue : planter.cta_issues) {
    if (issue.first + 6 < planter.read_cycle || issue.first > planter.read_cycle + 6) continue;
    fma += issue.second == kOpFfma;
    sfu += issue.second == kOpRcp;
  }
  test.note("at the read: " + std::to_string(planter.reads_at_read) + " reads outstanding, " + std::to_string(fma) +
            " FMA and " + std::to_string(sfu) + " SFU issues of CTA 0 within 6 cycles");
  if (!planter.reads_at_read || !fma || !sfu)
    test.fail(kernel.name, "loads, FMAs and SFU operations of CTA 0 in flight at the read",
              std::to_string(planter.reads_at_read) + " reads, " + std::to_string(fma) + " FMA and " +
                  std::to_string(sfu) + " SFU issues");

  const CtaTrace* waiting = bench.monitor.trace(1);
  if (waiting && waiting->first_init <= planter.read_cycle)
    test.fail(kernel.name, "CTA 1 placed after CTA 0 was killed",
              "placed at cycle " + std::to_string(waiting->first_init));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Split and merge table rows (fault injector) and the gang table (flop hook)
// ---------------------------------------------------------------------------

int run_table_error(Bench& bench, const SimOptions& options, bool gang_table, bool double_bit) {
  Test test(bench, options);
  Kernel kernel;
  // The gang table case runs a convergent ganged kernel, whose gangs wait
  // about one L2 round trip at their load
  if (!test.load_kernel(gang_table ? "poison_fadd" : "table_flip", kernel)) return test.finish();
  Variant variant;
  if (gang_table) variant.gang = static_cast<int>(std::min(4u, bench.num_slices()));
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 1;
  const uint32_t thread = gang_table ? 0 : 8;
  if (double_bit) {
    scenario.not_modelled = {victim};
    scenario.allowed_classes = {kErrTableParity};
  } else {
    scenario.corrected_allowed = true;
  }

  unsigned slice = 0, slot = 0;
  bool found = false, flipped = false, armed = false, plant_due = false;
  uint64_t arm_cycle = 0, flip_cycle = 0, read_cycle = 0;
  uint32_t read_pc = 0;
  const uint32_t join_pc = pc_of(kernel, kOpSub);
  bench.issue_hook = [&](unsigned issue_slice, const Issue& issue, uint64_t cycle) {
    if (issue_slice != slice || issue.slot != slot) return;
    if (armed && !flipped && issue.pc == join_pc) plant_due = true;
    if (!flipped || read_cycle) return;
    if (gang_table || issue.op == kOpBra || issue.op == kOpExit) {
      read_cycle = cycle;
      read_pc = issue.pc;
    }
  };

  // We flip the row in the cycle the warp issues the SUB at its join, when no
  // event of the warp is in the table pipeline. An event already in flight
  // writes its row back after the flip and erases it.
  int ram = -1;
  bench.every_cycle = [&](uint64_t cycle) {
    if (!plant_due || flipped) return;
    bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(slot), 0, cycle);
    if (double_bit) bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(slot), 1, cycle);
    test.note_flips();
    flipped = true;
    flip_cycle = cycle;
  };

  scenario.after_launch = [&] {
    unsigned warps = narrow_warps(scenario.ctas);
    if (!bench.run_until([&] { return placed_warps(bench.monitor) == warps; }, 100000)) return;
    bench.run(gang_table ? 50 : 300);
    for (unsigned s = 0; s < bench.num_slices() && !found; s++)
      for (unsigned w = 0; w < kMaxSlots && !found; w++) {
        const WarpSlot& warp = bench.monitor.warp(s, w);
        if (warp.valid && warp.cta_id == victim && warp.tid_base == thread) {
          slice = s;
          slot = w;
          found = true;
        }
      }
    if (!found) {
      test.fail(kernel.name, "the warp of thread " + std::to_string(thread) + " of CTA 1 resident", "gone");
      return;
    }
    if (gang_table) {
      // The parity bit of the entry of the gang's slot in slice pair 0
      flipped = bench.gang_table_flip(0, slot, 0);
      if (!flipped) test.fail(kernel.name, "the gang table hook (GSC_GANG_TABLE_HOOK)", "not built into the testbench");
      flip_cycle = bench.cycle();
    } else {
      ram = table_ram(slice, bench.num_slices());
      if (ram < 0) {
        test.fail(kernel.name, "a split and merge table RAM for slice " + std::to_string(slice), "none in this build");
        return;
      }
      armed = true;
      arm_cycle = bench.cycle();
    }
  };

  RunResult result;
  test.run_and_unhook(scenario, result);
  if (armed && !flipped)
    test.fail(kernel.name, "an issue of " + hex(join_pc) + " by the warp after cycle " + std::to_string(arm_cycle),
              "none");
  if (!flipped) return test.finish();

  // A gang table record names member 0 of the gang, in slice 0 for pair 0,
  // and the entry. A table row record names the warp, the branch or exit
  // that read the row, and word 0 of the row, which holds the flipped bits.
  const CtaTrace* trace = bench.monitor.trace(victim);
  Record want;
  want.cls = double_bit ? kErrTableParity : kErrTableCorrected;
  want.cta = trace ? trace->cta_slot : 0;
  want.warp = (gang_table ? 0 : slice) * kMaxSlots + slot;
  want.addr = slot;
  if (!gang_table) {
    want.syndrome = double_bit ? bench.syndrome_of({0, 1}) : bench.syndrome_of({0});
    want.pc = read_pc;
  }
  if (std::find(result.records.begin(), result.records.end(), want) == result.records.end()) {
    auto near = std::find_if(result.records.begin(), result.records.end(),
                             [&](const Record& record) { return record.cls == want.cls; });
    test.fail(kernel.name, "a record " + describe(want),
              near == result.records.end() ? "no record of class " + std::to_string(want.cls) : describe(*near));
  }
  if (!double_bit) return test.finish();
  test.note("table error planted at cycle " + std::to_string(flip_cycle) + " in slot " + std::to_string(slot) +
            " of slice " + std::to_string(slice));

  auto report = bench.distributor.reports().find(victim);
  if (report == bench.distributor.reports().end()) {
    test.fail(kernel.name, "a report for CTA 1", "none");
    return test.finish();
  }
  const Done& done = report->second.done;
  if (done.status != static_cast<unsigned>(Status::Killed) || done.first_error.cls != kErrTableParity)
    test.fail(kernel.name, "CTA 1 KILLED with first error TABLE_PARITY",
              "status " + std::to_string(done.status) + ", class " + std::to_string(done.first_error.cls));
  if (!(to_record(done.first_error) == want))
    test.fail(kernel.name, "CTA 1 first error " + describe(want), describe(to_record(done.first_error)));
  // The gang table is checked in every cycle, a table row at the warp's next
  // event, which its next branch or exit brings unless another event comes first
  uint64_t rise = bench.irq_rise();
  uint64_t reference = gang_table || !read_cycle ? flip_cycle : read_cycle;
  if (!rise || rise < flip_cycle || (rise > reference && rise - reference > kKillLimit))
    test.fail(kernel.name,
              "irq_o within " + std::to_string(kKillLimit) + " cycles of cycle " + std::to_string(reference),
              rise ? "raised at cycle " + std::to_string(rise) : std::string("never raised"));
  else
    test.note("kill reported " + std::to_string(rise > reference ? rise - reference : 0) + " cycles after " +
              (reference == flip_cycle ? "the flip" : "the table read"));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Single-bit flips in the rows of r0, r4 and r8, which share a bank, while
// every FFMA reads all three: the scrub of the first corrected read meets
// other collectors asking for three sources in that bank
// ---------------------------------------------------------------------------

int run_scrub_same_bank(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("scrub_same_bank", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.corrected_allowed = true;
  const unsigned flip_warps = 4;

  // Each flip goes in kFlipDelay cycles after the register's write, in a
  // different lane and data bit for every warp and register
  struct Due {
    uint64_t cycle;
    unsigned slice, slot, reg;
  };
  std::vector<Due> due;
  std::set<std::pair<unsigned, unsigned>> chosen;
  unsigned flips = 0;
  bench.write_hook = [&](unsigned slice, const RegWrite& write, uint64_t cycle) {
    if (write.rd != 0 && write.rd != 4 && write.rd != 8) return;
    std::pair<unsigned, unsigned> warp{slice, write.slot};
    if (!chosen.count(warp)) {
      if (chosen.size() >= flip_warps) return;
      chosen.insert(warp);
    }
    due.push_back({cycle + kFlipDelay, slice, write.slot, write.rd});
  };
  bench.every_cycle = [&](uint64_t cycle) {
    for (auto next = due.begin(); next != due.end();) {
      if (cycle < next->cycle) {
        ++next;
        continue;
      }
      const WarpSlot& warp = bench.monitor.warp(next->slice, next->slot);
      int ram = regfile_ram(next->slice, (next->reg + next->slot) % kBanks);
      if (warp.valid && ram >= 0) {
        unsigned lane = (next->slot + next->reg) % kLanes;
        unsigned bit = (3 * next->reg + next->slot) % 32;
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(warp.row_base + next->reg / 4),
                          static_cast<int>(lane * kCodewordBits + bit), cycle);
        test.note_flips();
        flips++;
      }
      next = due.erase(next);
    }
  };

  RunResult result;
  test.run(scenario, result);
  bench.write_hook = nullptr;
  bench.every_cycle = nullptr;
  unsigned corrected = count_class(result.records, kErrRfCorrected);
  test.note(kernel.name + ": " + std::to_string(flips) + " bits flipped, " + std::to_string(corrected) +
            " RF_CORRECTED records");
  if (flips != 3 * flip_warps)
    test.fail(kernel.name, std::to_string(3 * flip_warps) + " flips in the rows of r0, r4 and r8", std::to_string(flips));
  if (!corrected) test.fail(kernel.name, "an RF_CORRECTED record", "none");
  return test.finish();
}

// ---------------------------------------------------------------------------
// rf_queue_fill with scrubs in the same bank: every 40 cycles for 3,000
// cycles, one bit of r1 (slots 4n + 3) and of r62 (slots 4n + 2) flips in
// lane 0 of every slice. Both live in bank 0 there and are read by every
// instruction of their warps, so scrubs of bank 0 keep taking cycles from its
// write queue.
// ---------------------------------------------------------------------------

int run_rf_queue_scrub(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("rf_queue_fill", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.corrected_allowed = true;
  const unsigned warps = narrow_warps(scenario.ctas);
  const unsigned period = 40, start_delay = 600, window = 3000;

  // The same bit flips each time, so a flip that lands before the scrub of
  // the last one only clears it and never makes a double-bit error
  uint64_t placed = 0, next = 0;
  unsigned flips = 0;
  bench.every_cycle = [&](uint64_t cycle) {
    if (!placed) {
      if (placed_warps(bench.monitor) == warps) placed = cycle;
      return;
    }
    if (cycle < placed + start_delay || cycle >= placed + start_delay + window || cycle < next) return;
    next = cycle + period;
    for (unsigned slice = 0; slice < bench.num_slices(); slice++)
      for (unsigned slot = 2; slot < kMaxSlots; slot++) {
        if (slot % kBanks < 2) continue;
        const WarpSlot& warp = bench.monitor.warp(slice, slot);
        unsigned reg = slot % kBanks == 3 ? 1 : 62;
        int ram = regfile_ram(slice, (reg + slot) % kBanks);
        if (!warp.valid || ram < 0) continue;
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(warp.row_base + reg / 4), 5, cycle);
        flips++;
      }
    test.note_flips();
  };

  RunResult result;
  test.run(scenario, result);
  bench.every_cycle = nullptr;
  unsigned corrected = count_class(result.records, kErrRfCorrected);
  test.note(kernel.name + ": " + std::to_string(flips) + " bits flipped, " + std::to_string(corrected) +
            " RF_CORRECTED records kept");
  if (!flips) test.fail(kernel.name, "flips in the rows of r1 and r62", "none");
  if (!corrected) test.fail(kernel.name, "an RF_CORRECTED record", "none");
  return test.finish();
}

// ---------------------------------------------------------------------------
// Load return buffer errors: the load waits in its return slot for a slow
// second line while bits of lane 0 are flipped in every row of that lane's
// buffer. Row n takes data bit n (and n + 1 for a double-bit error), so the
// syndrome tells which row the record must name.
// ---------------------------------------------------------------------------

int run_ret_error(Bench& bench, const SimOptions& options, bool double_bit) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("ret_buffer", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 0;
  const uint32_t far_line = scenario.ctas[victim].param_addr + 0x1000;
  const uint32_t load_pc = pc_of(kernel, kOpLdg);
  const unsigned rows = 32;
  if (double_bit) {
    scenario.not_modelled = {victim};
    scenario.allowed_classes = {kErrRetUncorrected};
  } else {
    scenario.corrected_allowed = true;
  }
  int ram = find_ram({"u_return", indexed("g_lane", 0)});

  uint64_t issued = 0;
  unsigned load_slice = 0, load_slot = 0;
  bool flipped = false;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc != load_pc || issued) return;
    issued = cycle;
    load_slice = slice;
    load_slot = issue.slot;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (!issued || flipped || cycle < issued + 600 || ram < 0) return;
    for (unsigned row = 0; row < rows; row++) {
      bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(row), static_cast<int>(row % 32), cycle);
      if (double_bit)
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(row), static_cast<int>((row + 1) % 32), cycle);
    }
    test.note_flips();
    flipped = true;
  };
  scenario.after_launch = [&] { bench.l2.slow_line(far_line, 2000); };

  RunResult result;
  test.run_and_unhook(scenario, result);
  if (ram < 0) {
    test.fail(kernel.name, "the load return buffer RAM of lane 0", "none in this build");
    return test.finish();
  }
  if (!flipped) {
    test.fail(kernel.name, "the load waiting 600 cycles after its issue", "never issued");
    return test.finish();
  }
  if (!double_bit) {
    bool corrected = std::any_of(result.records.begin(), result.records.end(),
                                 [](const Record& record) { return record.cls == kErrRetCorrected; });
    if (!corrected) test.fail(kernel.name, "a RET_CORRECTED record", std::to_string(result.records.size()) + " records");
    return test.finish();
  }

  auto report = bench.distributor.reports().find(victim);
  if (report == bench.distributor.reports().end()) {
    test.fail(kernel.name, "a report for CTA 0", "none");
    return test.finish();
  }
  const CtaTrace* trace = bench.monitor.trace(victim);
  Record got = to_record(report->second.done.first_error);
  Record want;
  want.cls = kErrRetUncorrected;
  want.warp = load_slice * kMaxSlots + load_slot;
  want.cta = trace ? trace->cta_slot : 0;
  want.pc = load_pc;
  want.addr = got.addr < rows ? got.addr : 0;
  want.syndrome = bench.syndrome_of({want.addr % 32, (want.addr + 1) % 32});
  if (report->second.done.status != static_cast<unsigned>(Status::Killed))
    test.fail(kernel.name, "CTA 0 KILLED", "status " + std::to_string(report->second.done.status));
  if (!(got == want)) test.fail(kernel.name, "CTA 0 first error " + describe(want), describe(got));
  if (std::find(result.records.begin(), result.records.end(), want) == result.records.end())
    test.fail(kernel.name, "a record " + describe(want), std::to_string(result.records.size()) + " records");
  return test.finish();
}

// ---------------------------------------------------------------------------
// AXI stall: ARREADY held low from the issue of a load for longer than the
// WATCHDOG limit gives one AXI_STALL record for the AR channel, and the CTA
// still finishes exactly
// ---------------------------------------------------------------------------

int run_axi_stall_load(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("axi_stall_load", kernel)) return test.finish();
  apply_l2_profile(bench.l2.config(), "fast");
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.allowed_classes = {kErrAxiStall};
  scenario.expect_irq = true;
  const uint32_t limit = 300;
  const uint64_t hold = 800;
  const uint32_t load_pc = pc_of(kernel, kOpLdg);
  const unsigned ready_pct = bench.l2.config().ar_ready_pct;

  uint64_t held_from = 0, waiting = 0, longest = 0;
  bench.issue_hook = [&](unsigned, const Issue& issue, uint64_t cycle) {
    if (issue.pc != load_pc || held_from) return;
    held_from = cycle;
    bench.l2.config().ar_ready_pct = 0;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (held_from && cycle >= held_from + hold) bench.l2.config().ar_ready_pct = ready_pct;
    waiting = bench.ports().ar_valid && bench.l2.config().ar_ready_pct == 0 ? waiting + 1 : 0;
    longest = std::max(longest, waiting);
  };
  scenario.after_launch = [&] {
    bench.apb_write(kRegWatchdog, limit);
    uint32_t readback = bench.apb_read(kRegWatchdog).data;
    if (readback != limit) test.fail(kernel.name, "WATCHDOG " + std::to_string(limit), std::to_string(readback));
  };

  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.l2.config().ar_ready_pct = ready_pct;
  if (!held_from) {
    test.fail(kernel.name, "an issue of the load at " + hex(load_pc), "none");
    return test.finish();
  }

  test.note(kernel.name + ": ARVALID waited " + std::to_string(longest) + " cycles against a limit of " +
            std::to_string(limit));
  if (longest < limit) test.fail(kernel.name, "ARVALID waiting at least " + std::to_string(limit) + " cycles",
                                 std::to_string(longest));
  Record want;
  want.cls = kErrAxiStall;
  want.lane = 0;
  want.addr = scenario.ctas[0].param_addr & ~uint32_t{127};
  unsigned stalls = 0;
  for (const auto& record : result.records) {
    if (record.cls != kErrAxiStall) continue;
    stalls++;
    if (!(record == want)) test.fail(kernel.name, "the AR stall record " + describe(want), describe(record));
  }
  if (stalls != 1) test.fail(kernel.name, "one AXI_STALL record", std::to_string(stalls));
  uint32_t irq_status = bench.apb_read(kRegIrqStatus).data;
  if (!(irq_status & (1u << 2))) test.fail(kernel.name, "IRQ_STATUS.watchdog set", hex(irq_status));
  uint32_t axi_count = bench.apb_read(kRegErrCount + 4 * 6).data;
  if (axi_count != 1) test.fail(kernel.name, "ERR_COUNT6 1", std::to_string(axi_count));
  return test.finish();
}


// ---------------------------------------------------------------------------
// Local reset with 64 reads outstanding
// ---------------------------------------------------------------------------

int run_local_reset_64(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "reset_traffic", true, kernel, first)) return test.finish();
  if (!wait_for_reads(test, bench, kernel.name, 64)) return test.finish();
  test.note("local reset with " + std::to_string(bench.l2.reads_outstanding()) + " reads outstanding");

  CtaDesc after = case_desc(kernel.header, 100);
  LocalReset reset = local_reset_with_launch(test, bench, kernel.name, after, 30000);
  if (!reset.accepted) return test.finish();
  run_after_reset(test, bench, kernel, after);
  return test.finish();
}

// ---------------------------------------------------------------------------
// rst_ni with 64 reads outstanding, APB and a launch in the first cycle after
// ---------------------------------------------------------------------------

int run_reset_64(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "reset_traffic", true, kernel, first)) return test.finish();
  if (!wait_for_reads(test, bench, kernel.name, 64)) return test.finish();
  test.note("rst_ni with " + std::to_string(bench.l2.reads_outstanding()) + " reads outstanding");

  bench.strict_reset_ports = true;
  bench.distributor.clear_queue();
  bench.distributor.set_max_gap(0);
  CtaDesc after = case_desc(kernel.header, 100);
  bench.distributor.push(Test::to_bits(after));
  // A write in the first cycle, read back, then the ID
  const uint32_t enable = 0x15;
  uint64_t write_done = 0;
  ApbResult readback{0, true};
  ApbResult id{0, true};
  bool id_done = false;
  bench.apb.write(kRegIrqEnable, enable, [&](const ApbResult&) { write_done = bench.cycle(); });
  bench.apb.read(kRegIrqEnable, [&](const ApbResult& value) { readback = value; });
  bench.apb.read(kRegId, [&](const ApbResult& value) {
    id = value;
    id_done = true;
  });
  bench.reset(6, true);
  uint64_t release = bench.cycle() + 1;

  // Nothing of the old traffic may come back to the L2
  uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
  unsigned stray = 0;
  bench.every_cycle = [&](uint64_t) {
    if (bench.distributor.accepted().count(after.cta_id)) return;
    stray += bench.l2.stats().reads + bench.l2.stats().writes != requests;
  };
  bench.run_until([&] { return id_done; }, 50);
  if (!write_done || write_done + 1 - release > 4)
    test.fail(kernel.name, "the APB write offered in the first cycle after reset done by cycle 4",
              write_done ? "done at cycle " + std::to_string(write_done) : std::string("never done"));
  if (readback.error || readback.data != enable)
    test.fail(kernel.name, "IRQ_ENABLE " + hex(enable) + " read back after the first write", hex(readback.data));
  if (!id_done || id.data != kIdValue || id.error)
    test.fail(kernel.name, "ID " + hex(kIdValue) + " after the first accesses",
              id_done ? hex(id.data) : "no completion");
  bench.apb_write(kRegIrqEnable, kIrqAll);
  bench.run_until([&] { return bench.distributor.accepted().count(after.cta_id) != 0; }, 200);
  bench.every_cycle = nullptr;
  bench.strict_reset_ports = false;
  if (stray)
    test.fail(kernel.name, "no AXI request before the new CTA was accepted", std::to_string(stray) + " cycles");
  auto accepted = bench.distributor.accepted().find(after.cta_id);
  if (accepted == bench.distributor.accepted().end()) {
    test.fail(kernel.name, "the CTA offered in the first cycle after reset accepted", "never");
    return test.finish();
  }
  if (accepted->second < release + 2)
    test.fail(kernel.name,
              "the launch held in the first two cycles after reset (from cycle " + std::to_string(release) + ")",
              "accepted at cycle " + std::to_string(accepted->second));
  test.note("launch offered at cycle " + std::to_string(release) + " accepted at cycle " +
            std::to_string(accepted->second));
  run_after_reset(test, bench, kernel, after);
  return test.finish();
}

// ---------------------------------------------------------------------------
// A warp halted by SLVERR, quiesce, local reset, then a new CTA
// ---------------------------------------------------------------------------

int run_halt_quiesce(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "halt_quiesce", false, kernel, first)) return test.finish();

  if (!bench.run_until([&] { return bench.irq(); }, 20000)) {
    test.fail(kernel.name, "irq_o from the SLVERR halt", "never");
    return test.finish();
  }
  bench.run(100);
  if (!bench.distributor.reports().empty()) {
    test.fail(kernel.name, "CTA 0 still running when quiesce starts", "already reported");
    return test.finish();
  }

  const uint64_t quiesce_limit = 5000;
  bench.apb_write(kRegCtrl, kCtrlPolicy | kCtrlQuiesce);
  uint64_t start = bench.cycle();
  uint32_t status = 0;
  while (!(status & kStatusQuiesced) && bench.cycle() - start < quiesce_limit) status = bench.apb_read(kRegStatus).data;
  if (!(status & kStatusQuiesced)) {
    test.fail(kernel.name, "STATUS.quiesced within " + std::to_string(quiesce_limit) + " cycles of quiesce",
              "STATUS " + hex(status) + ", " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
  } else {
    test.note("quiesced " + std::to_string(bench.cycle() - start) + " cycles after the request");
    if (!bench.l2.idle())
      test.fail(kernel.name, "nothing outstanding on AXI with STATUS.quiesced",
                std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                    std::to_string(bench.l2.writes_outstanding()) + " writes");
    uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
    uint64_t issues = bench.monitor.slice_issues();
    bench.run(200);
    if (bench.l2.stats().reads + bench.l2.stats().writes != requests || bench.monitor.slice_issues() != issues)
      test.fail(kernel.name, "no issue and no AXI request while quiesced", "activity");
  }

  CtaDesc after = case_desc(kernel.header, 100);
  LocalReset reset = local_reset_with_launch(test, bench, kernel.name, after, 30000);
  auto report = bench.distributor.reports().find(0);
  if (report == bench.distributor.reports().end() ||
      report->second.done.status != static_cast<unsigned>(Status::Aborted))
    test.fail(kernel.name, "CTA 0 reported ABORTED",
              report == bench.distributor.reports().end() ? std::string("no report")
                                                          : "status " + std::to_string(report->second.done.status));
  if (!reset.accepted) return test.finish();
  run_after_reset(test, bench, kernel, after);
  return test.finish();
}

// ---------------------------------------------------------------------------
// Scattered single-word stores: W-channel beats per cycle
// ---------------------------------------------------------------------------

int run_store_scatter(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("store_scatter", kernel)) return test.finish();
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  RunResult result;
  test.run(scenario, result);

  // Every lane's store is one line piece, so one AW and four beats
  uint64_t stores = 0;
  for (const auto& desc : scenario.ctas) stores += 8ull * desc.threads;
  const L2Stats& stats = bench.l2.stats();
  if (stats.writes != stores)
    test.fail(kernel.name, std::to_string(stores) + " write bursts", std::to_string(stats.writes));
  uint64_t window = stats.last_write_beat - stats.first_write_beat + 1;
  char text[200];
  std::snprintf(text, sizeof text,
                "scattered-store W beats %.3f per cycle over %llu cycles (%llu beats, %u writes outstanding at most)",
                stats.write_beats ? static_cast<double>(stats.write_beats) / static_cast<double>(window) : 0.0,
                static_cast<unsigned long long>(window), static_cast<unsigned long long>(stats.write_beats),
                stats.max_writes_outstanding);
  test.note(text);
  return test.finish();
}

// ---------------------------------------------------------------------------
// A ganged store stream beside lone warps of other CTAs: a gang's store must
// wait while any member slice has its share of ordered collectors full, or
// the stores take every collector and the lone warps' ALU work stops
// ---------------------------------------------------------------------------


// With at least four collectors of a slice left to ALU work, a ready lone
// warp waits for the 64-cycle claim and a turn of each claimant ahead of it.
// We measured at most 364 cycles over five seeds, and 2,184 cycles or more
// with gangs of four exempt from the limit.
constexpr uint64_t kAluWaitLimit = 1000;

int run_store_stream(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_store_stream", kernel)) return test.finish();
  if (bench.num_slices() < 4) {
    test.fail(kernel.name, "a build with 4 slices", std::to_string(bench.num_slices()));
    return test.finish();
  }

  // CTA 0 stores in 16 gangs of four, CTAs 1 and 2 run 64 lone warps
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  scenario.ctas[0].threads = 512;
  scenario.ctas[0].gang_size = 4;
  uint32_t lone_entry = pc_of(kernel, kOpExit) + 8;
  for (size_t cta = 1; cta < scenario.ctas.size(); cta++) scenario.ctas[cta].entry_pc = lone_entry;

  // Waits of lone warps between two ALU issues, and the ALU issues that come
  // while CTA 0 still runs
  std::map<std::pair<unsigned, unsigned>, uint64_t> last_alu;
  uint64_t longest = 0, beside = 0, lone_alu = 0;
  uint32_t longest_pc = 0;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid || warp.cta_id == 0) return;
    auto key = std::make_pair(slice, issue.slot);
    if (issue.op == kOpStg || issue.op == kOpExit) {
      last_alu.erase(key);
      return;
    }
    lone_alu++;
    beside += !bench.distributor.reports().count(0);
    auto found = last_alu.find(key);
    if (found != last_alu.end() && cycle - found->second > longest) {
      longest = cycle - found->second;
      longest_pc = issue.pc;
    }
    last_alu[key] = cycle;
  };
  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;

  unsigned watchdogs = count_class(result.records, kErrWatchdog);
  if (watchdogs) test.fail(kernel.name, "no WATCHDOG record", std::to_string(watchdogs) + " records");
  test.note(kernel.name + ": " + std::to_string(beside) + " of " + std::to_string(lone_alu) +
            " lone ALU issues while the gangs ran, longest wait between two of a warp " + std::to_string(longest) +
            " cycles (at " + hex(longest_pc) + ")");
  if (beside * 2 < lone_alu)
    test.fail(kernel.name, "most lone ALU issues while the gangs store",
              std::to_string(beside) + " of " + std::to_string(lone_alu));
  if (longest > kAluWaitLimit)
    test.fail(kernel.name, "lone warps wait at most " + std::to_string(kAluWaitLimit) + " cycles between ALU issues",
              std::to_string(longest) + " cycles before " + hex(longest_pc));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Write responses held back for 3,000 cycles while lone warps loop on FMAs
// ---------------------------------------------------------------------------

constexpr uint64_t kStoreStallCycles = 3000;

int run_store_stall_loop(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("store_stall_loop", kernel)) return test.finish();

  // CTA 0 stores, CTAs 1 and 2 loop
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  uint32_t loop_entry = pc_of(kernel, kOpExit) + 8;
  for (size_t cta = 1; cta < scenario.ctas.size(); cta++) {
    scenario.ctas[cta].entry_pc = loop_entry;
    scenario.ctas[cta].threads = 64;
  }
  const uint64_t store_groups = 6 * ((scenario.ctas[0].threads + 7) / 8);

  // The window opens at the first write the L2 takes
  uint64_t window_start = 0;
  bench.every_cycle = [&](uint64_t cycle) {
    if (window_start || bench.l2.stats().writes == 0) return;
    window_start = cycle;
    bench.l2.stall(cycle, cycle + kStoreStallCycles, kL2B);
  };

  // Store progress at every exit of a looping warp
  struct LoopExit {
    uint64_t cycle;
    unsigned writes_open;
    uint64_t stores_issued;
  };
  std::vector<LoopExit> exits;
  uint64_t stores_issued = 0, loop_ffmas = 0, ffmas_in_window = 0, first_ffma = 0;
  uint64_t last_loop_done = 0;
  unsigned loops_done = 0;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid) return;
    if (warp.cta_id == 0) {
      stores_issued += issue.op == kOpStg;
      return;
    }
    if (issue.op == kOpFfma) {
      if (!first_ffma) first_ffma = cycle;
      loop_ffmas++;
      ffmas_in_window += window_start && cycle < window_start + kStoreStallCycles;
    }
    // The FADD after the loop marks a warp's loop as finished. Its EXIT takes
    // the LSU input, so it may wait for the writes like any other LSU work.
    if (issue.op == kOpFadd) {
      last_loop_done = cycle;
      loops_done++;
    }
    if (issue.op == kOpExit) exits.push_back({cycle, bench.l2.writes_outstanding(), stores_issued});
  };
  RunResult result;
  test.run(scenario, result);
  bench.every_cycle = nullptr;
  bench.issue_hook = nullptr;

  if (!window_start) {
    test.fail(kernel.name, "a write to open the stall window", "none");
    return test.finish();
  }
  uint64_t window_end = window_start + kStoreStallCycles;
  if (exits.empty()) {
    test.fail(kernel.name, "exits of the looping warps", "none");
    return test.finish();
  }
  const LoopExit& last = exits.back();
  test.note(kernel.name + ": writes held from cycle " + std::to_string(window_start) + " to " +
            std::to_string(window_end) + ", loop FMAs from cycle " + std::to_string(first_ffma) +
            ", last loop exit at cycle " + std::to_string(last.cycle) + " with " +
            std::to_string(last.writes_open) + " writes open and " + std::to_string(last.stores_issued) + " of " +
            std::to_string(store_groups) + " store groups issued, " + std::to_string(ffmas_in_window) + " of " +
            std::to_string(loop_ffmas) + " loop FMAs inside the window, last loop finished at cycle " +
            std::to_string(last_loop_done));
  if (loops_done != exits.size() || last_loop_done >= window_end)
    test.fail(kernel.name,
              "every looping warp finishes its loop before the writes resume at cycle " + std::to_string(window_end),
              std::to_string(loops_done) + " loops finished, the last at cycle " + std::to_string(last_loop_done));
  if (ffmas_in_window * 2 < loop_ffmas)
    test.fail(kernel.name, "most loop FMAs issued while the writes are held",
              std::to_string(ffmas_in_window) + " of " + std::to_string(loop_ffmas));
  if (last.writes_open == 0 || last.stores_issued >= store_groups)
    test.fail(kernel.name, "stores still waiting when the loops end",
              std::to_string(last.writes_open) + " writes open, " + std::to_string(last.stores_issued) + " of " +
                  std::to_string(store_groups) + " store groups issued");
  return test.finish();
}

// ---------------------------------------------------------------------------
// AWREADY or ARREADY held low past a short watchdog limit: one AXI_STALL
// record, the interrupt, and then an exact run
// ---------------------------------------------------------------------------


int run_axi_stall(Bench& bench, const SimOptions& options, unsigned channel) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("axi_stall", kernel)) return test.finish();
  apply_l2_profile(bench.l2.config(), "fast");
  const bool write = channel != kL2Ar;
  const std::string label = kernel.name + (channel == kL2Ar ? " AR" : channel == kL2Aw ? " AW" : " W");
  const unsigned lane = channel == kL2Ar ? 0 : channel == kL2Aw ? 1 : 2;

  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.allowed_classes = {kErrAxiStall};
  scenario.expect_irq = true;
  uint32_t limit = 0;
  scenario.after_launch = [&] {
    bench.apb_write(kRegWatchdog, kStallLimit);
    limit = bench.apb_read(kRegWatchdog).data;
  };

  // Writes or reads taken before the window opens; reads count the fills too
  const uint64_t trigger = write ? 8 : 24;
  bool opened = false;
  bench.every_cycle = [&](uint64_t cycle) {
    const L2Stats& stats = bench.l2.stats();
    if (opened || (write ? stats.writes : stats.reads) < trigger) return;
    opened = true;
    bench.l2.stall(cycle, cycle + kStallWindow, channel);
  };
  RunResult result;
  test.run(scenario, result);
  bench.every_cycle = nullptr;

  if (limit != kStallLimit) test.fail(label, "WATCHDOG " + std::to_string(kStallLimit), std::to_string(limit));
  const L2Stall& window = bench.l2.stall_window();
  bool waited = channel == kL2Ar ? window.ar_waited : channel == kL2Aw ? window.aw_waited : window.w_waited;
  uint32_t addr = channel == kL2Ar ? window.ar_addr : channel == kL2Aw ? window.aw_addr : window.w_addr;
  uint64_t wait_cycle = channel == kL2Ar   ? window.ar_wait_cycle
                        : channel == kL2Aw ? window.aw_wait_cycle
                                           : window.w_wait_cycle;
  if (!opened || !waited) {
    test.fail(label, "a request waiting in the stall window", opened ? "none waited" : "window never opened");
    return test.finish();
  }
  if (window.end - wait_cycle < kStallLimit + kStallLate)
    test.fail(label, "a wait of more than " + std::to_string(kStallLimit + kStallLate) + " cycles",
              std::to_string(window.end - wait_cycle) + " cycles");
  test.note(label + ": request to " + hex(addr) + " waiting from cycle " + std::to_string(wait_cycle) +
            ", ready again at cycle " + std::to_string(window.end) + ", irq_o at cycle " +
            std::to_string(bench.irq_rise()));

  // Exactly one record of the held channel, with the channel in lane and the
  // waiting address. Holding W leaves writes whose address was taken without
  // a response, so the B counter may reach the limit as well.
  unsigned held_records = 0, stall_records = 0;
  for (const auto& record : result.records) {
    if (record.cls != kErrAxiStall) continue;
    stall_records++;
    bool quiet = !record.warp && !record.cta && !record.syndrome && !record.resp && !record.pc;
    if (channel == kL2W && record.lane == 4 && !record.addr && quiet) continue;
    held_records++;
    if (record.lane != lane || record.addr != addr || !quiet)
      test.fail(label,
                "AXI_STALL lane " + std::to_string(lane) + " addr " + hex(addr) + ", warp, cta, syndrome, resp, pc 0",
                "lane " + std::to_string(record.lane) + " addr " + hex(record.addr) + " warp " +
                    std::to_string(record.warp) + " cta " + std::to_string(record.cta) + " syndrome " +
                    std::to_string(record.syndrome) + " resp " + std::to_string(record.resp) + " pc " +
                    hex(record.pc));
  }
  if (held_records != 1)
    test.fail(label, "exactly one AXI_STALL record of lane " + std::to_string(lane), std::to_string(held_records));
  uint64_t rise = bench.irq_rise();
  if (!rise || rise + kStallEarly < wait_cycle + kStallLimit || rise > wait_cycle + kStallLimit + kStallLate)
    test.fail(label, "irq_o between " + std::to_string(wait_cycle + kStallLimit - kStallEarly) + " and " +
                         std::to_string(wait_cycle + kStallLimit + kStallLate),
              rise ? "cycle " + std::to_string(rise) : std::string("never"));
  uint32_t irq_status = bench.apb_read(kRegIrqStatus).data;
  if (!(irq_status & kIrqWatchdog)) test.fail(label, "IRQ_STATUS.watchdog set", hex(irq_status));
  uint32_t axi_count = bench.apb_read(kRegErrCount + 4 * kErrCountAxi).data;
  if (axi_count != stall_records)
    test.fail(label, "ERR_COUNT6 " + std::to_string(stall_records), std::to_string(axi_count));
  return test.finish();
}

// ---------------------------------------------------------------------------
// A watchdog limit of a few dozen cycles with 32 ready warps per slice: the
// watchdog still fires, on real warps at PCs of their own path
// ---------------------------------------------------------------------------

constexpr uint32_t kShortWatchdog = 40;

int run_watchdog_fires(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("watchdog_alu", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  // The limit is shorter than the L2's answer, so the AXI port's read and
  // write channels report their stalls too (checked below)
  scenario.allowed_classes = {kErrWatchdog, kErrAxiStall};
  scenario.expect_irq = true;
  scenario.trace_pcs = true;
  uint32_t limit = 0;
  scenario.after_launch = [&] {
    bench.apb_write(kRegWatchdog, kShortWatchdog);
    limit = bench.apb_read(kRegWatchdog).data;
  };
  RunResult result;
  test.run(scenario, result);
  if (limit != kShortWatchdog)
    test.fail(kernel.name, "WATCHDOG " + std::to_string(kShortWatchdog), std::to_string(limit));

  unsigned records = count_class(result.records, kErrWatchdog);
  test.note(kernel.name + ": " + std::to_string(records) + " WATCHDOG records held at the end");
  if (!records) test.fail(kernel.name, "WATCHDOG records with a limit of " + std::to_string(kShortWatchdog), "none");

  // A record names a warp that some launched CTA had in that slot, at a PC
  // the model retired for that warp
  unsigned bad = 0;
  for (const auto& record : result.records) {
    if (record.cls != kErrWatchdog) continue;
    bool warp_found = false, pc_found = false;
    for (const auto& [cta_id, trace] : bench.monitor.traces()) {
      if (trace.cta_slot != record.cta) continue;
      auto base = trace.tid_base.find(record.warp);
      if (base == trace.tid_base.end()) continue;
      warp_found = true;
      auto model = result.model.find(cta_id);
      if (model == result.model.end()) continue;
      unsigned narrow = base->second / kLanes;
      pc_found |= narrow < model->second.warp_pcs.size() && model->second.warp_pcs[narrow].count(record.pc);
    }
    if ((!warp_found || !pc_found) && bad++ < 4)
      test.fail(kernel.name, "a WATCHDOG record on a resident warp at a PC of its path",
                "warp " + hex(record.warp) + " CTA slot " + std::to_string(record.cta) + " pc " + hex(record.pc) +
                    (warp_found ? " (PC off the path)" : " (no such warp)"));
  }
  for (const auto& record : result.records)
    if (record.cls == kErrAxiStall && record.lane != 3 && record.lane != 4)
      test.fail(kernel.name, "AXI_STALL records only on the R or B channel (lane 3 or 4)",
                "lane " + std::to_string(record.lane) + " addr " + hex(record.addr));
  uint32_t irq_status = bench.apb_read(kRegIrqStatus).data;
  if (!(irq_status & kIrqWatchdog)) test.fail(kernel.name, "IRQ_STATUS.watchdog set", hex(irq_status));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Branch-dense gangs beside barrier arrivals queued behind scattered stores
// ---------------------------------------------------------------------------

constexpr unsigned kOpBar = 0x61;

int run_branch_barrier_scatter(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("branch_barrier_scatter", kernel)) return test.finish();

  // CTA 0 stores and waits at barriers, CTA 1 branches in gangs of four
  // and CTA 2 in gangs of two. The two-slice build takes gangs of two and
  // half the warps, so that all three CTAs are resident together.
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  uint32_t branch_entry = pc_of(kernel, kOpExit) + 8;
  scenario.ctas[1].entry_pc = branch_entry;
  scenario.ctas[1].gang_size = bench.num_slices() >= 4 ? 4 : 2;
  scenario.ctas[2].entry_pc = branch_entry;
  scenario.ctas[2].gang_size = 2;
  scenario.ctas[2].threads = 128;
  if (bench.num_slices() < 4) {
    scenario.ctas[0].threads = 128;
    scenario.ctas[1].threads = 128;
  }

  uint64_t first_bar = 0, last_bar = 0;
  std::vector<uint64_t> branches;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid) return;
    if (warp.cta_id == 0 && issue.op == kOpBar) {
      if (!first_bar) first_bar = cycle;
      last_bar = cycle;
    }
    if (warp.cta_id != 0 && issue.op == kOpBra) branches.push_back(cycle);
  };
  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;

  uint64_t beside = static_cast<uint64_t>(std::count_if(
      branches.begin(), branches.end(), [&](uint64_t cycle) { return cycle >= first_bar && cycle <= last_bar; }));
  test.note(kernel.name + ": barriers issued from cycle " + std::to_string(first_bar) + " to " +
            std::to_string(last_bar) + ", " + std::to_string(beside) + " of " + std::to_string(branches.size()) +
            " gang branch issues in that span");
  if (!first_bar || beside == 0)
    test.fail(kernel.name, "gang branches issued while barrier arrivals queue", std::to_string(beside));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Lone warps beside ganged branches and barriers: only ganged groups claim
// event credits, so a lone branch, barrier or exit gets its credit from the
// round robin alone
// ---------------------------------------------------------------------------

constexpr unsigned kCreditBarrierRounds = 24;
constexpr unsigned kErrBarrier = 15;

int run_lone_credits(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("lone_credits", kernel)) return test.finish();

  // CTAs 0 and 1 run the barrier loop in gangs of four, CTA 2 in pairs and
  // CTA 3 in lone warps, and CTA 4 runs the branch loop in lone warps. Each
  // takes a quarter of the slots of every slice or, for the lone CTAs, an
  // eighth. The two-slice build has no gangs of four and half the slots.
  const bool four = bench.num_slices() >= 4;
  const unsigned slots = bench.num_slices() * bench.warps_per_slice();
  const uint32_t spin_entry = pc_of(kernel, kOpExit) + 8;
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.ctas.clear();
  const unsigned gangs[] = {four ? 4u : 2u, four ? 4u : 2u, 2, 1, 1};
  for (uint32_t cta = 0; cta < 5; cta++) {
    CtaDesc desc = case_desc(kernel.header, cta);
    desc.gang_size = gangs[cta];
    desc.threads = kLanes * (cta < 3 ? slots / 4 : slots / 8);
    if (cta == 4) desc.entry_pc = spin_entry;
    scenario.ctas.push_back(desc);
  }
  const std::set<uint32_t> lone = {3, 4};
  const uint32_t barrier_cta = 3;
  const unsigned barrier_warps = scenario.ctas[barrier_cta].threads / kLanes;

  // Waits of a lone warp: from a branch to its next issue, from the release
  // of a barrier (the last arrival of its CTA, or its own arrival if later)
  // to its next issue, and from its CTA's last exit to the CTA's report
  struct Wait {
    uint64_t cycles = 0, at = 0;
    unsigned warp = 0;
    uint32_t pc = 0;
    void take(uint64_t wait, uint64_t cycle, unsigned slice, unsigned slot, uint32_t from_pc) {
      if (wait <= cycles) return;
      cycles = wait;
      at = cycle;
      warp = slice * kMaxSlots + slot;
      pc = from_pc;
    }
  };
  Wait lone_branch, lone_barrier, gang_branch;
  struct Pending {
    uint64_t since = 0;
    uint32_t pc = 0;
    bool barrier = false;
    unsigned round = 0;
  };
  std::map<std::pair<unsigned, unsigned>, Pending> pending;
  std::map<unsigned, unsigned> arrivals;  // per lone warp of the barrier CTA
  std::vector<uint64_t> released;          // cycle of the last arrival of each round
  unsigned barrier_issues = 0, early = 0, lone_branches = 0;
  uint64_t early_cycle = 0;
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid) return;
    const bool is_lone = lone.count(warp.cta_id) != 0;
    const std::pair<unsigned, unsigned> key{slice, issue.slot};
    auto open = pending.find(key);
    if (open != pending.end()) {
      const Pending& from = open->second;
      if (!from.barrier) {
        (is_lone ? lone_branch : gang_branch).take(cycle - from.since, cycle, slice, issue.slot, from.pc);
      } else if (from.round < released.size()) {
        uint64_t start = std::max(from.since, released[from.round]);
        lone_barrier.take(cycle - start, cycle, slice, issue.slot, from.pc);
      } else if (!early++) {
        early_cycle = cycle;
      }
      pending.erase(open);
    }
    if (issue.op == kOpBra) {
      pending[key] = {cycle, issue.pc, false, 0};
      lone_branches += is_lone;
    } else if (issue.op == kOpBar && warp.cta_id == barrier_cta) {
      unsigned round = arrivals[slice * kMaxSlots + issue.slot]++;
      pending[key] = {cycle, issue.pc, true, round};
      if (++barrier_issues % barrier_warps == 0) released.push_back(cycle);
    }
  };
  uint32_t limit = 0;
  scenario.after_launch = [&] { limit = bench.apb_read(kRegWatchdog).data & 0xffff; };

  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;

  // Every lone warp exits and its CTA reports
  uint64_t exit_wait = 0;
  uint32_t exit_cta = 0;
  for (uint32_t cta : lone) {
    const CtaTrace* trace = bench.monitor.trace(cta);
    auto report = bench.distributor.reports().find(cta);
    unsigned exited = 0;
    uint64_t last_exit = 0;
    if (trace)
      for (const auto& thread : trace->thread) {
        exited += thread.exited;
        last_exit = std::max(last_exit, thread.exit_cycle);
      }
    if (exited != scenario.ctas[cta].threads)
      test.fail(kernel.name, "every thread of lone CTA " + std::to_string(cta) + " exited",
                std::to_string(exited) + " of " + std::to_string(scenario.ctas[cta].threads));
    if (report == bench.distributor.reports().end()) {
      test.fail(kernel.name, "a report for lone CTA " + std::to_string(cta), "none");
    } else if (last_exit && report->second.cycle - last_exit > exit_wait) {
      exit_wait = report->second.cycle - last_exit;
      exit_cta = cta;
    }
  }

  // Starvation shows in no record, because a warp whose event waits for its
  // credit is not ready and its watchdog count stands still, so we hold each
  // wait to the watchdog limit that would flag a ready warp
  unsigned watchdogs = count_class(result.records, kErrWatchdog);
  unsigned barriers = count_class(result.records, kErrBarrier);
  if (watchdogs || barriers)
    test.fail(kernel.name, "no WATCHDOG and no BARRIER record",
              std::to_string(watchdogs) + " WATCHDOG and " + std::to_string(barriers) + " BARRIER records");
  if (early)
    test.fail(kernel.name, "no lone warp issuing past the barrier before the last arrival of its CTA",
              std::to_string(early) + " issues, the first at cycle " + std::to_string(early_cycle));
  if (!lone_branches || released.size() != kCreditBarrierRounds)
    test.fail(kernel.name,
              "lone branches and " + std::to_string(kCreditBarrierRounds) + " barrier rounds of lone CTA " +
                  std::to_string(barrier_cta),
              std::to_string(lone_branches) + " branches and " + std::to_string(released.size()) + " rounds");
  if (!limit) test.fail(kernel.name, "a WATCHDOG limit other than 0", "0");
  const std::pair<const char*, const Wait*> waits[] = {{"branch", &lone_branch}, {"barrier", &lone_barrier}};
  for (const auto& [what, wait] : waits)
    if (limit && wait->cycles >= limit)
      test.fail(kernel.name, std::string("every lone ") + what + " followed by an issue within the WATCHDOG limit of " +
                                 std::to_string(limit) + " cycles",
                std::to_string(wait->cycles) + " cycles for warp " + hex(wait->warp) + " after " + hex(wait->pc) +
                    ", next issue at cycle " + std::to_string(wait->at));
  if (limit && exit_wait >= limit)
    test.fail(kernel.name, "lone CTA reports within " + std::to_string(limit) + " cycles of their last exit",
              std::to_string(exit_wait) + " cycles for CTA " + std::to_string(exit_cta));

  test.note(kernel.name + ": longest lone wait " + std::to_string(lone_branch.cycles) + " cycles after a branch (warp " +
            hex(lone_branch.warp) + ", pc " + hex(lone_branch.pc) + "), " + std::to_string(lone_barrier.cycles) +
            " after a barrier release, " + std::to_string(exit_wait) + " from the last exit to the report; " +
            "ganged branches " + std::to_string(gang_branch.cycles) + "; WATCHDOG limit " + std::to_string(limit) +
            "; " + std::to_string(lone_branches) + " lone branches in " + std::to_string(bench.cycle()) + " cycles");
  return test.finish();
}

// ---------------------------------------------------------------------------
// A single-bit register error whose scrub is queued as quiesce starts, then
// a local reset and a new CTA
// ---------------------------------------------------------------------------


int run_quiesce_scrub_reset(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  if (!start_traffic(test, bench, "quiesce_scrub", false, kernel, first)) return test.finish();
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, kernel.code);
  std::map<uint32_t, CtaResult> expected;
  for (const auto& desc : first.ctas) expected[desc.cta_id] = model.run_cta(desc);

  // Every thread of both CTAs inside the loop
  auto in_loop = [&] {
    for (const auto& desc : first.ctas) {
      const CtaTrace* trace = bench.monitor.trace(desc.cta_id);
      if (!trace || trace->thread.size() < desc.threads) return false;
      for (uint32_t t = 0; t < desc.threads; t++)
        if (trace->thread[t].retired < kScrubPrologue + 4) return false;
    }
    return true;
  };
  if (!bench.run_until(in_loop, 50000)) {
    test.fail(kernel.name, "every thread inside the loop", "not within 50000 cycles");
    return test.finish();
  }

  // One bit of r5 in lane 0 of every warp of CTA 0. We quiesce as soon as
  // ERR_COUNT0 shows the first correction, so its scrub is likely still queued.
  const unsigned reg = 5;
  unsigned flips = 0;
  for (unsigned slice = 0; slice < bench.num_slices(); slice++)
    for (unsigned slot = 0; slot < bench.warps_per_slice(); slot++) {
      const WarpSlot& warp = bench.monitor.warp(slice, slot);
      if (!warp.valid || warp.cta_id != 0) continue;
      int ram = regfile_ram(slice, (reg + slot) % kBanks);
      if (ram < 0) {
        test.fail(kernel.name, "the register bank RAM", "none found");
        return test.finish();
      }
      bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(warp.row_base + reg / 4), 3, bench.cycle());
      flips++;
    }
  uint64_t flip_cycle = bench.cycle();
  uint32_t corrected_count = 0;
  while (!corrected_count && bench.cycle() - flip_cycle < kCorrectionWait)
    corrected_count = bench.apb_read(kRegErrCount).data;
  if (!corrected_count) {
    test.fail(kernel.name, "ERR_COUNT0 moving within " + std::to_string(kCorrectionWait) + " cycles of the flips",
              "0");
    return test.finish();
  }
  uint64_t found = bench.cycle() - flip_cycle;
  uint64_t took = quiesce(test, bench, kernel.name, kCtrlPolicy);
  if (took)
    test.note(kernel.name + ": " + std::to_string(flips) + " bits flipped, first correction counted after " +
              std::to_string(found) + " cycles, quiesced " + std::to_string(took) + " cycles later");

  // Registers set before the loop are final and must hold the model's values
  for (const auto& desc : first.ctas)
    compare_early_registers(test, bench, kernel, desc, expected[desc.cta_id], {1, 2, 5, 6, 7, 8},
                            kScrubPrologue);

  CtaDesc after = case_desc(kernel.header, 100);
  LocalReset reset = local_reset_with_launch(test, bench, kernel.name, after, 30000);
  check_aborted(test, bench, kernel.name, first.ctas);
  if (!reset.accepted) return test.finish();
  run_after_reset(test, bench, kernel, after);

  // The flips were found and corrected, which queues the scrubs
  std::vector<Record> records = test.drain_records(kernel.name);
  unsigned corrected = count_class(records, kErrRfCorrected);
  if (!corrected) test.fail(kernel.name, "RF_CORRECTED records of the flipped rows", "none");
  for (const auto& record : records)
    if (record.cls != kErrRfCorrected)
      test.fail(kernel.name, "only RF_CORRECTED records", "class " + std::to_string(record.cls));
  test.note(kernel.name + ": " + std::to_string(corrected) + " RF_CORRECTED records");
  return test.finish();
}

// ---------------------------------------------------------------------------
// CTRL.precise clear, SLVERR on a load that a later load and store follow,
// then quiesce and local reset
// ---------------------------------------------------------------------------

constexpr uint32_t kCtrlImprecise = 0x3;
constexpr unsigned kImprecisePrologue = 4;

int run_imprecise_axi_quiesce(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("imprecise_axi", kernel)) return test.finish();
  Scenario first = case_scenario(kernel, Variant{}, true);
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, kernel.code);
  for (const auto& region : kernel.header.errors) model.add_error_region(region);
  CtaResult expected = model.run_cta(first.ctas[0]);
  if (!expected.has_error || expected.first_error.cls != kErrAxiRead) {
    test.fail(kernel.name, "an AXI_READ fault in the model", "class " + std::to_string(expected.first_error.cls));
    return test.finish();
  }

  test.load_memory(first);
  bench.reset(10);
  test.setup(kernel.name, true);
  bench.apb_write(kRegCtrl, kCtrlImprecise);
  for (const auto& desc : first.ctas) bench.distributor.push(Test::to_bits(desc));

  if (!bench.run_until([&] { return bench.irq(); }, 20000)) {
    test.fail(kernel.name, "irq_o from the SLVERR halt", "never");
    return test.finish();
  }
  bench.run(100);
  if (!bench.distributor.reports().empty()) {
    test.fail(kernel.name, "CTA 0 still running when quiesce starts", "already reported");
    return test.finish();
  }
  uint64_t took = quiesce(test, bench, kernel.name, kCtrlImprecise);
  if (took) test.note(kernel.name + ": quiesced after " + std::to_string(took) + " cycles");
  compare_early_registers(test, bench, kernel, first.ctas[0], expected, {1, 2, 3}, kImprecisePrologue);

  CtaDesc after = case_desc(kernel.header, 100);
  LocalReset reset = local_reset_with_launch(test, bench, kernel.name, after, 30000);
  check_aborted(test, bench, kernel.name, first.ctas);
  if (reset.accepted) run_after_reset(test, bench, kernel, after);

  // One AXI_READ record, the one the model gives
  std::vector<Record> records = test.drain_records(kernel.name);
  const CtaTrace* trace = bench.monitor.trace(first.ctas[0].cta_id);
  const ErrorRecord& want = expected.first_error;
  if (records.size() != 1 || !trace) {
    std::string listed;
    for (const auto& record : records)
      listed += " (class " + std::to_string(record.cls) + " warp " + hex(record.warp) + " pc " + hex(record.pc) + ")";
    test.fail(kernel.name, "one record", std::to_string(records.size()) + " records:" + listed);
    return test.finish();
  }
  const Record& got = records[0];
  auto base = trace->tid_base.find(got.warp);
  uint32_t thread = base == trace->tid_base.end() ? 0xffffffffu : base->second + got.lane;
  if (got.cls != want.cls || got.pc != want.pc || got.addr != want.addr || got.resp != want.resp ||
      thread != want.thread || got.cta != trace->cta_slot || got.syndrome)
    test.fail(kernel.name,
              "record class " + std::to_string(want.cls) + " pc " + hex(want.pc) + " addr " + hex(want.addr) +
                  " resp " + std::to_string(want.resp) + " thread " + std::to_string(want.thread) + " CTA slot " +
                  std::to_string(trace->cta_slot),
              "class " + std::to_string(got.cls) + " pc " + hex(got.pc) + " addr " + hex(got.addr) + " resp " +
                  std::to_string(got.resp) + " thread " + std::to_string(static_cast<int32_t>(thread)) +
                  " CTA slot " + std::to_string(got.cta) + " syndrome " + std::to_string(got.syndrome));
  return test.finish();
}

using Runner = std::function<int(Bench&, const SimOptions&)>;

Runner poison_runner(PoisonCase poison_case) {
  return [poison_case](Bench& bench, const SimOptions& options) { return run_poison(bench, options, poison_case); };
}

// Table errors of two slices found in one cycle: a joined gang of two whose
// leader row holds a single-bit error and whose member row holds a double-bit
// error. The gang's next ganged branch reads both rows in the same cycle, and
// each error must get its own record.
int run_table_pair(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("table_flip", kernel)) return test.finish();
  if (bench.num_slices() < 2) {
    test.fail(kernel.name, "a build with two slices or more", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Variant variant;
  variant.gang = 2;
  Scenario scenario = case_scenario(kernel, variant, true);
  const uint32_t victim = 1;
  scenario.not_modelled = {victim};
  scenario.allowed_classes = {kErrTableParity};
  scenario.corrected_allowed = true;

  unsigned leader_slice = 0, member_slice = 0, slot = 0;
  int leader_ram = -1, member_ram = -1;
  bool armed = false, plant_due = false, flipped = false;
  uint64_t flip_cycle = 0;
  const uint32_t join_pc = pc_of(kernel, kOpSub);
  bench.issue_hook = [&](unsigned issue_slice, const Issue& issue, uint64_t) {
    if (armed && !flipped && issue_slice == leader_slice && issue.slot == slot && issue.pc == join_pc)
      plant_due = true;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (!plant_due || flipped) return;
    bench.faults.flip(static_cast<unsigned>(leader_ram), static_cast<int>(slot), 0, cycle);
    bench.faults.flip(static_cast<unsigned>(member_ram), static_cast<int>(slot), 0, cycle);
    bench.faults.flip(static_cast<unsigned>(member_ram), static_cast<int>(slot), 1, cycle);
    test.note_flips();
    flipped = true;
    flip_cycle = cycle;
  };

  scenario.after_launch = [&] {
    unsigned warps = narrow_warps(scenario.ctas);
    if (!bench.run_until([&] { return placed_warps(bench.monitor) == warps; }, 100000)) return;
    bench.run(300);
    bool leader_found = false, member_found = false;
    unsigned member_slot = 0;
    for (unsigned s = 0; s < bench.num_slices(); s++)
      for (unsigned w = 0; w < kMaxSlots; w++) {
        const WarpSlot& warp = bench.monitor.warp(s, w);
        if (!warp.valid || warp.cta_id != victim) continue;
        if (warp.tid_base == 0) {
          leader_slice = s;
          slot = w;
          leader_found = true;
        }
        if (warp.tid_base == kLanes) {
          member_slice = s;
          member_slot = w;
          member_found = true;
        }
      }
    if (!leader_found || !member_found || member_slot != slot || member_slice == leader_slice) {
      test.fail(kernel.name, "narrow warps 0 and 1 of CTA 1 ganged at one slot in two slices", "not placed so");
      return;
    }
    leader_ram = table_ram(leader_slice, bench.num_slices());
    member_ram = table_ram(member_slice, bench.num_slices());
    if (leader_ram < 0 || member_ram < 0) {
      test.fail(kernel.name, "split and merge table RAMs of both slices", "not in this build");
      return;
    }
    armed = true;
  };

  RunResult result;
  test.run_and_unhook(scenario, result);
  if (!flipped) {
    test.fail(kernel.name, "the gang's leader issuing " + hex(join_pc) + " after placement", "never");
    return test.finish();
  }
  test.note("rows of slot " + std::to_string(slot) + " flipped in slices " + std::to_string(leader_slice) + " and " +
            std::to_string(member_slice) + " at cycle " + std::to_string(flip_cycle));

  // The PC of a table record is checked by table_sbe and table_dbe
  const CtaTrace* trace = bench.monitor.trace(victim);
  const unsigned cta_slot = trace ? trace->cta_slot : 0;
  struct Want {
    unsigned cls, slice, syndrome;
  };
  for (const Want& want : {Want{kErrTableCorrected, leader_slice, bench.syndrome_of({0})},
                           Want{kErrTableParity, member_slice, bench.syndrome_of({0, 1})}}) {
    unsigned warp = want.slice * kMaxSlots + slot;
    bool found = std::any_of(result.records.begin(), result.records.end(), [&](const Record& record) {
      return record.cls == want.cls && record.warp == warp && record.cta == cta_slot && record.addr == slot &&
             record.syndrome == want.syndrome;
    });
    if (!found)
      test.fail(kernel.name,
                "a record of class " + std::to_string(want.cls) + " for warp " + hex(warp) + " at row " +
                    std::to_string(slot),
                "none among " + std::to_string(result.records.size()) + " records");
  }
  auto report = bench.distributor.reports().find(victim);
  if (report == bench.distributor.reports().end() ||
      report->second.done.status != static_cast<unsigned>(Status::Killed))
    test.fail(kernel.name, "CTA 1 KILLED", "another report or none");
  return test.finish();
}

Runner table_runner(bool gang_table, bool double_bit) {
  return [gang_table, double_bit](Bench& bench, const SimOptions& options) {
    return run_table_error(bench, options, gang_table, double_bit);
  };
}

const std::map<std::string, Runner>& registry() {
  static const std::map<std::string, Runner> tests = {
      {"launch_error", run_launch_error},
      {"placement_33", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 33); }},
      {"placement_40", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 40); }},
      {"placement_64", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 64); }},
      {"launch_partial_gangs", run_partial_gangs},
      {"reset_mid", run_reset},
      {"double_bit", run_double_bit},
      {"local_reset", run_local_reset},
      {"random_errors", run_random_errors},
      {"mixed_ctas", run_mixed},
      {"slot_reuse", run_slot_reuse},
      {"kill_drain", run_kill_drain},
      {"poison_fadd", poison_runner(fadd_case(1, 3))},
      {"poison_fadd_gang4", poison_runner(fadd_case(4, 3))},
      {"poison_lds", poison_runner(lds_case(1))},
      {"poison_lds_gang4", poison_runner(lds_case(4))},
      {"gang_member_dbe_2", poison_runner(fadd_case(2, 13))},
      {"gang_member_dbe_4", poison_runner(fadd_case(4, 29))},
      {"gang_dbe_store", poison_runner(ordered_case("poison_store", kOpStg, 0, {0, 0x800}))},
      {"gang_dbe_branch", poison_runner(ordered_case("poison_branch", kOpBra, 1, {0}))},
      {"gang_dbe_shfl", poison_runner(ordered_case("poison_shfl", kOpShflXor, 2, {0}))},
      {"poison_exit", poison_runner(exit_case())},
      {"dbe_two_banks", [](Bench& bench, const SimOptions& options) { return run_dbe_two_banks(bench, options, 1); }},
      {"dbe_two_slices_gang4",
       [](Bench& bench, const SimOptions& options) { return run_dbe_two_banks(bench, options, 4); }},
      {"poison_early", poison_runner(early_case())},
      {"lsplit_kill_2", poison_runner(split_case(2))},
      {"lsplit_kill_4", poison_runner(split_case(4))},
      {"lsplit_kill_reuse", poison_runner(split_reuse_case())},
      {"kill_quiesce", run_kill_quiesce},
      {"kill_held_store", run_kill_held_store},
      {"kill_store_error", run_kill_store_error},
      {"kill_fill", run_kill_fill},
      {"halt_quiesce", run_halt_quiesce},
      {"table_dbe", table_runner(false, true)},
      {"table_sbe", table_runner(false, false)},
      {"table_pair", run_table_pair},
      {"gang_table_parity", table_runner(true, true)},
      {"scrub_same_bank", run_scrub_same_bank},
      {"rf_queue_scrub", run_rf_queue_scrub},
      {"ret_sbe", [](Bench& bench, const SimOptions& options) { return run_ret_error(bench, options, false); }},
      {"ret_dbe", [](Bench& bench, const SimOptions& options) { return run_ret_error(bench, options, true); }},
      {"axi_stall_load", run_axi_stall_load},
      {"reset_mid_64", run_reset_64},
      {"local_reset_64", run_local_reset_64},
      {"store_scatter", run_store_scatter},
      {"store_stream_gang4", run_store_stream},
      {"store_stall_loop", run_store_stall_loop},
      {"axi_stall_aw", [](Bench& bench, const SimOptions& options) { return run_axi_stall(bench, options, kL2Aw); }},
      {"axi_stall_ar", [](Bench& bench, const SimOptions& options) { return run_axi_stall(bench, options, kL2Ar); }},
      {"axi_stall_w", [](Bench& bench, const SimOptions& options) { return run_axi_stall(bench, options, kL2W); }},
      {"icache_data_parity", run_icache_data_parity},
      {"icache_tag_parity", run_icache_tag_parity},
      {"icache_parity_pair", run_icache_parity_pair},
      {"scrub_burst_rf", run_scrub_burst_rf},
      {"scrub_burst_smem", run_scrub_burst_smem},
      {"scrub_clear", run_scrub_clear},
      {"scrub_clear_stride", run_scrub_clear_stride},
      {"l1_data_parity", [](Bench& bench, const SimOptions& options) { return run_l1_parity(bench, options, false); }},
      {"l1_tag_parity", [](Bench& bench, const SimOptions& options) { return run_l1_parity(bench, options, true); }},
      {"watchdog_quiesce", run_watchdog_quiesce},
      {"watchdog_reset", run_watchdog_reset},
      {"store_stream_eight", run_store_stream_eight},
      {"record_staging", run_record_staging},
      {"watchdog_fires", run_watchdog_fires},
      {"branch_barrier_scatter", run_branch_barrier_scatter},
      {"lone_credits", run_lone_credits},
      {"quiesce_scrub_reset", run_quiesce_scrub_reset},
      {"quiesce_idle_scrub", run_quiesce_idle_scrub},
      {"imprecise_axi_quiesce", run_imprecise_axi_quiesce},
      {"line_sbe", [](Bench& bench, const SimOptions& options) { return run_line_error(bench, options, false); }},
      {"line_dbe", [](Bench& bench, const SimOptions& options) { return run_line_error(bench, options, true); }},
      {"target_sbe", [](Bench& bench, const SimOptions& options) { return run_target_error(bench, options, false); }},
      {"target_dbe", [](Bench& bench, const SimOptions& options) { return run_target_error(bench, options, true); }},
      {"wdata_sbe", [](Bench& bench, const SimOptions& options) { return run_wdata_error(bench, options, false, 1); }},
      {"wdata_dbe", [](Bench& bench, const SimOptions& options) { return run_wdata_error(bench, options, true, 1); }},
      {"quiesce_sweep",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_fetch", 0, false, false, 1);
       }},
      {"quiesce_sweep_gang",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_fetch", 2, false, false, 1);
       }},
      {"quiesce_sweep_barrier",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_barrier", 0, false, false, 2);
       }},
      {"local_reset_sweep",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_fetch", 0, true, false, 1);
       }},
      {"local_reset_sweep_gang",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_fetch", 2, true, false, 1);
       }},
      {"local_reset_sweep_barrier",
       [](Bench& bench, const SimOptions& options) {
         return run_quiesce_sweep(bench, options, "quiesce_barrier", 0, true, false, 2);
       }},
      {"quiesce_sweep_full",
       [](Bench& bench, const SimOptions& options) { return run_quiesce_sweep_full(bench, options, false); }},
      {"local_reset_sweep_full",
       [](Bench& bench, const SimOptions& options) { return run_quiesce_sweep_full(bench, options, true); }},
      {"fault_lane", [](Bench& bench, const SimOptions& options) { return run_fault_lane(bench, options, 1); }},
      {"fault_lane_gang2", [](Bench& bench, const SimOptions& options) { return run_fault_lane(bench, options, 2); }},
      {"fault_lane_gang4", [](Bench& bench, const SimOptions& options) { return run_fault_lane(bench, options, 4); }},
      {"wdata_dbe_gang4",
       [](Bench& bench, const SimOptions& options) { return run_wdata_error(bench, options, true, 4); }},
  };
  return tests;
}

}  // namespace

bool test_exists(const std::string& test, const SimOptions& options) {
  Variant variant;
  if (parse_variant(test, variant)) {
    std::ifstream file(options.cases_dir + "/" + variant.kernel + ".s");
    return static_cast<bool>(file);
  }
  return registry().count(test) != 0;
}

bool test_random_init(const std::string& test) {
  Variant variant;
  return parse_variant(test, variant) && variant.random_init;
}

std::vector<std::string> test_names(const SimOptions&) {
  std::vector<std::string> names;
  for (const auto& entry : registry()) names.push_back(entry.first);
  names.push_back(
      "case:KERNEL[@gang=N][@l2=fast|slow|fixed|wbp|stall][@merge=0|1][@lsplit=0|1][@sbe][@rand][@gap=N][@ctas=N]");
  return names;
}

int run_test(Bench& bench, const SimOptions& options) {
  Variant variant;
  if (parse_variant(options.test, variant)) return run_case(bench, options, variant);
  if (!bench.observed()) {
    std::printf("FAIL %s: only case tests run without observation points\n", options.test.c_str());
    return 1;
  }
  auto found = registry().find(options.test);
  if (found == registry().end()) {
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    return 1;
  }
  return found->second(bench, options);
}

}  // namespace gsc
