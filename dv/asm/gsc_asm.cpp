#include "gsc_asm.h"

#include <cctype>
#include <cstdio>
#include <sstream>

namespace gsc {

namespace {

enum class Form { None, R2, R3, R4, Movi, S2r, Load, Store, Bra };

struct OpInfo {
  const char* name;
  unsigned opcode;
  Form form;
  unsigned condition;
};

const OpInfo kOps[] = {
    {"nop", 0x00, Form::None, 0},     {"add", 0x01, Form::R3, 0},
    {"sub", 0x02, Form::R3, 0},       {"and", 0x03, Form::R3, 0},
    {"or", 0x04, Form::R3, 0},        {"xor", 0x05, Form::R3, 0},
    {"shl", 0x06, Form::R3, 0},       {"shr", 0x07, Form::R3, 0},
    {"sra", 0x08, Form::R3, 0},       {"min", 0x09, Form::R3, 0},
    {"max", 0x0a, Form::R3, 0},       {"minu", 0x0b, Form::R3, 0},
    {"maxu", 0x0c, Form::R3, 0},      {"seteq", 0x0d, Form::R3, 0},
    {"setne", 0x0e, Form::R3, 0},     {"setlt", 0x0f, Form::R3, 0},
    {"setle", 0x10, Form::R3, 0},     {"setltu", 0x11, Form::R3, 0},
    {"setleu", 0x12, Form::R3, 0},    {"sel", 0x13, Form::R4, 0},
    {"mullo", 0x14, Form::R3, 0},     {"mulhi", 0x15, Form::R3, 0},
    {"mulhiu", 0x16, Form::R3, 0},    {"sad", 0x17, Form::R4, 0},
    {"avg", 0x18, Form::R3, 0},       {"movi", 0x19, Form::Movi, 0},
    {"s2r", 0x1a, Form::S2r, 0},      {"ffma", 0x20, Form::R4, 0},
    {"fadd", 0x21, Form::R3, 0},      {"fmul", 0x22, Form::R3, 0},
    {"fmin", 0x23, Form::R3, 0},      {"fmax", 0x24, Form::R3, 0},
    {"fseteq", 0x25, Form::R3, 0},    {"fsetlt", 0x26, Form::R3, 0},
    {"fsetle", 0x27, Form::R3, 0},    {"f2i", 0x28, Form::R2, 0},
    {"f2u", 0x29, Form::R2, 0},       {"i2f", 0x2a, Form::R2, 0},
    {"u2f", 0x2b, Form::R2, 0},       {"hfma2", 0x30, Form::R4, 0},
    {"hadd2", 0x31, Form::R3, 0},     {"hmul2", 0x32, Form::R3, 0},
    {"rcp", 0x40, Form::R2, 0},       {"rsq", 0x41, Form::R2, 0},
    {"ex2", 0x42, Form::R2, 0},       {"lg2", 0x43, Form::R2, 0},
    {"ldg", 0x50, Form::Load, 0},     {"stg", 0x51, Form::Store, 0},
    {"lds", 0x52, Form::Load, 0},     {"sts", 0x53, Form::Store, 0},
    {"shfl.idx", 0x54, Form::R3, 0},  {"shfl.up", 0x55, Form::R3, 0},
    {"shfl.down", 0x56, Form::R3, 0}, {"shfl.xor", 0x57, Form::R3, 0},
    {"bra", 0x60, Form::Bra, 0},      {"bra.nz", 0x60, Form::Bra, 1},
    {"bra.z", 0x60, Form::Bra, 2},    {"bar", 0x61, Form::None, 0},
    {"exit", 0x62, Form::None, 0},
};

const char* const kSpecialRegs[] = {"tid", "ctaid", "ntid", "param"};

const OpInfo* find_op(const std::string& name) {
  for (const OpInfo& op : kOps)
    if (name == op.name) return &op;
  return nullptr;
}

const OpInfo* find_opcode(unsigned opcode, unsigned condition) {
  for (const OpInfo& op : kOps)
    if (op.opcode == opcode && op.condition == condition) return &op;
  return nullptr;
}

uint64_t encode(bool imm_b, unsigned opcode, unsigned rd, unsigned ra, unsigned rb, unsigned rc,
                uint32_t imm) {
  return (uint64_t(imm_b) << 63) | (uint64_t(opcode & 0x7f) << 56) | (uint64_t(rd & 0x3f) << 50) |
         (uint64_t(ra & 0x3f) << 44) | (uint64_t(rb & 0x3f) << 38) | (uint64_t(rc & 0x3f) << 32) |
         imm;
}

std::string trim(const std::string& text) {
  size_t begin = text.find_first_not_of(" \t\r");
  if (begin == std::string::npos) return "";
  size_t end = text.find_last_not_of(" \t\r");
  return text.substr(begin, end - begin + 1);
}

std::string lower(std::string text) {
  for (char& ch : text) ch = char(std::tolower(static_cast<unsigned char>(ch)));
  return text;
}

bool is_label_name(const std::string& text) {
  if (text.empty() || !(std::isalpha(static_cast<unsigned char>(text[0])) || text[0] == '_'))
    return false;
  for (char ch : text)
    if (!(std::isalnum(static_cast<unsigned char>(ch)) || ch == '_' || ch == '.')) return false;
  return true;
}

// Splits on commas that are outside brackets
std::vector<std::string> split_operands(const std::string& text) {
  std::vector<std::string> out;
  if (trim(text).empty()) return out;
  int depth = 0;
  std::string current;
  for (char ch : text) {
    if (ch == '[') depth++;
    if (ch == ']') depth--;
    if (ch == ',' && depth == 0) {
      out.push_back(trim(current));
      current.clear();
    } else {
      current += ch;
    }
  }
  out.push_back(trim(current));
  return out;
}

unsigned hex_digit(char ch) {
  return unsigned(std::isdigit(static_cast<unsigned char>(ch)) ? ch - '0' : ch - 'a' + 10);
}

bool parse_number(const std::string& text, int64_t& value) {
  std::string t = lower(trim(text));
  bool negative = false;
  if (!t.empty() && (t[0] == '-' || t[0] == '+')) {
    negative = t[0] == '-';
    t = trim(t.substr(1));
  }
  if (t.empty()) return false;
  uint64_t magnitude = 0;
  if (t.size() > 2 && t[0] == '0' && t[1] == 'x') {
    for (size_t i = 2; i < t.size(); i++) {
      if (!std::isxdigit(static_cast<unsigned char>(t[i]))) return false;
      magnitude = magnitude * 16 + hex_digit(t[i]);
      if (magnitude > 0xffffffffffffull) return false;
    }
  } else {
    for (char ch : t) {
      if (!std::isdigit(static_cast<unsigned char>(ch))) return false;
      magnitude = magnitude * 10 + unsigned(ch - '0');
      if (magnitude > 0xffffffffffffull) return false;
    }
  }
  value = negative ? -int64_t(magnitude) : int64_t(magnitude);
  return true;
}

class LineParser {
 public:
  LineParser(const std::map<std::string, uint32_t>& labels, uint32_t pc)
      : labels_(labels), pc_(pc) {}

