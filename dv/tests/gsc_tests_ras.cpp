// Top-level tests of recovery, the watchdog and record staging
#include "gsc_test_support.h"

namespace gsc {

namespace {

constexpr uint64_t kFlipSettle = 300;  // cycles from the first issue to the flips

// The {slice, slot} of the narrow warp that held thread 0 of a CTA
unsigned first_warp(const CtaTrace* trace) {
  if (trace)
    for (const auto& [warp, base] : trace->tid_base)
      if (base == 0) return warp;
  return 0;
}

void check_one_record(Test& test, const std::string& kernel, const std::vector<Record>& records, unsigned cls,
                      const Record& want) {
  unsigned count = count_class(records, cls);
  if (count != 1) test.fail(kernel, "exactly one record of class " + std::to_string(cls), std::to_string(count));
  for (const auto& record : records)
    if (record.cls == cls && !(record == want)) test.fail(kernel, "the record " + describe(want), describe(record));
}

}  // namespace

// ---------------------------------------------------------------------------
// I-cache instruction parity on the line a lone warp loops in
// ---------------------------------------------------------------------------

// The whole kernel sits in one line, so after the first fill no other line
// is valid. Bit 0 of every row of one data bank is flipped while the loop
// runs, which is instruction 0 of every pair that bank holds whatever the
// order of a row's fields, and only the kernel's line can be read back. The
// next fetch from that bank must find it, invalidate and refetch the line,
// and the kernel must finish exactly.
int run_icache_data_parity(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("icache_loop", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.allowed_classes = {kErrIcacheParity};
  scenario.trace_pcs = true;
  const unsigned bank = 0;
  const uint32_t line = kCaseCodeBase;
  const int ram = find_ram({"u_ifetch", indexed("g_bank", bank)});
  if (ram < 0 || kernel.code.size() > 16) {
    test.fail(kernel.name, "an I-cache data bank RAM and a kernel of one line",
              ram < 0 ? "no RAM named u_ifetch.g_bank[0]" : std::to_string(kernel.code.size()) + " instructions");
    return test.finish();
  }

  uint64_t first_issue = 0, flip_cycle = 0;
  bench.issue_hook = [&](unsigned, const Issue&, uint64_t cycle) {
    if (!first_issue) first_issue = cycle;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (flip_cycle || !first_issue || cycle < first_issue + kFlipSettle) return;
    int depth = ram_instances().at(static_cast<size_t>(ram)).depth;
    for (int row = 0; row < depth; row++) bench.faults.flip(static_cast<unsigned>(ram), row, 0, cycle);
    test.note_flips();
    flip_cycle = cycle;
  };

  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;
  bench.every_cycle = nullptr;
  if (!flip_cycle) {
    test.fail(kernel.name, "the loop running " + std::to_string(kFlipSettle) + " cycles after the first issue",
              "no issue");
    return test.finish();
  }

  // The record's PC is the fetch that found the error, so the instruction
  // named lies in the fetched pair or, for a fetch that spans two pairs, in
  // the next one, and always in the flipped bank
  const CtaTrace* trace = bench.monitor.trace(0);
  auto found = std::find_if(result.records.begin(), result.records.end(),
                            [](const Record& record) { return record.cls == kErrIcacheParity; });
  Record want;
  want.cls = kErrIcacheParity;
  want.warp = first_warp(trace);
  want.cta = trace ? trace->cta_slot : 0;
  want.addr = line;
  if (found != result.records.end()) {
    const Record& got = *found;
    unsigned fetched_pair = (got.pc - line) / 16;
    unsigned named = got.syndrome ? got.syndrome - 1 : 0;
    bool on_path = !result.model.at(0).warp_pcs.empty() && result.model.at(0).warp_pcs[0].count(got.pc);
    bool pair_ok = got.pc >= line && got.pc < line + 128 && named % 2 == 0 && (named / 2) % 2 == bank &&
                   (named / 2 == fetched_pair || named / 2 == fetched_pair + 1);
    if (!on_path) test.fail(kernel.name, "an ICACHE_PARITY record at a PC the warp retired", hex(got.pc));
    if (!pair_ok)
      test.fail(kernel.name, "syndrome 1 + n for instruction 0 of a pair of bank " + std::to_string(bank) +
                                 " at or after the fetched PC",
                describe(got));
    want.pc = got.pc;
    want.syndrome = pair_ok ? got.syndrome : 0;
  }
  check_one_record(test, kernel.name, result.records, kErrIcacheParity, want);
  uint32_t count = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrIcacheParity)).data;
  if (count != 1) test.fail(kernel.name, "ERR_COUNT4 1", std::to_string(count));
  test.note(kernel.name + ": bank " + std::to_string(bank) + " flipped at cycle " + std::to_string(flip_cycle));
  return test.finish();
}

