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

// The ICACHE_PARITY record of the loop's warp on its line, without the PC
// and syndrome, which come from the fetch that found the error
Record icache_record(const Bench& bench, uint32_t line) {
  const CtaTrace* trace = bench.monitor.trace(0);
  Record want;
  want.cls = kErrIcacheParity;
  want.warp = first_warp(trace);
  want.cta = trace ? trace->cta_slot : 0;
  want.addr = line;
  return want;
}

void check_one_record(Test& test, const std::string& kernel, const std::vector<Record>& records, unsigned cls,
                      const Record& want) {
  unsigned count = count_class(records, cls);
  if (count != 1) test.fail(kernel, "exactly one record of class " + std::to_string(cls), std::to_string(count));
  for (const auto& record : records)
    if (record.cls == cls && !(record == want)) test.fail(kernel, "the record " + describe(want), describe(record));
}

// Fills of one I-cache line seen on AR before and after the flips, and the
// first R beat of a fill after them
struct LineFills {
  unsigned before = 0, after = 0;
  uint64_t refill_beat = 0;
};

LineFills line_fills(const Bench& bench, uint32_t line, uint64_t flip_cycle) {
  constexpr unsigned kFirstFillId = 64;
  LineFills fills;
  for (const auto& transfer : bench.l2.transfers()) {
    if (transfer.addr != line || transfer.id < kFirstFillId) continue;
    if (transfer.channel == 'A') (transfer.cycle < flip_cycle ? fills.before : fills.after)++;
    if (transfer.channel == 'R' && transfer.cycle > flip_cycle && !fills.refill_beat)
      fills.refill_beat = transfer.cycle;
  }
  return fills;
}

// PC of the first issue after a cycle, 0 when there is none
uint32_t first_issue_after(const std::vector<std::pair<uint64_t, uint32_t>>& issues, uint64_t after) {
  for (const auto& [cycle, pc] : issues)
    if (after && cycle > after) return pc;
  return 0;
}

