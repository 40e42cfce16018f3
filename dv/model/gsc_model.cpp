// Instruction-level SIMT model of one CTA

#include "gsc_model.h"

#include <algorithm>
#include <cstring>
#include <set>

#include "gsc_fp.h"
#include "gsc_sfu.h"

namespace gsc {

// Memory

uint32_t Memory::read32(uint32_t addr) const {
  auto found = words_.find(addr & ~3u);
  return found == words_.end() ? 0 : found->second;
}

void Memory::write32(uint32_t addr, uint32_t value) { words_[addr & ~3u] = value; }

void Memory::load(uint32_t addr, const std::vector<uint32_t>& words) {
  for (size_t i = 0; i < words.size(); i++) write32(addr + 4 * uint32_t(i), words[i]);
}

void Memory::load64(uint32_t addr, const std::vector<uint64_t>& instrs) {
  for (size_t i = 0; i < instrs.size(); i++) {
    write32(addr + 8 * uint32_t(i), uint32_t(instrs[i]));
    write32(addr + 8 * uint32_t(i) + 4, uint32_t(instrs[i] >> 32));
  }
}

const std::map<uint32_t, uint32_t>& Memory::words() const { return words_; }

namespace {

constexpr unsigned kLanes = 8;
constexpr unsigned kRegs = 64;
constexpr uint64_t kStepLimit = 20000000;
constexpr uint32_t kLineMask = 127;

// err_class_e
enum ErrClass : uint8_t {
  kErrRfUncorrected = 2,
  kErrSmemUncorrected = 4,
  kErrAxiRead = 8,
  kErrAxiWrite = 9,
  kErrAxiFill = 10,
  kErrMisaligned = 11,
  kErrSmemRange = 12,
  kErrInvalidOp = 13,
  kErrBarrier = 15,
  kErrLaunch = 16,
  kErrTargetUncorrected = 25,
  kErrWdataUncorrected = 27,
};

enum Opcode : uint8_t {
  kNop = 0x00,
  kAdd = 0x01,
  kSub = 0x02,
  kAnd = 0x03,
  kOr = 0x04,
  kXor = 0x05,
  kShl = 0x06,
  kShr = 0x07,
  kSra = 0x08,
  kMin = 0x09,
  kMax = 0x0a,
  kMinu = 0x0b,
  kMaxu = 0x0c,
  kSeteq = 0x0d,
  kSetne = 0x0e,
  kSetlt = 0x0f,
  kSetle = 0x10,
  kSetltu = 0x11,
  kSetleu = 0x12,
  kSel = 0x13,
  kMullo = 0x14,
  kMulhi = 0x15,
  kMulhiu = 0x16,
  kSad = 0x17,
  kAvg = 0x18,
  kMovi = 0x19,
  kS2r = 0x1a,
  kFfma = 0x20,
  kFadd = 0x21,
  kFmul = 0x22,
  kFmin = 0x23,
  kFmax = 0x24,
  kFseteq = 0x25,
  kFsetlt = 0x26,
  kFsetle = 0x27,
  kF2i = 0x28,
  kF2u = 0x29,
  kI2f = 0x2a,
  kU2f = 0x2b,
  kHfma2 = 0x30,
  kHadd2 = 0x31,
  kHmul2 = 0x32,
  kRcp = 0x40,
  kRsq = 0x41,
  kEx2 = 0x42,
  kLg2 = 0x43,
  kLdg = 0x50,
  kStg = 0x51,
  kLds = 0x52,
  kSts = 0x53,
  kShflIdx = 0x54,
  kShflUp = 0x55,
  kShflDown = 0x56,
  kShflXor = 0x57,
  kBra = 0x60,
  kBar = 0x61,
  kExit = 0x62,
};

bool known_opcode(unsigned op) {
  return op <= kS2r || (op >= kFfma && op <= kU2f) || (op >= kHfma2 && op <= kHmul2) ||
         (op >= kRcp && op <= kLg2) || (op >= kLdg && op <= kShflXor) ||
         (op >= kBra && op <= kExit);
}

struct Instr {
  bool imm_b;
  unsigned opcode, rd, ra, rb, rc;
  uint32_t imm;
};

Instr decode(uint64_t word) {
  Instr in;
  in.imm_b = (word >> 63) & 1;
  in.opcode = (word >> 56) & 0x7f;
  in.rd = (word >> 50) & 0x3f;
  in.ra = (word >> 44) & 0x3f;
  in.rb = (word >> 38) & 0x3f;
  in.rc = (word >> 32) & 0x3f;
  in.imm = uint32_t(word);
  return in;
}

bool valid_instr(const Instr& in) {
  if (!known_opcode(in.opcode)) return false;
  if (in.opcode == kBra && (in.rb >> 4) == 3) return false;
  if (in.opcode == kS2r && in.imm > 3) return false;
  return true;
}

// Register operands an instruction writes and reads (rb also as store data)
struct Uses {
  bool writes, a, b, c;
};

Uses uses_of(const Instr& in) {
  unsigned op = in.opcode;
  Uses use;
  use.writes = (op >= kAdd && op <= kS2r) || (op >= kFfma && op <= kHmul2) ||
               (op >= kRcp && op <= kLg2) || op == kLdg || op == kLds ||
               (op >= kShflIdx && op <= kShflXor);
  use.a = (op >= kAdd && op <= kAvg) || (op >= kFfma && op <= kHmul2) ||
          (op >= kRcp && op <= kShflXor) || (op == kBra && (in.rb >> 4) != 0);
  bool reads_b = !in.imm_b && ((op >= kAdd && op <= kAvg) || (op >= kFfma && op <= kFsetle) ||
                               (op >= kHfma2 && op <= kHmul2) || (op >= kShflIdx && op <= kShflXor));
  use.b = reads_b || op == kStg || op == kSts;
  use.c = op == kSel || op == kSad || op == kFfma || op == kHfma2;
  return use;
}

// Highest register an instruction reads or writes, 0 when it names none
unsigned highest_register(const Instr& in) {
  Uses use = uses_of(in);
  unsigned highest = 0;
  if (use.writes) highest = std::max(highest, in.rd);
  if (use.a) highest = std::max(highest, in.ra);
  if (use.b) highest = std::max(highest, in.rb);
  if (use.c) highest = std::max(highest, in.rc);
  return highest;
}

std::string hex32(uint32_t value) {
  static const char digits[] = "0123456789abcdef";
  std::string text(8, '0');
  for (int i = 7; i >= 0; i--, value >>= 4) text[size_t(i)] = digits[value & 15];
  return text;
}

uint32_t sad(uint32_t a, uint32_t b, uint32_t c) {
  uint32_t sum = c;
  for (int byte = 0; byte < 4; byte++) {
    int x = (a >> (8 * byte)) & 0xff, y = (b >> (8 * byte)) & 0xff;
    sum += uint32_t(x > y ? x - y : y - x);
  }
  return sum;
}

uint32_t avg(uint32_t a, uint32_t b) {
  uint32_t result = 0;
  for (int byte = 0; byte < 4; byte++) {
    uint32_t x = (a >> (8 * byte)) & 0xff, y = (b >> (8 * byte)) & 0xff;
    result |= ((x + y + 1) >> 1) << (8 * byte);
  }
  return result;
}

uint32_t alu(unsigned op, uint32_t a, uint32_t b, uint32_t c) {
  int32_t sa = int32_t(a), sb = int32_t(b);
  switch (op) {
    case kAdd: return a + b;
    case kSub: return a - b;
    case kAnd: return a & b;
    case kOr: return a | b;
    case kXor: return a ^ b;
    case kShl: return a << (b & 31);
    case kShr: return a >> (b & 31);
    case kSra: return uint32_t(sa >> (b & 31));
    case kMin: return sa < sb ? a : b;
    case kMax: return sa > sb ? a : b;
    case kMinu: return a < b ? a : b;
    case kMaxu: return a > b ? a : b;
    case kSeteq: return a == b;
    case kSetne: return a != b;
    case kSetlt: return sa < sb;
    case kSetle: return sa <= sb;
    case kSetltu: return a < b;
    case kSetleu: return a <= b;
    case kSel: return a != 0 ? b : c;
    case kMullo: return a * b;
    case kMulhi: return uint32_t(uint64_t(int64_t(sa) * int64_t(sb)) >> 32);
    case kMulhiu: return uint32_t((uint64_t(a) * uint64_t(b)) >> 32);
    case kSad: return sad(a, b, c);
    case kAvg: return avg(a, b);
    case kFfma: return fp::ffma(a, b, c);
    case kFadd: return fp::fadd(a, b);
    case kFmul: return fp::fmul(a, b);
    case kFmin: return fp::fmin(a, b);
    case kFmax: return fp::fmax(a, b);
    case kFseteq: return fp::fseteq(a, b);
    case kFsetlt: return fp::fsetlt(a, b);
    case kFsetle: return fp::fsetle(a, b);
    case kF2i: return fp::f2i(a);
    case kF2u: return fp::f2u(a);
    case kI2f: return fp::i2f(a);
    case kU2f: return fp::u2f(a);
    case kHfma2: return fp::hfma2(a, b, c);
    case kHadd2: return fp::hadd2(a, b);
    case kHmul2: return fp::hmul2(a, b);
    case kRcp: return sfu::rcp(a);
    case kRsq: return sfu::rsq(a);
    case kEx2: return sfu::ex2(a);
    case kLg2: return sfu::lg2(a);
    default: return 0;
  }
}

int popcount(uint32_t mask) { return __builtin_popcount(mask); }

enum class SplitState : uint8_t { Ready, Barrier, GangParked };

struct Split {
  uint64_t id;
  uint32_t pc;
  uint8_t mask;
  int link;  // innermost merge entry, -1 at base level
  SplitState state;
};

struct MergeEntry {
  bool valid;
  uint32_t rpc;
  uint8_t expected, arrived;
  int outer;
};

struct Warp {
  int gang;  // -1 for a lone warp
  unsigned position;
  std::vector<Split> splits;
  std::vector<MergeEntry> merges;
};

struct Gang {
  std::vector<unsigned> members;
  unsigned width;
  bool joined;
  bool has_rpc;
  uint32_t rpc;
  bool members_alone = false;  // split by a load, members issue alone until the next ordered instruction
};

struct Thread {
  std::array<uint32_t, kRegs> regs{};
  uint64_t poisoned = 0;  // registers holding a double-bit error
  uint64_t retired = 0;
  bool exited = false, halted = false;
};

// One member of an issuing group
struct Part {
  unsigned warp;
  uint64_t split_id;
};

struct Lane {
  unsigned thread;
  unsigned group_lane;
};

class CtaRun {
 public:
  CtaRun(const ModelConfig& config, Memory& memory, const std::vector<ErrorRegion>& regions,
         const std::vector<Poison>& poisons, const std::vector<LsuError>& lsu_errors, const CtaDesc& desc,
         std::string& diagnostic)
      : config_(config), memory_(memory), regions_(regions), desc_(desc),
        diagnostic_(diagnostic) {
    for (const Poison& poison : poisons)
      if (poison.cta_id == desc.cta_id) poisons_.push_back(poison);
    for (const LsuError& error : lsu_errors)
      if (error.cta_id == desc.cta_id) lsu_errors_.push_back(error);
    lsu_seen_.assign(lsu_errors_.size(), 0);
  }