// ---------------------------------------------------------------------------
// I-cache tag parity on the line a lone warp loops in
// ---------------------------------------------------------------------------

// The same loop as above, with the parity bit of all four ways of the line's
// set flipped in the tag flops. Only the way that holds the line is checked,
// so its next lookup must drop it, raise a record with syndrome 0 and fill
// the line again. We count the fills of the line on AR to see the refetch.
int run_icache_tag_parity(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("icache_loop", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.allowed_classes = {kErrIcacheParity};
  scenario.trace_pcs = true;
  constexpr unsigned kWays = 4, kTagField = 23, kSets = 32, kFirstFillId = 64;
  const uint32_t line = kCaseCodeBase;
  const int set = static_cast<int>((line >> 7) % kSets);
  const int tags = find_ram({"u_ifetch", "tag_q"});
  if (tags < 0 || kernel.code.size() > 16) {
    test.fail(kernel.name, "the I-cache tag flops and a kernel of one line",
              tags < 0 ? "no flops named u_ifetch.tag_q" : std::to_string(kernel.code.size()) + " instructions");
    return test.finish();
  }

  uint64_t first_issue = 0, flip_cycle = 0;
  std::vector<std::pair<uint64_t, uint32_t>> issued_after;  // cycle and PC
  bench.l2.config().keep_log = true;
  bench.l2.clear_transfers();
  bench.issue_hook = [&](unsigned, const Issue& issue, uint64_t cycle) {
    if (!first_issue) first_issue = cycle;
    if (flip_cycle && cycle > flip_cycle) issued_after.push_back({cycle, issue.pc});
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (flip_cycle || !first_issue || cycle < first_issue + kFlipSettle) return;
    for (unsigned way = 0; way < kWays; way++)
      bench.faults.flip(static_cast<unsigned>(tags), set, static_cast<int>(way * kTagField), cycle);
    test.note_flips();
    flip_cycle = cycle;
  };

  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);
  bench.issue_hook = nullptr;
  bench.every_cycle = nullptr;
  bench.l2.config().keep_log = false;
  if (!flip_cycle) {
    test.fail(kernel.name, "the loop running " + std::to_string(kFlipSettle) + " cycles after the first issue",
              "no issue");
    return test.finish();
  }

  // One fill before the flips and one after
  unsigned fills_before = 0, fills_after = 0;
  uint64_t refill_beat = 0;
  for (const auto& transfer : bench.l2.transfers()) {
    if (transfer.addr != line || transfer.id < kFirstFillId) continue;
    if (transfer.channel == 'A') (transfer.cycle < flip_cycle ? fills_before : fills_after)++;
    if (transfer.channel == 'R' && transfer.cycle > flip_cycle && !refill_beat) refill_beat = transfer.cycle;
  }
  if (fills_before != 1 || fills_after != 1)
    test.fail(kernel.name, "one fill of the line before the flips and one after",
              std::to_string(fills_before) + " before and " + std::to_string(fills_after) + " after");

  // The PC is the fetch that found the error. The warp's buffered
  // instructions issue long before the refill's data arrive, so the first
  // issue after that is the fetched PC.
  uint32_t refetched_pc = 0;
  for (const auto& [cycle, pc] : issued_after)
    if (refill_beat && cycle > refill_beat) {
      refetched_pc = pc;
      break;
    }
  const CtaTrace* trace = bench.monitor.trace(0);
  auto found = std::find_if(result.records.begin(), result.records.end(),
                            [](const Record& record) { return record.cls == kErrIcacheParity; });
  Record want;
  want.cls = kErrIcacheParity;
  want.warp = first_warp(trace);
  want.cta = trace ? trace->cta_slot : 0;
  want.addr = line;
  if (found != result.records.end()) {
    const Record& got = *found;
    bool on_path = !result.model.at(0).warp_pcs.empty() && result.model.at(0).warp_pcs[0].count(got.pc);
    if (!on_path) test.fail(kernel.name, "an ICACHE_PARITY record at a PC the warp retired", hex(got.pc));
    if (got.pc != refetched_pc)
      test.fail(kernel.name, "the PC of the first issue after the refill's first beat, " + hex(refetched_pc),
                describe(got));
    want.pc = got.pc;
  }
  check_one_record(test, kernel.name, result.records, kErrIcacheParity, want);
  for (unsigned counter = 0; counter < 8; counter++) {
    uint32_t expected = counter == err_counter_of(kErrIcacheParity) ? 1 : 0;
    uint32_t count = bench.apb_read(kRegErrCount + 4 * counter).data;
    if (count != expected)
      test.fail(kernel.name, "ERR_COUNT" + std::to_string(counter) + " " + std::to_string(expected),
                std::to_string(count));
  }
  test.note(kernel.name + ": tag parity of set " + std::to_string(set) + " flipped at cycle " +
            std::to_string(flip_cycle));
  return test.finish();
}