// The ERR_COUNT register of one class at the given count and the seven others at 0
void check_class_count(Test& test, Bench& bench, const std::string& kernel, unsigned cls, uint32_t class_count) {
  for (unsigned counter = 0; counter < 8; counter++) {
    uint32_t expected = counter == err_counter_of(cls) ? class_count : 0;
    uint32_t count = bench.apb_read(kRegErrCount + 4 * counter).data;
    if (count != expected)
      test.fail(kernel, "ERR_COUNT" + std::to_string(counter) + " " + std::to_string(expected),
                std::to_string(count));
  }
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
  test.run_and_unhook(scenario, result);
  if (!flip_cycle) {
    test.fail(kernel.name, "the loop running " + std::to_string(kFlipSettle) + " cycles after the first issue",
              "no issue");
    return test.finish();
  }

  // The record's PC is the fetch that found the error, so the instruction
  // named lies in the fetched pair or, for a fetch that spans two pairs, in
  // the next one, and always in the flipped bank
  const Record* found = first_of_class(result.records, kErrIcacheParity);
  Record want = icache_record(bench, line);
  if (found) {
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
  constexpr unsigned kWays = 4, kTagField = 23, kSets = 32;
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
  test.run_and_unhook(scenario, result);
  bench.l2.config().keep_log = false;
  if (!flip_cycle) {
    test.fail(kernel.name, "the loop running " + std::to_string(kFlipSettle) + " cycles after the first issue",
              "no issue");
    return test.finish();
  }

  // One fill before the flips and one after
  LineFills fills = line_fills(bench, line, flip_cycle);
  if (fills.before != 1 || fills.after != 1)
    test.fail(kernel.name, "one fill of the line before the flips and one after",
              std::to_string(fills.before) + " before and " + std::to_string(fills.after) + " after");

  // The PC is the fetch that found the error. The warp's buffered
  // instructions issue long before the refill's data arrive, so the first
  // issue after that is the fetched PC.
  uint32_t refetched_pc = first_issue_after(issued_after, fills.refill_beat);
  const Record* found = first_of_class(result.records, kErrIcacheParity);
  Record want = icache_record(bench, line);
  if (found) {
    const Record& got = *found;
    bool on_path = !result.model.at(0).warp_pcs.empty() && result.model.at(0).warp_pcs[0].count(got.pc);
    if (!on_path) test.fail(kernel.name, "an ICACHE_PARITY record at a PC the warp retired", hex(got.pc));
    if (got.pc != refetched_pc)
      test.fail(kernel.name, "the PC of the first issue after the refill's first beat, " + hex(refetched_pc),
                describe(got));
    want.pc = got.pc;
  }
  check_one_record(test, kernel.name, result.records, kErrIcacheParity, want);
  check_class_count(test, bench, kernel.name, kErrIcacheParity, 1);
  test.note(kernel.name + ": tag parity of set " + std::to_string(set) + " flipped at cycle " +
            std::to_string(flip_cycle));
  return test.finish();
}

// ---------------------------------------------------------------------------
// I-cache tag and instruction parity found by one lookup
// ---------------------------------------------------------------------------

// The loop of the two tests above, with the tag flips of the tag test and
// bit 0 of every row of both data banks flipped in the same cycle. Whichever
// bank the next lookup of the line reads, its way then fails the tag check
// and the instruction check at once. The specification gives the outcome of
// each error but not whether a lookup that drops a way on its tag also
// reports that way's instruction error, nor the order of the two records.
// So we require the tag record, take one instruction record of the same
// fetch if there is one, and print which it was.
int run_icache_parity_pair(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("icache_loop", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.allowed_classes = {kErrIcacheParity};
  scenario.trace_pcs = true;
  constexpr unsigned kWays = 4, kTagField = 23, kSets = 32, kDataBanks = 2;
  const uint32_t line = kCaseCodeBase;
  const int set = static_cast<int>((line >> 7) % kSets);
  const int tags = find_ram({"u_ifetch", "tag_q"});
  std::vector<int> banks;
  for (unsigned bank = 0; bank < kDataBanks; bank++) banks.push_back(find_ram({"u_ifetch", indexed("g_bank", bank)}));
  bool missing = tags < 0 || std::any_of(banks.begin(), banks.end(), [](int ram) { return ram < 0; });
  if (missing || kernel.code.size() > 16) {
    test.fail(kernel.name, "the I-cache tag flops, both data bank RAMs and a kernel of one line",
              missing ? "no u_ifetch.tag_q or u_ifetch.g_bank[0 or 1]"
                      : std::to_string(kernel.code.size()) + " instructions");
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
    for (int ram : banks) {
      int depth = ram_instances().at(static_cast<size_t>(ram)).depth;
      for (int row = 0; row < depth; row++) bench.faults.flip(static_cast<unsigned>(ram), row, 0, cycle);
    }
    test.note_flips();
    flip_cycle = cycle;
  };

  test.mark_issue_base();
  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.l2.config().keep_log = false;
  if (!flip_cycle) {
    test.fail(kernel.name, "the loop running " + std::to_string(kFlipSettle) + " cycles after the first issue",
              "no issue");
    return test.finish();
  }

  // Both errors sit in the one way of the line, so one drop and one refill
  LineFills fills = line_fills(bench, line, flip_cycle);
  if (fills.before != 1 || fills.after != 1)
    test.fail(kernel.name, "one fill of the line before the flips and one after",
              std::to_string(fills.before) + " before and " + std::to_string(fills.after) + " after");
  uint32_t refetched_pc = first_issue_after(issued_after, fills.refill_beat);

  // The tag record, at the fetch that found the errors
  std::vector<Record> tag_records, data_records;
  for (const auto& record : result.records) {
    if (record.cls != kErrIcacheParity) continue;
    (record.syndrome == 0 ? tag_records : data_records).push_back(record);
  }
  Record want = icache_record(bench, line);
  want.pc = refetched_pc;
  if (tag_records.size() != 1)
    test.fail(kernel.name, "exactly one ICACHE_PARITY record with syndrome 0 (tag)",
              std::to_string(tag_records.size()));
  for (const auto& got : tag_records) {
    bool on_path = !result.model.at(0).warp_pcs.empty() && result.model.at(0).warp_pcs[0].count(got.pc);
    if (!on_path) test.fail(kernel.name, "an ICACHE_PARITY record at a PC the warp retired", hex(got.pc));
    if (!(got == want)) test.fail(kernel.name, "the tag record " + describe(want), describe(got));
  }

  // An instruction record can only come from that same fetch, because the
  // refill rewrites every row of the line. It names instruction 0 of the
  // fetched pair or of the one after it.
  if (data_records.size() > 1)
    test.fail(kernel.name, "at most one ICACHE_PARITY record with an instruction syndrome",
              std::to_string(data_records.size()));
  for (const auto& got : data_records) {
    unsigned fetched_pair = (got.pc - line) / 16;
    unsigned named = got.syndrome - 1;
    bool pair_ok = got.pc >= line && got.pc < line + 128 && named % 2 == 0 &&
                   (named / 2 == fetched_pair || named / 2 == fetched_pair + 1);
    if (!pair_ok)
      test.fail(kernel.name, "syndrome 1 + n for instruction 0 of the pair at or after the fetched PC",
                describe(got));
    Record same_fetch = want;
    same_fetch.syndrome = got.syndrome;
    if (!(got == same_fetch)) test.fail(kernel.name, "the instruction record " + describe(same_fetch), describe(got));
  }
  check_class_count(test, bench, kernel.name, kErrIcacheParity,
                    static_cast<uint32_t>(tag_records.size() + data_records.size()));

  std::string outcome = "tag record";
  if (!tag_records.empty()) outcome += " stamped " + std::to_string(tag_records[0].stamp);
  if (data_records.empty()) {
    outcome += ", no instruction record";
  } else {
    outcome += ", instruction record (syndrome " + std::to_string(data_records[0].syndrome) + ") stamped " +
               std::to_string(data_records[0].stamp) + ", ";
    outcome += result.records.front().syndrome == 0 ? "tag record first" : "instruction record first";
  }
  test.note(kernel.name + ": tag parity of set " + std::to_string(set) + " and bit 0 of both data banks flipped at cycle " +
            std::to_string(flip_cycle) + ", refetched at " + hex(refetched_pc) + ", " + outcome);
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
  test.run_and_unhook(scenario, result);
  bench.write_hook = nullptr;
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
  test.run_and_unhook(scenario, result);
  bench.write_hook = nullptr;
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

// ---------------------------------------------------------------------------
// Quiesce while corrected register errors are being scrubbed
// ---------------------------------------------------------------------------

constexpr unsigned kIdleRounds = 4;
constexpr uint64_t kIdleHold = 200;
constexpr uint32_t kStatusIdle = 1u << 2;
constexpr unsigned kRecordRoom = 16 - 4;  // FIFO entries that corrected records may fill
constexpr unsigned kIdleSlowStore = 12000;
constexpr uint32_t kIdleWatchdog = 0xffff;

// staging_reads on a slow L2, CTA 0 alone at first. 16 cycles after a warp
// has written r31, we flip one bit of every word of r8 to r31 that lives in bank 0 of its
// slice, so each flip is found by the one read of its register and queues a
// scrub of bank 0. The flips stay out of the other banks because errors found
// in several banks of a slice at once lose counts (record_staging). CTA 1 is
// launched once CTA 0 stores, and the lines of the stores take 12,000 cycles
// more, so CTA 0's writes are still open while CTA 1 reads. WATCHDOG is set
// to its largest value, so the B channel raises no AXI_STALL record. Each CTA gets two
// rounds, at its first read of a flipped word and half way through them, in
// which we quiesce in the cycle after that read issues and poll STATUS until
// it shows quiesced. While a poll shows quiesced or idle, the L2 must hold no
// open transaction and every CTA whose threads have all exited must have
// reported. While quiesced, nothing may issue, write a register, start an AXI
// transaction, report or count an error, and the corrected records must leave
// four FIFO entries free. Then we resume, and the run must match the model
// with one correction per flip.
int run_quiesce_idle_scrub(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("staging_reads", kernel)) return test.finish();
  apply_l2_profile(bench.l2.config(), "slow");
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.ctas.resize(2);
  const unsigned rows = (kernel.header.regs + kBanks - 1) / kBanks;
  const unsigned per_slice = std::min(bench.warps_per_slice(), 256 / rows);
  const unsigned share = std::min(32u, bench.num_slices() * per_slice / 2);
  for (auto& desc : scenario.ctas) desc.threads = share * kLanes;
  scenario.corrected_allowed = true;
  const uint32_t first_read_pc = pc_of(kernel, kOpBra) + 8;
  const uint32_t policy = kCtrlPolicy;

  // Flips and reads per CTA
  std::set<std::pair<unsigned, unsigned>> flipped_warps;
  std::set<std::tuple<unsigned, unsigned, unsigned>> flipped, read;  // {slice, slot, reg}
  unsigned flips[2] = {0, 0}, reads[2] = {0, 0};
  uint64_t flipped_read = 0, early_reads = 0, first_store = 0;
  unsigned last_read_cta = 0;
  uint64_t issues = 0, writes = 0;
  std::map<std::pair<unsigned, unsigned>, uint64_t> due;  // warp to the cycle of its flips
  bench.write_hook = [&](unsigned slice, const RegWrite& write, uint64_t cycle) {
    writes++;
    if (write.rd == kStagingFirstReg + kStagingRegs - 1) due.insert({{slice, write.slot}, cycle + kFlipDelay});
  };
  uint64_t l2_busy = 0;  // last cycle with a transaction open at the L2
  bench.every_cycle = [&](uint64_t cycle) {
    if (!bench.l2.idle()) l2_busy = cycle;
    for (auto next = due.begin(); next != due.end();) {
      auto [slice, slot] = next->first;
      const WarpSlot& warp = bench.monitor.warp(slice, slot);
      int ram = regfile_ram(slice, 0);
      if (cycle < next->second || !warp.valid || warp.cta_id > 1 || ram < 0 || flipped_warps.count(next->first)) {
        ++next;
        continue;
      }
      unsigned warp_id = slice * kMaxSlots + slot;
      for (unsigned reg = kStagingFirstReg; reg < kStagingFirstReg + kStagingRegs; reg++) {
        if ((reg + warp_id) % kBanks != 0) continue;
        int bit = static_cast<int>((reg % kLanes) * kCodewordBits + reg % kCodewordBits);
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(warp.row_base + reg / 4), bit, cycle);
        flipped.insert({slice, slot, reg});
        flips[warp.cta_id]++;
      }
      flipped_warps.insert(next->first);
      test.note_flips();
      next = due.erase(next);
    }
  };
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    issues++;
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid || warp.cta_id > 1) return;
    if (issue.op == kOpStg && !first_store) first_store = cycle;
    if (issue.pc < first_read_pc || issue.pc >= first_read_pc + 8 * kStagingRegs) return;
    if (!flipped_warps.count({slice, issue.slot})) early_reads++;
    auto word = std::make_tuple(slice, issue.slot, kStagingFirstReg + (issue.pc - first_read_pc) / 8);
    if (!flipped.count(word) || !read.insert(word).second) return;
    flipped_read = cycle;
    last_read_cta = warp.cta_id;
    reads[warp.cta_id]++;
  };

  // Anything the harness sees outstanding while a poll shows quiesced or idle
  auto outstanding = [&]() -> std::string {
    std::string open;
    if (!bench.l2.idle())
      open += std::to_string(bench.l2.reads_outstanding()) + " reads and " +
              std::to_string(bench.l2.writes_outstanding()) + " writes open at the L2";
    for (const auto& desc : scenario.ctas) {
      const CtaTrace* trace = bench.monitor.trace(desc.cta_id);
      if (!trace || trace->thread.size() < desc.threads || bench.distributor.reports().count(desc.cta_id)) continue;
      if (std::all_of(trace->thread.begin(), trace->thread.end(), [](const ThreadTrace& t) { return t.exited; }))
        open += (open.empty() ? "" : ", ") + std::string("CTA ") + std::to_string(desc.cta_id) + " exited, no report";
    }
    return open;
  };

  // Corrected records leave four FIFO entries free
  auto check_room = [&](const std::string& when, bool full) {
    uint32_t held = bench.apb_read(kRegRecStatus).data & 0x1f;
    unsigned room = std::min<unsigned>(kRecordRoom, static_cast<unsigned>(flipped.size()));
    if (full ? held != room : held > kRecordRoom)
      test.fail(kernel.name, std::string(full ? "exactly " : "at most ") + std::to_string(full ? room : kRecordRoom) +
                                 " records held " + when,
                std::to_string(held));
  };

  struct Round {
    uint64_t start = 0, took = 0;
    unsigned reads_open = 0, writes_open = 0;
  };
  std::vector<Round> rounds;
  auto quiesce_round = [&](unsigned round) {
    Round got;
    got.reads_open = bench.l2.reads_outstanding();
    got.writes_open = bench.l2.writes_outstanding();
    bench.apb_write(kRegCtrl, policy | kCtrlQuiesce);
    got.start = bench.cycle();
    uint32_t status = 0;
    while (!(status & kStatusQuiesced) && bench.cycle() - std::max(got.start, l2_busy) < kQuiesceLimit) {
      status = bench.apb_read(kRegStatus).data;
      if (!(status & (kStatusQuiesced | kStatusIdle))) continue;
      std::string open = outstanding();
      if (!open.empty())
        test.fail(kernel.name, "nothing outstanding while STATUS reads " + hex(status) + " in round " +
                                   std::to_string(round),
                  open);
    }
    if (!(status & kStatusQuiesced)) {
      test.fail(kernel.name, "STATUS.quiesced within " + std::to_string(kQuiesceLimit) +
                                 " cycles of quiesce or of the L2's last answer in round " + std::to_string(round),
                "STATUS " + hex(status) + ", " + outstanding());
      bench.apb_write(kRegCtrl, policy);
      return false;
    }
    got.took = bench.cycle() - got.start;
    if (!(status & kStatusIdle))
      test.fail(kernel.name, "STATUS idle set with quiesced in round " + std::to_string(round), hex(status));

    // Held: no issue, register write, AXI request, report or counted error
    uint64_t issues_before = issues, writes_before = writes;
    uint64_t requests = bench.l2.stats().reads + bench.l2.stats().writes;
    size_t reports = bench.distributor.reports().size();
    uint32_t corrected = bench.apb_read(kRegErrCount).data;
    bench.run(kIdleHold);
    uint32_t held = bench.apb_read(kRegStatus).data;
    uint32_t corrected_after = bench.apb_read(kRegErrCount).data;
    uint64_t new_requests = bench.l2.stats().reads + bench.l2.stats().writes - requests;
    if (issues != issues_before || writes != writes_before || new_requests ||
        bench.distributor.reports().size() != reports || corrected_after != corrected)
      test.fail(kernel.name, "nothing moving while quiesced in round " + std::to_string(round),
                std::to_string(issues - issues_before) + " issues, " + std::to_string(writes - writes_before) +
                    " register writes, " + std::to_string(new_requests) + " AXI requests, " +
                    std::to_string(bench.distributor.reports().size() - reports) + " reports, ERR_COUNT0 " +
                    std::to_string(corrected) + " to " + std::to_string(corrected_after));
    if ((held & (kStatusQuiesced | kStatusIdle)) != (kStatusQuiesced | kStatusIdle))
      test.fail(kernel.name, "STATUS quiesced and idle throughout the hold", hex(held));
    check_room("while quiesced in round " + std::to_string(round), false);
    bench.apb_write(kRegCtrl, policy);
    rounds.push_back(got);
    return true;
  };

  scenario.after_launch = [&] {
    for (const auto& desc : scenario.ctas)
      for (uint32_t line = desc.param_addr; line < desc.param_addr + 4 * desc.threads; line += 128)
        bench.l2.slow_line(line, kIdleSlowStore);
    // Before the first cycle, so CTA 1 has not been offered yet
    bench.distributor.clear_queue();
    bench.distributor.push(Test::to_bits(scenario.ctas[0]));
    bench.apb_write(kRegWatchdog, kIdleWatchdog);

    for (unsigned round = 0; round < kIdleRounds; round++) {
      const unsigned cta = round / 2;
      if (cta == 1 && round % 2 == 0) {
        if (!bench.run_until([&] { return first_store != 0; }, 200000)) {
          test.fail(kernel.name, "a store of CTA 0", "none");
          return;
        }
        bench.distributor.push(Test::to_bits(scenario.ctas[1]));
      }
      uint64_t seen = flipped_read;
      auto due = [&] {
        return flipped_read != seen && last_read_cta == cta && (round % 2 == 0 || 2 * reads[cta] >= flips[cta]);
      };
      if (!bench.run_until(due, 200000)) {
        test.fail(kernel.name, "a read of a flipped word of CTA " + std::to_string(cta) + " for round " +
                                   std::to_string(round),
                  "none");
        return;
      }
      if (!quiesce_round(round)) return;
    }

    // The FIFO fills up to its room once every flip has been read
    if (bench.run_until([&] { return read.size() == flipped.size() && flipped_warps.size() == narrow_warps(scenario.ctas); },
                        200000)) {
      bench.run(kIdleHold);
      check_room("after every flipped word was read", true);
    }
  };

  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.write_hook = nullptr;
  if (flipped_warps.size() != narrow_warps(scenario.ctas))
    test.fail(kernel.name, "every warp writing r31", std::to_string(flipped_warps.size()) + " warps");
  if (early_reads) test.fail(kernel.name, "no register read before the flips", std::to_string(early_reads) + " reads");
  if (read.size() != flipped.size())
    test.fail(kernel.name, "every flipped word read after its flip",
              std::to_string(read.size()) + " of " + std::to_string(flipped.size()));
  if (std::none_of(rounds.begin(), rounds.end(), [](const Round& round) { return round.reads_open + round.writes_open; }))
    test.fail(kernel.name, "an AXI transaction open as some round quiesces", "none in any round");

  // One correction per flip in ERR_COUNT0 and nothing in the other counters.
  // Records waiting in their sources' holding registers enter the FIFO as
  // it is drained, so more than its room can be read at the end.
  for (unsigned counter = 0; counter < 8; counter++) {
    uint32_t expected = counter == err_counter_of(kErrRfCorrected) ? static_cast<uint32_t>(flipped.size()) : 0;
    uint32_t count = bench.apb_read(kRegErrCount + 4 * counter).data;
    if (count != expected)
      test.fail(kernel.name, "ERR_COUNT" + std::to_string(counter) + " " + std::to_string(expected),
                std::to_string(count));
  }
  unsigned kept = count_class(result.records, kErrRfCorrected);
  unsigned room = std::min<unsigned>(kRecordRoom, static_cast<unsigned>(flipped.size()));
  if (kept < room || kept != result.records.size())
    test.fail(kernel.name, "at least " + std::to_string(room) + " RF_CORRECTED records and no other",
              std::to_string(kept) + " of " + std::to_string(result.records.size()));

  uint32_t watchdog = bench.apb_read(kRegWatchdog).data;
  if (watchdog != kIdleWatchdog) test.fail(kernel.name, "WATCHDOG " + hex(kIdleWatchdog), hex(watchdog));

  std::string taken;
  for (const Round& round : rounds)
    taken += (taken.empty() ? "" : ", ") + std::to_string(round.took) + " at " + std::to_string(round.start) + " (" + std::to_string(round.reads_open) +
             " reads and " + std::to_string(round.writes_open) + " writes open at the start)";
  test.note(kernel.name + ": " + std::to_string(flipped.size()) + " flips in bank 0, " + std::to_string(kept) +
            " records kept, quiesced after " + taken + " cycles; the specification gives no bound, the test allows " +
            std::to_string(kQuiesceLimit) + " after the quiesce write or the L2's last answer");
  auto launched = bench.distributor.accepted().find(1);
  if (launched != bench.distributor.accepted().end())
    test.note(kernel.name + ": CTA 0 stored first at cycle " + std::to_string(first_store) + ", CTA 1 accepted at " +
              std::to_string(launched->second));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Scrubs after a burst of corrected reads, and a scrub that meets a row clear
