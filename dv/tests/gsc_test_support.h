// Pieces of the top-level tests shared by the test files
#pragma once

#include <algorithm>
#include <cstdio>
#include <fstream>
#include <functional>
#include <map>
#include <random>
#include <set>
#include <sstream>
#include <tuple>

#include "asm/gsc_asm.h"
#include "gsc_tests.h"
#include "model/gsc_case.h"
#include "model/gsc_model.h"

namespace gsc {

// Register map
constexpr unsigned kRegId = 0x000;
constexpr unsigned kRegConfig = 0x004;
constexpr unsigned kRegCtrl = 0x008;
constexpr unsigned kRegStatus = 0x00c;
constexpr unsigned kRegIrqStatus = 0x010;
constexpr unsigned kRegIrqEnable = 0x014;
constexpr unsigned kRegWatchdog = 0x018;
constexpr unsigned kRegErrCount = 0x020;
constexpr unsigned kRegRecStatus = 0x040;
constexpr unsigned kRegRecWord = 0x044;
constexpr unsigned kRegRecPop = 0x054;
constexpr unsigned kRegPerfCycles = 0x080;
constexpr unsigned kRegPerfIssues = 0x088;
constexpr unsigned kRegPerfLanes = 0x090;
constexpr unsigned kRegPerfGang = 0x098;
constexpr unsigned kRegPerfStalls = 0x0a0;
constexpr unsigned kRegPerfLsplits = 0x0a8;
constexpr unsigned kRegPerfHolds = 0x0b8;
constexpr unsigned kRegPerfMemstalls = 0x0c0;
constexpr unsigned kRegPerfCtrl = 0x0b0;
constexpr uint32_t kIdValue = 0x47534301;
constexpr uint32_t kIrqAll = 0x3f;
constexpr unsigned kIrqLaunch = 1u << 4;
constexpr uint32_t kCtrlLocalReset = 1u << 5;
constexpr uint32_t kStatusResetBusy = 1u << 1;

// Error classes
constexpr unsigned kErrRfCorrected = 1;
constexpr unsigned kErrRfUncorrected = 2;
constexpr unsigned kErrSmemCorrected = 3;
constexpr unsigned kErrSmemUncorrected = 4;
constexpr unsigned kErrIcacheParity = 5;
constexpr unsigned kErrL1Parity = 6;
constexpr unsigned kErrTableParity = 7;
constexpr unsigned kErrAxiWrite = 9;
constexpr unsigned kErrAxiFill = 10;
constexpr unsigned kErrInvalidOp = 13;
constexpr unsigned kErrWatchdog = 14;
constexpr unsigned kErrLaunch = 16;
constexpr unsigned kErrRfUnconsumed = 17;
constexpr unsigned kErrTableCorrected = 18;
constexpr unsigned kErrRetCorrected = 19;
constexpr unsigned kErrRetUncorrected = 20;
constexpr unsigned kErrAxiStall = 21;
constexpr unsigned kErrLineCorrected = 22;
constexpr unsigned kErrLineUncorrected = 23;
constexpr unsigned kErrTargetCorrected = 24;
constexpr unsigned kErrTargetUncorrected = 25;
constexpr unsigned kErrWdataCorrected = 26;
constexpr unsigned kErrWdataUncorrected = 27;

constexpr unsigned kCodewordBits = 39;
constexpr unsigned kSharedBanks = 32;
constexpr unsigned kOpLdg = 0x50;
constexpr unsigned kOpLds = 0x52;
constexpr unsigned kOpStg = 0x51;
constexpr uint64_t kDefaultTimeout = 1500000;
constexpr uint64_t kQuietLimit = 20000;  // cycles with no issue, AXI transfer or report

inline std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

struct Counters {
  uint64_t cycles = 0, issues = 0, lanes = 0, gang = 0, stalls = 0, memstalls = 0, holds = 0;
  Counters operator-(const Counters& o) const {
    return {cycles - o.cycles, issues - o.issues, lanes - o.lanes, gang - o.gang,
            stalls - o.stalls, memstalls - o.memstalls, holds - o.holds};
  }
};

struct Record {
  unsigned cls = 0, warp = 0, cta = 0, lane = 0, syndrome = 0, resp = 0;
  uint32_t pc = 0, addr = 0;
  unsigned stamp = 0;  // REC_WORD3 cycle stamp, not compared
  bool operator==(const Record& o) const {
    return cls == o.cls && warp == o.warp && cta == o.cta && lane == o.lane && syndrome == o.syndrome &&
           resp == o.resp && pc == o.pc && addr == o.addr;
  }
};

inline unsigned count_class(const std::vector<Record>& records, unsigned cls) {
  return static_cast<unsigned>(
      std::count_if(records.begin(), records.end(), [cls](const Record& record) { return record.cls == cls; }));
}

// The first record of a class, or null when there is none
inline const Record* first_of_class(const std::vector<Record>& records, unsigned cls) {
  auto found = std::find_if(records.begin(), records.end(), [cls](const Record& record) { return record.cls == cls; });
  return found == records.end() ? nullptr : &*found;
}

inline Record to_record(const ErrRec& rec) {
  Record record;
  record.cls = rec.cls;
  record.warp = rec.warp;
  record.cta = rec.cta;
  record.lane = rec.lane;
  record.syndrome = rec.syndrome;
  record.resp = rec.resp;
  record.pc = rec.pc;
  record.addr = rec.addr;
  return record;
}

inline const char* class_name(unsigned cls) {
  static const char* const names[] = {
      "none",           "RF_CORRECTED",     "RF_UNCORRECTED",   "SMEM_CORRECTED",   "SMEM_UNCORRECTED",
      "ICACHE_PARITY",  "L1_PARITY",        "TABLE_PARITY",     "AXI_READ",         "AXI_WRITE",
      "AXI_FILL",       "MISALIGNED",       "SMEM_RANGE",       "INVALID_OP",       "WATCHDOG",
      "BARRIER",        "LAUNCH",           "RF_UNCONSUMED",    "TABLE_CORRECTED",  "RET_CORRECTED",
      "RET_UNCORRECTED", "AXI_STALL",       "LINE_CORRECTED",   "LINE_UNCORRECTED", "TARGET_CORRECTED",
      "TARGET_UNCORRECTED", "WDATA_CORRECTED", "WDATA_UNCORRECTED"};
  return cls < sizeof names / sizeof names[0] ? names[cls] : "unknown";
}

// The ERR_COUNT register (0 to 7) that counts a class
inline unsigned err_counter_of(unsigned cls) {
  switch (cls) {
    case kErrRfCorrected:
      return 0;
    case kErrRfUncorrected:
    case kErrRfUnconsumed:
      return 1;
    case kErrSmemCorrected:
    case kErrRetCorrected:
    case kErrLineCorrected:
    case kErrTargetCorrected:
    case kErrWdataCorrected:
      return 2;
    case kErrSmemUncorrected:
    case kErrRetUncorrected:
    case kErrTargetUncorrected:
    case kErrWdataUncorrected:
      return 3;
    case kErrIcacheParity:
      return 4;
    case kErrL1Parity:
    case kErrLineUncorrected:
      return 5;
    case 8:
    case kErrAxiWrite:
    case kErrAxiFill:
    case kErrAxiStall:
      return 6;
    default:
      return 7;
  }
}

inline std::string describe(const Record& record) {
  char text[200];
  std::snprintf(text, sizeof text, "class %u (%s) warp 0x%02x cta %u lane %u syndrome 0x%02x resp %u pc 0x%x addr 0x%x",
                record.cls, class_name(record.cls), record.warp, record.cta, record.lane, record.syndrome,
                record.resp, record.pc, record.addr);
  return text;
}

// Corrected, parity and unconsumed errors are logged without an interrupt,
// and so is a line buffer error, whose fill is read again
inline bool raises_interrupt(unsigned cls) {
  return cls != kErrRfCorrected && cls != kErrSmemCorrected && cls != kErrIcacheParity && cls != kErrL1Parity &&
         cls != kErrRfUnconsumed && cls != kErrTableCorrected && cls != kErrRetCorrected &&
         cls != kErrLineCorrected && cls != kErrLineUncorrected && cls != kErrTargetCorrected &&
         cls != kErrWdataCorrected && cls != 0;
}

// The RAM kinds that the fault injector can flip
enum class RamKind { RegFile, Shared, Return, Table, Icache, L1, LineBuffer, Target, WriteData, Other };

// Index of a generate block in a RAM instance path, for example 2 for g_bank[2]
inline unsigned path_index(const std::string& path, const std::string& block) {
  size_t at = path.find(block + "[");
  return at == std::string::npos ? 0 : static_cast<unsigned>(std::stoul(path.substr(at + block.size() + 1)));
}

inline RamKind ram_kind(const std::string& path) {
  if (path.find("u_regfile") != std::string::npos) return RamKind::RegFile;
  if (path.find("u_smem") != std::string::npos) return RamKind::Shared;
  if (path.find("u_return") != std::string::npos) return RamKind::Return;
  if (path.find("u_diverge") != std::string::npos) return RamKind::Table;
  if (path.find("u_ifetch") != std::string::npos) return RamKind::Icache;
  if (path.find("linebuf") != std::string::npos) return RamKind::LineBuffer;
  if (path.find("target") != std::string::npos) return RamKind::Target;
  if (path.find("write_data") != std::string::npos) return RamKind::WriteData;
  if (path.find("u_l1") != std::string::npos) return RamKind::L1;
  return RamKind::Other;
}

// A flipped bit and, for a register or shared word, who owned it when it flipped
struct FlipSite {
  Flip flip;
  RamKind kind = RamKind::Other;
  unsigned slice = 0, index = 0;  // slice, and the bank or lane of the RAM
  bool owned = false;
  unsigned slot = 0, cta_slot = 0, reg = 0;
  uint32_t cta_id = 0;  // of the owner, whose placement the word belongs to
  uint32_t smem_offset = 0;  // byte address in the owning CTA's allocation
};

// Expected record fields that only the testbench knows, for a planted error
struct Planted {
  bool has_addr = false;
  uint32_t addr = 0;
  unsigned syndrome = 0;
};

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
  bool loadsplit = true;
  bool check_lsplits = false;  // PERF_LSPLITS against the model's count
  uint64_t timeout = kDefaultTimeout;
  std::set<uint32_t> not_modelled;  // CTAs hit by an injected fault
  std::vector<Poison> poisons;      // planted errors the model follows
  std::vector<LsuError> lsu_errors;  // planted target row and write data errors
  std::set<uint32_t> status_only;   // killed CTAs: status and first error only
  std::map<uint32_t, Planted> planted;  // first-error fields the model cannot know (RAM location, syndrome)
  bool check_write_cta = false;             // register writes must carry their row's CTA slot
  bool corrected_allowed = false;
  std::set<unsigned> allowed_classes;  // further record classes the run may log
  bool compare_all_memory = true;
  bool expect_irq = false;             // a record class in allowed_classes raises the interrupt
  bool trace_pcs = false;              // the model keeps each narrow warp's PCs
  std::function<void()> after_launch;  // runs once the CTAs are queued
  std::map<uint32_t, uint32_t> data;   // words preloaded in the L2 and in the model
};