// ---------------------------------------------------------------------------
// L1 data or tag parity on the hit of a gang-of-four load
// ---------------------------------------------------------------------------

// The gang loads one whole line, so lane 8m + l reads word 8m + l and the
// lowest lane in the line is 0. Once the first load has written its
// destination, the line is the only valid one in the L1. For a data error we
// flip bit 0 of beat 0 in every row of every way, which is bit 0 of word 0
// of every line. For a tag error we flip the top bit of each of the four
// 20-bit way fields of every tag row, the parity bit above a 19-bit tag.
// The second load then hits with a parity error, and the line is refetched
// and the load replayed. The load-split policy is clear, so the gang issues
// the load as one group.
int run_l1_parity(Bench& bench, const SimOptions& options, bool tag) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("l1_gang_hit", kernel)) return test.finish();
  const std::string label = kernel.name + (tag ? " tag" : " data");
  if (bench.num_slices() < 4) {
    test.fail(label, "a build with 4 slices for a gang of four", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Scenario scenario = case_scenario(kernel, Variant{}, true, false);
  scenario.allowed_classes = {kErrL1Parity};
  const uint32_t line = scenario.ctas[0].param_addr + 0x2000;
  const uint32_t second_load = pc_of(kernel, kOpLdg, 1);
  constexpr unsigned kWays = 4, kTagField = 20, kLoadedReg = 5;

  std::vector<int> rams;
  if (tag) {
    rams.push_back(find_ram({"u_l1", "u_tags"}));
  } else {
    for (unsigned way = 0; way < kWays; way++)
      rams.push_back(find_ram({"u_l1", indexed("g_way", way), indexed("g_beat", 0), "u_data"}));
  }
  if (std::any_of(rams.begin(), rams.end(), [](int ram) { return ram < 0; })) {
    test.fail(label,
              tag ? "the L1 tag RAM u_l1.u_array.u_tags" : "L1 data RAMs u_l1.u_array.g_way[w].g_beat[0].u_data",
              "missing");
    return test.finish();
  }

  uint64_t loaded = 0, flip_cycle = 0, second_issue = 0;
  bench.write_hook = [&](unsigned, const RegWrite& write, uint64_t cycle) {
    if (!loaded && write.rd == kLoadedReg) loaded = cycle;
  };
  bench.issue_hook = [&](unsigned, const Issue& issue, uint64_t cycle) {
    if (!second_issue && issue.pc == second_load) second_issue = cycle;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (flip_cycle || !loaded || cycle < loaded + kFlipDelay) return;
    for (int ram : rams) {
      int depth = ram_instances().at(static_cast<size_t>(ram)).depth;
      for (int row = 0; row < depth; row++) {
        if (!tag) {
          bench.faults.flip(static_cast<unsigned>(ram), row, 0, cycle);
          continue;
        }
        for (unsigned way = 0; way < kWays; way++)
          bench.faults.flip(static_cast<unsigned>(ram), row, static_cast<int>(way * kTagField + kTagField - 1), cycle);
      }
    }
    test.note_flips();
    flip_cycle = cycle;
  };

  RunResult result;
  test.run(scenario, result);
  bench.write_hook = nullptr;
  bench.issue_hook = nullptr;
  bench.every_cycle = nullptr;
  if (!flip_cycle || !second_issue || second_issue < flip_cycle) {
    test.fail(label, "the flips between the first load's write and the second load",
              "write at " + std::to_string(loaded) + ", flips at " + std::to_string(flip_cycle) +
                  ", second load at " + std::to_string(second_issue));
    return test.finish();
  }

  const CtaTrace* trace = bench.monitor.trace(0);
  Record want;
  want.cls = kErrL1Parity;
  want.warp = first_warp(trace);
  want.cta = trace ? trace->cta_slot : 0;
  want.lane = 0;
  want.syndrome = tag ? 0 : 1;
  want.pc = second_load;
  want.addr = line;
  check_one_record(test, label, result.records, kErrL1Parity, want);
  uint32_t count = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrL1Parity)).data;
  if (count != 1) test.fail(label, "ERR_COUNT5 1", std::to_string(count));
  test.note(label + ": flips at cycle " + std::to_string(flip_cycle) + ", second load at cycle " +
            std::to_string(second_issue));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Watchdog under quiesce: a hold longer than the limit, then resume