// ---------------------------------------------------------------------------

namespace {

constexpr unsigned kOpSad = 0x17;
constexpr unsigned kBurstSads = 8;
constexpr unsigned kBurstFirstReg = 8;
constexpr unsigned kBurstLastReg = 31;
constexpr uint64_t kBurstLimit = 400000;
constexpr uint64_t kSmemFlipSettle = 64;  // cycles from the last warp past the barrier to the flips
// Registers of scrub_clear that share one bank, r5 first
constexpr std::array<unsigned, 7> kClearRegs = {5, 29, 25, 21, 17, 13, 9};
constexpr unsigned kClearFlipped = 5;  // CTAs of the chain that get flips

// What CTA k (1 to 5) of a scrub_clear run flips: the first registers[k - 1]
// of kClearRegs in every stride[k - 1]-th warp, once the warp has written
// the last of them and read r5 for the last time before its final reads
struct ClearPlan {
  const char* kernel;
  unsigned warps;    // narrow warps of each CTA of the chain, the same number in every slice or one
  unsigned trigger;  // register whose write comes after all of that
  std::array<unsigned, kClearFlipped> registers, stride;
};

// Registers read by SAD i of scrub_burst_rf, which share a bank in any slot
std::array<unsigned, 3> sad_sources(unsigned sad) {
  unsigned first = kBurstFirstReg + 12 * (sad / 4) + sad % 4;
  return {first, first + 4, first + 8};
}

// Codeword w of a RAM row as Bench::read_ram_rows gives it
uint64_t codeword_of(const std::vector<uint32_t>& row, unsigned word) {
  uint64_t value = 0;
  for (unsigned i = 0; i < kCodewordBits; i++) {
    unsigned bit = word * kCodewordBits + i;
    if (bit / 32 < row.size() && ((row[bit / 32] >> (bit % 32)) & 1u)) value |= uint64_t{1} << i;
  }
  return value;
}

// A flipped word, and the value the model gives it
struct ScrubbedWord {
  unsigned row = 0, codeword = 0;
  uint32_t value = 0;
  std::string name;
};

// Reads one RAM back and requires every listed word to hold exactly the
// clean codeword of the model's value
void check_scrubbed(Test& test, Bench& bench, const std::string& kernel, Bench::RamArray array, unsigned slice,
                    unsigned bank, const std::vector<ScrubbedWord>& words) {
  std::string ram = array == Bench::RamArray::RegFile
                        ? "register-file bank " + std::to_string(bank) + " of slice " + std::to_string(slice)
                        : "shared-memory bank " + std::to_string(bank);
  std::vector<std::vector<uint32_t>> rows;
  if (!bench.read_ram_rows(array, slice, bank, rows)) {
    test.fail(kernel, "the rows of " + ram + " read back", "no read-back in this testbench");
    return;
  }
  unsigned unclean = 0, wrong = 0;
  for (const auto& word : words) {
    if (word.row >= rows.size()) {
      test.fail(kernel, "row " + std::to_string(word.row) + " in " + ram, std::to_string(rows.size()) + " rows");
      return;
    }
    uint64_t got = codeword_of(rows[word.row], word.codeword);
    uint64_t want = secded_encode(word.value);
    if (got == want) continue;
    bool clean = secded_syndrome(got) == 0;
    (clean ? wrong : unclean)++;
    if (unclean + wrong <= 4)
      test.fail(kernel, word.name + " held as " + hex(want) + " in row " + std::to_string(word.row) + " of " + ram,
                hex(got) + (clean ? " (clean, other data)" : " (syndrome " + hex(secded_syndrome(got)) + ")"));
  }
  if (unclean + wrong > 4)
    test.fail(kernel, "all " + std::to_string(words.size()) + " flipped words scrubbed",
              std::to_string(unclean) + " with a syndrome and " + std::to_string(wrong) + " with other data");
}

// At least the FIFO's room of records, all of one class
void check_kept_records(Test& test, const std::string& kernel, const std::vector<Record>& records, unsigned cls,
                        unsigned events) {
  unsigned kept = count_class(records, cls);
  unsigned room = std::min<unsigned>(kRecordRoom, events);
  if (kept < room || kept != records.size())
    test.fail(kernel, "at least " + std::to_string(room) + " " + class_name(cls) + " records and no other",
              std::to_string(kept) + " of " + std::to_string(records.size()));
}

}  // namespace

