#include <cstdint>
#include <random>
#include <string>

#include "../../asm/gsc_asm.h"
#include "check.h"

namespace {

using check::expect;
using check::hex;

// Opcodes as listed in the instruction-set document
enum class Shape { None, Unary, Binary, Ternary, Movi, S2r, Load, Store, Branch };

struct Mnemonic {
  const char* name;
  uint64_t opcode;
  Shape shape;
};

const Mnemonic kMnemonics[] = {
    {"nop", 0x00, Shape::None},       {"add", 0x01, Shape::Binary},
    {"sub", 0x02, Shape::Binary},     {"and", 0x03, Shape::Binary},
    {"or", 0x04, Shape::Binary},      {"xor", 0x05, Shape::Binary},
    {"shl", 0x06, Shape::Binary},     {"shr", 0x07, Shape::Binary},
    {"sra", 0x08, Shape::Binary},     {"min", 0x09, Shape::Binary},
    {"max", 0x0a, Shape::Binary},     {"minu", 0x0b, Shape::Binary},
    {"maxu", 0x0c, Shape::Binary},    {"seteq", 0x0d, Shape::Binary},
    {"setne", 0x0e, Shape::Binary},   {"setlt", 0x0f, Shape::Binary},
    {"setle", 0x10, Shape::Binary},   {"setltu", 0x11, Shape::Binary},
    {"setleu", 0x12, Shape::Binary},  {"sel", 0x13, Shape::Ternary},
    {"mullo", 0x14, Shape::Binary},   {"mulhi", 0x15, Shape::Binary},
    {"mulhiu", 0x16, Shape::Binary},  {"sad", 0x17, Shape::Ternary},
    {"avg", 0x18, Shape::Binary},     {"movi", 0x19, Shape::Movi},
    {"s2r", 0x1a, Shape::S2r},        {"ffma", 0x20, Shape::Ternary},
    {"fadd", 0x21, Shape::Binary},    {"fmul", 0x22, Shape::Binary},
    {"fmin", 0x23, Shape::Binary},    {"fmax", 0x24, Shape::Binary},
    {"fseteq", 0x25, Shape::Binary},  {"fsetlt", 0x26, Shape::Binary},
    {"fsetle", 0x27, Shape::Binary},  {"f2i", 0x28, Shape::Unary},
    {"f2u", 0x29, Shape::Unary},      {"i2f", 0x2a, Shape::Unary},
    {"u2f", 0x2b, Shape::Unary},      {"hfma2", 0x30, Shape::Ternary},
    {"hadd2", 0x31, Shape::Binary},   {"hmul2", 0x32, Shape::Binary},
    {"rcp", 0x40, Shape::Unary},      {"rsq", 0x41, Shape::Unary},
    {"ex2", 0x42, Shape::Unary},      {"lg2", 0x43, Shape::Unary},
    {"ldg", 0x50, Shape::Load},       {"stg", 0x51, Shape::Store},
    {"lds", 0x52, Shape::Load},       {"sts", 0x53, Shape::Store},
    {"shfl.idx", 0x54, Shape::Binary}, {"shfl.up", 0x55, Shape::Binary},
    {"shfl.down", 0x56, Shape::Binary}, {"shfl.xor", 0x57, Shape::Binary},
    {"bar", 0x61, Shape::None},       {"exit", 0x62, Shape::None},
};

struct Fields {
  uint64_t imm_b = 0, opcode = 0, rd = 0, ra = 0, rb = 0, rc = 0, imm = 0;
  uint64_t word() const {
    return imm_b * (1ull << 63) + opcode * (1ull << 56) + rd * (1ull << 50) + ra * (1ull << 44) +
           rb * (1ull << 38) + rc * (1ull << 32) + imm;
  }
};

std::string r(uint64_t index) { return "r" + std::to_string(index); }

uint64_t one(const std::string& line, uint32_t pc = 0x1000) {
  gsc::AsmResult result = gsc::assemble(line, pc);
  expect(result.ok && result.code.size() == 1, "assemble '" + line + "': " + result.error);
  return result.ok && !result.code.empty() ? result.code[0] : ~0ull;
}

void round_trip(uint64_t word, uint32_t pc, const std::string& what) {
  std::string text = gsc::disassemble(word, pc);
  gsc::AsmResult again = gsc::assemble(text, pc);
  expect(again.ok && again.code.size() == 1 && again.code[0] == word,
         "round trip of " + what + " via '" + text + "'");
}

void test_every_mnemonic(std::mt19937& random) {
  for (const Mnemonic& m : kMnemonics) {
    for (int trial = 0; trial < 20; trial++) {
      Fields f;
      f.opcode = m.opcode;
      uint64_t rd = random() % 64, ra = random() % 64, rb = random() % 64, rc = random() % 64;
      uint32_t value = uint32_t(random());
      bool use_imm = trial % 2 == 1;
      std::string b = use_imm ? std::to_string(value) : r(rb);
      std::string line = m.name;
      switch (m.shape) {
        case Shape::None:
          break;
        case Shape::Unary:
          line += " " + r(rd) + ", " + r(ra);
          f.rd = rd;
          f.ra = ra;
          break;
        case Shape::Binary:
          line += " " + r(rd) + ", " + r(ra) + ", " + b;
          f.rd = rd;
          f.ra = ra;
          if (use_imm) f.imm_b = 1, f.imm = value;
          else f.rb = rb;
          break;
        case Shape::Ternary:
          line += " " + r(rd) + ", " + r(ra) + ", " + b + ", " + r(rc);
          f.rd = rd;
          f.ra = ra;
          f.rc = rc;
          if (use_imm) f.imm_b = 1, f.imm = value;
          else f.rb = rb;
          break;
        case Shape::Movi:
          line += " " + r(rd) + ", " + hex(value);
          f.rd = rd;
          f.imm = value;
          break;
        case Shape::S2r: {
          static const char* const names[] = {"tid", "ctaid", "ntid", "param"};
          line += " " + r(rd) + ", " + names[trial % 4];
          f.rd = rd;
          f.imm = uint64_t(trial % 4);
          break;
        }
        case Shape::Load:
        case Shape::Store: {
          int32_t offset = int32_t(random() % 8192) - 4096;
          std::string address = "[" + r(ra) + (offset < 0 ? " - " : " + ") +
                                std::to_string(offset < 0 ? -offset : offset) + "]";
          if (m.shape == Shape::Load) {
            line += " " + r(rd) + ", " + address;
            f.rd = rd;
          } else {
            line += " " + address + ", " + r(rb);
            f.rb = rb;
          }
          f.ra = ra;
          f.imm = uint32_t(offset);
          break;
        }
        case Shape::Branch:
          break;
      }
      uint64_t word = one(line);
      expect(word == f.word(), "encode '" + line + "' gave " + hex(word) + ", want " + hex(f.word()));
      round_trip(word, 0x1000, line);
    }
  }
}

void test_branches() {
  // Offsets are signed instruction counts from the branch
  std::string source =
      "back:\n"
      "    nop\n"
      "    nop\n"
      "here: bra.nz r7, back, ahead   # at 0x2010\n"
      "    bra.z r63, here, here\n"
      "    bra ahead, back\n"
      "    nop\n"
      "ahead:\n"
      "    exit\n";
  gsc::AsmResult result = gsc::assemble(source, 0x2000);
  expect(result.ok && result.code.size() == 7, "branch source assembles: " + result.error);
  if (!result.ok || result.code.size() != 7) return;
  expect(result.labels["back"] == 0x2000 && result.labels["here"] == 0x2010 &&
             result.labels["ahead"] == 0x2030,
         "branch labels");

  Fields f;
  f.opcode = 0x60;
  f.ra = 7;
  f.rb = 1 << 4;
  f.imm = (uint64_t(uint16_t(-2)) << 16) | 4;
  expect(result.code[2] == f.word(), "bra.nz fields " + hex(result.code[2]));
  f.ra = 63;
  f.rb = 2 << 4;
  f.imm = (uint64_t(uint16_t(-1)) << 16) | uint16_t(-1);
  expect(result.code[3] == f.word(), "bra.z fields " + hex(result.code[3]));
  f.ra = 0;
  f.rb = 0;
  f.imm = (uint64_t(2) << 16) | uint16_t(-4);
  expect(result.code[4] == f.word(), "bra fields " + hex(result.code[4]));
  for (int i = 2; i < 5; i++) round_trip(result.code[size_t(i)], 0x2000 + 8 * uint32_t(i), "branch");

  // Reach limits
  std::string far = "    bra end, end\n";
  for (int i = 0; i < 32766; i++) far += "    nop\n";
  far += "end: exit\n";
  gsc::AsmResult ok = gsc::assemble(far, 0);
  expect(ok.ok && (ok.code[0] & 0xffff) == 32767, "branch at the +32767 limit");
  far.insert(far.find("end:"), "    nop\n");
  expect(!gsc::assemble(far, 0).ok, "branch past the limit is refused");
}

void test_raw_and_errors() {
  expect(one(".word64 0x7f00000000000000") == 0x7f00000000000000ull, ".word64");
  expect(gsc::disassemble(0x7f00000000000000ull, 0).rfind(".word64", 0) == 0,
         "invalid opcode disassembles as .word64");
  uint64_t condition3 = 0x60ull << 56 | 3ull << 42;
  expect(gsc::disassemble(condition3, 0).rfind(".word64", 0) == 0, "condition 3 as .word64");
  round_trip(condition3, 0, "branch condition 3");
  uint64_t sreg5 = 0x1aull << 56 | 5;
  round_trip(sreg5, 0, "s2r register 5");
  uint64_t unused_fields = 0x01ull << 56 | 1ull << 50 | 2ull << 44 | 3ull << 38 | 9ull << 32;
  round_trip(unused_fields, 0, "add with rc set");

  const char* const bad[] = {
      "add r1, r2",          "add r64, r1, r2",     "frob r1, r2, r3",  "ldg r1, r2",
      "bra nowhere, there",  "movi r1, 0x100000000", "stg [r1 + 4], 5", "s2r r1, clock",
      "x: nop\nx: nop",      "bra.nz r1, 0x1004, 0x1008",
  };
  for (const char* text : bad) expect(!gsc::assemble(text, 0x1000).ok, std::string("refuse '") + text + "'");

  // Comments, blank lines, a label on its own line and hex or negative immediates
  gsc::AsmResult result = gsc::assemble("# head\n\nstart:\n  ADD r1, r2, -1  # tail\n", 0);
  expect(result.ok && result.code.size() == 1 && result.code[0] == (1ull << 63 | 1ull << 56 | 1ull << 50 | 2ull << 44 | 0xffffffffull),
         "comments and negative immediate");
}

}  // namespace

void test_assembler() {
  std::mt19937 random(12345);
  test_every_mnemonic(random);
  test_branches();
  test_raw_and_errors();
}
