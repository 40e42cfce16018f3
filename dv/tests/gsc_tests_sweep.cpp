// Quiesce and local-reset sweeps over a new CTA's first fills, and fetch and decode fault records
#include "gsc_test_support.h"

namespace gsc {

namespace {

constexpr uint64_t kSweepEnd = 40;       // the contiguous part of a sweep, from 0 to here
constexpr uint64_t kFillBefore = 10;     // offsets written before each fill address of the reference run
constexpr uint64_t kFillAfter = 2;       // and after it
constexpr uint64_t kFillHorizon = 1500;  // fill addresses later than this after the last acceptance are left out
constexpr unsigned kEveryFill = ~0u;
constexpr uint64_t kQuiescedHold = 100;  // cycles with no issue or AXI request once quiesced
constexpr uint64_t kReportAllowance = 200;  // for the ABORTED reports and the 16 reset cycles
constexpr unsigned kFirstFillId = 64;
constexpr uint32_t kSecondCtaId = 1;
constexpr uint32_t kAfterCtaId = 100;

struct Sweep {
  std::string kernel;
  unsigned second_gang = 0;  // gang size of a second CTA launched behind the first, 0 for none
  bool local_reset = false;
  bool contiguous = false;   // every offset from 0 to kSweepEnd
  unsigned fills = 0;        // windows around this many fills of the reference run
};

std::string sweep_label(const Sweep& sweep) {
  return sweep.kernel + (sweep.second_gang ? " with a CTA in gangs of " + std::to_string(sweep.second_gang) : "");
}

std::vector<CtaDesc> sweep_ctas(const Kernel& kernel, const Sweep& sweep) {
  std::vector<CtaDesc> ctas = {case_desc(kernel.header, 0)};
  if (sweep.second_gang) {
    CtaDesc second = case_desc(kernel.header, kSecondCtaId);
    second.gang_size = sweep.second_gang;
    ctas.push_back(second);
  }
  return ctas;
}

// Waits for every CTA's acceptance and returns the cycle of the last, or 0
uint64_t last_acceptance(Test& test, Bench& bench, const std::string& name, size_t ctas) {
  if (!bench.run_until([&] { return bench.distributor.accepted().size() == ctas; }, 2000)) {
    test.fail(name, std::to_string(ctas) + " CTAs accepted", std::to_string(bench.distributor.accepted().size()));
    return 0;
  }
  uint64_t last = 0;
  for (const auto& entry : bench.distributor.accepted()) last = std::max(last, entry.second);
  return last;
}

// A run without the write gives the fill addresses, as cycles after the last
// acceptance, and the sweep takes a window around the first few of them
std::set<uint64_t> sweep_offsets(Test& test, Bench& bench, const Kernel& kernel, const Sweep& sweep,
                                 const std::vector<CtaDesc>& ctas) {
  Scenario scenario;
  scenario.kernel = sweep_label(sweep) + " without the write";
  scenario.code = kernel.code;
  scenario.ctas = ctas;
  uint64_t accepted = 0;
  scenario.after_launch = [&] { accepted = last_acceptance(test, bench, scenario.kernel, ctas.size()); };
  bench.l2.clear_transfers();
  bench.l2.config().keep_log = true;
  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);
  bench.l2.config().keep_log = false;