// A burst of corrected reads in one register-file bank. Every warp writes
// r8 to r31, and 16 cycles after the last of those writes we flip one bit
// in each of the eight lanes of every row of one bank of slice 0 that holds
// them. Two of a warp's SADs then read three such rows each, so the bank
// sees six corrected reads per warp in a short time, far more than its
// scrub queue holds. Once every warp has issued its last SAD we quiesce,
// which waits for every scrub, and read the bank back. Every flipped row
// must hold the clean codewords of the model's values, because none has
// been written or freed since. The CTA then resumes and must match the
// model, with one count per corrected read.
int run_scrub_burst_rf(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("scrub_burst_rf", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  const unsigned rows_per_warp = (kernel.header.regs + kBanks - 1) / kBanks;
  const unsigned per_slice = std::min(bench.warps_per_slice(), 256 / rows_per_warp);
  scenario.ctas[0].threads = bench.num_slices() * per_slice * kLanes;
  scenario.allowed_classes = {kErrRfCorrected};
  const unsigned warps = scenario.ctas[0].threads / kLanes;
  const unsigned slice = 0, bank = static_cast<unsigned>(options.seed % kBanks);
  const uint32_t first_sad = pc_of(kernel, kOpSad, 0), last_sad = pc_of(kernel, kOpSad, kBurstSads - 1);
  const int ram = regfile_ram(slice, bank);
  if (ram < 0 || !first_sad || last_sad != first_sad + 8 * (kBurstSads - 1)) {
    test.fail(kernel.name, "register-file bank " + std::to_string(bank) + " of slice 0 and eight SADs in a row",
              ram < 0 ? "no such RAM" : "another kernel");
    return test.finish();
  }

  // Writes, flips and reads of the warps of the flipped slice, by slot
  std::map<unsigned, std::set<unsigned>> written;
  std::map<unsigned, uint64_t> due;
  std::map<std::pair<unsigned, unsigned>, unsigned> flipped_rows;  // {slot, reg} to RAM row
  std::map<std::pair<unsigned, unsigned>, uint64_t> read;          // {slot, reg} to the reading issue
  std::set<unsigned> flipped_warps;
  std::set<std::pair<unsigned, unsigned>> done_warps;  // {slice, slot} past their last SAD
  unsigned early_reads = 0;
  uint64_t first_flip = 0, last_flip = 0, first_read = 0, last_read = 0;

  bench.write_hook = [&](unsigned write_slice, const RegWrite& write, uint64_t cycle) {
    if (write_slice != slice || write.rd < kBurstFirstReg || write.rd > kBurstLastReg) return;
    auto& regs = written[write.slot];
    regs.insert(write.rd);
    if (regs.size() == kBurstLastReg - kBurstFirstReg + 1 && !flipped_warps.count(write.slot))
      due.insert({write.slot, cycle + kFlipDelay});
  };
  bench.every_cycle = [&](uint64_t cycle) {
    for (auto next = due.begin(); next != due.end();) {
      if (cycle < next->second) {
        ++next;
        continue;
      }
      unsigned slot = next->first;
      const WarpSlot& warp = bench.monitor.warp(slice, slot);
      if (warp.valid) {
        for (unsigned reg = kBurstFirstReg; reg <= kBurstLastReg; reg++) {
          if ((reg + slot) % kBanks != bank) continue;
          unsigned row = warp.row_base + reg / 4;
          for (unsigned lane = 0; lane < kLanes; lane++) {
            unsigned bit = lane * kCodewordBits + (5 * reg + 7 * lane + slot) % kCodewordBits;
            bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(row), static_cast<int>(bit), cycle);
          }
          flipped_rows[{slot, reg}] = row;
        }
        test.note_flips();
        flipped_warps.insert(slot);
        if (!first_flip) first_flip = cycle;
        last_flip = cycle;
      }
      next = due.erase(next);
    }
  };
  bench.issue_hook = [&](unsigned issue_slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc < first_sad || issue.pc > last_sad) return;
    if (issue.pc == last_sad) done_warps.insert({issue_slice, issue.slot});
    if (issue_slice != slice) return;
    if (!flipped_warps.count(issue.slot)) early_reads++;
    for (unsigned reg : sad_sources((issue.pc - first_sad) / 8)) {
      std::pair<unsigned, unsigned> key{issue.slot, reg};
      if (!flipped_rows.count(key) || read.count(key)) continue;
      read[key] = cycle;
      if (!first_read) first_read = cycle;
      last_read = cycle;
    }
  };

  // Quiesced once every warp is past its SADs, while all are still resident
  RunResult result;
  uint64_t quiesce_took = 0;
  scenario.after_launch = [&] {
    if (!bench.run_until([&] { return done_warps.size() == warps; }, kBurstLimit)) {
      test.fail(kernel.name, "every warp issuing its last SAD", std::to_string(done_warps.size()) + " warps");
      return;
    }
    if (any_exit(bench.monitor)) test.fail(kernel.name, "no thread exited before every warp's last SAD", "an exit");
    quiesce_took = quiesce(test, bench, kernel.name, kCtrlPolicy);
    if (quiesce_took) {
      std::vector<ScrubbedWord> words;
      const CtaResult& model = result.model.at(0);
      for (const auto& [key, row] : flipped_rows) {
        const WarpSlot& warp = bench.monitor.warp(slice, key.first);
        for (unsigned lane = 0; lane < kLanes; lane++) {
          ScrubbedWord word;
          word.row = row;
          word.codeword = lane;
          word.value = model.regs.at(warp.tid_base + lane)[key.second];
          word.name = "slot " + std::to_string(key.first) + " r" + std::to_string(key.second) + " lane " +
                      std::to_string(lane);
          words.push_back(word);
        }
      }
      check_scrubbed(test, bench, kernel.name, Bench::RamArray::RegFile, slice, bank, words);
    }
    bench.apb_write(kRegCtrl, kCtrlPolicy);
  };

  test.run_and_unhook(scenario, result);
  bench.write_hook = nullptr;
  unsigned slice_warps = 0;
  for (unsigned slot = 0; slot < kMaxSlots; slot++) slice_warps += written.count(slot) != 0;
  if (flipped_warps.size() != slice_warps || !slice_warps)
    test.fail(kernel.name, "flips in every warp of slice 0",
              std::to_string(flipped_warps.size()) + " of " + std::to_string(slice_warps));
  if (early_reads) test.fail(kernel.name, "no SAD before its warp's flips", std::to_string(early_reads));
  if (read.size() != flipped_rows.size())
    test.fail(kernel.name, "every flipped row read after its flips",
              std::to_string(read.size()) + " of " + std::to_string(flipped_rows.size()));

  // One count per read, and each flipped row is read once
  const auto reads = static_cast<uint32_t>(flipped_rows.size());
  check_class_count(test, bench, kernel.name, kErrRfCorrected, reads);
  check_kept_records(test, kernel.name, result.records, kErrRfCorrected, reads);
  test.note(kernel.name + ": " + std::to_string(8 * flipped_rows.size()) + " flips in " + std::to_string(reads) +
            " rows of bank " + std::to_string(bank) + " of slice 0 from cycle " + std::to_string(first_flip) + " to " +
            std::to_string(last_flip) + ", read from cycle " + std::to_string(first_read) + " to " +
            std::to_string(last_read) + ", quiesced in " + std::to_string(quiesce_took) + " cycles, " +
            std::to_string(count_class(result.records, kErrRfCorrected)) + " records kept");
  return test.finish();
}