// ---------------------------------------------------------------------------

constexpr uint32_t kQuiesceWatchdog = 256;
constexpr uint64_t kQuiesceHold = 4 * kQuiesceWatchdog;

// Every warp is ready while quiesce holds it, and those cycles must not
// count. The fast L2 answers well inside the limit, so the AXI stall counters
// stay quiet too, and no record at all is allowed.
int run_watchdog_quiesce(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("watchdog_quiesce", kernel)) return test.finish();
  apply_l2_profile(bench.l2.config(), "fast");
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  uint32_t limit = 0;
  uint64_t held = 0, issues_at_resume = 0;
  scenario.after_launch = [&] {
    bench.apb_write(kRegWatchdog, kQuiesceWatchdog);
    limit = bench.apb_read(kRegWatchdog).data;
    if (!bench.run_until([&] { return bench.monitor.slice_issues() >= 400; }, 100000)) return;
    if (!quiesce(test, bench, kernel.name, kCtrlPolicy)) return;
    uint64_t issues = bench.monitor.slice_issues();
    uint64_t start = bench.cycle();
    bench.run(kQuiesceHold);
    uint32_t status = bench.apb_read(kRegStatus).data;
    if (!(status & kStatusQuiesced) || bench.monitor.slice_issues() != issues)
      test.fail(kernel.name, "STATUS.quiesced and no issue through the hold", "STATUS " + hex(status));
    held = bench.cycle() - start;
    bench.apb_write(kRegCtrl, kCtrlPolicy);
    issues_at_resume = bench.monitor.slice_issues();
  };

  RunResult result;
  test.run(scenario, result);
  if (limit != kQuiesceWatchdog)
    test.fail(kernel.name, "WATCHDOG " + std::to_string(kQuiesceWatchdog), std::to_string(limit));
  if (!held) {
    test.fail(kernel.name, "a quiesce held " + std::to_string(kQuiesceHold) + " cycles while the loop ran", "none");
    return test.finish();
  }
  if (bench.monitor.slice_issues() == issues_at_resume)
    test.fail(kernel.name, "issues after the resume", "none, the kernel had ended before quiesce");
  unsigned watchdogs = count_class(result.records, kErrWatchdog);
  if (watchdogs) test.fail(kernel.name, "no WATCHDOG record", std::to_string(watchdogs));
  uint32_t other = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrWatchdog)).data;
  if (other) test.fail(kernel.name, "ERR_COUNT7 0", std::to_string(other));
  test.note(kernel.name + ": quiesced for " + std::to_string(held + 200) + " cycles against a limit of " +
            std::to_string(kQuiesceWatchdog));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Watchdog fires, local reset, and a new CTA in the freed slots
// ---------------------------------------------------------------------------

// watchdog_alu at a limit of 40 fills every slot with ready warps, so the
// watchdog fires. A local reset then aborts them, and a CTA of eight lone
// warps per slice takes slots that had counts running. Eight warps wait far
// less than 40 cycles for one another, so a WATCHDOG event after the reset
// can only come from a count that survived the reset or the slot's
// initialization. The record FIFO may
// be full of the first run's records by then, so ERR_COUNT7 (WATCHDOG counts
// there) must not move after the reset.
constexpr uint32_t kResetWatchdog = 40;
constexpr unsigned kResetWarpsPerSlice = 8;