  std::set<uint64_t> offsets;
  if (sweep.contiguous)
    for (uint64_t offset = 0; offset <= kSweepEnd; offset++) offsets.insert(offset);
  std::string fills;
  unsigned windows = 0;
  for (const auto& transfer : bench.l2.transfers()) {
    if (transfer.channel != 'A' || transfer.id < kFirstFillId || transfer.cycle < accepted) continue;
    uint64_t at = transfer.cycle - accepted;
    if (at > kFillHorizon) continue;
    fills += (fills.empty() ? "" : ", ") + std::to_string(at);
    if (windows++ >= sweep.fills) continue;
    for (uint64_t offset = at > kFillBefore ? at - kFillBefore : 0; offset <= at + kFillAfter; offset++)
      offsets.insert(offset);
  }
  bench.l2.clear_transfers();
  if (fills.empty()) test.fail(scenario.kernel, "instruction fills after the acceptance", "none");
  test.note(sweep_label(sweep) + ": fill addresses " + fills + " cycles after the last acceptance, " +
            std::to_string(offsets.size()) + " offsets");
  return offsets;
}

// One quiesce point: a fresh reset, CTRL.quiesce written offset cycles after
// the last acceptance, then cleared, and the CTAs compared with the model.
// Returns false when STATUS.quiesced did not rise in time.
bool quiesce_point(Test& test, Bench& bench, const Kernel& kernel, const Sweep& sweep,
                   const std::vector<CtaDesc>& ctas, uint64_t offset) {
  Scenario scenario;
  scenario.kernel = sweep_label(sweep) + " at +" + std::to_string(offset);
  scenario.code = kernel.code;
  scenario.ctas = ctas;
  bool quiesced = true;
  scenario.after_launch = [&] {
    uint64_t accepted = last_acceptance(test, bench, scenario.kernel, ctas.size());
    if (!accepted) return;
    bench.run_until([&] { return bench.cycle() >= accepted + offset; }, offset + 1);
    bench.apb_write(kRegCtrl, kCtrlPolicy | kCtrlQuiesce);
    uint64_t written = bench.cycle();
    uint32_t status = 0;
    while (!(status & kStatusQuiesced) &&
           bench.cycle() < std::max(written, bench.l2.stats().last_response) + kQuiesceLimit)
      status = bench.apb_read(kRegStatus).data;
    if (!(status & kStatusQuiesced)) {
      quiesced = false;
      test.fail(scenario.kernel,
                "STATUS.quiesced within " + std::to_string(kQuiesceLimit) +
                    " cycles of the later of the write and the L2's last response",
                "STATUS " + hex(status) + ", " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                    std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
    } else {
      if (!bench.l2.idle())
        test.fail(scenario.kernel, "nothing outstanding at the L2 with STATUS.quiesced",
                  std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                      std::to_string(bench.l2.writes_outstanding()) + " writes");
      uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
      uint64_t issues = bench.monitor.slice_issues();
      bench.run(kQuiescedHold);
      if (bench.l2.stats().reads + bench.l2.stats().writes != requests || bench.monitor.slice_issues() != issues)
        test.fail(scenario.kernel, "no issue and no AXI request while quiesced", "activity");
    }
    bench.apb_write(kRegCtrl, kCtrlPolicy);
  };
  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);
  return quiesced;
}

// One local-reset point: a fresh reset, CTRL.local_reset written offset
// cycles after the last acceptance, one ABORTED report per CTA, and a new
// CTA afterwards compared with the model. Returns false when the sequence
// did not end in time, with CTRL and the reports seen by then in stuck.
bool reset_point(Test& test, Bench& bench, const Kernel& kernel, const Sweep& sweep,
                 const std::vector<CtaDesc>& ctas, uint64_t offset, std::string& stuck) {
  std::string name = sweep_label(sweep) + " at +" + std::to_string(offset);
  Scenario scenario;
  scenario.code = kernel.code;
  test.load_memory(scenario);
  bench.distributor.clear_queue();
  bench.distributor.clear_history();
  bench.monitor.clear_traces();
  bench.reset(10);
  test.setup(name, true);
  for (const auto& desc : ctas) bench.distributor.push(Test::to_bits(desc));
  uint64_t accepted = last_acceptance(test, bench, name, ctas.size());
  if (!accepted) return true;
  bench.run_until([&] { return bench.cycle() >= accepted + offset; }, offset + 1);
  for (const auto& desc : ctas)
    if (bench.distributor.reports().count(desc.cta_id))
      test.fail(name, "CTA " + std::to_string(desc.cta_id) + " still running at the write", "already reported");

  CtaDesc after = case_desc(kernel.header, kAfterCtaId);
  LocalReset reset =
      local_reset_with_launch(test, bench, name, after, kQuiesceLimit + kReportAllowance, true, false);
  if (!reset.done) {
    stuck = "CTRL " + hex(bench.apb_read(kRegCtrl).data) + ", " +
            std::to_string(bench.distributor.reports().size()) + " reports";
    return false;
  }
  check_aborted(test, bench, name, ctas);
  uint32_t ctrl = bench.apb_read(kRegCtrl).data;
  if (ctrl & kCtrlLocalReset) test.fail(name, "CTRL.local_reset 0 once the sequence ended", "CTRL " + hex(ctrl));
  if (bench.irq_seen()) test.fail(name, "irq_o low throughout", "raised");
  if (reset.accepted) run_after_reset(test, bench, kernel, after);
  return true;
}

void run_sweep(Test& test, Bench& bench, const Sweep& sweep) {
  Kernel kernel;
  if (!test.load_kernel(sweep.kernel, kernel)) return;
  apply_l2_profile(bench.l2.config(), "fixed");
  bench.distributor.set_max_gap(0);
  std::vector<CtaDesc> ctas = sweep_ctas(kernel, sweep);
  std::set<uint64_t> offsets = sweep_offsets(test, bench, kernel, sweep, ctas);

  std::string stuck;
  for (uint64_t offset : offsets) {
    std::string state;
    bool ended = sweep.local_reset ? reset_point(test, bench, kernel, sweep, ctas, offset, state)
                                   : quiesce_point(test, bench, kernel, sweep, ctas, offset);
    if (ended) continue;
    stuck += (stuck.empty() ? "" : ", ") + std::to_string(offset);
    if (!state.empty()) stuck += " (" + state + ")";
  }
  test.note(sweep_label(sweep) + ": " + (sweep.local_reset ? "local reset " : "quiesce ") +
            (stuck.empty() ? "ended at every offset" : "stuck at offsets " + stuck));
}

// Every AXI_FILL and INVALID_OP record must be one of the model's halting
// groups, each exactly once. Returns the records that matched.
unsigned check_halt_records(Test& test, const Scenario& scenario, const RunResult& result) {
  auto fetch_or_decode = [](unsigned cls) { return cls == kErrAxiFill || cls == kErrInvalidOp; };
  std::vector<Record> expected;
  for (const auto& desc : scenario.ctas)
    for (const auto& halt : result.model.at(desc.cta_id).halts) {
      if (!fetch_or_decode(halt.cls)) continue;
      Record want;
      if (test.expected_record(scenario, desc, halt, want)) expected.push_back(want);
      else test.fail(scenario.kernel, "CTA " + std::to_string(desc.cta_id) + " placed", "no warp of it seen");
    }
  if (expected.empty()) test.fail(scenario.kernel, "fetch or decode faults in the model", "none");

  std::vector<Record> got;
  for (const auto& record : result.records)
    if (fetch_or_decode(record.cls)) got.push_back(record);
  std::vector<Record> missing;
  for (const auto& want : expected) {
    auto found = std::find(got.begin(), got.end(), want);
    if (found == got.end()) missing.push_back(want);
    else got.erase(found);
  }
  unsigned matched = static_cast<unsigned>(expected.size() - missing.size());

  // A wrong field shows against the record of the same group
  for (const auto& want : missing) {
    auto near = std::find_if(got.begin(), got.end(), [&](const Record& record) {
      return record.cls == want.cls && record.cta == want.cta && record.warp == want.warp && record.pc == want.pc;
    });
    test.fail(scenario.kernel, "the record " + describe(want), near == got.end() ? "none" : describe(*near));
    if (near != got.end()) got.erase(near);
  }
  for (const auto& record : got) test.fail(scenario.kernel, "no further fetch or decode record", describe(record));
  return matched;
}

}  // namespace