struct RunResult {
  Counters before, after;
  uint64_t lsplits_before = 0;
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
    counters.memstalls = bench_.read_counter(kRegPerfMemstalls);
    counters.holds = bench_.read_counter(kRegPerfHolds);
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
      record.stamp = word3 & 0xffffu;
      bool raised = (word3 >> 31) & 1;
      if (raised != raises_interrupt(record.cls))
        fail(kernel, "REC_WORD3 bit 31 " + std::string(raised ? "clear" : "set") + " for class " +
                         std::to_string(record.cls), hex(word3));
      if (word3 & 0x7fff0000u) fail(kernel, "REC_WORD3 [30:16] zero", hex(word3));
      bench_.apb_write(kRegRecPop, 1);
      if (options_.verbose) std::printf("record %s\n", describe(record).c_str());
      records.push_back(record);
    }
    return records;
  }

  // Identification, build and policy, with every interrupt enabled
  void setup(const std::string& kernel, bool merge, bool loadsplit = true) {
    uint32_t id = bench_.apb_read(kRegId).data;
    if (id != kIdValue) fail(kernel, "ID " + hex(kIdValue), hex(id));
    uint32_t config = bench_.apb_read(kRegConfig).data;
    uint32_t expected = bench_.num_slices() | (bench_.warps_per_slice() << 16);
    if (config != expected) fail(kernel, "CONFIG " + hex(expected), hex(config));
    bench_.apb_write(kRegCtrl, (merge ? 1u : 0u) | (loadsplit ? 2u : 0u) | 4u);
    bench_.apb_write(kRegIrqEnable, kIrqAll);
    bench_.clear_irq_seen();
  }

  ModelConfig model_config(bool merge, bool loadsplit = true) const {
    ModelConfig config;
    config.num_slices = bench_.num_slices();
    config.warps_per_slice = bench_.warps_per_slice();
    config.merge_en = merge;
    config.loadsplit_en = loadsplit;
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
    for (const auto& [addr, value] : scenario.data) bench_.l2.write32(addr, value);
    for (const auto& region : scenario.regions)
      bench_.l2.add_error_region(
          {region.base, region.size, region.resp, region.on_read, region.on_write, region.on_fetch});
  }

  // Resets the core, runs every CTA of the scenario and compares the outcome
  // with the reference model
  bool run(const Scenario& scenario, RunResult& result) {
    // The model runs first so its retired counts can bound a runaway core
    ModelConfig config = model_config(scenario.merge, scenario.loadsplit);
    config.trace_pcs = scenario.trace_pcs;
    Model model(config);
    model.memory().load64(kCaseCodeBase, scenario.code);
    for (const auto& region : scenario.regions) model.add_error_region(region);
    for (const auto& poison : scenario.poisons) model.add_poison(poison);
    for (const auto& error : scenario.lsu_errors) model.add_lsu_error(error);
    for (const auto& [addr, value] : scenario.data) model.memory().write32(addr, value);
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
    bench_.monitor.check_write_cta = scenario.check_write_cta;
    bench_.reset(10);
    setup(scenario.kernel, scenario.merge, scenario.loadsplit);
    result.before = read_counters();
    if (scenario.check_lsplits) result.lsplits_before = bench_.read_counter(kRegPerfLsplits);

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
      if (!scenario.not_modelled.count(desc.cta_id) || scenario.status_only.count(desc.cta_id))
        compare_cta(scenario, desc, result.model[desc.cta_id]);
    if (result.completed) compare_memory(scenario, model);
    check_records(scenario, result);
    check_counters(scenario, result);
    if (scenario.check_lsplits) check_lsplits(scenario, result);
    return !failed_;
  }

  // For tests that watch the run through the issue and cycle hooks, which
  // are dropped once it ends
  bool run_and_unhook(const Scenario& scenario, RunResult& result) {
    bool passed = run(scenario, result);
    bench_.issue_hook = nullptr;
    bench_.every_cycle = nullptr;
    return passed;
  }

  // PERF_LSPLITS must count exactly the splits the model makes from the L1
  // residency of each member's lines, and PERF_CTRL must clear it. A killed
  // CTA may split again before the kill lands, so with one the count is a floor.
  void check_lsplits(const Scenario& scenario, const RunResult& result) {
    ApbResult low = bench_.apb_read(kRegPerfLsplits);
    ApbResult high = bench_.apb_read(kRegPerfLsplits + 4);
    if (low.error || high.error) {
      fail(scenario.kernel, "PERF_LSPLITS readable at " + hex(kRegPerfLsplits), "PSLVERR");
      return;
    }
    uint64_t count = ((static_cast<uint64_t>(high.data) << 32) | low.data) - result.lsplits_before;
    uint64_t expected = 0;
    bool ganged = false;
    for (const auto& desc : scenario.ctas) {
      ganged |= desc.gang_size > 1;
      if (!scenario.not_modelled.count(desc.cta_id)) expected += result.model.at(desc.cta_id).load_splits;
    }
    std::string policy = scenario.loadsplit ? "" : " with CTRL.loadsplit_en clear";
    if (scenario.loadsplit && ganged && expected == 0)
      fail(scenario.kernel, "a kernel that splits in the model", "no split in the model");
    if (scenario.not_modelled.empty() ? count != expected : count < expected || (scenario.loadsplit && count == 0))
      fail(scenario.kernel,
           "PERF_LSPLITS " + std::string(scenario.not_modelled.empty() ? "" : "at least ") +
               std::to_string(expected) + policy,
           std::to_string(count));
    else
      note(scenario.kernel + ": " + std::to_string(count) + " load splits" + policy);

    bench_.apb_write(kRegPerfCtrl, 1);
    uint64_t cleared = bench_.read_counter(kRegPerfLsplits);
    if (cleared != 0) fail(scenario.kernel, "PERF_LSPLITS 0 after PERF_CTRL", std::to_string(cleared));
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
    Record got = to_record(done.first_error);
    if (expected.status == Status::Ok && !(got == Record{}))
      fail(kernel, cta + " first error all zero with OK", describe(got));
    if (expected.has_error && expected.status != Status::Ok) {
      Record want;
      if (!expected_record(scenario, desc, expected.first_error, want))
        fail(kernel, cta + " first error naming its narrow warp " + std::to_string(expected.first_error.warp),
             "that warp never placed, record " + describe(got));
      else if (!(got == want))
        fail(kernel, cta + " first error " + describe(want), describe(got));
    }
    if (expected.status == Status::LaunchError) {
      if (trace) fail(kernel, cta + " never placed", std::to_string(trace->warps) + " warps placed");
      return;
    }
    // Without observation points only the report and the memory are compared
    if (!bench_.observed()) return;
    if (!trace) {
      fail(kernel, cta + " placed", "no warp_init seen");
      return;
    }
    if (scenario.status_only.count(desc.cta_id)) return;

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

  // The record of a model error in the core's terms: the model's narrow warp
  // index becomes the {slice, slot} it was placed at, and a planted error
  // brings its RAM location and syndrome
  bool expected_record(const Scenario& scenario, const CtaDesc& desc, const ErrorRecord& error, Record& want) const {
    want = Record{};
    want.cls = error.cls;
    want.lane = error.lane;
    want.syndrome = error.syndrome;
    want.resp = error.resp;
    want.pc = error.pc;
    want.addr = error.addr;
    if (error.cls == kErrLaunch) return true;
    auto planted = scenario.planted.find(desc.cta_id);
    if (planted != scenario.planted.end()) {
      if (planted->second.has_addr) want.addr = planted->second.addr;
      want.syndrome = planted->second.syndrome;
    }
    const CtaTrace* trace = bench_.monitor.trace(desc.cta_id);
    if (!trace) return false;
    want.cta = trace->cta_slot;
    if (error.cls == kErrTargetUncorrected) return true;  // names the CTA slot only
    for (const auto& [warp, base] : trace->tid_base)
      if (base == error.warp * kLanes) {
        want.warp = warp;
        return true;
      }
    return false;
  }

  // Takes the injector's new flips with the owner of each flipped word, which
  // must be looked up before the row is freed or placed again
  void note_flips() {
    const auto& log = bench_.faults.log();
    const auto& rams = ram_instances();
    for (size_t i = sites_.size(); i < log.size(); i++) {
      FlipSite site;
      site.flip = log[i];
      const std::string& path = rams.at(site.flip.ram).path;
      site.kind = ram_kind(path);
      if (site.kind == RamKind::RegFile) {
        site.slice = path_index(path, "g_slice");
        site.index = path_index(path, "g_bank");
        unsigned row = static_cast<unsigned>(site.flip.row);
        for (unsigned slot = 0; slot < kMaxSlots && !site.owned; slot++) {
          const WarpSlot& warp = bench_.monitor.warp(site.slice, slot);
          if (!warp.valid || row < warp.row_base || row >= warp.row_base + warp.row_count) continue;
          site.owned = true;
          site.slot = slot;
          site.cta_slot = warp.cta_slot;
          site.cta_id = warp.cta_id;
          unsigned warp_id = site.slice * kMaxSlots + slot;
          site.reg = 4 * (row - warp.row_base) + (site.index + kBanks - warp_id % kBanks) % kBanks;
        }
      } else if (site.kind == RamKind::Shared) {
        site.index = path_index(path, "g_bank");
        unsigned word = static_cast<unsigned>(site.flip.row) * kSharedBanks + site.index;
        unsigned owner_base = 0;
        for (const auto& entry : bench_.monitor.traces()) {
          const CtaTrace& trace = entry.second;
          unsigned base = trace.smem_base * 256;
          if (trace.reported || word < base || (site.owned && base < owner_base)) continue;
          site.owned = true;
          owner_base = base;
          site.cta_slot = trace.cta_slot;
          site.cta_id = trace.cta_id;
          site.smem_offset = 4 * (word - base);
        }
      } else if (site.kind == RamKind::Return) {
        site.index = path_index(path, "g_lane");
      } else if (site.kind == RamKind::Table) {
        site.slice = path_index(path, "g_slice");
      }
      sites_.push_back(site);
    }
  }

  const std::vector<FlipSite>& flip_sites() const { return sites_; }

  // Syndrome of the bits flipped in the codeword of this site. A bit flipped
  // again after a scrub counts once, because the scrub rewrote it in between.
  // A register or shared word flipped while another CTA owned it was cleared
  // or written for this owner, so only the flips of the same owner count.
  unsigned site_syndrome(const FlipSite& site) const {
    unsigned word = static_cast<unsigned>(site.flip.bit) / kCodewordBits;
    std::set<unsigned> bits;
    for (const auto& other : sites_)
      if (other.flip.ram == site.flip.ram && other.flip.row == site.flip.row &&
          static_cast<unsigned>(other.flip.bit) / kCodewordBits == word &&
          (!site.owned || (other.owned && other.cta_id == site.cta_id)))
        bits.insert(static_cast<unsigned>(other.flip.bit) % kCodewordBits);
    unsigned syndrome = 0;
    for (unsigned bit : bits) syndrome ^= bench_.syndrome_of({bit});
    return syndrome;
  }

  // A record that a flipped bit raised must give that bit's place in every
  // field the flip fixes. The reading instruction is known only to name the
  // register, or to be a shared or global load.
  void check_flip_record(const Scenario& scenario, const Record& record) {
    static const std::set<unsigned> from_flips = {kErrRfCorrected, kErrRfUncorrected, kErrRfUnconsumed,
                                                  kErrSmemCorrected, kErrSmemUncorrected, kErrRetCorrected,
                                                  kErrRetUncorrected, kErrIcacheParity, kErrL1Parity,
                                                  kErrTableCorrected, kErrLineCorrected, kErrLineUncorrected,
                                                  kErrTargetCorrected, kErrTargetUncorrected, kErrWdataCorrected,
                                                  kErrWdataUncorrected};
    if (!from_flips.count(record.cls)) return;
    auto instr = [&](uint32_t pc) -> uint64_t {
      uint32_t index = (pc - kCaseCodeBase) / 8;
      if (pc < kCaseCodeBase || pc % 8 || index >= scenario.code.size()) return ~uint64_t{0};
      return scenario.code[index];
    };
    auto opcode = [&](uint32_t pc) { return static_cast<unsigned>((instr(pc) >> 56) & 0x7f); };
    auto names_register = [&](uint32_t pc, unsigned reg) {
      uint64_t word = instr(pc);
      if (word == ~uint64_t{0}) return false;
      bool imm_b = (word >> 63) & 1;
      return ((word >> 50) & 0x3f) == reg || ((word >> 44) & 0x3f) == reg ||
             (!imm_b && ((word >> 38) & 0x3f) == reg) || ((word >> 32) & 0x3f) == reg;
    };
    unsigned record_slice = record.warp / kMaxSlots, record_slot = record.warp % kMaxSlots;
    for (const auto& site : sites_) {
      unsigned word = static_cast<unsigned>(site.flip.bit) / kCodewordBits;
      unsigned row = static_cast<unsigned>(site.flip.row);
      bool common = record.resp == 0 && (record.syndrome == site_syndrome(site));
      bool match = false;
      switch (site.kind) {
        case RamKind::RegFile:
          match = (record.cls == kErrRfCorrected || record.cls == kErrRfUncorrected ||
                   record.cls == kErrRfUnconsumed) &&
                  common && site.owned && record.addr == site.index * 256 + row && record.lane % kLanes == word &&
                  record_slice + record.lane / kLanes == site.slice && record_slot == site.slot &&
                  record.cta == site.cta_slot && names_register(record.pc, site.reg);
          break;
        case RamKind::Shared:
          match = (record.cls == kErrSmemCorrected || record.cls == kErrSmemUncorrected) && common && site.owned &&
                  record.addr == site.smem_offset && record.cta == site.cta_slot && opcode(record.pc) == kOpLds;
          break;
        case RamKind::Return:
          match = (record.cls == kErrRetCorrected || record.cls == kErrRetUncorrected) && common &&
                  record.addr == row && record.lane == site.index && opcode(record.pc) == kOpLdg;
          break;
        case RamKind::Table:
          match = record.cls == kErrTableCorrected && common && record.warp == site.slice * kMaxSlots + row &&
                  record.lane == 0 && record.addr == word * 256 + row;
          break;
        case RamKind::Icache:
          match = record.cls == kErrIcacheParity && record.resp == 0 && record.lane == 0 &&
                  record.addr == (record.pc & ~uint32_t{127}) && record.syndrome <= 16;
          break;
        case RamKind::L1:
          match = record.cls == kErrL1Parity && record.resp == 0 && record.addr % 128 == 0 &&
                  record.syndrome <= 32 && opcode(record.pc) == kOpLdg;
          break;
        // The line address of a line buffer row is not known from the flip,
        // only the word's codeword in its beat
        case RamKind::LineBuffer:
          match = (record.cls == kErrLineCorrected || record.cls == kErrLineUncorrected) && common &&
                  !record.warp && !record.cta && !record.lane && !record.pc && record.addr % 4 == 0 &&
                  (record.addr / 4) % 8 == word;
          break;
        case RamKind::Target:
          match = (record.cls == kErrTargetCorrected || record.cls == kErrTargetUncorrected) && common &&
                  !record.warp && !record.lane && !record.pc && record.addr == word * 256 + row;
          break;
        case RamKind::WriteData:
          match = (record.cls == kErrWdataCorrected || record.cls == kErrWdataUncorrected) && common &&
                  !record.lane && record.addr == word * 64 + row && opcode(record.pc) == kOpStg;
          break;
        case RamKind::Other:
          break;
      }
      if (match) return;
    }
    // Name the flips of the RAM kind the class points at, to show how close they came
    RamKind kind = record.cls == kErrSmemCorrected || record.cls == kErrSmemUncorrected ? RamKind::Shared
                   : record.cls == kErrRetCorrected || record.cls == kErrRetUncorrected ? RamKind::Return
                   : record.cls == kErrTableCorrected                                  ? RamKind::Table
                   : record.cls == kErrIcacheParity                                    ? RamKind::Icache
                   : record.cls == kErrL1Parity                                        ? RamKind::L1
                   : record.cls == kErrLineCorrected || record.cls == kErrLineUncorrected ? RamKind::LineBuffer
                   : record.cls == kErrTargetCorrected || record.cls == kErrTargetUncorrected ? RamKind::Target
                   : record.cls == kErrWdataCorrected || record.cls == kErrWdataUncorrected ? RamKind::WriteData
                                                                                       : RamKind::RegFile;
    std::string flips;
    unsigned listed = 0;
    for (const auto& site : sites_) {
      if (site.kind != kind || listed++ >= 4) continue;
      flips += "; slice " + std::to_string(site.slice) + " index " + std::to_string(site.index) + " row " +
               std::to_string(site.flip.row) + " bit " + std::to_string(site.flip.bit) + " syndrome " +
               hex(site_syndrome(site)) + (site.owned ? " slot " + std::to_string(site.slot) : std::string());
    }
    fail(scenario.kernel, "a record that matches one of " + std::to_string(sites_.size()) + " flipped bits",
         describe(record) + flips);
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
    std::vector<Record> expected_records;
    bool errors_expected = false;
    for (const auto& desc : scenario.ctas) {
      const CtaResult& model = result.model.at(desc.cta_id);
      if (!model.has_error || model.status == Status::Ok) continue;
      errors_expected = true;
      allowed.insert(model.first_error.cls);
      if (scenario.not_modelled.count(desc.cta_id) && !scenario.status_only.count(desc.cta_id)) continue;
      Record want;
      if (!expected_record(scenario, desc, model.first_error, want)) continue;  // compare_cta says why
      expected_records.push_back(want);
      bool present = std::find(result.records.begin(), result.records.end(), want) != result.records.end();
      if (!present) {
        auto near = std::find_if(result.records.begin(), result.records.end(),
                                 [&](const Record& record) { return record.cls == want.cls && record.cta == want.cta; });
        fail(scenario.kernel, "a record " + describe(want) + " for CTA " + std::to_string(desc.cta_id),
             near == result.records.end() ? std::to_string(result.records.size()) + " records of other classes"
                                          : describe(*near));
      }
    }
    for (const auto& record : result.records)
      if (std::find(expected_records.begin(), expected_records.end(), record) == expected_records.end())
        check_flip_record(scenario, record);
    if (!scenario.not_modelled.empty()) {
      errors_expected = true;
      allowed.insert(kErrRfUncorrected);
      allowed.insert(kErrRfUnconsumed);
    }
    if (!scenario.poisons.empty()) allowed.insert(kErrRfUnconsumed);
    errors_expected |= scenario.expect_irq;
    allowed.insert(scenario.allowed_classes.begin(), scenario.allowed_classes.end());
    if (scenario.corrected_allowed)
      for (unsigned cls : {kErrRfCorrected, kErrSmemCorrected, kErrIcacheParity, kErrL1Parity, kErrTableCorrected,
                           kErrRetCorrected, kErrLineCorrected, kErrTargetCorrected, kErrWdataCorrected})
        allowed.insert(cls);
    for (const auto& record : result.records)
      if (!allowed.count(record.cls))
        fail(scenario.kernel, "no record of class " + std::to_string(record.cls),
             "a record at " + hex(record.pc) + " addr " + hex(record.addr));
    if (errors_expected && !bench_.irq_seen()) fail(scenario.kernel, "irq_o raised", "never");
    if (!errors_expected && bench_.irq_seen())
      fail(scenario.kernel, "irq_o low throughout",
           "raised, IRQ_STATUS " + hex(bench_.apb_read(kRegIrqStatus).data) + " at the end");
  }

  // The counters must agree with what the observation points saw. A
  // ports-only testbench compares PERF_LANES with the lanes the model retired
  // instead, which holds only when every CTA finishes OK.
  void check_counters(const Scenario& scenario, const RunResult& result) {
    Counters delta = result.after - result.before;
    if (!bench_.observed()) {
      uint64_t retired = 0;
      for (const auto& entry : result.model) {
        if (entry.second.status != Status::Ok || !scenario.not_modelled.empty()) {
          fail(scenario.kernel, "every CTA OK in the model for a ports-only run", "another status");
          return;
        }
        for (uint64_t count : entry.second.retired) retired += count;
      }
      if (delta.lanes != retired)
        fail(scenario.kernel, "PERF_LANES delta " + std::to_string(retired) + " (model)", std::to_string(delta.lanes));
      return;
    }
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
  std::vector<FlipSite> sites_;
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
  int loadsplit = -1;
};

inline bool parse_variant(const std::string& test, Variant& variant) {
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
    else if (key == "lsplit") variant.loadsplit = std::stoi(value);
    else if (key == "sbe") variant.single_bit = true;
    else if (key == "rand") variant.random_init = true;
    else if (key == "gap") variant.gap = static_cast<unsigned>(std::stoul(value));
    else if (key == "ctas") variant.ctas = static_cast<unsigned>(std::stoul(value));
    else return false;
  }
  return true;
}