  CtaResult run();

 private:
  const ModelConfig& config_;
  Memory& memory_;
  const std::vector<ErrorRegion>& regions_;
  const CtaDesc& desc_;
  std::string& diagnostic_;

  std::vector<Thread> threads_;
  std::vector<Warp> warps_;
  std::vector<Gang> gangs_;
  std::vector<uint32_t> shared_;
  std::vector<uint8_t> shared_bad_;
  std::vector<Poison> poisons_;
  std::vector<bool> armed_;
  std::vector<LsuError> lsu_errors_;
  std::vector<unsigned> lsu_seen_;  // issues of each error's instruction by its group
  uint64_t next_split_id_ = 1;
  uint64_t steps_ = 0;
  bool faulted_ = false;
  bool aborted_ = false;
  bool killed_ = false;
  bool has_error_ = false;
  ErrorRecord first_error_{};
  std::vector<ErrorRecord> halts_;
  bool group_ganged_ = false;  // the group in step() is a joined gang
  bool group_alone_ = false;   // its members issue one by one after a load split

  bool places(unsigned gang_size) const;
  uint8_t launch_reasons() const;
  void setup();
  Split* find_split(unsigned warp, uint64_t id);
  uint8_t live_mask(unsigned warp) const;
  bool member_live(unsigned warp) const { return live_mask(warp) != 0; }