int run_watchdog_reset(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  Scenario first;
  apply_l2_profile(bench.l2.config(), "fast");
  if (!start_traffic(test, bench, "watchdog_alu", false, kernel, first)) return test.finish();
  bench.apb_write(kRegWatchdog, kResetWatchdog);
  const unsigned ctas = static_cast<unsigned>(first.ctas.size());
  bool fired = bench.run_until(
      [&] { return bench.distributor.reports().size() == ctas || (bench.irq() && bench.cycle() % 16 == 0); }, 100000);
  uint32_t irq_status = bench.apb_read(kRegIrqStatus).data;
  if (!fired || !(irq_status & kIrqWatchdog) || bench.distributor.reports().size() == ctas) {
    test.fail(kernel.name, "IRQ_STATUS.watchdog with CTAs still resident",
              "IRQ_STATUS " + hex(irq_status) + ", " + std::to_string(bench.distributor.reports().size()) +
                  " CTAs reported");
    return test.finish();
  }

  CtaDesc after = case_desc(kernel.header, 100);
  after.threads = kResetWarpsPerSlice * kLanes * bench.num_slices();
  LocalReset reset = local_reset_with_launch(test, bench, kernel.name, after, 30000);
  if (!reset.accepted) return test.finish();
  uint32_t other_before = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrWatchdog)).data;
  bench.apb_write(kRegIrqStatus, kIrqAll);
  run_after_reset(test, bench, kernel, after);

  uint32_t other_after = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrWatchdog)).data;
  if (other_after != other_before)
    test.fail(kernel.name, "ERR_COUNT7 unchanged after the local reset at " + std::to_string(other_before),
              std::to_string(other_after));
  uint32_t axi_stalls = bench.apb_read(kRegErrCount + 4 * kErrCountAxi).data;
  irq_status = bench.apb_read(kRegIrqStatus).data;
  const CtaTrace* trace = bench.monitor.trace(after.cta_id);
  std::vector<Record> records = test.drain_records(kernel.name);
  for (const auto& record : records)
    if (record.cls == kErrWatchdog && trace && record.cta == trace->cta_slot && trace->tid_base.count(record.warp))
      test.fail(kernel.name, "no WATCHDOG record for the new CTA", describe(record));
  test.note(kernel.name + ": " + std::to_string(other_before) + " WATCHDOG events before the reset, IRQ_STATUS " +
            hex(irq_status) + " and ERR_COUNT6 " + std::to_string(axi_stalls) + " at the end");
  return test.finish();
}

// ---------------------------------------------------------------------------
// Twelve gangs of four streaming stores beside 64 lone warps
// ---------------------------------------------------------------------------