  std::string error;

  bool reg(const std::string& text, unsigned& index) {
    std::string t = lower(trim(text));
    int64_t value;
    if (t.size() < 2 || t[0] != 'r' || !parse_number(t.substr(1), value) || value < 0 ||
        value > 63 || !std::isdigit(static_cast<unsigned char>(t[1]))) {
      error = "bad register '" + text + "'";
      return false;
    }
    index = unsigned(value);
    return true;
  }

  bool imm32(const std::string& text, uint32_t& value) {
    int64_t number;
    if (!parse_number(text, number) || number < -2147483648ll || number > 0xffffffffll) {
      error = "bad immediate '" + text + "'";
      return false;
    }
    value = uint32_t(number);
    return true;
  }

  // Register or immediate in the B slot
  bool source_b(const std::string& text, unsigned& rb, uint32_t& imm, bool& imm_b) {
    std::string t = lower(trim(text));
    if (!t.empty() && t[0] == 'r') {
      imm_b = false;
      return reg(t, rb);
    }
    imm_b = true;
    rb = 0;
    return imm32(t, imm);
  }

  bool address(const std::string& text, unsigned& ra, uint32_t& offset) {
    std::string t = trim(text);
    if (t.size() < 3 || t.front() != '[' || t.back() != ']') {
      error = "bad address '" + text + "'";
      return false;
    }
    t = trim(t.substr(1, t.size() - 2));
    size_t sign = t.find_first_of("+-");
    offset = 0;
    if (sign == std::string::npos) return reg(t, ra);
    if (!reg(t.substr(0, sign), ra)) return false;
    int64_t number;
    if (!parse_number(t.substr(sign + 1), number) || number < -2147483648ll ||
        number > 0xffffffffll) {
      error = "bad offset in '" + text + "'";
      return false;
    }
    offset = uint32_t(t[sign] == '-' ? -number : number);
    return true;
  }

