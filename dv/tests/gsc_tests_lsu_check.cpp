// Top-level tests of the SECDED checks on the LSU's line buffers, target rows and write data
#include "gsc_test_support.h"

namespace gsc {

namespace {

constexpr uint32_t kSharedLine = 0x00080000;
constexpr unsigned kLineWords = 32;
constexpr unsigned kBeatWords = 8;
constexpr unsigned kTargetsPerMshr = 4;
constexpr unsigned kTargetRows = 256;
constexpr unsigned kWriteRows = 64;
constexpr unsigned kWriteDataWords = 32;
constexpr uint32_t kIrqKill = 1u << 0;
constexpr uint64_t kFlipGap = 20;    // cycles from the event that times a flip to the flip
constexpr uint64_t kBeatHold = 60;   // cycles R is held after the flipped beat arrives
constexpr unsigned kSlowFill = 1500;

// Words of the shared line that no two lanes or beats share
void fill_shared_line(Scenario& scenario) {
  for (unsigned word = 0; word < kLineWords; word++)
    scenario.data[kSharedLine + 4 * word] = 0x13570000u + word * 0x9e3779b9u;
}

unsigned count_transfers(const AxiL2& l2, char channel, uint32_t line) {
  unsigned count = 0;
  for (const auto& transfer : l2.transfers()) count += transfer.channel == channel && transfer.addr == line;
  return count;
}

// Exactly one record of the class and it must be want, and no other record
void check_only_record(Test& test, const std::string& kernel, const std::vector<Record>& records, const Record& want) {
  unsigned count = count_class(records, want.cls);
  if (count != 1 || records.size() != 1)
    test.fail(kernel, "exactly one record, of class " + std::string(class_name(want.cls)),
              std::to_string(count) + " of that class in " + std::to_string(records.size()));
  for (const auto& record : records)
    if (record.cls == want.cls && !(record == want)) test.fail(kernel, "the record " + describe(want), describe(record));
}

// The class counters and IRQ_STATUS after a run that raised one record of cls
void check_counts(Test& test, Bench& bench, const std::string& kernel, unsigned cls) {
  for (unsigned counter = 0; counter < 8; counter++) {
    uint32_t want = counter == err_counter_of(cls) ? 1 : 0;
    uint32_t got = bench.apb_read(kRegErrCount + 4 * counter).data;
    if (got != want)
      test.fail(kernel, "ERR_COUNT" + std::to_string(counter) + " " + std::to_string(want) + " after one " +
                            class_name(cls),
                std::to_string(got));
  }
  uint32_t want_irq = raises_interrupt(cls) ? kIrqKill : 0;
  uint32_t irq = bench.apb_read(kRegIrqStatus).data;
  if (irq != want_irq) test.fail(kernel, "IRQ_STATUS " + hex(want_irq), hex(irq));
}

// The killed CTA against the model once its record's RAM row is known:
// status and first error, then the whole memory with its own window
void check_victim(Test& test, const Scenario& scenario, const RunResult& result, const CtaDesc& victim,
                  const Planted& planted) {
  Scenario check = scenario;
  check.not_modelled.clear();
  check.status_only = {victim.cta_id};
  check.planted[victim.cta_id] = planted;
  test.compare_cta(check, victim, result.model.at(victim.cta_id));
  if (!result.completed) return;

  Model model(test.model_config(scenario.merge, scenario.loadsplit));
  model.memory().load64(kCaseCodeBase, scenario.code);
  for (const auto& error : scenario.lsu_errors) model.add_lsu_error(error);
  for (const auto& [addr, value] : scenario.data) model.memory().write32(addr, value);
  for (const auto& desc : scenario.ctas) model.run_cta(desc);
  test.compare_memory(check, model);
}

std::vector<unsigned> flipped_bits(bool double_bit, unsigned first, unsigned second) {
  if (double_bit) return {first, second};
  return {first};
}

// The code is linear, so the syndrome of several flips in one codeword is
// the XOR of theirs
unsigned syndrome_of_bits(Bench& bench, const std::vector<unsigned>& bits) {
  unsigned syndrome = 0;
  for (unsigned bit : bits) syndrome ^= bench.syndrome_of({bit});
  return syndrome;
}

}  // namespace

// ---------------------------------------------------------------------------
// Line buffer errors on a fill that two CTAs wait for
// ---------------------------------------------------------------------------

// The line buffer row of a fill is its MSHR, which is the fill's AR ID. R is
// held for a while after beat 1 arrives, and word 5 of that beat (word 13 of
// the line, read by lane 3) is flipped in the beat's RAM. A single flip is
// corrected on the way out. With two the fill is thrown away and the MSHR
// must read the line again under the same ID, so both CTAs still load the
// L2's words.
int run_line_error(Bench& bench, const SimOptions& options, bool double_bit) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("lsu_check_load", kernel)) return test.finish();
  const std::string label = kernel.name + (double_bit ? " dbe" : " sbe");
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  fill_shared_line(scenario);
  const unsigned cls = double_bit ? kErrLineUncorrected : kErrLineCorrected;
  scenario.allowed_classes = {cls};
  constexpr unsigned kBeat = 1, kCodeword = 5;
  const std::vector<unsigned> bits = flipped_bits(double_bit, 6, 27);
  const int ram = find_ram({"u_linebuf", indexed("g_linebuf", kBeat)});
  if (ram < 0) {
    test.fail(label, "the line buffer RAM of beat " + std::to_string(kBeat), "none named u_linebuf");
    return test.finish();
  }

  int fill_id = -1;
  size_t scanned = 0;
  uint64_t beat_cycle = 0, flip_cycle = 0;
  bench.l2.config().keep_log = true;
  bench.l2.clear_transfers();
  bench.every_cycle = [&](uint64_t cycle) {
    const auto& log = bench.l2.transfers();
    for (; scanned < log.size(); scanned++) {
      const L2Transfer& transfer = log[scanned];
      if (transfer.addr != kSharedLine) continue;
      if (transfer.channel == 'A' && fill_id < 0) fill_id = static_cast<int>(transfer.id);
      if (transfer.channel == 'R' && transfer.beat == kBeat && !beat_cycle) {
        beat_cycle = cycle;
        bench.l2.stall(cycle + 1, cycle + kBeatHold, kL2R);
      }
    }
    if (!beat_cycle || flip_cycle || cycle < beat_cycle + kFlipGap || fill_id < 0) return;
    for (unsigned bit : bits)
      bench.faults.flip(static_cast<unsigned>(ram), fill_id, static_cast<int>(kCodeword * kCodewordBits + bit), cycle);
    test.note_flips();
    flip_cycle = cycle;
  };
  scenario.after_launch = [&] { bench.l2.slow_line(kSharedLine, 600); };

  test.mark_issue_base();
  RunResult result;
  test.run(scenario, result);
  bench.every_cycle = nullptr;
  bench.l2.config().keep_log = false;
  if (!flip_cycle) {
    test.fail(label, "beat " + std::to_string(kBeat) + " of the shared line's fill", "never arrived");
    return test.finish();
  }

  Record want;
  want.cls = cls;
  want.syndrome = syndrome_of_bits(bench, bits);
  want.addr = kSharedLine + 4 * (kBeat * kBeatWords + kCodeword);
  check_only_record(test, label, result.records, want);
  check_counts(test, bench, label, cls);

  // A thrown-away fill is read again under its own ID once the failed burst is in
  unsigned reads = count_transfers(bench.l2, 'A', kSharedLine);
  if (reads != (double_bit ? 2u : 1u))
    test.fail(label, std::string("the shared line read ") + (double_bit ? "twice" : "once"),
              std::to_string(reads) + " reads");
  uint64_t last_beat = 0;
  for (const auto& transfer : bench.l2.transfers()) {
    if (transfer.addr != kSharedLine) continue;
    if (transfer.channel == 'R' && transfer.beat == 3 && !last_beat) last_beat = transfer.cycle;
    if (transfer.channel == 'A' && static_cast<int>(transfer.id) != fill_id)
      test.fail(label, "every read of the shared line under ID " + std::to_string(fill_id),
                "ID " + std::to_string(transfer.id));
    if (transfer.channel == 'A' && last_beat && transfer.cycle <= last_beat)
      test.fail(label, "the second read after the first burst's last beat at cycle " + std::to_string(last_beat),
                "AR at cycle " + std::to_string(transfer.cycle));
  }
  test.note(label + ": fill ID " + std::to_string(fill_id) + ", beat " + std::to_string(kBeat) + " at cycle " +
            std::to_string(beat_cycle) + ", flipped at cycle " + std::to_string(flip_cycle) + ", " +
            std::to_string(reads) + " reads of the line");
  return test.finish();
}

