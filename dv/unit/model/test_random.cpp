#include <array>
#include <cstdint>
#include <random>
#include <string>
#include <vector>

#include "../../asm/gsc_asm.h"
#include "../../model/gsc_model.h"
#include "check.h"

using check::expect;

namespace {

constexpr uint32_t kCode = 0x4000;
constexpr unsigned kRegs = 16;

// Structured random kernels with if-else, early exits and loops with per-thread
// trip counts. Registers r1 to r7 hold data, r9 conditions, r10 to r13 loop
// counters by depth.
class Generator {
 public:
  explicit Generator(uint32_t seed) : random_(seed) {}

  std::string kernel() {
    text_ = "    s2r r1, tid\n    mullo r2, r1, 0x9e3779b9\n    xor r3, r2, r1\n";
    block(0);
    text_ += "    exit\n";
    return text_;
  }

 private:
  std::mt19937 random_;
  std::string text_;
  int labels_ = 0;

  unsigned pick(unsigned n) { return unsigned(random_() % n); }
  std::string data() { return "r" + std::to_string(1 + pick(7)); }
  std::string label() { return "L" + std::to_string(labels_++); }

  void statement_alu() {
    static const char* const ops[] = {"add", "sub", "xor", "or", "and", "mullo", "shr", "shl"};
    std::string op = ops[pick(8)];
    std::string b = pick(2) ? data() : std::to_string(pick(40));
    text_ += "    " + op + " " + data() + ", " + data() + ", " + b + "\n";
  }

  void condition() {
    text_ += "    and r9, " + data() + ", " + std::to_string(1u << pick(6)) + "\n";
  }

  void block(int depth) {
    unsigned count = 1 + pick(4);
    for (unsigned i = 0; i < count; i++) {
      unsigned kind = depth < 3 ? pick(10) : 0;
      if (kind < 5) {
        statement_alu();
      } else if (kind < 8) {
        std::string then_label = label(), join = label();
        condition();
        text_ += std::string("    ") + (pick(2) ? "bra.nz" : "bra.z") + " r9, " + then_label +
                 ", " + join + "\n";
        block(depth + 1);
        if (pick(6) == 0) text_ += "    exit\n";
        text_ += "    bra " + join + ", " + join + "\n";
        text_ += then_label + ":\n";
        block(depth + 1);
        if (pick(6) == 0) text_ += "    exit\n";
        text_ += join + ":\n";
      } else {
        std::string counter = "r" + std::to_string(10 + depth);
        std::string top = label(), after = label();
        text_ += "    and " + counter + ", " + data() + ", 3\n";
        text_ += "    add " + counter + ", " + counter + ", 1\n";
        text_ += top + ":\n";
        block(depth + 1);
        text_ += "    sub " + counter + ", " + counter + ", 1\n";
        text_ += "    bra.nz " + counter + ", " + top + ", " + after + "\n";
        text_ += after + ":\n";
      }
    }
  }
};

struct Scalar {
  std::array<uint32_t, 64> regs{};
  uint64_t retired = 0;
};

// One thread on its own, straight from the encoding
Scalar interpret(const std::vector<uint64_t>& code, uint32_t thread) {
  Scalar state;
  uint32_t pc = kCode;
  for (int steps = 0; steps < 100000; steps++) {
    uint64_t word = code[(pc - kCode) / 8];
    unsigned opcode = (word >> 56) & 0x7f;
    unsigned rd = (word >> 50) & 63, ra = (word >> 44) & 63, rb = (word >> 38) & 63;
    uint32_t imm = uint32_t(word);
    uint32_t a = state.regs[ra], b = (word >> 63) ? imm : state.regs[rb];
    state.retired++;
    pc += 8;
    switch (opcode) {
      case 0x01: state.regs[rd] = a + b; break;
      case 0x02: state.regs[rd] = a - b; break;
      case 0x03: state.regs[rd] = a & b; break;
      case 0x04: state.regs[rd] = a | b; break;
      case 0x05: state.regs[rd] = a ^ b; break;
      case 0x06: state.regs[rd] = a << (b % 32); break;
      case 0x07: state.regs[rd] = a >> (b % 32); break;
      case 0x14: state.regs[rd] = a * b; break;
      case 0x1a: state.regs[rd] = thread; break;
      case 0x60: {
        unsigned condition = rb >> 4;
        bool take = condition == 0 || (condition == 1 && a != 0) || (condition == 2 && a == 0);
        if (take) pc = pc - 8 + 8 * uint32_t(int32_t(int16_t(imm >> 16)));
        break;
      }
      case 0x62: return state;
      default: break;
    }
  }
  state.retired = ~0ull;
  return state;
}

}  // namespace

// Without shuffles or barriers every thread must end as if it ran alone,
// whatever the splits, merges and gangs did on the way
void test_random_divergence() {
  std::mt19937 random(2024);
  for (int program = 0; program < 150; program++) {
    Generator generator{uint32_t(random())};
    std::string source = generator.kernel();
    gsc::AsmResult code = gsc::assemble(source, kCode);
    expect(code.ok, "random kernel assembles: " + code.error);
    if (!code.ok) continue;

    uint32_t threads = 1 + uint32_t(random() % 64);
    std::vector<Scalar> want;
    for (uint32_t t = 0; t < threads; t++) want.push_back(interpret(code.code, t));

    const uint32_t gangs[] = {1, 2, 4};
    for (uint32_t gang : gangs) {
      for (bool merge : {true, false}) {
        gsc::ModelConfig config;
        config.merge_en = merge;
        gsc::Model model(config);
        model.memory().load64(kCode, code.code);
        gsc::CtaDesc desc;
        desc.entry_pc = kCode;
        desc.threads = threads;
        desc.regs = kRegs;
        desc.gang_size = gang;
        gsc::CtaResult result = model.run_cta(desc);
        std::string what = "random kernel " + std::to_string(program) + " gang " +
                           std::to_string(gang) + (merge ? "" : " without merge");
        expect(result.status == gsc::Status::Ok, what + ": status " + model.diagnostic());
        if (result.regs.size() != threads) continue;
        bool same = true;
        for (uint32_t t = 0; t < threads; t++) {
          same &= result.retired[t] == want[t].retired;
          for (unsigned r = 0; r < kRegs; r++) same &= result.regs[t][r] == want[t].regs[r];
        }
        expect(same, what + ": registers and retired counts match the lone-thread run");
      }
    }
  }
}