  void step(std::vector<Part> parts, bool ganged);
  void advance(const std::vector<Part>& parts, uint32_t pc);
  void branch(const std::vector<Part>& parts, bool ganged, const std::vector<uint8_t>& taken,
              uint32_t target, uint32_t rpc);
  void branch_warp(unsigned warp, uint64_t split_id, uint8_t taken, uint32_t pc, uint32_t target,
                   uint32_t rpc);
  void exit_threads(const std::vector<Part>& parts, const std::vector<Lane>& lanes);
  void halt(const std::vector<Part>& parts, uint8_t cls, unsigned thread, uint32_t pc,
            uint32_t addr, uint8_t resp, bool narrow = false);
  void record(uint8_t cls, unsigned thread, uint32_t pc, uint32_t addr, uint8_t resp,
              bool narrow = false);
  ErrorRecord named(uint8_t cls, unsigned thread, uint32_t pc, uint32_t addr, uint8_t resp,
                    bool narrow) const;
  void settle(unsigned warp);
  void check_gang(int gang);
  void check_barrier();
  const ErrorRegion* region_hit(uint32_t addr, int kind) const;
  bool consume_poison(const Instr& in, const std::vector<Lane>& lanes, uint32_t pc);
  bool lsu_error(const std::vector<Lane>& lanes, uint32_t pc);
  void arm_poison(const std::vector<Lane>& lanes, uint32_t pc);
  bool run_group(int gang, unsigned warp, uint64_t split_id);