  bool target(const std::string& text, uint32_t& field) {
    std::string t = trim(text);
    int64_t addr;
    auto found = labels_.find(t);
    if (found != labels_.end()) {
      addr = found->second;
    } else if (!parse_number(t, addr)) {
      error = "unknown label '" + t + "'";
      return false;
    }
    int64_t delta = addr - int64_t(pc_);
    if (delta % 8 != 0 || delta / 8 < -32768 || delta / 8 > 32767) {
      error = "branch target '" + t + "' out of reach";
      return false;
    }
    field = uint32_t(uint16_t(int16_t(delta / 8)));
    return true;
  }

 private:
  const std::map<std::string, uint32_t>& labels_;
  uint32_t pc_;
};

bool encode_line(const std::string& mnemonic, const std::string& rest,
                 const std::map<std::string, uint32_t>& labels, uint32_t pc, uint64_t& out,
                 std::string& error) {
  std::vector<std::string> operands = split_operands(rest);
  LineParser parser(labels, pc);

  if (mnemonic == ".word64") {
    int64_t value;
    std::string t = lower(trim(rest));
    uint64_t raw = 0;
    if (t.size() > 2 && t[0] == '0' && t[1] == 'x' && t.size() <= 18) {
      for (size_t i = 2; i < t.size(); i++) {
        if (!std::isxdigit(static_cast<unsigned char>(t[i]))) {
          error = "bad .word64 value";
          return false;
        }
        raw = raw * 16 + hex_digit(t[i]);
      }
    } else if (parse_number(t, value) && value >= 0) {
      raw = uint64_t(value);
    } else {
      error = "bad .word64 value";
      return false;
    }
    out = raw;
    return true;
  }

  const OpInfo* op = find_op(mnemonic);
  if (!op) {
    error = "unknown mnemonic '" + mnemonic + "'";
    return false;
  }

  static const size_t kOperandCount[] = {0, 2, 3, 4, 2, 2, 2, 2, 0};
  size_t expected = kOperandCount[int(op->form)];
  if (op->form == Form::Bra) expected = op->condition == 0 ? 2 : 3;
  if (operands.size() != expected) {
    error = mnemonic + " takes " + std::to_string(expected) + " operands";
    return false;
  }

  unsigned rd = 0, ra = 0, rb = 0, rc = 0;
  uint32_t imm = 0;
  bool imm_b = false;
  bool ok = true;
  switch (op->form) {
    case Form::None:
      break;
    case Form::R2:
      ok = parser.reg(operands[0], rd) && parser.reg(operands[1], ra);
      break;
    case Form::R3:
      ok = parser.reg(operands[0], rd) && parser.reg(operands[1], ra) &&
           parser.source_b(operands[2], rb, imm, imm_b);
      break;
    case Form::R4:
      ok = parser.reg(operands[0], rd) && parser.reg(operands[1], ra) &&
           parser.source_b(operands[2], rb, imm, imm_b) && parser.reg(operands[3], rc);
      break;
    case Form::Movi:
      ok = parser.reg(operands[0], rd) && parser.imm32(operands[1], imm);
      break;
    case Form::S2r: {
      ok = parser.reg(operands[0], rd);
      std::string name = lower(operands[1]);
      bool named = false;
      for (uint32_t i = 0; i < 4; i++)
        if (name == kSpecialRegs[i]) {
          imm = i;
          named = true;
        }
      if (ok && !named) ok = parser.imm32(operands[1], imm);
      break;
    }
    case Form::Load:
      ok = parser.reg(operands[0], rd) && parser.address(operands[1], ra, imm);
      break;
    case Form::Store:
      ok = parser.address(operands[0], ra, imm) && parser.reg(operands[1], rb);
      break;
    case Form::Bra: {
      size_t first = 0;
      if (op->condition != 0) {
        ok = parser.reg(operands[0], ra);
        first = 1;
      }
      uint32_t target = 0, reconv = 0;
      ok = ok && parser.target(operands[first], target) &&
           parser.target(operands[first + 1], reconv);
      imm = (target << 16) | reconv;
      rb = op->condition << 4;
      break;
    }
  }
  if (!ok) {
    error = parser.error;
    return false;
  }
  out = encode(imm_b, op->opcode, rd, ra, rb, rc, imm);
  return true;
}

struct SourceLine {
  int number;
  std::string mnemonic;
  std::string rest;
};

std::string hex(uint64_t value, int digits) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%0*llx", digits, static_cast<unsigned long long>(value));
  return buffer;
}

std::string immediate_text(uint32_t value) {
  if (value < 4096) return std::to_string(value);
  if (int32_t(value) < 0 && int32_t(value) > -4096) return std::to_string(int32_t(value));
  return hex(value, 1);
}

std::string reg_name(unsigned index) { return "r" + std::to_string(index); }

}  // namespace

