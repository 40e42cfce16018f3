#include "gsc_tests.h"

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>

#include "asm/gsc_asm.h"
#include "model/gsc_case.h"
#include "model/gsc_model.h"

namespace gsc {

namespace {

// Register map
constexpr unsigned kRegId = 0x000;
constexpr unsigned kRegConfig = 0x004;
constexpr unsigned kRegCtrl = 0x008;
constexpr unsigned kRegStatus = 0x00c;
constexpr unsigned kRegIrqStatus = 0x010;
constexpr unsigned kRegIrqEnable = 0x014;
constexpr unsigned kRegRecStatus = 0x040;
constexpr unsigned kRegRecWord = 0x044;
constexpr unsigned kRegRecPop = 0x054;
constexpr unsigned kRegPerfCycles = 0x080;
constexpr unsigned kRegPerfIssues = 0x088;
constexpr unsigned kRegPerfLanes = 0x090;
constexpr unsigned kRegPerfGang = 0x098;
constexpr unsigned kRegPerfStalls = 0x0a0;
constexpr uint32_t kIdValue = 0x47534301;
constexpr uint32_t kIrqAll = 0x3f;
constexpr unsigned kIrqLaunch = 1u << 4;
constexpr uint32_t kCtrlLocalReset = 1u << 5;
constexpr uint32_t kStatusResetBusy = 1u << 1;

// Error classes
constexpr unsigned kErrRfCorrected = 1;
constexpr unsigned kErrRfUncorrected = 2;
constexpr unsigned kErrSmemCorrected = 3;
constexpr unsigned kErrIcacheParity = 5;
constexpr unsigned kErrL1Parity = 6;
constexpr unsigned kErrLaunch = 16;
constexpr unsigned kErrRfUnconsumed = 17;

constexpr unsigned kCodewordBits = 39;
constexpr uint64_t kDefaultTimeout = 1500000;
constexpr uint64_t kQuietLimit = 20000;  // cycles with no issue, AXI transfer or report

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

struct Counters {
  uint64_t cycles = 0, issues = 0, lanes = 0, gang = 0, stalls = 0;
  Counters operator-(const Counters& o) const {
    return {cycles - o.cycles, issues - o.issues, lanes - o.lanes, gang - o.gang, stalls - o.stalls};
  }
};

struct Record {
  unsigned cls = 0, warp = 0, cta = 0, lane = 0, syndrome = 0, resp = 0;
  uint32_t pc = 0, addr = 0;
};

// Corrected, parity and unconsumed errors are logged without an interrupt
bool raises_interrupt(unsigned cls) {
  return cls != kErrRfCorrected && cls != kErrSmemCorrected && cls != kErrIcacheParity && cls != kErrL1Parity &&
         cls != kErrRfUnconsumed && cls != 0;
}

struct Kernel {
  std::string name;
  CaseHeader header;
  std::vector<uint64_t> code;
};

struct Scenario {
  std::string kernel;
  std::vector<uint64_t> code;
  std::vector<CtaDesc> ctas;
  std::vector<ErrorRegion> regions;
  bool merge = true;
  uint64_t timeout = kDefaultTimeout;
  std::set<uint32_t> not_modelled;  // CTAs hit by an injected fault
  bool corrected_allowed = false;
  bool compare_all_memory = true;
  std::function<void()> after_launch;  // runs once the CTAs are queued
};

struct RunResult {
  Counters before, after;
  std::vector<Record> records;
  std::map<uint32_t, CtaResult> model;
  bool completed = false;
};

class Test {
 public:
  Test(Bench& bench, const SimOptions& options) : bench_(bench), options_(options) {}

  Bench& bench() { return bench_; }
  const SimOptions& options() const { return options_; }

  void fail(const std::string& kernel, const std::string& expected, const std::string& got) {
    if (failures_.size() < 12)
      failures_.push_back("kernel " + kernel + ", seed " + std::to_string(options_.seed) + ", cycle " +
                          std::to_string(bench_.cycle()) + ": expected " + expected + ", got " + got);
    failed_ = true;
  }
  void note(const std::string& text) { notes_.push_back(text); }
  bool failed() const { return failed_; }