// The same for one shared-memory bank. The CTA's 256 threads, in gangs of
// four, store four words each (one per KB of a 4 KB allocation), pass a
// barrier and wait. Once every warp is past the barrier we flip one bit of
// every word of one bank in the allocation. Lane k of a gang reads bank k,
// so each of the 32 LDS reads exactly one flipped word, as its only
// corrected word. After the last LDS we quiesce, read the bank back and
// require every flipped word to be clean with the model's value.
int run_scrub_burst_smem(Bench& bench, const SimOptions& options) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("scrub_burst_smem", kernel)) return test.finish();
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  scenario.allowed_classes = {kErrSmemCorrected};
  const CtaDesc& desc = scenario.ctas[0];
  const unsigned warps = desc.threads / kLanes;
  const unsigned bank = static_cast<unsigned>((7 * options.seed + 3) % kSmemBanks);
  const unsigned rows = desc.smem_bytes / 4 / kSmemBanks;
  const uint32_t past_barrier = pc_of(kernel, kOpMovi, 0);
  const uint32_t first_load = pc_of(kernel, kOpLds, 0), last_load = pc_of(kernel, kOpLds, 3);
  const int ram = smem_ram(bank);
  if (ram < 0 || !past_barrier || !last_load) {
    test.fail(kernel.name, "shared-memory bank " + std::to_string(bank) + " and four LDS after a barrier",
              ram < 0 ? "no such RAM" : "another kernel");
    return test.finish();
  }

  std::set<std::pair<unsigned, unsigned>> past, loaded;  // {slice, slot}
  uint64_t flip_due = 0, flip_cycle = 0, first_read = 0, last_read = 0;
  unsigned early_loads = 0, base_row = 0;
  bench.issue_hook = [&](unsigned issue_slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc == past_barrier && past.insert({issue_slice, issue.slot}).second && past.size() == warps)
      flip_due = cycle + kSmemFlipSettle;
    if (issue.pc < first_load || issue.pc > last_load) return;
    if (!flip_cycle) early_loads++;
    if (!first_read) first_read = cycle;
    last_read = cycle;
    if (issue.pc == last_load) loaded.insert({issue_slice, issue.slot});
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (flip_cycle || !flip_due || cycle < flip_due) return;
    const CtaTrace* trace = bench.monitor.trace(desc.cta_id);
    if (!trace) return;
    base_row = trace->smem_base * 256 / kSmemBanks;
    for (unsigned row = 0; row < rows; row++)
      bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(base_row + row),
                        static_cast<int>((7 * row + 3) % kSmemWordBits), cycle);
    test.note_flips();
    flip_cycle = cycle;
  };

  RunResult result;
  uint64_t quiesce_took = 0;
  scenario.after_launch = [&] {
    if (!bench.run_until([&] { return loaded.size() == warps; }, kBurstLimit)) {
      test.fail(kernel.name, "every warp issuing its last LDS", std::to_string(loaded.size()) + " warps");
      return;
    }
    if (any_exit(bench.monitor)) test.fail(kernel.name, "no thread exited before every warp's last LDS", "an exit");
    quiesce_took = quiesce(test, bench, kernel.name, kCtrlPolicy);
    if (quiesce_took && flip_cycle) {
      // Word w of the allocation was stored by thread w mod 256 from r4 + w / 256
      std::vector<ScrubbedWord> words;
      const CtaResult& model = result.model.at(desc.cta_id);
      for (unsigned row = 0; row < rows; row++) {
        unsigned index = row * kSmemBanks + bank;
        ScrubbedWord word;
        word.row = base_row + row;
        word.value = model.regs.at(index % 256)[4 + index / 256];
        word.name = "shared word " + hex(4 * index);
        words.push_back(word);
      }
      check_scrubbed(test, bench, kernel.name, Bench::RamArray::Shared, 0, bank, words);
    }
    bench.apb_write(kRegCtrl, kCtrlPolicy);
  };

  test.run_and_unhook(scenario, result);
  if (!flip_cycle) {
    test.fail(kernel.name, "every warp past the barrier", std::to_string(past.size()) + " warps");
    return test.finish();
  }
  if (early_loads) test.fail(kernel.name, "no LDS before the flips", std::to_string(early_loads));

  // Each flipped word is the only corrected word of the one LDS that reads it
  check_class_count(test, bench, kernel.name, kErrSmemCorrected, rows);
  check_kept_records(test, kernel.name, result.records, kErrSmemCorrected, rows);
  test.note(kernel.name + ": " + std::to_string(rows) + " words of shared-memory bank " + std::to_string(bank) +
            " flipped at cycle " + std::to_string(flip_cycle) + ", loads from cycle " + std::to_string(first_read) +
            " to " + std::to_string(last_read) + ", quiesced in " + std::to_string(quiesce_took) + " cycles, " +
            std::to_string(count_class(result.records, kErrSmemCorrected)) + " records kept");
  return test.finish();
}

