// The testbench's own (39,32) Hsiao code, from the interface specification
#pragma once

#include <array>
#include <cstdint>

namespace gsc {

constexpr unsigned kSecdedDataBits = 32;
constexpr unsigned kSecdedCheckBits = 7;
constexpr unsigned kSecdedCodeBits = kSecdedDataBits + kSecdedCheckBits;

constexpr unsigned popcount7(unsigned value) {
  unsigned count = 0;
  for (unsigned bit = 0; bit < kSecdedCheckBits; bit++) count += (value >> bit) & 1;
  return count;
}

// Column of data bit i: the i-th seven-bit value of weight three, ascending
constexpr std::array<uint8_t, kSecdedDataBits> secded_columns() {
  std::array<uint8_t, kSecdedDataBits> columns{};
  unsigned found = 0;
  for (unsigned value = 0; value < (1u << kSecdedCheckBits) && found < kSecdedDataBits; value++)
    if (popcount7(value) == 3) columns[found++] = static_cast<uint8_t>(value);
  return columns;
}

constexpr std::array<uint8_t, kSecdedDataBits> kSecdedColumns = secded_columns();

constexpr unsigned secded_column(unsigned data_bit) { return kSecdedColumns[data_bit]; }

constexpr unsigned secded_check(uint32_t data) {
  unsigned check = 0;
  for (unsigned bit = 0; bit < kSecdedDataBits; bit++)
    if ((data >> bit) & 1) check ^= secded_column(bit);
  return check;
}

// Data in bits 31:0, check bits in bits 38:32
constexpr uint64_t secded_encode(uint32_t data) {
  return static_cast<uint64_t>(data) | (static_cast<uint64_t>(secded_check(data)) << kSecdedDataBits);
}

constexpr unsigned secded_syndrome(uint64_t code) {
  return (static_cast<unsigned>(code >> kSecdedDataBits) & 0x7fu) ^ secded_check(static_cast<uint32_t>(code));
}

// Syndrome of flipped codeword bits (0 to 38), each flipped once
constexpr unsigned secded_flip_syndrome(unsigned code_bit) {
  return code_bit < kSecdedDataBits ? secded_column(code_bit) : 1u << (code_bit - kSecdedDataBits);
}

struct SecdedResult {
  uint32_t data = 0;
  unsigned syndrome = 0;
  bool single = false;  // corrected, in a data or a check bit
  bool double_bit = false;
};

// A syndrome of weight one is a check bit, a column is a data bit, and any
// other nonzero syndrome is uncorrectable
constexpr SecdedResult secded_decode(uint64_t code) {
  SecdedResult result;
  result.data = static_cast<uint32_t>(code);
  result.syndrome = secded_syndrome(code);
  if (!result.syndrome) return result;
  if (popcount7(result.syndrome) == 1) {
    result.single = true;
    return result;
  }
  for (unsigned bit = 0; bit < kSecdedDataBits; bit++)
    if (secded_column(bit) == result.syndrome) {
      result.data ^= 1u << bit;
      result.single = true;
      return result;
    }
  result.double_bit = true;
  return result;
}

static_assert(secded_column(0) == 0x07 && secded_column(1) == 0x0b && secded_column(2) == 0x0d &&
                  secded_column(3) == 0x0e && secded_column(4) == 0x13 && secded_column(31) == 0x62,
              "columns of the interface specification");

}  // namespace gsc