  int finish() {
    for (const auto& text : bench_.errors()) fail("-", "no harness error", text);
    for (const auto& text : notes_) std::printf("%s\n", text.c_str());
    if (!failed_) {
      std::printf("PASS %s seed %llu\n", options_.test.c_str(), static_cast<unsigned long long>(options_.seed));
      return 0;
    }
    for (const auto& text : failures_) std::printf("  %s\n", text.c_str());
    std::printf("FAIL %s seed %llu\n", options_.test.c_str(), static_cast<unsigned long long>(options_.seed));
    return 1;
  }

  bool load_kernel(const std::string& name, Kernel& kernel) {
    kernel.name = name;
    std::ifstream file(options_.cases_dir + "/" + name + ".s");
    if (!file) {
      fail(name, "kernel file in " + options_.cases_dir, "none");
      return false;
    }
    std::stringstream text;
    text << file.rdbuf();
    std::string error = parse_case_header(text.str(), kernel.header);
    if (!error.empty()) {
      fail(name, "a valid header", error);
      return false;
    }
    AsmResult code = assemble(text.str(), kCaseCodeBase);
    if (!code.ok) {
      fail(name, "assembled kernel", code.error);
      return false;
    }
    kernel.code = code.code;
    return true;
  }

  // Every CTA reported and the L2 idle. Gives up early once nothing moves,
  // or once the core has issued far more lanes than the model retired.
  bool run_to_completion(uint64_t limit, uint64_t lane_limit = ~uint64_t{0}) {
    uint64_t last_activity = bench_.cycle();
    uint64_t seen = 0;
    uint64_t lanes_at_start = bench_.monitor.lane_issues();
    bool runaway = false;
    bool done = bench_.run_until(
        [&] {
          const L2Stats& stats = bench_.l2.stats();
          uint64_t activity = bench_.monitor.slice_issues() + stats.reads + stats.writes + stats.read_beats +
                              stats.write_beats + bench_.distributor.reports().size();
          if (activity != seen) {
            seen = activity;
            last_activity = bench_.cycle();
          }
          runaway = bench_.monitor.lane_issues() - lanes_at_start > lane_limit;
          bool finished = bench_.distributor.all_reported() && bench_.l2.idle();
          return finished || runaway || bench_.cycle() - last_activity > kQuietLimit;
        },
        limit);
    if (runaway)
      fail("-", "at most " + std::to_string(lane_limit) + " lane issues",
           std::to_string(bench_.monitor.lane_issues() - lanes_at_start));
    return done && bench_.distributor.all_reported() && bench_.l2.idle();
  }

  unsigned placed_warps() const {
    unsigned warps = 0;
    for (const auto& cta : bench_.monitor.traces()) warps += cta.second.warps;
    return warps;
  }

  Counters read_counters() {
    Counters counters;
    counters.cycles = bench_.read_counter(kRegPerfCycles);
    counters.issues = bench_.read_counter(kRegPerfIssues);
    counters.lanes = bench_.read_counter(kRegPerfLanes);
    counters.gang = bench_.read_counter(kRegPerfGang);
    counters.stalls = bench_.read_counter(kRegPerfStalls);
    return counters;
  }

  std::vector<Record> drain_records(const std::string& kernel) {
    std::vector<Record> records;
    for (int guard = 0; guard < 64; guard++) {
      uint32_t held = bench_.apb_read(kRegRecStatus).data & 0x1f;
      if (!held) break;
      uint32_t word0 = bench_.apb_read(kRegRecWord).data;
      Record record;
      record.resp = word0 & 0x3;
      record.syndrome = (word0 >> 2) & 0x7f;
      record.lane = (word0 >> 9) & 0x1f;
      record.cta = (word0 >> 14) & 0xf;
      record.warp = (word0 >> 18) & 0x7f;
      record.cls = (word0 >> 25) & 0x1f;
      record.pc = bench_.apb_read(kRegRecWord + 4).data;
      record.addr = bench_.apb_read(kRegRecWord + 8).data;
      uint32_t word3 = bench_.apb_read(kRegRecWord + 12).data;
      bool raised = (word3 >> 31) & 1;
      if (raised != raises_interrupt(record.cls))
        fail(kernel, "REC_WORD3 bit 31 " + std::string(raised ? "clear" : "set") + " for class " +
                         std::to_string(record.cls), hex(word3));
      if (word3 & 0x7fff0000u) fail(kernel, "REC_WORD3 [30:16] zero", hex(word3));
      bench_.apb_write(kRegRecPop, 1);
      records.push_back(record);
    }
    return records;
  }