inline bool apply_l2_profile(L2Config& config, const std::string& profile) {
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
  } else if (profile == "fixed") {
    config.latency = 20;
    config.write_latency = 10;
    config.jitter = 0;
    config.ar_ready_pct = 100;
    config.aw_ready_pct = 100;
    config.w_ready_pct = 100;
    config.r_valid_pct = 100;
    config.b_valid_pct = 100;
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

inline Scenario case_scenario(const Kernel& kernel, const Variant& variant, bool merge,
                              bool loadsplit = true) {
  Scenario scenario;
  scenario.kernel = kernel.name;
  scenario.code = kernel.code;
  scenario.regions = kernel.header.errors;
  scenario.merge = merge;
  scenario.loadsplit = loadsplit;
  scenario.check_lsplits = kernel.header.lsplit_count;
  CaseHeader header = kernel.header;
  if (variant.gang) header.gang = static_cast<unsigned>(variant.gang);
  if (variant.ctas) header.ctas = variant.ctas;
  for (unsigned cta = 0; cta < header.ctas; cta++) scenario.ctas.push_back(case_desc(header, cta));
  return scenario;
}

inline unsigned narrow_warps(const std::vector<CtaDesc>& ctas) {
  unsigned warps = 0;
  for (const auto& desc : ctas) warps += (desc.threads + 7) / 8;
  return warps;
}

inline unsigned placed_warps(const Monitor& monitor) {
  unsigned warps = 0;
  for (const auto& cta : monitor.traces()) warps += cta.second.warps;
  return warps;
}

inline bool any_exit(const Monitor& monitor) {
  for (const auto& cta : monitor.traces())
    for (const auto& thread : cta.second.thread)
      if (thread.exited) return true;
  return false;
}

constexpr unsigned kKillLimit = 200;
constexpr uint32_t kCtrlPolicy = 0x7;
constexpr uint32_t kCtrlQuiesce = 1u << 4;
constexpr uint32_t kStatusQuiesced = 1u << 0;
constexpr unsigned kSmemBanks = 32;
constexpr unsigned kSmemWordBits = 39;
constexpr unsigned kFlipDelay = 16;  // cycles from an observed register write to its flip
constexpr unsigned kOpFfma = 0x20;
constexpr unsigned kOpFadd = 0x21;
constexpr unsigned kOpAdd = 0x01;
constexpr unsigned kOpSub = 0x02;
constexpr unsigned kOpAnd = 0x03;
constexpr unsigned kOpMovi = 0x19;
constexpr unsigned kOpRcp = 0x40;
constexpr unsigned kOpShflXor = 0x57;
constexpr unsigned kOpBra = 0x60;
constexpr unsigned kOpExit = 0x62;

// PC of the nth instruction with this opcode, 0 when there is none
inline uint32_t pc_of(const Kernel& kernel, unsigned opcode, unsigned nth = 0) {
  for (size_t i = 0; i < kernel.code.size(); i++) {
    if (((kernel.code[i] >> 56) & 0x7f) != opcode) continue;
    if (nth == 0) return kCaseCodeBase + 8 * static_cast<uint32_t>(i);
    nth--;
  }
  return 0;
}

// RAM models by the parts of their instance path
inline int find_ram(std::initializer_list<std::string> parts) {
  const auto& rams = ram_instances();
  for (unsigned i = 0; i < rams.size(); i++) {
    bool all = true;
    for (const auto& part : parts) all = all && rams[i].path.find(part) != std::string::npos;
    if (all) return static_cast<int>(i);
  }
  return -1;
}

inline std::string indexed(const std::string& name, unsigned index) {
  return name + "[" + std::to_string(index) + "]";
}

inline int regfile_ram(unsigned slice, unsigned bank) {
  return find_ram({"u_regfile", indexed("g_slice", slice), indexed("g_bank", bank)});
}

inline int smem_ram(unsigned bank) { return find_ram({"u_smem", indexed("g_bank", bank)}); }

// The split and merge table RAM of a slice, one row per warp slot
inline int table_ram(unsigned slice, unsigned num_slices) {
  const auto& rams = ram_instances();
  std::vector<int> found;
  for (unsigned i = 0; i < rams.size(); i++)
    if (rams[i].path.find("diverge") != std::string::npos) found.push_back(static_cast<int>(i));
  for (int ram : found)
    if (rams[static_cast<size_t>(ram)].path.find(indexed("g_slice", slice)) != std::string::npos) return ram;
  if (found.size() == num_slices) return found[slice];
  return -1;
}

// Loads the kernel, resets the core and queues the kernel's own CTAs, for
// the tests that reset the core again with this traffic in flight
inline bool start_traffic(Test& test, Bench& bench, const std::string& name, bool slow_l2, Kernel& kernel,
                          Scenario& first) {
  if (!test.load_kernel(name, kernel)) return false;
  if (slow_l2) apply_l2_profile(bench.l2.config(), "slow");
  first = case_scenario(kernel, Variant{}, true);
  test.load_memory(first);
  bench.reset(10);
  test.setup(kernel.name, true);
  for (const auto& desc : first.ctas) bench.distributor.push(Test::to_bits(desc));
  return true;
}

struct LocalReset {
  bool done = false;
  uint64_t first_report = 0;
  uint64_t last_report = 0;
  uint64_t accepted = 0;
};

// The limit counts from the CTRL write, or with from_last_response from the
// later of the write and the L2's last response
inline LocalReset local_reset_with_launch(Test& test, Bench& bench, const std::string& kernel,
                                          const CtaDesc& after, uint64_t limit, bool from_last_response = false,
                                          bool note = true) {
  LocalReset reset;
  bench.distributor.clear_queue();
  bench.distributor.set_max_gap(0);
  std::set<uint32_t> resident;
  for (const auto& entry : bench.distributor.accepted())
    if (!bench.distributor.reports().count(entry.first)) resident.insert(entry.first);

  size_t reports_seen = bench.distributor.reports().size();
  unsigned busy_reports = 0, stray_axi = 0, late_reports = 0;
  bench.every_cycle = [&](uint64_t cycle) {
    if (bench.distributor.reports().size() != reports_seen) {
      reports_seen = bench.distributor.reports().size();
      for (const auto& report : bench.distributor.reports()) {
        if (report.second.cycle != cycle) continue;
        bool aborted = report.second.done.status == static_cast<unsigned>(Status::Aborted);
        if (!aborted) {
          late_reports += reset.first_report != 0;
          continue;
        }
        if (!reset.first_report) {
          reset.first_report = cycle;
          bench.l2.new_epoch(cycle);
          bench.distributor.push(Test::to_bits(after));
        }
        reset.last_report = cycle;
        busy_reports += !bench.l2.idle();
      }
    }
    if (reset.first_report && !bench.distributor.accepted().count(after.cta_id)) {
      const PortSample& ports = bench.ports();
      stray_axi += ports.ar_valid || ports.aw_valid || ports.w_valid;
    }
  };

  // APB is written and read back to back throughout, so it is also used in
  // the first cycles after the core reset ends
  bench.apb_write(kRegCtrl, kCtrlLocalReset | kCtrlPolicy);
  uint64_t start = bench.cycle();
  auto deadline = [&] {
    return (from_last_response ? std::max(start, bench.l2.stats().last_response) : start) + limit;
  };
  bool busy = true;
  unsigned lost_writes = 0;
  for (uint32_t round = 0; busy && bench.cycle() < deadline(); round++) {
    uint32_t enable = round % 2 ? kIrqAll : 0x15;
    bench.apb_write(kRegIrqEnable, enable);
    lost_writes += bench.apb_read(kRegIrqEnable).data != enable;
    busy = (bench.apb_read(kRegStatus).data & kStatusResetBusy) != 0;
  }
  bench.apb_write(kRegIrqEnable, kIrqAll);
  if (lost_writes)
    test.fail(kernel, "every IRQ_ENABLE write read back during the local reset", std::to_string(lost_writes) + " lost");
  if (!busy) bench.run_until([&] { return bench.distributor.accepted().count(after.cta_id) != 0; }, 200);
  bench.every_cycle = nullptr;

  if (busy) {
    test.fail(kernel,
              "STATUS local reset busy clear within " + std::to_string(limit) + " cycles" +
                  (from_last_response ? " of the later of the write and the L2's last response" : ""),
              "still busy, " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
    return reset;
  }
  reset.done = true;
  if (!reset.first_report) test.fail(kernel, "ABORTED reports for the resident CTAs", "none");
  if (busy_reports) test.fail(kernel, "the L2 idle at every ABORTED report", std::to_string(busy_reports) + " reports");
  if (late_reports) test.fail(kernel, "only ABORTED reports once the first was sent", std::to_string(late_reports));
  if (stray_axi)
    test.fail(kernel, "no AXI valid from the first ABORTED report until the next launch",
              std::to_string(stray_axi) + " cycles");
  for (uint32_t id : resident) {
    auto report = bench.distributor.reports().find(id);
    if (report == bench.distributor.reports().end())
      test.fail(kernel, "a report for resident CTA " + std::to_string(id), "none");
  }

  auto accepted = bench.distributor.accepted().find(after.cta_id);
  if (accepted == bench.distributor.accepted().end()) {
    test.fail(kernel, "CTA " + std::to_string(after.cta_id) + " accepted once the local reset ended", "never");
    return reset;
  }
  reset.accepted = accepted->second;
  // 16 reset cycles follow the last report, and the first cycle after them still refuses a launch
  if (reset.last_report && reset.accepted <= reset.last_report + 17)
    test.fail(kernel, "the launch held until at least 18 cycles after the last ABORTED report at cycle " +
                          std::to_string(reset.last_report),
              "accepted at cycle " + std::to_string(reset.accepted));
  if (note)
    test.note("local reset: ABORTED reports from cycle " + std::to_string(reset.first_report) + " to " +
              std::to_string(reset.last_report) + ", next launch accepted at cycle " +
              std::to_string(reset.accepted));
  return reset;
}

// One CTA after a reset, compared with the model
inline void run_after_reset(Test& test, Bench& bench, const Kernel& kernel, const CtaDesc& after) {
  if (!test.run_to_completion(kDefaultTimeout))
    test.fail(kernel.name, "CTA " + std::to_string(after.cta_id) + " reported", "no report");
  Scenario second;
  second.kernel = kernel.name;
  second.code = kernel.code;
  second.regions = kernel.header.errors;
  second.ctas = {after};
  second.compare_all_memory = false;
  Model model(test.model_config(true));
  model.memory().load64(kCaseCodeBase, kernel.code);
  for (const auto& region : kernel.header.errors) model.add_error_region(region);
  CtaResult expected = model.run_cta(after);
  test.compare_cta(second, after, expected);
  test.compare_memory(second, model);
}

inline bool wait_for_reads(Test& test, Bench& bench, const std::string& kernel, unsigned reads) {
  if (bench.run_until([&] { return bench.l2.reads_outstanding() >= reads; }, 50000)) return true;
  test.fail(kernel, std::to_string(reads) + " reads outstanding",
            std::to_string(bench.l2.stats().max_reads_outstanding) + " at most");
  return false;
}

constexpr unsigned kErrCountAxi = 6;
constexpr unsigned kErrAxiRead = 8;
constexpr uint32_t kIrqWatchdog = 1u << 2;
constexpr uint32_t kStallLimit = 512;
constexpr uint64_t kStallWindow = 2000;
// The counter may have started a few cycles before the window on a random
// not-ready cycle, and the record takes some cycles to reach irq_o
constexpr uint64_t kStallEarly = 8;
constexpr uint64_t kStallLate = 200;

constexpr uint64_t kQuiesceLimit = 5000;
constexpr unsigned kScrubPrologue = 9;  // instructions before the loop of quiesce_scrub
constexpr uint64_t kCorrectionWait = 2000;

// Polls STATUS until quiesced; returns the cycles it took, or 0
inline uint64_t quiesce(Test& test, Bench& bench, const std::string& kernel, uint32_t policy) {
  bench.apb_write(kRegCtrl, policy | kCtrlQuiesce);
  uint64_t start = bench.cycle();
  uint32_t status = 0;
  while (!(status & kStatusQuiesced) && bench.cycle() - start < kQuiesceLimit)
    status = bench.apb_read(kRegStatus).data;
  if (!(status & kStatusQuiesced)) {
    test.fail(kernel, "STATUS.quiesced within " + std::to_string(kQuiesceLimit) + " cycles of quiesce",
              "STATUS " + hex(status) + ", " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
    return 0;
  }
  uint64_t took = bench.cycle() - start;
  if (!bench.l2.idle())
    test.fail(kernel, "nothing outstanding on AXI with STATUS.quiesced",
              std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes");
  uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
  uint64_t issues = bench.monitor.slice_issues();
  bench.run(200);
  if (bench.l2.stats().reads + bench.l2.stats().writes != requests || bench.monitor.slice_issues() != issues)
    test.fail(kernel, "no issue and no AXI request while quiesced", "activity");
  return took;
}

// The shadow registers that the model gives for every thread that retired
// past the instructions writing them
inline void compare_early_registers(Test& test, Bench& bench, const Kernel& kernel, const CtaDesc& desc,
                                    const CtaResult& expected, const std::vector<unsigned>& regs,
                                    uint64_t retired_at_least) {
  const CtaTrace* trace = bench.monitor.trace(desc.cta_id);
  if (!trace) {
    test.fail(kernel.name, "CTA " + std::to_string(desc.cta_id) + " placed", "no warp_init seen");
    return;
  }
  unsigned mismatches = 0, checked = 0;
  for (uint32_t t = 0; t < desc.threads && t < trace->thread.size() && mismatches < 4; t++) {
    const ThreadTrace& thread = trace->thread[t];
    if (thread.retired < retired_at_least) continue;
    checked++;
    for (unsigned r : regs)
      if (thread.regs[r] != expected.regs[t][r] && mismatches++ < 4)
        test.fail(kernel.name, "CTA " + std::to_string(desc.cta_id) + " thread " + std::to_string(t) + " r" +
                                   std::to_string(r) + " = " + hex(expected.regs[t][r]),
                  hex(thread.regs[r]));
  }
  if (!checked)
    test.fail(kernel.name, "threads of CTA " + std::to_string(desc.cta_id) + " past " +
                               std::to_string(retired_at_least) + " instructions",
              "none");
}

inline void check_aborted(Test& test, Bench& bench, const std::string& kernel,
                          const std::vector<CtaDesc>& ctas) {
  for (const auto& desc : ctas) {
    auto report = bench.distributor.reports().find(desc.cta_id);
    if (report == bench.distributor.reports().end() ||
        report->second.done.status != static_cast<unsigned>(Status::Aborted))
      test.fail(kernel, "CTA " + std::to_string(desc.cta_id) + " reported ABORTED",
                report == bench.distributor.reports().end() ? std::string("no report")
                                                            : "status " + std::to_string(report->second.done.status));
  }
}

// Tests of gsc_tests_ras.cpp
int run_icache_data_parity(Bench& bench, const SimOptions& options);
int run_icache_tag_parity(Bench& bench, const SimOptions& options);
int run_icache_parity_pair(Bench& bench, const SimOptions& options);
int run_l1_parity(Bench& bench, const SimOptions& options, bool tag);
int run_watchdog_quiesce(Bench& bench, const SimOptions& options);
int run_watchdog_reset(Bench& bench, const SimOptions& options);
int run_store_stream_eight(Bench& bench, const SimOptions& options);
int run_record_staging(Bench& bench, const SimOptions& options);
int run_quiesce_idle_scrub(Bench& bench, const SimOptions& options);
int run_scrub_burst_rf(Bench& bench, const SimOptions& options);
int run_scrub_burst_smem(Bench& bench, const SimOptions& options);
int run_scrub_clear(Bench& bench, const SimOptions& options);
int run_scrub_clear_stride(Bench& bench, const SimOptions& options);

// Tests of gsc_tests_sweep.cpp. A sweep writes CTRL at every offset from 0
// to 40 cycles after the last acceptance (contiguous), around the first
// fills of a run without the write, or both.
int run_quiesce_sweep(Bench& bench, const SimOptions& options, const std::string& kernel, unsigned second_gang,
                      bool local_reset, bool contiguous, unsigned fills);
int run_quiesce_sweep_full(Bench& bench, const SimOptions& options, bool local_reset);
int run_fault_lane(Bench& bench, const SimOptions& options, unsigned gang);

// Test of gsc_tests_reuse.cpp
int run_slot_reuse(Bench& bench, const SimOptions& options);

// Tests of gsc_tests_lsu_check.cpp
int run_line_error(Bench& bench, const SimOptions& options, bool double_bit);
int run_target_error(Bench& bench, const SimOptions& options, bool double_bit);
int run_wdata_error(Bench& bench, const SimOptions& options, bool double_bit, unsigned gang);

}  // namespace gsc