// Scrubs still queued when their CTA is freed and a new CTA is placed on
// the same rows. CTA 0 takes all but the chain's slots and keeps every bank
// busy with SAD reads, so a queued scrub waits for its age limit. Each CTA
// of the chain (1 to 6) then waits in staging and is placed on the slots and
// rows of the one before as soon as that one is freed. 16 cycles after a
// warp of CTA k (1 to 5) has written the registers its plan flips and last
// read r5 before its final reads (in scrub_clear r29 is written after the
// XORs that read r5), we flip one bit in each, and the last instructions
// before the exit read them, r5 last. In scrub_clear the chain CTAs are one
// warp, which is placed quickly, and they flip 1, 2, 4, 6 or 7 registers of
// r5's bank, so more scrubs queue in the bank for each later CTA. In
// scrub_clear_stride the chain CTAs have four warps per slice, only r5 is
// flipped, in every warp of CTA 1, every second warp of CTA 2 and so on.
// Every CTA reads r5 before anything writes it, and scrub_clear reads all
// seven registers again after a wait, and the model requires zero for each
// (through r7 and r10 in every thread and in memory).
static int run_clear_plan(Bench& bench, const SimOptions& options, const ClearPlan& plan) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel(plan.kernel, kernel)) return test.finish();
  constexpr unsigned kChain = kClearFlipped + 1;
  Variant variant;
  variant.ctas = kChain + 1;
  Scenario scenario = case_scenario(kernel, variant, true);
  const unsigned rows_per_warp = (kernel.header.regs + kBanks - 1) / kBanks;
  const unsigned per_slice = std::min(bench.warps_per_slice(), 256 / rows_per_warp);
  const unsigned chain_warps = plan.warps > 1 ? plan.warps * bench.num_slices() / kMaxSlices : 1;
  scenario.ctas[0].threads = (bench.num_slices() * per_slice - chain_warps) * kLanes;
  for (unsigned cta = 1; cta <= kChain; cta++) scenario.ctas[cta].threads = chain_warps * kLanes;
  scenario.allowed_classes = {kErrRfCorrected};
  const uint32_t last_read = pc_of(kernel, kOpExit) - 8;
  auto flips_of = [&](unsigned cta) { return cta >= 1 && cta <= kClearFlipped ? plan.registers[cta - 1] : 0u; };
  // The two-slice build has eight chain warps, so the strides stop there
  auto stride_of = [&](unsigned cta) { return std::min(plan.stride[cta - 1], chain_warps); };
  auto flipped_warp = [&](unsigned cta, unsigned index) {
    return flips_of(cta) && index % stride_of(cta) == stride_of(cta) - 1;
  };

  // The RAM rows of the flipped registers as {slice, bank, row}
  using RowKey = std::tuple<unsigned, unsigned, unsigned>;
  auto row_of = [](unsigned slice, const WarpSlot& warp, unsigned slot, unsigned reg) {
    return RowKey{slice, (reg + slot) % kBanks, warp.row_base + reg / 4};
  };
  struct Due {
    uint64_t cycle;
    unsigned slice, slot, cta;
  };
  std::vector<Due> due;
  std::set<std::pair<unsigned, unsigned>> pending;  // {slice, slot} flipped and not yet read
  std::map<unsigned, std::set<RowKey>> flipped_rows, placed_rows;  // per CTA
  std::map<unsigned, uint64_t> last_read_issue;                    // per CTA
  unsigned early_reads = 0, flips = 0;

  bench.write_hook = [&](unsigned slice, const RegWrite& write, uint64_t cycle) {
    if (std::find(kClearRegs.begin(), kClearRegs.end(), write.rd) == kClearRegs.end()) return;
    const WarpSlot& warp = bench.monitor.warp(slice, write.slot);
    if (!warp.valid || warp.cta_id == 0) return;
    if (write.rd == kClearRegs[0]) placed_rows[warp.cta_id].insert(row_of(slice, warp, write.slot, write.rd));
    if (write.rd == plan.trigger && flipped_warp(warp.cta_id, warp.tid_base / kLanes))
      due.push_back({cycle + kFlipDelay, slice, write.slot, warp.cta_id});
  };
  bench.every_cycle = [&](uint64_t cycle) {
    bool any = false;
    for (auto next = due.begin(); next != due.end();) {
      if (cycle < next->cycle) {
        ++next;
        continue;
      }
      const WarpSlot& warp = bench.monitor.warp(next->slice, next->slot);
      int ram = regfile_ram(next->slice, (kClearRegs[0] + next->slot) % kBanks);
      if (warp.valid && warp.cta_id == next->cta && ram >= 0) {
        unsigned index = warp.tid_base / kLanes;
        for (unsigned k = 0; k < flips_of(next->cta); k++) {
          unsigned reg = kClearRegs[k];
          unsigned lane = (index + next->cta + reg) % kLanes;
          unsigned bit = lane * kCodewordBits + (3 * index + next->cta + reg) % kCodewordBits;
          bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(warp.row_base + reg / 4),
                            static_cast<int>(bit), cycle);
          flipped_rows[next->cta].insert(row_of(next->slice, warp, next->slot, reg));
          flips++;
        }
        pending.insert({next->slice, next->slot});
        any = true;
      }
      next = due.erase(next);
    }
    if (any) test.note_flips();
  };
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc != last_read) return;
    const WarpSlot& warp = bench.monitor.warp(slice, issue.slot);
    if (!warp.valid) return;
    if (flipped_warp(warp.cta_id, warp.tid_base / kLanes) && !pending.erase({slice, issue.slot})) early_reads++;
    last_read_issue[warp.cta_id] = cycle;
  };

  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.write_hook = nullptr;
  if (early_reads)
    test.fail(kernel.name, "the flips of a warp before its last read", std::to_string(early_reads) + " late");

  // Each CTA lands on r5 rows that the one before had flipped, while CTA 0 still reads
  std::string timing;
  auto reader = bench.distributor.reports().find(0);
  for (unsigned cta = 2; cta <= kChain; cta++) {
    unsigned before = cta - 1, reused = 0;
    for (const RowKey& row : placed_rows[cta]) reused += flipped_rows[before].count(row);
    unsigned planned = chain_warps / stride_of(before) * flips_of(before);
    if (flipped_rows[before].size() != planned)
      test.fail(kernel.name, std::to_string(planned) + " rows flipped in CTA " + std::to_string(before),
                std::to_string(flipped_rows[before].size()));
    if (!reused)
      test.fail(kernel.name, "CTA " + std::to_string(cta) + " placed on an r5 row flipped in CTA " +
                                 std::to_string(before),
                "none of its " + std::to_string(placed_rows[cta].size()) + " rows");
    const CtaTrace* trace = bench.monitor.trace(cta);
    auto report = bench.distributor.reports().find(before);
    if (trace && reader != bench.distributor.reports().end() && reader->second.cycle < trace->first_init)
      test.fail(kernel.name, "CTA 0 still reading when CTA " + std::to_string(cta) + " is placed at " +
                                 std::to_string(trace->first_init),
                "reported at " + std::to_string(reader->second.cycle));
    timing += "; CTA " + std::to_string(before) + " (" + std::to_string(flips_of(before)) +
              " registers flipped in 1 of every " + std::to_string(stride_of(before)) +
              " warps) read r5 last at " + std::to_string(last_read_issue[before]) +
              " and reported at " +
              (report == bench.distributor.reports().end() ? std::string("-") : std::to_string(report->second.cycle)) +
              ", CTA " + std::to_string(cta) + " placed at " +
              (trace ? std::to_string(trace->first_init) : std::string("-")) + " on " + std::to_string(reused) +
              " of its r5 rows";
  }
  check_class_count(test, bench, kernel.name, kErrRfCorrected, flips);
  check_kept_records(test, kernel.name, result.records, kErrRfCorrected, flips);
  test.note(kernel.name + ": " + std::to_string(flips) + " flips" + timing);
  return test.finish();
}

int run_scrub_clear(Bench& bench, const SimOptions& options) {
  return run_clear_plan(bench, options, {"scrub_clear", 1, 29, {1, 2, 4, 6, 7}, {1, 1, 1, 1, 1}});
}

int run_scrub_clear_stride(Bench& bench, const SimOptions& options) {
  return run_clear_plan(bench, options, {"scrub_clear_stride", 16, 5, {1, 1, 1, 1, 1}, {1, 2, 4, 8, 16}});
}

}  // namespace gsc