  // Identification, build and policy, with every interrupt enabled
  void setup(const std::string& kernel, bool merge) {
    uint32_t id = bench_.apb_read(kRegId).data;
    if (id != kIdValue) fail(kernel, "ID " + hex(kIdValue), hex(id));
    uint32_t config = bench_.apb_read(kRegConfig).data;
    uint32_t expected = bench_.num_slices() | (bench_.warps_per_slice() << 16);
    if (config != expected) fail(kernel, "CONFIG " + hex(expected), hex(config));
    bench_.apb_write(kRegCtrl, (merge ? 1u : 0u) | 2u | 4u);
    bench_.apb_write(kRegIrqEnable, kIrqAll);
    bench_.clear_irq_seen();
  }

  ModelConfig model_config(bool merge) const {
    ModelConfig config;
    config.num_slices = bench_.num_slices();
    config.warps_per_slice = bench_.warps_per_slice();
    config.merge_en = merge;
    return config;
  }

  static DescBits to_bits(const CtaDesc& desc) {
    DescBits bits;
    bits.invalidate = desc.invalidate;
    bits.param_addr = desc.param_addr;
    bits.gang_size = desc.gang_size;
    bits.smem_bytes = desc.smem_bytes;
    bits.regs = desc.regs;
    bits.threads = desc.threads;
    bits.cta_id = desc.cta_id;
    bits.entry_pc = desc.entry_pc;
    return bits;
  }

  void load_memory(const Scenario& scenario) {
    bench_.l2.clear_memory();
    for (size_t i = 0; i < scenario.code.size(); i++) {
      uint32_t pc = kCaseCodeBase + 8 * static_cast<uint32_t>(i);
      bench_.l2.write32(pc, static_cast<uint32_t>(scenario.code[i]));
      bench_.l2.write32(pc + 4, static_cast<uint32_t>(scenario.code[i] >> 32));
    }
    for (const auto& region : scenario.regions)
      bench_.l2.add_error_region(
          {region.base, region.size, region.resp, region.on_read, region.on_write, region.on_fetch});
  }

  // Resets the core, runs every CTA of the scenario and compares the outcome
  // with the reference model
  bool run(const Scenario& scenario, RunResult& result) {
    // The model runs first so its retired counts can bound a runaway core
    Model model(model_config(scenario.merge));
    model.memory().load64(kCaseCodeBase, scenario.code);
    for (const auto& region : scenario.regions) model.add_error_region(region);
    uint64_t expected_lanes = 0;
    for (const auto& desc : scenario.ctas) {
      CtaResult expected = model.run_cta(desc);
      if (expected.status == Status::Aborted)
        fail(scenario.kernel, "a model run of CTA " + std::to_string(desc.cta_id), "abort: " + model.diagnostic());
      for (uint64_t count : expected.retired) expected_lanes += count;
      result.model[desc.cta_id] = expected;
    }

    load_memory(scenario);
    bench_.distributor.clear_history();
    bench_.monitor.clear_traces();
    bench_.reset(10);
    setup(scenario.kernel, scenario.merge);
    result.before = read_counters();

    for (const auto& desc : scenario.ctas) bench_.distributor.push(to_bits(desc));
    if (scenario.after_launch) scenario.after_launch();
    result.completed = run_to_completion(scenario.timeout, 2 * expected_lanes + 100000);
    if (!result.completed) {
      fail(scenario.kernel, "every CTA reported within " + std::to_string(scenario.timeout) + " cycles",
           std::to_string(bench_.distributor.open_count()) + " accepted CTAs open, " +
               (bench_.distributor.queue_empty() ? "none" : "some") + " waiting to launch, " +
               std::to_string(bench_.l2.reads_outstanding()) + " reads and " +
               std::to_string(bench_.l2.writes_outstanding()) + " writes outstanding, " +
               std::to_string(placed_warps()) + " warps placed, " + std::to_string(bench_.monitor.slice_issues()) +
               " issues, " + std::to_string(bench_.l2.stats().reads) + " reads in all");
    }
    bench_.run(40);
    result.after = read_counters();
    result.records = drain_records(scenario.kernel);

    for (const auto& desc : scenario.ctas)
      if (!scenario.not_modelled.count(desc.cta_id)) compare_cta(scenario, desc, result.model[desc.cta_id]);
    if (result.completed) compare_memory(scenario, model);
    check_records(scenario, result);
    check_counters(scenario, result);
    return !failed_;
  }

