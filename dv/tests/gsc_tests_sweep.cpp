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
constexpr unsigned kLastBeat = 3;
constexpr unsigned kErrCounters = 8;
constexpr uint32_t kIrqFault = 1u << 1;
constexpr uint32_t kLineBytes = 128;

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

// Polls STATUS after a quiesce write until quiesced, bounded from the later of
// the write and the L2's last response, then holds the core for a while.
// Returns false when STATUS.quiesced did not rise in time.
bool hold_quiesced(Test& test, Bench& bench, const std::string& name, uint64_t written) {
  uint32_t status = 0;
  while (!(status & kStatusQuiesced) &&
         bench.cycle() < std::max(written, bench.l2.stats().last_response) + kQuiesceLimit)
    status = bench.apb_read(kRegStatus).data;
  if (!(status & kStatusQuiesced)) {
    test.fail(name,
              "STATUS.quiesced within " + std::to_string(kQuiesceLimit) +
                  " cycles of the later of the write and the L2's last response",
              "STATUS " + hex(status) + ", " + std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes outstanding");
    return false;
  }
  if (!bench.l2.idle())
    test.fail(name, "nothing outstanding at the L2 with STATUS.quiesced",
              std::to_string(bench.l2.reads_outstanding()) + " reads and " +
                  std::to_string(bench.l2.writes_outstanding()) + " writes");
  uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
  uint64_t issues = bench.monitor.slice_issues();
  bench.run(kQuiescedHold);
  if (bench.l2.stats().reads + bench.l2.stats().writes != requests || bench.monitor.slice_issues() != issues)
    test.fail(name, "no issue and no AXI request while quiesced", "activity");
  return true;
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
    quiesced = hold_quiesced(test, bench, scenario.kernel, bench.cycle());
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

// What the L2 saw of one line's instruction fill from a cycle on: the first
// AR and the last R beat of that burst, 0 when not seen
struct FillSeen {
  uint64_t request = 0;
  uint64_t answer = 0;
};

FillSeen fill_of_line(Bench& bench, uint32_t line, uint64_t from) {
  FillSeen seen;
  for (const auto& transfer : bench.l2.transfers()) {
    if (transfer.id < kFirstFillId || transfer.addr != line || transfer.cycle < from) continue;
    if (transfer.channel == 'A' && !seen.request) seen.request = transfer.cycle;
    if (transfer.channel == 'R' && seen.request && !seen.answer && transfer.beat == kLastBeat)
      seen.answer = transfer.cycle;
  }
  return seen;
}

// No record held, every error counter and IRQ_STATUS zero, and irq_o never high
void check_nothing_recorded(Test& test, Bench& bench, const std::string& name, const std::string& when) {
  uint32_t held = bench.apb_read(kRegRecStatus).data;
  if (held) {
    uint32_t head = bench.apb_read(kRegRecWord).data;
    test.fail(name, "REC_STATUS 0 " + when,
              hex(held) + ", head record of class " + class_name((head >> 25) & 0x1f));
  }
  for (unsigned counter = 0; counter < kErrCounters; counter++) {
    uint32_t count = bench.apb_read(kRegErrCount + 4 * counter).data;
    if (count) test.fail(name, "ERR_COUNT" + std::to_string(counter) + " 0 " + when, std::to_string(count));
  }
  uint32_t irq = bench.apb_read(kRegIrqStatus).data;
  if (irq) test.fail(name, "IRQ_STATUS 0 " + when, hex(irq));
  if (bench.irq_seen()) test.fail(name, "irq_o low " + when, "high from cycle " + std::to_string(bench.irq_rise()));
}

// CTRL.quiesce written offset cycles after the acceptance. While quiesced
// nothing may be recorded, counted or raised, and once quiesce is cleared
// the CTA must fault as the model gives it, with one AXI_FILL record.
// Returns true when the failed line's AR went out under quiesce.
bool fill_quiesce_point(Test& test, Bench& bench, const Kernel& kernel, uint32_t line, uint64_t offset) {
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.kernel = kernel.name + " quiesce at +" + std::to_string(offset);
  uint64_t written = 0, cleared = 0;
  bool answered_before = false;
  scenario.after_launch = [&] {
    uint64_t accepted = last_acceptance(test, bench, scenario.kernel, scenario.ctas.size());
    if (!accepted) return;
    bench.run_until([&] { return bench.cycle() >= accepted + offset; }, offset + 1);
    bench.apb_write(kRegCtrl, kCtrlPolicy | kCtrlQuiesce);
    written = bench.cycle();
    bool quiesced = hold_quiesced(test, bench, scenario.kernel, written);

    // A fill answered before the write may already have been fetched
    FillSeen seen = fill_of_line(bench, line, 0);
    answered_before = seen.answer && seen.answer <= written;
    if (quiesced && !answered_before)
      check_nothing_recorded(test, bench, scenario.kernel, "while quiesced");
    bench.apb_write(kRegCtrl, kCtrlPolicy);
    cleared = bench.cycle();
  };
  bench.l2.clear_transfers();
  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);

  unsigned fills = count_class(result.records, kErrAxiFill);
  if (fills != 1) test.fail(scenario.kernel, "one AXI_FILL record after resume", std::to_string(fills));
  uint32_t axi = bench.apb_read(kRegErrCount + 4 * kErrCountAxi).data;
  if (axi != 1) test.fail(scenario.kernel, "ERR_COUNT6 1 after resume", std::to_string(axi));
  uint32_t irq = bench.apb_read(kRegIrqStatus).data;
  if (irq != kIrqFault) test.fail(scenario.kernel, "IRQ_STATUS " + hex(kIrqFault) + " after resume", hex(irq));
  if (cleared && !answered_before && bench.irq_seen() && bench.irq_rise() <= cleared)
    test.fail(scenario.kernel, "irq_o raised after quiesce was cleared at cycle " + std::to_string(cleared),
              "high from cycle " + std::to_string(bench.irq_rise()));
  FillSeen seen = fill_of_line(bench, line, 0);
  if (test.options().verbose)
    std::printf("%s: written at %llu, cleared at %llu, fill AR at %llu, answered at %llu\n", scenario.kernel.c_str(),
                static_cast<unsigned long long>(written), static_cast<unsigned long long>(cleared),
                static_cast<unsigned long long>(seen.request), static_cast<unsigned long long>(seen.answer));
  return written && seen.request > written && seen.request <= cleared;
}

// CTRL.local_reset written offset cycles after the acceptance. The CTA must
// report ABORTED with no record, count or interrupt, and a CTA launched after
// the reset must run the whole kernel exactly. The L2 stops failing the line
// at the first ABORTED report, so that a failed line kept through the reset
// would fault the new CTA. Returns true when the failed line's AR went out
// under the reset's quiesce.
bool fill_reset_point(Test& test, Bench& bench, const Kernel& kernel, uint32_t line, uint64_t offset) {
  std::string name = kernel.name + " local reset at +" + std::to_string(offset);
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  test.load_memory(scenario);
  bench.distributor.clear_queue();
  bench.distributor.clear_history();
  bench.monitor.clear_traces();
  bench.l2.clear_transfers();
  bench.reset(10);
  test.setup(name, true);
  for (const auto& desc : scenario.ctas) bench.distributor.push(Test::to_bits(desc));
  uint64_t accepted = last_acceptance(test, bench, name, scenario.ctas.size());
  if (!accepted) return false;
  bench.run_until([&] { return bench.cycle() >= accepted + offset; }, offset + 1);
  for (const auto& desc : scenario.ctas)
    if (bench.distributor.reports().count(desc.cta_id))
      test.fail(name, "CTA " + std::to_string(desc.cta_id) + " still running at the write", "already reported");

  CtaDesc after = case_desc(kernel.header, kAfterCtaId);
  LocalReset reset = local_reset_with_launch(test, bench, name, after, kQuiesceLimit + kReportAllowance, true, false,
                                             [&] { bench.l2.clear_error_regions(); });
  FillSeen seen = fill_of_line(bench, line, 0);
  bool reached = reset.first_report && seen.request > reset.written && seen.request < reset.first_report;
  if (test.options().verbose)
    std::printf("%s: written at %llu, first report at %llu, fill AR at %llu, answered at %llu\n", name.c_str(),
                static_cast<unsigned long long>(reset.written), static_cast<unsigned long long>(reset.first_report),
                static_cast<unsigned long long>(seen.request), static_cast<unsigned long long>(seen.answer));
  if (!reset.done) return reached;
  check_aborted(test, bench, name, scenario.ctas);

  // A fill answered before the write may already have been fetched
  bool answered_before = seen.answer && seen.answer <= reset.written;
  for (const auto& desc : scenario.ctas) {
    auto report = bench.distributor.reports().find(desc.cta_id);
    if (answered_before || report == bench.distributor.reports().end()) continue;
    Record first = to_record(report->second.done.first_error);
    if (!(first == Record{}))
      test.fail(name, "CTA " + std::to_string(desc.cta_id) + " first error all zero", describe(first));
  }

  Kernel healed = kernel;
  healed.name = name;
  healed.header.errors.clear();
  if (reset.accepted) run_after_reset(test, bench, healed, after);
  if (!answered_before) check_nothing_recorded(test, bench, name, "after the local reset and the next CTA");
  return reached;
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

// fault_fetch with CTRL written from 10 cycles before the failed line's fill
// reaches AR to 2 cycles after, once with quiesce and once with local reset
int run_quiesce_fill_error(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("fault_fetch", kernel)) return test.finish();
  auto region = std::find_if(kernel.header.errors.begin(), kernel.header.errors.end(),
                             [](const ErrorRegion& candidate) { return candidate.on_fetch; });
  if (region == kernel.header.errors.end()) {
    test.fail(kernel.name, "an error region on fetches", "none");
    return test.finish();
  }
  const uint32_t line = region->base & ~(kLineBytes - 1);
  apply_l2_profile(bench.l2.config(), "fixed");
  bench.distributor.set_max_gap(0);
  bench.l2.config().keep_log = true;

  Scenario reference = case_scenario(kernel, Variant{}, true);
  reference.kernel = kernel.name + " without the write";
  uint64_t accepted = 0;
  reference.after_launch = [&] { accepted = last_acceptance(test, bench, reference.kernel, reference.ctas.size()); };
  bench.l2.clear_transfers();
  test.mark_issue_base();
  RunResult result;
  test.run(reference, result);
  FillSeen seen = fill_of_line(bench, line, accepted);
  if (!accepted || !seen.request || !seen.answer) {
    test.fail(reference.kernel, "a fill of " + hex(line) + " after the acceptance, answered", "none");
    bench.l2.config().keep_log = false;
    return test.finish();
  }
  uint64_t at = seen.request - accepted;
  if (test.options().verbose)
    std::printf("%s: accepted at %llu, fill AR at %llu\n", reference.kernel.c_str(),
                static_cast<unsigned long long>(accepted), static_cast<unsigned long long>(seen.request));
  test.note(reference.kernel + ": fill of " + hex(line) + " at AR " + std::to_string(at) +
            " cycles after the acceptance, answered " + std::to_string(seen.answer - seen.request) + " cycles later");

  std::string quiesce_reached, reset_reached;
  for (uint64_t offset = at > kFillBefore ? at - kFillBefore : 0; offset <= at + kFillAfter; offset++) {
    std::string point = std::to_string(offset);
    if (fill_quiesce_point(test, bench, kernel, line, offset))
      quiesce_reached += (quiesce_reached.empty() ? "" : ", ") + point;
    if (fill_reset_point(test, bench, kernel, line, offset))
      reset_reached += (reset_reached.empty() ? "" : ", ") + point;
  }
  bench.l2.config().keep_log = false;

  if (quiesce_reached.empty()) test.fail(kernel.name, "the failed fill sent under quiesce at some offset", "none");
  if (reset_reached.empty())
    test.fail(kernel.name, "the failed fill sent under the local reset's quiesce at some offset", "none");
  test.note("failed fill sent under quiesce at offsets " + (quiesce_reached.empty() ? "none" : quiesce_reached) +
            ", under the local reset at offsets " + (reset_reached.empty() ? "none" : reset_reached));
  return test.finish();
}

}  // namespace gsc