// ---------------------------------------------------------------------------
// Target row errors in an MSHR shared by two CTAs
// ---------------------------------------------------------------------------

// CTA 0 misses on the shared line, and 20 cycles after its AR the four
// target rows of its MSHR (the AR ID) are flipped, row 4m + t in codeword
// 1 + t so that the record tells which target it was. CTA 1 issues its load
// later, merges into the same MSHR and writes a fresh row of its own. A
// single flip is corrected. With two, only CTA 0 is killed, its target
// writes nothing, and CTA 1 must load the line as usual.
int run_target_error(Bench& bench, const SimOptions& options, bool double_bit) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("lsu_check_load", kernel)) return test.finish();
  const std::string label = kernel.name + (double_bit ? " target dbe" : " target sbe");
  Scenario scenario = case_scenario(kernel, Variant{}, true);
  fill_shared_line(scenario);
  const unsigned cls = double_bit ? kErrTargetUncorrected : kErrTargetCorrected;
  const uint32_t load_pc = pc_of(kernel, kOpLdg);
  const CtaDesc victim = scenario.ctas[0];
  const CtaDesc merged = scenario.ctas[1];
  const std::vector<unsigned> bits = flipped_bits(double_bit, 9, 20);
  scenario.allowed_classes = {cls};
  if (double_bit) {
    scenario.not_modelled = {victim.cta_id};
    scenario.lsu_errors.push_back({victim.cta_id, static_cast<uint8_t>(cls), load_pc, 0, 0});
  }
  const int ram = find_ram({"u_targets"});
  if (ram < 0) {
    test.fail(label, "the MSHR target RAM", "none named u_targets");
    return test.finish();
  }

  int fill_id = -1;
  size_t scanned = 0;
  uint64_t ar_cycle = 0, flip_cycle = 0;
  std::map<uint32_t, uint64_t> load_issue;
  bench.l2.config().keep_log = true;
  bench.l2.clear_transfers();
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc != load_pc) return;
    uint32_t cta = bench.monitor.warp(slice, issue.slot).cta_id;
    if (!load_issue.count(cta)) load_issue[cta] = cycle;
  };
  bench.every_cycle = [&](uint64_t cycle) {
    const auto& log = bench.l2.transfers();
    for (; scanned < log.size(); scanned++)
      if (log[scanned].channel == 'A' && log[scanned].addr == kSharedLine && fill_id < 0) {
        fill_id = static_cast<int>(log[scanned].id);
        ar_cycle = cycle;
      }
    if (fill_id < 0 || flip_cycle || cycle < ar_cycle + kFlipGap) return;
    for (unsigned target = 0; target < kTargetsPerMshr; target++)
      for (unsigned bit : bits)
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(fill_id * kTargetsPerMshr + target),
                          static_cast<int>((1 + target) * kCodewordBits + bit), cycle);
    test.note_flips();
    flip_cycle = cycle;
  };
  scenario.after_launch = [&] { bench.l2.slow_line(kSharedLine, kSlowFill); };

  test.mark_issue_base();
  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.l2.config().keep_log = false;
  uint64_t merged_issue = load_issue.count(merged.cta_id) ? load_issue[merged.cta_id] : 0;
  if (!flip_cycle || !merged_issue || merged_issue <= flip_cycle) {
    test.fail(label, "the flips between CTA 0's AR and CTA 1's load",
              "AR at " + std::to_string(ar_cycle) + ", flips at " + std::to_string(flip_cycle) +
                  ", CTA 1's load at " + std::to_string(merged_issue));
    return test.finish();
  }
  unsigned reads = count_transfers(bench.l2, 'A', kSharedLine);
  if (reads != 1) test.fail(label, "one read of the shared line, with CTA 1 merged", std::to_string(reads) + " reads");

  // The target index is the design's choice, and the flipped codeword names it
  auto found = std::find_if(result.records.begin(), result.records.end(),
                            [&](const Record& record) { return record.cls == cls; });
  unsigned target = 0;
  if (found != result.records.end()) {
    unsigned row = found->addr % kTargetRows;
    if (row / kTargetsPerMshr == static_cast<unsigned>(fill_id) && found->addr / kTargetRows == 1 + row % kTargetsPerMshr)
      target = row % kTargetsPerMshr;
  }
  Planted planted;
  planted.has_addr = true;
  planted.addr = (1 + target) * kTargetRows + static_cast<unsigned>(fill_id) * kTargetsPerMshr + target;
  planted.syndrome = syndrome_of_bits(bench, bits);

  Record want;
  want.cls = cls;
  const CtaTrace* trace = bench.monitor.trace(victim.cta_id);
  want.cta = trace ? trace->cta_slot : 0;
  want.syndrome = planted.syndrome;
  want.addr = planted.addr;
  check_only_record(test, label, result.records, want);
  check_counts(test, bench, label, cls);
  if (double_bit) check_victim(test, scenario, result, victim, planted);
  test.note(label + ": fill ID " + std::to_string(fill_id) + " at cycle " + std::to_string(ar_cycle) +
            ", flips at cycle " + std::to_string(flip_cycle) + ", CTA 1's load at cycle " +
            std::to_string(merged_issue));
  return test.finish();
}