  void compare_cta(const Scenario& scenario, const CtaDesc& desc, const CtaResult& expected) {
    const std::string& kernel = scenario.kernel;
    std::string cta = "CTA " + std::to_string(desc.cta_id);
    auto found = bench_.distributor.reports().find(desc.cta_id);
    if (found == bench_.distributor.reports().end()) {
      fail(kernel, cta + " reported", "no report");
      return;
    }
    const Done& done = found->second.done;
    if (done.status != static_cast<unsigned>(expected.status)) {
      fail(kernel, cta + " status " + std::to_string(static_cast<unsigned>(expected.status)),
           std::to_string(done.status));
      return;
    }

    const CtaTrace* trace = bench_.monitor.trace(desc.cta_id);
    if (expected.status == Status::LaunchError) {
      if (trace) fail(kernel, cta + " never placed", std::to_string(trace->warps) + " warps placed");
      if (done.first_error.cls != kErrLaunch)
        fail(kernel, cta + " first error class LAUNCH", std::to_string(done.first_error.cls));
      return;
    }
    if (expected.status == Status::Ok && done.first_error.cls != 0)
      fail(kernel, cta + " first error all zero with OK", "class " + std::to_string(done.first_error.cls));
    if (expected.has_error && expected.status != Status::Ok) {
      const ErrorRecord& want = expected.first_error;
      const ErrRec& got = done.first_error;
      if (got.cls != want.cls || got.pc != want.pc || got.addr != want.addr || got.resp != want.resp)
        fail(kernel,
             cta + " first error class " + std::to_string(want.cls) + " pc " + hex(want.pc) + " addr " +
                 hex(want.addr) + " resp " + std::to_string(want.resp),
             "class " + std::to_string(got.cls) + " pc " + hex(got.pc) + " addr " + hex(got.addr) + " resp " +
                 std::to_string(got.resp));
      if (trace) {
        auto base = trace->tid_base.find(got.warp);
        uint32_t thread = base == trace->tid_base.end() ? 0xffffffffu : base->second + got.lane;
        if (thread != want.thread)
          fail(kernel, cta + " first error on thread " + std::to_string(want.thread),
               "warp " + hex(got.warp) + " lane " + std::to_string(got.lane) + " (thread " +
                   std::to_string(static_cast<int32_t>(thread)) + ")");
      }
    }
    if (!trace) {
      fail(kernel, cta + " placed", "no warp_init seen");
      return;
    }

    unsigned mismatches = 0;
    for (uint32_t t = 0; t < desc.threads && t < trace->thread.size() && mismatches < 6; t++) {
      const ThreadTrace& thread = trace->thread[t];
      std::string who = cta + " thread " + std::to_string(t);
      if (thread.retired != expected.retired[t]) {
        fail(kernel, who + " retired " + std::to_string(expected.retired[t]), std::to_string(thread.retired));
        mismatches++;
      }
      if (expected.status != Status::Killed && thread.exited == static_cast<bool>(expected.halted[t])) {
        fail(kernel, who + (expected.halted[t] ? " halted" : " exited"),
             thread.exited ? "exited" : "no exit");
        mismatches++;
      }
      if (expected.status == Status::Killed) continue;
      for (unsigned r = 0; r < desc.regs && r < 64; r++) {
        if (thread.regs[r] != expected.regs[t][r]) {
          fail(kernel, who + " r" + std::to_string(r) + " = " + hex(expected.regs[t][r]), hex(thread.regs[r]));
          mismatches++;
          break;
        }
      }
    }
  }