  struct LoadSplit {
    bool check = false;  // a split-check load: joined, two members with lanes, loadsplit_en
    bool split = false;
    std::vector<bool> failing;     // per part, holds a lane of a failing line
    std::vector<size_t> part_of;   // per lane
  };
  LoadSplit load_split(const std::vector<Part>& parts, bool ganged, const std::vector<Lane>& lanes,
                       const std::vector<uint32_t>& addr, const std::vector<bool>& failed);
  std::set<uint32_t> l1_lines_;
  uint64_t load_splits_ = 0;
  std::map<unsigned, std::set<uint32_t>> warp_pcs_;
};

// The split decision of a joined gang's global load with lanes in at least
// two members. A member hit when every line holding one of its lanes was
// resident in the L1 before the load, and the gang splits when at least one
// member with lanes hit and one missed.
// Residency follows this CTA's own loads and stores only, so a kernel that
// relies on it keeps its lines apart from other CTAs and within the L1's
// four ways per set.
CtaRun::LoadSplit CtaRun::load_split(const std::vector<Part>& parts, bool ganged,
                                     const std::vector<Lane>& lanes, const std::vector<uint32_t>& addr,
                                     const std::vector<bool>& failed) {
  LoadSplit split;
  split.failing.assign(parts.size(), false);
  split.part_of.assign(lanes.size(), 0);
  std::vector<bool> hit(parts.size(), true), has_lanes(parts.size(), false);
  for (size_t i = 0; i < lanes.size(); i++) {
    size_t p = 0;
    while (p + 1 < parts.size() && lanes[i].thread / kLanes != parts[p].warp) p++;
    split.part_of[i] = p;
    has_lanes[p] = true;
    if (!l1_lines_.count(addr[i] & ~kLineMask)) hit[p] = false;
    if (failed[i]) split.failing[p] = true;
  }
  unsigned members = 0;
  bool any_hit = false, any_miss = false;
  for (size_t p = 0; p < parts.size(); p++) {
    if (!has_lanes[p]) continue;
    members++;
    any_hit |= hit[p];
    any_miss |= !hit[p];
  }
  split.check = ganged && config_.loadsplit_en && members >= 2;
  if (!split.check) return split;
  split.split = any_hit && any_miss;
  load_splits_ += split.split;
  return split;
}

// Why a descriptor can never run, as the bits of a LAUNCH record's syndrome.
// Placement is judged only with a valid thread and register count, and with
// lone warps when the gang size is invalid.
uint8_t CtaRun::launch_reasons() const {
  const CtaDesc& d = desc_;
  uint8_t reasons = 0;
  if (d.threads < 1 || d.threads > 1024) reasons |= kLaunchThreads;
  if (d.regs < 1 || d.regs > kRegs) reasons |= kLaunchRegs;
  bool gang_ok = (d.gang_size == 1 || d.gang_size == 2 || d.gang_size == 4) && d.gang_size <= config_.num_slices;
  if (!gang_ok) reasons |= kLaunchGang;
  if (d.smem_bytes > 65536) reasons |= kLaunchSmem;
  if (!(reasons & (kLaunchThreads | kLaunchRegs)) && !places(gang_ok ? d.gang_size : 1)) reasons |= kLaunchFit;
  return reasons;
}

// Places the CTA in an empty core by the placement rule: a gang takes one
// slot index in every member slice, the leftover warps form the widest full
// gang that fits and then lone warps, which go to the least loaded slice
bool CtaRun::places(unsigned gang_size) const {
  const CtaDesc& d = desc_;
  unsigned warps = (d.threads + kLanes - 1) / kLanes;
  unsigned rows = (d.regs + 3) / 4;
  unsigned slices = config_.num_slices, slots = config_.warps_per_slice;
  unsigned per_slice = std::min(slots, 256u / rows);

  std::vector<std::vector<bool>> taken(slices, std::vector<bool>(slots, false));
  std::vector<unsigned> count(slices, 0);
  auto place = [&](const std::vector<unsigned>& members) {
    for (unsigned slice : members)
      if (count[slice] >= per_slice) return false;
    for (unsigned slot = 0; slot < slots; slot++) {
      bool free = std::none_of(members.begin(), members.end(), [&](unsigned slice) { return taken[slice][slot]; });
      if (!free) continue;
      for (unsigned slice : members) {
        taken[slice][slot] = true;
        count[slice]++;
      }
      return true;
    }
    return false;
  };
  auto load = [&](const std::vector<unsigned>& members) {
    unsigned most = 0;
    for (unsigned slice : members) most = std::max(most, count[slice]);
    return most;
  };

  for (unsigned w = 0; w < warps;) {
    unsigned left = warps - w;
    unsigned width = gang_size == 4 && left >= 4 ? 4 : gang_size >= 2 && left >= 2 ? 2 : 1;
    std::vector<std::vector<unsigned>> choices;
    if (width == 4) {
      choices = {{0, 1, 2, 3}};
    } else if (width == 2) {
      for (unsigned pair = 0; pair + 1 < slices; pair += 2) choices.push_back({pair, pair + 1});
    } else {
      for (unsigned slice = 0; slice < slices; slice++) choices.push_back({slice});
    }
    std::stable_sort(choices.begin(), choices.end(),
                     [&](const auto& a, const auto& b) { return load(a) < load(b); });
    bool placed = std::any_of(choices.begin(), choices.end(), place);
    if (!placed) return false;
    w += width;
  }
  return true;
}

void CtaRun::setup() {
  unsigned warp_count = (desc_.threads + kLanes - 1) / kLanes;
  threads_.assign(desc_.threads, Thread{});
  shared_.assign((desc_.smem_bytes + 3) / 4, 0);
  shared_bad_.assign(shared_.size(), 0);
  armed_.assign(poisons_.size(), false);
  for (const Poison& poison : poisons_)
    if (poison.shared && poison.smem_addr / 4 < shared_bad_.size()) shared_bad_[poison.smem_addr / 4] = 1;
  warps_.resize(warp_count);
  bool ganged = desc_.gang_size > 1;
  unsigned gang_base = 0;
  unsigned gang_width = 1;
  for (unsigned w = 0; w < warp_count; w++) {
    Warp& warp = warps_[w];

    // Leftover warps form the widest full gang that fits
    if (ganged && (w == 0 || w == gang_base + gang_width)) {
      unsigned left = warp_count - w;
      gang_base = w;
      gang_width = (desc_.gang_size == 4 && left >= 4) ? 4 : left >= 2 ? 2 : 1;
      gangs_.push_back(Gang{{}, gang_width, true, false, 0, false});
    }
    warp.gang = ganged ? int(gangs_.size()) - 1 : -1;
    warp.position = ganged ? w - gang_base : 0;
    uint8_t mask = 0;
    for (unsigned lane = 0; lane < kLanes; lane++)
      if (w * kLanes + lane < desc_.threads) mask |= uint8_t(1u << lane);
    warp.splits.push_back(Split{next_split_id_++, desc_.entry_pc, mask, -1, SplitState::Ready});
    if (ganged) gangs_.back().members.push_back(w);
  }
}

Split* CtaRun::find_split(unsigned warp, uint64_t id) {
  for (Split& split : warps_[warp].splits)
    if (split.id == id) return &split;
  return nullptr;
}

uint8_t CtaRun::live_mask(unsigned warp) const {
  uint8_t mask = 0;
  for (unsigned lane = 0; lane < kLanes; lane++) {
    unsigned t = warp * kLanes + lane;
    if (t < threads_.size() && !threads_[t].exited && !threads_[t].halted)
      mask |= uint8_t(1u << lane);
  }
  return mask;
}

// Error region lookup (kind 0 read, 1 write, 2 fetch)
const ErrorRegion* CtaRun::region_hit(uint32_t addr, int kind) const {
  for (const ErrorRegion& region : regions_) {
    bool armed = kind == 0 ? region.on_read : kind == 1 ? region.on_write : region.on_fetch;
    if (armed && addr >= region.base && uint64_t(addr) < uint64_t(region.base) + region.size)
      return &region;
  }
  return nullptr;
}

// A consumed lane with a double-bit error: the instruction has issued, writes
// nothing and leaves its destination pending, so the CTA is killed here
bool CtaRun::consume_poison(const Instr& in, const std::vector<Lane>& lanes, uint32_t pc) {
  Uses use = uses_of(in);
  uint64_t consumed = 0;
  if (use.a) consumed |= uint64_t{1} << in.ra;
  if (use.b) consumed |= uint64_t{1} << in.rb;
  if (use.c) consumed |= uint64_t{1} << in.rc;
  bool found = false;
  unsigned thread = 0;
  for (const Lane& lane : lanes) {
    if (!(threads_[lane.thread].poisoned & consumed)) continue;
    if (!found || lane.thread < thread) thread = lane.thread;
    found = true;
  }
  if (!found) return false;
  record(kErrRfUncorrected, thread, pc, 0, 0);
  killed_ = true;
  return true;
}

// A target row or write data error on this access: the CTA is killed and
// the access writes nothing. A TARGET record names no warp or PC, and a
// WDATA record names the issuing group with lane 0.
bool CtaRun::lsu_error(const std::vector<Lane>& lanes, uint32_t pc) {
  for (size_t e = 0; e < lsu_errors_.size(); e++) {
    const LsuError& error = lsu_errors_[e];
    if (error.pc != pc) continue;
    bool in_group = false;
    for (const Lane& lane : lanes) in_group |= lane.thread == error.thread;
    if (!in_group || lsu_seen_[e]++ != error.occurrence) continue;
    record(error.cls, lanes.front().thread, pc, 0, 0);
    first_error_.lane = 0;
    if (error.cls == kErrTargetUncorrected) {
      first_error_.thread = 0;
      first_error_.warp = 0;
      first_error_.pc = 0;
    }
    killed_ = true;
    return true;
  }
  return false;
}

void CtaRun::arm_poison(const std::vector<Lane>& lanes, uint32_t pc) {
  for (size_t p = 0; p < poisons_.size(); p++) {
    const Poison& poison = poisons_[p];
    if (poison.shared || armed_[p] || poison.after_pc != pc) continue;
    for (const Lane& lane : lanes) {
      if (lane.thread != poison.thread) continue;
      threads_[lane.thread].poisoned |= uint64_t{1} << poison.reg;
      armed_[p] = true;
    }
  }
}

// A joined gang's record names its member 0 and numbers the lane across the
// members, anything else the thread's own narrow warp
ErrorRecord CtaRun::named(uint8_t cls, unsigned thread, uint32_t pc, uint32_t addr, uint8_t resp,
                          bool narrow) const {
  ErrorRecord rec{cls, thread, pc, addr, resp};
  unsigned warp = thread / kLanes;
  rec.warp = warp;
  rec.lane = uint8_t(thread % kLanes);
  int gang = warp < warps_.size() ? warps_[warp].gang : -1;
  if (!narrow && group_ganged_ && !group_alone_ && gang >= 0) {
    rec.warp = gangs_[size_t(gang)].members[0];
    rec.lane = uint8_t(warps_[warp].position * kLanes + thread % kLanes);
  }
  return rec;
}

void CtaRun::record(uint8_t cls, unsigned thread, uint32_t pc, uint32_t addr, uint8_t resp, bool narrow) {
  if (has_error_) return;
  has_error_ = true;
  first_error_ = named(cls, thread, pc, addr, resp, narrow);
}

// Parking and merging until nothing changes
void CtaRun::settle(unsigned w) {
  Warp& warp = warps_[w];
  bool changed = true;
  while (changed) {
    changed = false;

    for (size_t i = 0; i < warp.splits.size(); i++) {
      Split& split = warp.splits[i];
      if (split.state != SplitState::Ready) continue;
      if (split.link >= 0 && split.pc == warp.merges[split.link].rpc) {
        warp.merges[split.link].arrived |= split.mask;
        warp.splits.erase(warp.splits.begin() + long(i));
        changed = true;
        break;
      }
      if (split.link < 0 && warp.gang >= 0) {
        const Gang& gang = gangs_[warp.gang];
        if (!gang.joined && gang.has_rpc && split.pc == gang.rpc)
          split.state = SplitState::GangParked;
      }
    }
    if (changed) continue;

    for (size_t e = 0; e < warp.merges.size(); e++) {
      MergeEntry& entry = warp.merges[e];
      if (!entry.valid || entry.arrived != entry.expected) continue;
      entry.valid = false;
      if (entry.expected != 0)
        warp.splits.push_back(
            Split{next_split_id_++, entry.rpc, entry.expected, entry.outer, SplitState::Ready});
      changed = true;
    }
  }
}

// Gang re-join
void CtaRun::check_gang(int g) {
  if (g < 0) return;
  Gang& gang = gangs_[g];
  if (gang.joined || !gang.has_rpc) return;
  bool any_live = false;
  for (unsigned w : gang.members) {
    if (!member_live(w)) continue;
    any_live = true;
    const Warp& warp = warps_[w];
    if (warp.splits.size() != 1 || warp.splits[0].state != SplitState::GangParked) return;
  }
  if (!any_live) return;
  gang.joined = true;
  gang.has_rpc = false;
  for (unsigned w : gang.members)
    for (Split& split : warps_[w].splits) split.state = SplitState::Ready;
}

void CtaRun::check_barrier() {
  unsigned live = 0, waiting = 0;
  for (const Thread& thread : threads_)
    if (!thread.exited && !thread.halted) live++;
  for (const Warp& warp : warps_)
    for (const Split& split : warp.splits)
      if (split.state == SplitState::Barrier) waiting += unsigned(popcount(split.mask));
  if (waiting == 0 || waiting != live) return;

  for (unsigned w = 0; w < warps_.size(); w++) {
    for (Split& split : warps_[w].splits) {
      if (split.state != SplitState::Barrier) continue;
      split.state = SplitState::Ready;
      split.pc += 8;
    }
    settle(w);
  }
  for (unsigned g = 0; g < gangs_.size(); g++) check_gang(int(g));
}

void CtaRun::advance(const std::vector<Part>& parts, uint32_t pc) {
  for (const Part& part : parts) {
    if (Split* split = find_split(part.warp, part.split_id)) split->pc = pc;
    settle(part.warp);
  }
  if (!parts.empty()) check_gang(warps_[parts[0].warp].gang);
}

void CtaRun::branch_warp(unsigned w, uint64_t split_id, uint8_t taken, uint32_t pc,
                         uint32_t target, uint32_t rpc) {
  Warp& warp = warps_[w];
  Split* split = find_split(w, split_id);
  if (!split) return;
  uint8_t not_taken = split->mask & uint8_t(~taken);
  if (taken == 0) {
    split->pc = pc + 8;
  } else if (not_taken == 0) {
    split->pc = target;
  } else {
    int link = -1;
    if (config_.merge_en) {
      MergeEntry entry{true, rpc, split->mask, 0, split->link};
      auto slot = std::find_if(warp.merges.begin(), warp.merges.end(),
                               [](const MergeEntry& e) { return !e.valid; });
      if (slot == warp.merges.end()) {
        warp.merges.push_back(entry);
        link = int(warp.merges.size() - 1);
      } else {
        *slot = entry;
        link = int(slot - warp.merges.begin());
      }
    }
    split->pc = target;
    split->mask = taken;
    split->link = link;
    warp.splits.push_back(Split{next_split_id_++, pc + 8, not_taken, link, SplitState::Ready});
  }
  settle(w);
}

void CtaRun::branch(const std::vector<Part>& parts, bool ganged, const std::vector<uint8_t>& taken,
                    uint32_t target, uint32_t rpc) {
  uint32_t pc = find_split(parts[0].warp, parts[0].split_id)->pc;
  if (ganged) {
    bool any_taken = false, any_not_taken = false;
    for (size_t i = 0; i < parts.size(); i++) {
      uint8_t mask = find_split(parts[i].warp, parts[i].split_id)->mask;
      any_taken |= (taken[i] != 0);
      any_not_taken |= ((mask & ~taken[i]) != 0);
    }
    if (any_taken && any_not_taken) {
      Gang& gang = gangs_[warps_[parts[0].warp].gang];
      gang.joined = false;
      gang.has_rpc = config_.merge_en;
      gang.rpc = rpc;
    }
  }
  for (size_t i = 0; i < parts.size(); i++)
    branch_warp(parts[i].warp, parts[i].split_id, taken[i], pc, target, rpc);
  for (const Part& part : parts) settle(part.warp);
  check_gang(warps_[parts[0].warp].gang);
}

void CtaRun::exit_threads(const std::vector<Part>& parts, const std::vector<Lane>& lanes) {
  for (const Lane& lane : lanes) threads_[lane.thread].exited = true;
  for (const Part& part : parts) {
    Warp& warp = warps_[part.warp];
    uint8_t live = live_mask(part.warp);
    for (Split& split : warp.splits) split.mask &= live;
    warp.splits.erase(std::remove_if(warp.splits.begin(), warp.splits.end(),
                                     [](const Split& s) { return s.mask == 0; }),
                      warp.splits.end());
    for (MergeEntry& entry : warp.merges) {
      entry.expected &= live;
      entry.arrived &= live;
    }
    settle(part.warp);
  }
  check_gang(warps_[parts[0].warp].gang);
  check_barrier();
}

void CtaRun::halt(const std::vector<Part>& parts, uint8_t cls, unsigned thread, uint32_t pc,
                  uint32_t addr, uint8_t resp, bool narrow) {
  record(cls, thread, pc, addr, resp, narrow);
  halts_.push_back(named(cls, thread, pc, addr, resp, narrow));
  faulted_ = true;
  int gang = warps_[parts[0].warp].gang;
  for (const Part& part : parts) {
    for (unsigned lane = 0; lane < kLanes; lane++) {
      unsigned t = part.warp * kLanes + lane;
      if (t < threads_.size() && !threads_[t].exited) threads_[t].halted = true;
    }
    warps_[part.warp].splits.clear();
    warps_[part.warp].merges.clear();
  }
  check_gang(gang);
  check_barrier();
}

void CtaRun::step(std::vector<Part> parts, bool ganged) {
  steps_++;
  group_ganged_ = ganged;
  group_alone_ = false;  // a fetch or decode fault re-joins a load-split gang first
  const Split& lead = *find_split(parts[0].warp, parts[0].split_id);
  uint32_t pc = lead.pc;

  // Group lanes in thread order
  std::vector<Lane> lanes;
  std::vector<uint8_t> masks;
  for (const Part& part : parts) {
    const Split& split = *find_split(part.warp, part.split_id);
    masks.push_back(split.mask);
    unsigned position = ganged ? warps_[part.warp].position : 0;
    for (unsigned lane = 0; lane < kLanes; lane++)
      if (split.mask & (1u << lane))
        lanes.push_back(Lane{part.warp * kLanes + lane, position * kLanes + lane});
  }
  unsigned first_thread = lanes.empty() ? 0 : lanes[0].thread;

  // Fetch and decode
  if (const ErrorRegion* region = region_hit(pc, 2)) {
    halt(parts, kErrAxiFill, first_thread, pc, pc, region->resp);
    return;
  }
  uint64_t word = uint64_t(memory_.read32(pc)) | (uint64_t(memory_.read32(pc + 4)) << 32);
  Instr in = decode(word);
  if (!valid_instr(in)) {
    halt(parts, kErrInvalidOp, first_thread, pc, pc, 0);
    return;
  }
  // Registers past the descriptor's count belong to another warp in the core
  unsigned highest = highest_register(in);
  if (highest >= desc_.regs) {
    diagnostic_ = "r" + std::to_string(highest) + " at pc 0x" + hex32(pc) +
                  " is above the descriptor's register count";
    aborted_ = true;
    return;
  }

  // A gang split by a load re-joins at its next ordered instruction (memory,
  // shuffle, branch, barrier or exit), and until then each member issues alone
  if (ganged) {
    Gang& gang = gangs_[size_t(warps_[parts[0].warp].gang)];
    bool ordered = (in.opcode >= kLdg && in.opcode <= kShflXor) || (in.opcode >= kBra && in.opcode <= kExit);
    if (ordered) gang.members_alone = false;
    group_alone_ = gang.members_alone;
  }

  for (const Lane& lane : lanes) threads_[lane.thread].retired++;
  if (config_.trace_pcs)
    for (const Part& part : parts) warp_pcs_[part.warp].insert(pc);
  if (consume_poison(in, lanes, pc)) return;

  // Operands
  size_t count = lanes.size();
  std::vector<uint32_t> a(count), b(count), c(count), result(count);
  for (size_t i = 0; i < count; i++) {
    const auto& regs = threads_[lanes[i].thread].regs;
    a[i] = regs[in.ra];
    b[i] = in.imm_b ? in.imm : regs[in.rb];
    c[i] = regs[in.rc];
  }
  auto write_rd = [&]() {
    for (size_t i = 0; i < count; i++) {
      threads_[lanes[i].thread].regs[in.rd] = result[i];
      threads_[lanes[i].thread].poisoned &= ~(uint64_t{1} << in.rd);
    }
  };

  switch (in.opcode) {
    case kNop:
      break;

    case kMovi:
      std::fill(result.begin(), result.end(), in.imm);
      write_rd();
      break;

    case kS2r:
      for (size_t i = 0; i < count; i++) {
        switch (in.imm) {
          case 0: result[i] = lanes[i].thread; break;
          case 1: result[i] = desc_.cta_id; break;
          case 2: result[i] = desc_.threads; break;
          default: result[i] = desc_.param_addr; break;
        }
      }
      write_rd();
      break;

    case kLdg:
    case kStg:
    case kLds:
    case kSts: {
      bool store = in.opcode == kStg || in.opcode == kSts;
      bool shared = in.opcode == kLds || in.opcode == kSts;
      std::vector<uint32_t> addr(count);
      for (size_t i = 0; i < count; i++) addr[i] = a[i] + in.imm;

      // Address check
      for (size_t i = 0; i < count; i++) {
        if (addr[i] & 3) {
          halt(parts, kErrMisaligned, lanes[i].thread, pc, addr[i], 0);
          return;
        }
        if (shared && addr[i] >= desc_.smem_bytes) {
          halt(parts, kErrSmemRange, lanes[i].thread, pc, addr[i], 0);
          return;
        }
      }

      if (!shared && lsu_error(lanes, pc)) return;

      if (shared) {
        if (store) {
          for (size_t i = 0; i < count; i++) {
            shared_[addr[i] / 4] = threads_[lanes[i].thread].regs[in.rb];
            shared_bad_[addr[i] / 4] = 0;
          }
        } else {
          for (size_t i = 0; i < count; i++) {
            if (!shared_bad_[addr[i] / 4]) continue;
            record(kErrSmemUncorrected, lanes[i].thread, pc, addr[i], 0);
            killed_ = true;
            return;
          }
          for (size_t i = 0; i < count; i++) result[i] = shared_[addr[i] / 4];
          write_rd();
        }
        break;
      }

      // A faulting store still writes the lines outside error regions, because
      // each line piece is its own AXI write.
      int fault = -1;
      const ErrorRegion* fault_region = nullptr;
      std::vector<bool> failed(count, false);
      for (size_t i = 0; i < count; i++) {
        const ErrorRegion* region = region_hit(addr[i], store ? 1 : 0);
        if (region) {
          failed[i] = true;
          if (fault < 0 || lanes[i].thread < lanes[size_t(fault)].thread) {
            fault = int(i);
            fault_region = region;
          }
          continue;
        }
        if (store)
          memory_.write32(addr[i], threads_[lanes[i].thread].regs[in.rb]);
        else
          result[i] = memory_.read32(addr[i]);
      }
      if (store) {
        for (size_t i = 0; i < count; i++) l1_lines_.erase(addr[i] & ~kLineMask);
      } else {
        LoadSplit split = load_split(parts, ganged, lanes, addr, failed);
        if (split.split) gangs_[size_t(warps_[parts[0].warp].gang)].members_alone = true;
        for (size_t i = 0; i < count; i++)
          if (!failed[i]) l1_lines_.insert(addr[i] & ~kLineMask);

        // A split-check load faults per member in precise mode, split or not:
        // members with a lane in a failed line halt, the others complete
        if (fault >= 0 && split.check && config_.precise) {
          std::vector<Part> faulting;
          for (size_t p = 0; p < parts.size(); p++)
            if (split.failing[p]) faulting.push_back(parts[p]);
          for (size_t i = 0; i < count; i++) {
            if (split.failing[split.part_of[i]]) continue;
            threads_[lanes[i].thread].regs[in.rd] = result[i];
            threads_[lanes[i].thread].poisoned &= ~(uint64_t{1} << in.rd);
          }
          size_t f = size_t(fault);
          halt(faulting, kErrAxiRead, lanes[f].thread, pc, addr[f], fault_region->resp, true);
          break;
        }
      }
      if (fault >= 0) {
        size_t f = size_t(fault);
        halt(parts, store ? kErrAxiWrite : kErrAxiRead, lanes[f].thread, pc, addr[f],
             fault_region->resp);
        return;
      }
      if (!store) write_rd();
      break;
    }

    case kShflIdx:
    case kShflUp:
    case kShflDown:
    case kShflXor: {
      unsigned group_size = ganged ? kLanes * gangs_[warps_[parts[0].warp].gang].width : kLanes;
      std::vector<int> source_of(group_size, -1);
      for (size_t i = 0; i < count; i++) source_of[lanes[i].group_lane] = int(i);
      for (size_t i = 0; i < count; i++) {
        uint64_t me = lanes[i].group_lane;
        uint64_t source;
        switch (in.opcode) {
          case kShflIdx: source = b[i]; break;
          case kShflUp: source = b[i] > me ? group_size : me - b[i]; break;
          case kShflDown: source = me + b[i]; break;
          default: source = me ^ b[i]; break;
        }
        bool inside = source < group_size && source_of[source] >= 0;
        result[i] = inside ? a[size_t(source_of[source])] : a[i];
      }
      write_rd();
      break;
    }

    case kBra: {
      unsigned condition = in.rb >> 4;
      uint32_t target = pc + 8u * uint32_t(int32_t(int16_t(in.imm >> 16)));
      uint32_t rpc = pc + 8u * uint32_t(int32_t(int16_t(in.imm & 0xffff)));
      std::vector<uint8_t> taken(parts.size(), 0);
      size_t lane_index = 0;
      for (size_t p = 0; p < parts.size(); p++) {
        for (unsigned lane = 0; lane < kLanes; lane++) {
          if (!(masks[p] & (1u << lane))) continue;
          uint32_t value = a[lane_index++];
          bool take = condition == 0 || (condition == 1 && value != 0) ||
                      (condition == 2 && value == 0);
          if (take) taken[p] |= uint8_t(1u << lane);
        }
      }
      branch(parts, ganged, taken, target, rpc);
      return;
    }

    case kBar:
      for (const Part& part : parts)
        find_split(part.warp, part.split_id)->state = SplitState::Barrier;
      check_barrier();
      return;

    case kExit:
      exit_threads(parts, lanes);
      return;

    default:
      for (size_t i = 0; i < count; i++) result[i] = alu(in.opcode, a[i], b[i], c[i]);
      write_rd();
      break;
  }

  arm_poison(lanes, pc);
  advance(parts, pc + 8);
}

// Issue group runner
bool CtaRun::run_group(int g, unsigned w, uint64_t split_id) {
  bool progressed = false;
  for (int n = 0; n < 64 && !aborted_ && !killed_; n++) {
    std::vector<Part> parts;
    if (g >= 0 && gangs_[g].joined) {
      for (unsigned member : gangs_[g].members) {
        if (!member_live(member)) continue;
        const Warp& warp = warps_[member];
        if (warp.splits.size() != 1 || warp.splits[0].state != SplitState::Ready) return progressed;
        parts.push_back(Part{member, warp.splits[0].id});
      }
      if (parts.empty()) return progressed;
    } else {
      Split* split = find_split(w, split_id);
      if (!split || split->state != SplitState::Ready) return progressed;
      if (g >= 0 && gangs_[g].joined) return progressed;
      parts.push_back(Part{w, split_id});
    }
    step(parts, g >= 0 && gangs_[g].joined);
    progressed = true;
  }
  return progressed;
}

CtaResult CtaRun::run() {
  CtaResult result{};
  result.cta_id = desc_.cta_id;
  result.status = Status::Ok;
  result.has_error = false;

  if (uint8_t reasons = launch_reasons()) {
    result.status = Status::LaunchError;
    result.has_error = true;
    result.first_error = ErrorRecord{kErrLaunch, 0, desc_.entry_pc, desc_.cta_id, 0};
    result.first_error.syndrome = reasons;
    return result;
  }
  setup();

  while (!aborted_ && !killed_) {
    if (steps_ > kStepLimit) {
      diagnostic_ = "step limit reached";
      aborted_ = true;
      break;
    }
    bool progressed = false;
    for (unsigned g = 0; g < gangs_.size(); g++)
      if (gangs_[g].joined) progressed |= run_group(int(g), gangs_[g].members[0], 0);
    for (unsigned w = 0; w < warps_.size(); w++) {
      int g = warps_[w].gang;
      if (g >= 0 && gangs_[g].joined) continue;
      std::vector<uint64_t> ids;
      for (const Split& split : warps_[w].splits) ids.push_back(split.id);
      for (uint64_t id : ids) progressed |= run_group(g, w, id);
    }
    if (killed_) break;
    if (progressed) continue;

    bool live = false;
    for (const Thread& thread : threads_) live |= !thread.exited && !thread.halted;
    if (!live) break;

    // Stuck barrier
    unsigned waiting_thread = 0;
    uint32_t barrier_pc = 0;
    bool found = false;
    for (unsigned w = 0; w < warps_.size() && !found; w++)
      for (const Split& split : warps_[w].splits)
        if (split.state == SplitState::Barrier) {
          waiting_thread = w * kLanes + unsigned(__builtin_ctz(split.mask));
          barrier_pc = split.pc;
          found = true;
          break;
        }
    record(kErrBarrier, waiting_thread, barrier_pc, 0, 0, true);
    killed_ = true;
    break;
  }

  if (aborted_)
    result.status = Status::Aborted;
  else if (killed_)
    result.status = Status::Killed;
  else if (faulted_)
    result.status = Status::Fault;
  result.has_error = has_error_;
  result.first_error = first_error_;
  result.halts = halts_;
  result.load_splits = load_splits_;
  if (config_.trace_pcs) {
    result.warp_pcs.resize((desc_.threads + kLanes - 1) / kLanes);
    for (auto& [warp, pcs] : warp_pcs_)
      if (warp < result.warp_pcs.size()) result.warp_pcs[warp] = pcs;
  }
  for (const Thread& thread : threads_) {
    result.regs.push_back(thread.regs);
    result.retired.push_back(thread.retired);
    result.halted.push_back(thread.halted ? 1 : 0);
  }
  return result;
}

}  // namespace

Model::Model(const ModelConfig& config) : config_(config) {}

Memory& Model::memory() { return memory_; }

void Model::add_error_region(const ErrorRegion& region) { regions_.push_back(region); }

void Model::add_poison(const Poison& poison) { poisons_.push_back(poison); }

void Model::add_lsu_error(const LsuError& error) { lsu_errors_.push_back(error); }

CtaResult Model::run_cta(const CtaDesc& desc) {
  fp::set_host_mode();
  diagnostic_.clear();
  CtaRun run(config_, memory_, regions_, poisons_, lsu_errors_, desc, diagnostic_);
  return run.run();
}

}  // namespace gsc