// ---------------------------------------------------------------------------
// Write data errors on a store held behind another CTA's read of its line
// ---------------------------------------------------------------------------

// CTA c reads the line of CTA c + 1 before storing to its own, and the read
// of CTA 0 is slow, so CTA 1's piece waits in the write table for it. A
// warp's store issues only after its own older load has returned, so the
// wait has to come from another CTA. 20 cycles after CTA 1's store issues,
// every write table row r is flipped in codeword r mod 32 at bit r / 32,
// which lets the record's word and syndrome tell the row. Only this piece is
// in the table then, because CTA 0 stores once its slow read is in and CTA 2
// later still. A single flip is corrected on the way to W. With two the
// piece must never reach the L2 and CTA 1 is killed at the store.
int run_wdata_error(Bench& bench, const SimOptions& options, bool double_bit, unsigned gang) {
  Test test(bench, options);
  Kernel kernel;
  if (!test.load_kernel("lsu_check_store", kernel)) return test.finish();
  const std::string label = kernel.name + (double_bit ? " dbe" : " sbe") + " gang " + std::to_string(gang);
  if (bench.num_slices() < gang) {
    test.fail(label, "a build with " + std::to_string(gang) + " slices", std::to_string(bench.num_slices()));
    return test.finish();
  }
  Variant variant;
  variant.gang = static_cast<int>(gang);
  Scenario scenario = case_scenario(kernel, variant, true);
  for (auto& desc : scenario.ctas) desc.threads = 8 * gang;
  const unsigned cls = double_bit ? kErrWdataUncorrected : kErrWdataCorrected;
  const uint32_t store_pc = pc_of(kernel, kOpStg);
  const uint32_t base = 0x90000;
  const CtaDesc victim = scenario.ctas[1];
  const CtaDesc later = scenario.ctas[2];
  const uint32_t line = base + 128 * victim.cta_id;
  for (uint32_t word = 0; word < 4 * kLineWords; word++) scenario.data[base + 4 * word] = 0x2468ace0u ^ (word * 0x01000193u);
  scenario.allowed_classes = {cls};
  if (double_bit) {
    scenario.not_modelled = {victim.cta_id};
    scenario.lsu_errors.push_back({victim.cta_id, static_cast<uint8_t>(cls), store_pc, 0, 0});
  }
  const int ram = find_ram({"u_write_data"});
  if (ram < 0) {
    test.fail(label, "the write table's data RAM", "none named u_write_data");
    return test.finish();
  }

  std::map<uint32_t, uint64_t> store_issue;
  std::map<uint32_t, std::set<uint64_t>> store_cycles;  // a joined gang issues in every member slice at once
  uint64_t flip_cycle = 0;
  bench.l2.config().keep_log = true;
  bench.l2.clear_transfers();
  bench.issue_hook = [&](unsigned slice, const Issue& issue, uint64_t cycle) {
    if (issue.pc != store_pc) return;
    uint32_t cta = bench.monitor.warp(slice, issue.slot).cta_id;
    if (!store_issue.count(cta)) store_issue[cta] = cycle;
    store_cycles[cta].insert(cycle);
  };
  bench.every_cycle = [&](uint64_t cycle) {
    if (!store_issue.count(victim.cta_id) || flip_cycle || cycle < store_issue[victim.cta_id] + kFlipGap) return;
    for (unsigned row = 0; row < kWriteRows; row++) {
      unsigned word = row % kWriteDataWords, bit = row / kWriteDataWords;
      for (unsigned flipped : flipped_bits(double_bit, bit, bit + 2))
        bench.faults.flip(static_cast<unsigned>(ram), static_cast<int>(row),
                          static_cast<int>(word * kCodewordBits + flipped), cycle);
    }
    test.note_flips();
    flip_cycle = cycle;
  };
  scenario.after_launch = [&] {
    bench.l2.slow_line(line, kSlowFill);
    if (double_bit)
      for (unsigned lane = 0; lane < victim.threads; lane++) bench.l2.forbid_write(line + 4 * lane);
  };

  test.mark_issue_base();
  RunResult result;
  test.run_and_unhook(scenario, result);
  bench.l2.config().keep_log = false;
  uint64_t first_issue = store_issue.count(0) ? store_issue[0] : 0;
  uint64_t later_issue = store_issue.count(later.cta_id) ? store_issue[later.cta_id] : 0;
  if (!flip_cycle || !first_issue || first_issue <= flip_cycle || !later_issue || later_issue <= flip_cycle) {
    test.fail(label, "the flips after CTA 1's store and before the stores of CTAs 0 and 2",
              "flips at " + std::to_string(flip_cycle) + ", stores at " + std::to_string(first_issue) + " and " +
                  std::to_string(later_issue));
    return test.finish();
  }
  if (store_cycles[victim.cta_id].size() != 1)
    test.fail(label, "CTA 1's store issued as one group",
              "issues in " + std::to_string(store_cycles[victim.cta_id].size()) + " cycles");

  // One AW per stored line, except the dropped piece's
  for (const auto& desc : scenario.ctas) {
    uint32_t own = base + 128 * desc.cta_id;
    unsigned writes = count_transfers(bench.l2, 'W', own);
    unsigned want = double_bit && desc.cta_id == victim.cta_id ? 0 : 1;
    if (writes != want)
      test.fail(label, std::to_string(want) + " AW to the line " + hex(own) + " of CTA " + std::to_string(desc.cta_id),
                std::to_string(writes));
  }

  // The write entry is the design's choice, and the flipped word and bit name it
  auto found = std::find_if(result.records.begin(), result.records.end(),
                            [&](const Record& record) { return record.cls == cls; });
  unsigned row = 0;
  if (found != result.records.end() && found->addr / kWriteRows == (found->addr % kWriteRows) % kWriteDataWords)
    row = found->addr % kWriteRows;
  unsigned bit = row / kWriteDataWords;
  Planted planted;
  planted.has_addr = true;
  planted.addr = (row % kWriteDataWords) * kWriteRows + row;
  planted.syndrome = syndrome_of_bits(bench, flipped_bits(double_bit, bit, bit + 2));

  Record want;
  const CtaTrace* trace = bench.monitor.trace(victim.cta_id);
  want.cls = cls;
  want.cta = trace ? trace->cta_slot : 0;
  for (const auto& [warp, tid] : trace ? trace->tid_base : std::map<unsigned, unsigned>{})
    if (tid == 0) want.warp = warp;
  want.syndrome = planted.syndrome;
  want.pc = store_pc;
  want.addr = planted.addr;
  check_only_record(test, label, result.records, want);
  check_counts(test, bench, label, cls);
  if (double_bit) check_victim(test, scenario, result, victim, planted);
  test.note(label + ": CTA 1's store at cycle " + std::to_string(store_issue[victim.cta_id]) + ", flips at cycle " +
            std::to_string(flip_cycle) + ", write entry " + std::to_string(row));
  return test.finish();
}

}  // namespace gsc