  void compare_memory(const Scenario& scenario, Model& model) {
    std::set<uint32_t> addrs;
    for (const auto& word : model.memory().words()) addrs.insert(word.first);
    for (const auto& word : bench_.l2.words()) addrs.insert(word.first);
    std::vector<std::pair<uint32_t, uint32_t>> windows;
    for (const auto& desc : scenario.ctas)
      if (!scenario.not_modelled.count(desc.cta_id))
        windows.push_back({desc.param_addr, desc.param_addr + kCaseParamStride});
    std::vector<std::pair<uint32_t, uint32_t>> skipped;
    for (uint32_t cta : scenario.not_modelled)
      skipped.push_back({kCaseParamBase + cta * kCaseParamStride, kCaseParamBase + (cta + 1) * kCaseParamStride});
    unsigned mismatches = 0;
    for (uint32_t addr : addrs) {
      if (std::any_of(skipped.begin(), skipped.end(),
                      [&](const auto& window) { return addr >= window.first && addr < window.second; }))
        continue;
      if (!scenario.compare_all_memory) {
        bool inside = std::any_of(windows.begin(), windows.end(),
                                  [&](const auto& window) { return addr >= window.first && addr < window.second; });
        if (!inside) continue;
      }
      uint32_t want = model.memory().read32(addr);
      uint32_t got = bench_.l2.read32(addr);
      if (want != got && mismatches++ < 4) fail(scenario.kernel, "memory " + hex(addr) + " = " + hex(want), hex(got));
    }
  }

  void check_records(const Scenario& scenario, const RunResult& result) {
    std::set<unsigned> allowed;
    bool errors_expected = false;
    for (const auto& entry : result.model) {
      if (!entry.second.has_error || entry.second.status == Status::Ok) continue;
      errors_expected = true;
      allowed.insert(entry.second.first_error.cls);
      bool present = std::any_of(result.records.begin(), result.records.end(), [&](const Record& record) {
        return record.cls == entry.second.first_error.cls &&
               (record.cls == kErrLaunch || record.pc == entry.second.first_error.pc);
      });
      if (!present && !scenario.not_modelled.count(entry.first))
        fail(scenario.kernel,
             "a record of class " + std::to_string(entry.second.first_error.cls) + " at " +
                 hex(entry.second.first_error.pc) + " for CTA " + std::to_string(entry.first),
             std::to_string(result.records.size()) + " records");
    }
    if (!scenario.not_modelled.empty()) {
      errors_expected = true;
      allowed.insert(kErrRfUncorrected);
      allowed.insert(kErrRfUnconsumed);
    }
    if (scenario.corrected_allowed)
      for (unsigned cls : {kErrRfCorrected, kErrSmemCorrected, kErrIcacheParity, kErrL1Parity}) allowed.insert(cls);
    for (const auto& record : result.records)
      if (!allowed.count(record.cls))
        fail(scenario.kernel, "no record of class " + std::to_string(record.cls),
             "a record at " + hex(record.pc) + " addr " + hex(record.addr));
    if (errors_expected && !bench_.irq_seen()) fail(scenario.kernel, "irq_o raised", "never");
    if (!errors_expected && bench_.irq_seen()) fail(scenario.kernel, "irq_o low throughout", "raised");
  }

  // The counters must agree with what the observation points saw
  void check_counters(const Scenario& scenario, const RunResult& result) {
    Counters delta = result.after - result.before;
    if (delta.issues != bench_.monitor.slice_issues() - issues_base_)
      fail(scenario.kernel, "PERF_ISSUES delta " + std::to_string(bench_.monitor.slice_issues() - issues_base_),
           std::to_string(delta.issues));
    if (delta.lanes != bench_.monitor.lane_issues() - lanes_base_)
      fail(scenario.kernel, "PERF_LANES delta " + std::to_string(bench_.monitor.lane_issues() - lanes_base_),
           std::to_string(delta.lanes));
  }