AsmResult assemble(const std::string& source, uint32_t base_pc) {
  AsmResult result{true, "", {}, {}};
  std::vector<SourceLine> lines;

  // Labels and instruction lines
  std::istringstream stream(source);
  std::string text;
  int number = 0;
  uint32_t pc = base_pc;
  while (std::getline(stream, text)) {
    number++;
    size_t hash = text.find('#');
    if (hash != std::string::npos) text = text.substr(0, hash);
    text = trim(text);
    while (true) {
      size_t colon = text.find(':');
      if (colon == std::string::npos) break;
      std::string name = trim(text.substr(0, colon));
      if (!is_label_name(name)) break;
      if (result.labels.count(name)) {
        result.ok = false;
        result.error = "line " + std::to_string(number) + ": label '" + name + "' defined twice";
        return result;
      }
      result.labels[name] = pc;
      text = trim(text.substr(colon + 1));
    }
    if (text.empty()) continue;
    size_t space = text.find_first_of(" \t");
    SourceLine line{number, lower(text.substr(0, space)),
                    space == std::string::npos ? "" : text.substr(space + 1)};
    lines.push_back(line);
    pc += 8;
  }

  // Encoding
  pc = base_pc;
  for (const SourceLine& line : lines) {
    uint64_t word = 0;
    std::string error;
    if (!encode_line(line.mnemonic, line.rest, result.labels, pc, word, error)) {
      result.ok = false;
      result.error = "line " + std::to_string(line.number) + ": " + error;
      result.code.clear();
      return result;
    }
    result.code.push_back(word);
    pc += 8;
  }
  return result;
}

std::string disassemble(uint64_t instr, uint32_t pc) {
  bool imm_b = (instr >> 63) & 1;
  unsigned opcode = (instr >> 56) & 0x7f;
  unsigned rd = (instr >> 50) & 0x3f, ra = (instr >> 44) & 0x3f, rb = (instr >> 38) & 0x3f,
           rc = (instr >> 32) & 0x3f;
  uint32_t imm = uint32_t(instr);
  std::string raw = ".word64 " + hex(instr, 16);

  const OpInfo* op = find_opcode(opcode, opcode == 0x60 ? rb >> 4 : 0);
  if (!op || (op->form == Form::S2r && imm > 3)) return raw;

  std::string b = imm_b ? immediate_text(imm) : reg_name(rb);
  std::string text = op->name;
  auto address = [&](unsigned base, uint32_t offset) {
    if (offset == 0) return "[" + reg_name(base) + "]";
    if (int32_t(offset) < 0 && offset != 0x80000000u)
      return "[" + reg_name(base) + " - " + immediate_text(uint32_t(-int32_t(offset))) + "]";
    return "[" + reg_name(base) + " + " + immediate_text(offset) + "]";
  };
  switch (op->form) {
    case Form::None: break;
    case Form::R2: text += " " + reg_name(rd) + ", " + reg_name(ra); break;
    case Form::R3: text += " " + reg_name(rd) + ", " + reg_name(ra) + ", " + b; break;
    case Form::R4:
      text += " " + reg_name(rd) + ", " + reg_name(ra) + ", " + b + ", " + reg_name(rc);
      break;
    case Form::Movi: text += " " + reg_name(rd) + ", " + hex(imm, 1); break;
    case Form::S2r: text += " " + reg_name(rd) + ", " + kSpecialRegs[imm]; break;
    case Form::Load: text += " " + reg_name(rd) + ", " + address(ra, imm); break;
    case Form::Store: text += " " + address(ra, imm) + ", " + reg_name(rb); break;
    case Form::Bra: {
      uint32_t target = pc + 8u * uint32_t(int32_t(int16_t(imm >> 16)));
      uint32_t reconv = pc + 8u * uint32_t(int32_t(int16_t(imm & 0xffff)));
      if (op->condition != 0) text += " " + reg_name(ra) + ",";
      text += " " + hex(target, 1) + ", " + hex(reconv, 1);
      break;
    }
  }

  // Fall back to the raw word when ignored fields are set
  uint64_t again = 0;
  std::string error;
  size_t space = text.find(' ');
  std::string mnemonic = text.substr(0, space);
  std::string rest = space == std::string::npos ? "" : text.substr(space + 1);
  std::map<std::string, uint32_t> no_labels;
  if (!encode_line(mnemonic, rest, no_labels, pc, again, error) || again != instr)
    return raw + "  # " + text;
  return text;
}

}  // namespace gsc