// Lone warps, or one gang of two or four per CTA
int run_fault_lane(Bench& bench, const SimOptions& options, unsigned gang) {
  Test test(bench, options);
  std::vector<std::string> kernels = {"fault_lane_exit", "fault_lane_wait"};
  if (gang > 1) kernels = {"fault_lane_gang_exit", "fault_lane_gang_wait"};
  apply_l2_profile(bench.l2.config(), "fast");
  for (const auto& name : kernels) {
    Kernel kernel;
    if (!test.load_kernel(name, kernel)) continue;
    Variant variant;
    variant.gang = static_cast<int>(gang);
    Scenario scenario = case_scenario(kernel, variant, true);
    scenario.kernel += "@gang=" + std::to_string(gang);
    for (auto& desc : scenario.ctas)
      if (gang > 1) desc.threads = gang * kLanes;
    test.mark_issue_base();
    RunResult result;
    test.run(scenario, result);
    unsigned matched = check_halt_records(test, scenario, result);
    unsigned fills = count_class(result.records, kErrAxiFill), invalid = count_class(result.records, kErrInvalidOp);
    test.note(scenario.kernel + ": " + std::to_string(fills) + " AXI_FILL and " + std::to_string(invalid) +
              " INVALID_OP records, " + std::to_string(matched) + " of them as the model gives them");
  }
  return test.finish();
}

int run_quiesce_sweep(Bench& bench, const SimOptions& options, const std::string& kernel, unsigned second_gang,
                      bool local_reset, bool contiguous, unsigned fills) {
  Test test(bench, options);
  run_sweep(test, bench, Sweep{kernel, second_gang, local_reset, contiguous, fills});
  return test.finish();
}

// All three setups from 0 to 40 cycles and around every fill
int run_quiesce_sweep_full(Bench& bench, const SimOptions& options, bool local_reset) {
  Test test(bench, options);
  const std::vector<std::pair<std::string, unsigned>> setups = {
      {"quiesce_fetch", 0}, {"quiesce_fetch", 2}, {"quiesce_barrier", 0}};
  for (const auto& [kernel, second_gang] : setups)
    run_sweep(test, bench, Sweep{kernel, second_gang, local_reset, true, kEveryFill});
  return test.finish();
}

}  // namespace gsc