  void mark_issue_base() {
    issues_base_ = bench_.monitor.slice_issues();
    lanes_base_ = bench_.monitor.lane_issues();
  }

 private:
  Bench& bench_;
  uint64_t issues_base_ = 0;
  uint64_t lanes_base_ = 0;
  SimOptions options_;
  bool failed_ = false;
  std::vector<std::string> failures_;
  std::vector<std::string> notes_;
};

// ---------------------------------------------------------------------------
// Case runs with variants
// ---------------------------------------------------------------------------

struct Variant {
  std::string kernel;
  int gang = 0;
  std::string l2 = "default";
  int merge = -1;
  bool single_bit = false;
  bool random_init = false;
  unsigned gap = 8;
  unsigned ctas = 0;
};

bool parse_variant(const std::string& test, Variant& variant) {
  if (test.rfind("case:", 0) != 0) return false;
  std::vector<std::string> parts;
  std::stringstream stream(test.substr(5));
  std::string part;
  while (std::getline(stream, part, '@')) parts.push_back(part);
  if (parts.empty() || parts[0].empty()) return false;
  variant.kernel = parts[0];
  for (size_t i = 1; i < parts.size(); i++) {
    const std::string& item = parts[i];
    size_t equals = item.find('=');
    std::string key = item.substr(0, equals);
    std::string value = equals == std::string::npos ? "" : item.substr(equals + 1);
    if (key == "gang") variant.gang = std::stoi(value);
    else if (key == "l2") variant.l2 = value;
    else if (key == "merge") variant.merge = std::stoi(value);
    else if (key == "sbe") variant.single_bit = true;
    else if (key == "rand") variant.random_init = true;
    else if (key == "gap") variant.gap = static_cast<unsigned>(std::stoul(value));
    else if (key == "ctas") variant.ctas = static_cast<unsigned>(std::stoul(value));
    else return false;
  }
  return true;
}

bool apply_l2_profile(L2Config& config, const std::string& profile) {
  if (profile == "default") return true;
  if (profile == "fast") {
    config.latency = 20;
    config.jitter = 10;
  } else if (profile == "slow") {
    config.latency = 400;
    config.jitter = 150;
  } else if (profile == "wbp") {
    config.aw_ready_pct = 15;
    config.w_ready_pct = 10;
    config.b_valid_pct = 20;
  } else if (profile == "stall") {
    config.ar_ready_pct = 20;
    config.aw_ready_pct = 20;
    config.w_ready_pct = 20;
    config.r_valid_pct = 30;
    config.b_valid_pct = 30;
  } else {
    return false;
  }
  return true;
}

Scenario case_scenario(const Kernel& kernel, const Variant& variant, bool merge) {
  Scenario scenario;
  scenario.kernel = kernel.name;
  scenario.code = kernel.code;
  scenario.regions = kernel.header.errors;
  scenario.merge = merge;
  CaseHeader header = kernel.header;
  if (variant.gang) header.gang = static_cast<unsigned>(variant.gang);
  if (variant.ctas) header.ctas = variant.ctas;
  for (unsigned cta = 0; cta < header.ctas; cta++) scenario.ctas.push_back(case_desc(header, cta));
  return scenario;
}

unsigned narrow_warps(const std::vector<CtaDesc>& ctas) {
  unsigned warps = 0;
  for (const auto& desc : ctas) warps += (desc.threads + 7) / 8;
  return warps;
}

unsigned placed_warps(const Monitor& monitor) {
  unsigned warps = 0;
  for (const auto& cta : monitor.traces()) warps += cta.second.warps;
  return warps;
}

bool any_exit(const Monitor& monitor) {
  for (const auto& cta : monitor.traces())
    for (const auto& thread : cta.second.thread)
      if (thread.exited) return true;
  return false;
}

int run_case(Bench& bench, const SimOptions& options, const Variant& variant) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel(variant.kernel, kernel)) return test.finish();
  if (!apply_l2_profile(bench.l2.config(), variant.l2)) {
    test.fail(kernel.name, "a known L2 profile", variant.l2);
    return test.finish();
  }
  bench.distributor.set_max_gap(variant.gap);