// CTA 0 runs the stores in gangs of four, each lane writing eight words to a
// line of its own. CTAs 1 and 2 start at the lone-warp code, 60 ALU
// instructions and then a store. No record is allowed, WATCHDOG included.
int run_store_stream_eight(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("store_stream_eight", kernel)) return test.finish();
  if (bench.num_slices() < 4) {
    test.fail(kernel.name, "a build with 4 slices", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  const uint32_t lone_entry = pc_of(kernel, kOpExit) + 8;
  for (size_t cta = 1; cta < scenario.ctas.size(); cta++) {
    scenario.ctas[cta].entry_pc = lone_entry;
    scenario.ctas[cta].threads = 256;
    scenario.ctas[cta].gang_size = 1;
  }
  RunResult result;
  test.run(scenario, result);
  unsigned watchdogs = count_class(result.records, kErrWatchdog);
  if (watchdogs) test.fail(kernel.name, "no WATCHDOG record", std::to_string(watchdogs) + " records");
  return test.finish();
}

// ---------------------------------------------------------------------------
// Record staging: corrected records from two sources beside a kill
// ---------------------------------------------------------------------------

constexpr unsigned kStagingFirstReg = 8;
constexpr unsigned kStagingRegs = 24;
constexpr unsigned kStagingVictimReg = 20;
constexpr uint64_t kStagingBothCycles = 100;

// CTAs 0 and 1 write r8 to r31 and wait in a loop. Once every warp has written
// r31, we flip one bit in each of those words in the warps of two slices (lane
// r mod 8, bit r mod 39), and in the victim CTA 2 (one warp) we flip two bits
// of r20 in lane 0. After the loop independent adds read every register once,
// so each single flip is exactly one RF_CORRECTED event, and the two register
// files report corrections in most cycles while the victim's read kills CTA 2.
// The kill must keep its record and interrupt although the FIFO is flooded, and
// ERR_COUNT0 and ERR_COUNT1 must count every event.
int run_record_staging(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("staging_reads", kernel)) return test.finish();
  if (bench.num_slices() < 2) {
    test.fail(kernel.name, "a build with two slices or more", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  const uint32_t victim = 2;
  scenario.ctas[victim].threads = kLanes;

  // CTAs 0 and 1 leave a slot for the victim on the two-slice build
  unsigned share = std::min(32u, (bench.num_slices() * bench.warps_per_slice() - 1) / 2);
  for (uint32_t cta = 0; cta < victim; cta++) scenario.ctas[cta].threads = share * kLanes;
  const uint32_t writer_pc = kCaseCodeBase + 8 * (2 + kStagingVictimReg - kStagingFirstReg);
  const uint32_t first_read_pc = pc_of(kernel, kOpBra) + 8;
  const uint32_t consumer_pc = first_read_pc + 8 * (kStagingVictimReg - kStagingFirstReg);
  scenario.poisons = {Poison{victim, false, 0, kStagingVictimReg, writer_pc, 0}};
  scenario.status_only = {victim};
  scenario.not_modelled = {victim};
  scenario.corrected_allowed = true;
  scenario.check_write_cta = true;

  // Warps seen writing their last register, and the flipped words
  std::set<std::pair<unsigned, unsigned>> written;
  unsigned warps = narrow_warps(scenario.ctas);
  struct Word {
    unsigned slice, slot, reg;
  };
  std::map<std::tuple<unsigned, unsigned, unsigned>, uint64_t> first_read;  // {slice, slot, reg} to cycle
  std::vector<Word> flipped;
  unsigned sources[2] = {0, 1};
  uint64_t flip_cycle = 0, consumer_issue = 0;
  std::map<uint64_t, unsigned> reads_by_cycle;  // bit s set when source s read a flipped word
  unsigned early_reads = 0;

  bench.write_hook = [&](unsigned slice, const RegWrite& write, uint64_t) {
    if (write.rd == kStagingFirstReg + kStagingRegs - 1) written.insert({slice, write.slot});
  };
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid) return;
    if (warp.cta_id == victim && issue.pc == consumer_pc && !consumer_issue) consumer_issue = cycle;
    if (issue.pc < first_read_pc || issue.pc >= first_read_pc + 8 * kStagingRegs) return;
    unsigned reg = kStagingFirstReg + (issue.pc - first_read_pc) / 8;
    auto key = std::make_tuple(slice, issue.slot, reg);
    if (first_read.count(key)) return;
    first_read[key] = cycle;
    if (!flip_cycle) early_reads++;
    for (unsigned s = 0; s < 2; s++)
      if (slice == sources[s] && warp.cta_id != victim) reads_by_cycle[cycle] |= 1u << s;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (flip_cycle || written.size() < warps) return;
    // The victim's slice is one of the two sources
    for (unsigned slice = 0; slice < bench.num_slices(); slice++)
      for (unsigned slot = 0; slot < kMaxSlots; slot++) {
        const WarpSlot& warp = bench.monitor.warp(slice, slot);
        if (warp.valid && warp.cta_id == victim) {
          sources[0] = slice;
          sources[1] = (slice + 1) % bench.num_slices();
        }
      }
    for (unsigned slice : sources)
      for (unsigned slot = 0; slot < kMaxSlots; slot++) {
        const WarpSlot& warp = bench.monitor.warp(slice, slot);
        if (!warp.valid) continue;
        unsigned warp_id = slice * kMaxSlots + slot;
        for (unsigned reg = kStagingFirstReg; reg < kStagingFirstReg + kStagingRegs; reg++) {
          bool poisoned = warp.cta_id == victim;
          if (poisoned && reg != kStagingVictimReg) continue;
          unsigned bank = (reg % kBanks + warp_id) % kBanks;
          int row = static_cast<int>(warp.row_base + reg / 4);
          int ram = regfile_ram(slice, bank);
          if (ram < 0) continue;
          unsigned lane = poisoned ? 0 : reg % kLanes;
          int bit = static_cast<int>(lane * kCodewordBits + reg % kCodewordBits);
          bench.faults.flip(static_cast<unsigned>(ram), row, bit, cycle);
          if (poisoned) {
            bench.faults.flip(static_cast<unsigned>(ram), row, bit + 1, cycle);
            Planted planted;
            planted.has_addr = true;
            planted.addr = bank * 256 + static_cast<unsigned>(row);
            planted.syndrome = bench.syndrome_of({reg % kCodewordBits, reg % kCodewordBits + 1});
            scenario.planted[victim] = planted;
          } else {
            flipped.push_back({slice, slot, reg});
          }
        }
      }
    test.note_flips();
    flip_cycle = cycle;
  };

  RunResult result;
  test.run(scenario, result);
  bench.write_hook = nullptr;
  bench.issue_hook = nullptr;
  bench.every_cycle = nullptr;
  if (!flip_cycle) {
    test.fail(kernel.name, "every warp writing r31 before its loop ends", std::to_string(written.size()) + " warps");
    return test.finish();
  }
  if (early_reads) test.fail(kernel.name, "no register read before the flips", std::to_string(early_reads) + " reads");

  // Both sources read flipped words in at least 100 cycles
  uint64_t both = 0, run = 0, longest = 0, last = 0;
  for (const auto& [cycle, mask] : reads_by_cycle) {
    if (mask != 3) continue;
    both++;
    run = cycle == last + 1 ? run + 1 : 1;
    last = cycle;
    longest = std::max(longest, run);
  }
  if (both < kStagingBothCycles)
    test.fail(kernel.name, "flipped words read by both sources in " + std::to_string(kStagingBothCycles) + " cycles",
              std::to_string(both));

  // Every flipped word of the surviving CTAs is read once after its flip
  unsigned unread = 0;
  for (const Word& word : flipped) {
    auto found = first_read.find(std::make_tuple(word.slice, word.slot, word.reg));
    unread += found == first_read.end() || found->second < flip_cycle;
  }
  if (unread) test.fail(kernel.name, "every flipped word read after its flip", std::to_string(unread) + " not");

  // The kill arrives in time beside the flood
  auto report = bench.distributor.reports().find(victim);
  if (!consumer_issue) {
    test.fail(kernel.name, "the victim's read of r20 at " + hex(consumer_pc), "never issued");
  } else {
    if (report == bench.distributor.reports().end() || report->second.cycle > consumer_issue + kKillLimit)
      test.fail(kernel.name, "CTA 2 reported within " + std::to_string(kKillLimit) + " cycles of cycle " +
                                 std::to_string(consumer_issue),
                report == bench.distributor.reports().end() ? std::string("no report")
                                                            : "cycle " + std::to_string(report->second.cycle));
    if (!bench.irq_rise() || bench.irq_rise() > consumer_issue + kKillLimit)
      test.fail(kernel.name, "irq_o within " + std::to_string(kKillLimit) + " cycles of the read",
                bench.irq_rise() ? "cycle " + std::to_string(bench.irq_rise()) : std::string("never"));
  }

  // The counters take every event, whether its record was kept or not
  uint32_t corrected = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrRfCorrected)).data;
  uint32_t uncorrected = bench.apb_read(kRegErrCount + 4 * err_counter_of(kErrRfUncorrected)).data;
  if (corrected != flipped.size())
    test.fail(kernel.name, "ERR_COUNT0 " + std::to_string(flipped.size()), std::to_string(corrected));
  if (uncorrected != 1) test.fail(kernel.name, "ERR_COUNT1 1", std::to_string(uncorrected));
  test.note(kernel.name + ": " + std::to_string(flipped.size()) + " single flips in slices " +
            std::to_string(sources[0]) + " and " + std::to_string(sources[1]) + ", both read in " +
            std::to_string(both) + " cycles (longest run " + std::to_string(longest) + "), " +
            std::to_string(count_class(result.records, kErrRfCorrected)) + " RF_CORRECTED records kept");
  return test.finish();
}

}  // namespace gsc