  std::vector<bool> policies = kernel.header.merge;
  if (variant.merge >= 0) policies = {variant.merge != 0};

  std::map<bool, double> utilization;
  for (bool merge : policies) {
    Scenario scenario = case_scenario(kernel, variant, merge);
    if (variant.single_bit) {
      scenario.corrected_allowed = true;
      bench.every_cycle = [&bench](uint64_t cycle) {
        if (cycle % 1000 == 0 && bench.initialized()) bench.faults.flip_random(cycle);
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
    char text[200];
    std::string label = kernel.name + (policies.size() > 1 ? (merge ? " merge on" : " merge off") : "");
    std::snprintf(text, sizeof text,
                  "%s: %llu cycles, %llu slice issues, %llu lane issues, %llu gang issues, %llu collector stalls",
                  label.c_str(), static_cast<unsigned long long>(delta.cycles),
                  static_cast<unsigned long long>(delta.issues), static_cast<unsigned long long>(delta.lanes),
                  static_cast<unsigned long long>(delta.gang), static_cast<unsigned long long>(delta.stalls));
    if (options.verbose || !kernel.header.perf.empty()) test.note(text);
    if (variant.single_bit) test.note(kernel.name + ": " + std::to_string(bench.faults.log().size()) + " bits flipped");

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
// rst_ni in mid-traffic, then APB and a launch in the first cycle after it
// ---------------------------------------------------------------------------

int run_reset(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("sys_prodcons", kernel)) return test.finish();
  Variant variant;
  Scenario first = case_scenario(kernel, variant, true);
  test.load_memory(first);
  bench.reset(10);
  test.setup(kernel.name, true);
  for (const auto& desc : first.ctas) bench.distributor.push(Test::to_bits(desc));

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
  else if (bench.cycle() - release > 3)
    test.fail(kernel.name, "the first APB access done within 3 cycles of reset", std::to_string(bench.cycle() - release));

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
  if (!test.load_kernel("sys_prodcons", kernel)) return test.finish();
  apply_l2_profile(bench.l2.config(), "slow");
  Variant variant;
  Scenario first = case_scenario(kernel, variant, true);
  test.load_memory(first);
  bench.reset(10);
  test.setup(kernel.name, true);
  for (const auto& desc : first.ctas) bench.distributor.push(Test::to_bits(desc));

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
  if (!test.load_kernel("sys_prodcons", kernel)) return test.finish();
  bench.l2.config().random_error_ppm = 20000;
  Variant variant;
  Scenario scenario = case_scenario(kernel, variant, true);
  test.load_memory(scenario);
  bench.reset(10);
  test.setup(kernel.name, true);
  for (const auto& desc : scenario.ctas) bench.distributor.push(Test::to_bits(desc));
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

using Runner = std::function<int(Bench&, const SimOptions&)>;

const std::map<std::string, Runner>& registry() {
  static const std::map<std::string, Runner> tests = {
      {"launch_error", run_launch_error},
      {"placement_33", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 33); }},
      {"placement_40", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 40); }},
      {"placement_64", [](Bench& bench, const SimOptions& options) { return run_placement(bench, options, 64); }},
      {"reset_mid", run_reset},
      {"double_bit", run_double_bit},
      {"local_reset", run_local_reset},
      {"random_errors", run_random_errors},
      {"mixed_ctas", run_mixed},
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
  names.push_back("case:KERNEL[@gang=N][@l2=fast|slow|wbp|stall][@merge=0|1][@sbe][@rand][@gap=N][@ctas=N]");
  return names;
}

int run_test(Bench& bench, const SimOptions& options) {
  Variant variant;
  if (parse_variant(options.test, variant)) return run_case(bench, options, variant);
  auto found = registry().find(options.test);
  if (found == registry().end()) {
    std::printf("FAIL %s: no such test\n", options.test.c_str());
    return 1;
  }
  return found->second(bench, options);
}

}  // namespace gsc
