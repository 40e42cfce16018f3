#include "gsc_sfu.h"

#include <array>
#include <cmath>

namespace gsc {
namespace sfu {

namespace {

constexpr unsigned kSegments = 128;
constexpr uint32_t kNan = 0x7fc00000u;
constexpr uint32_t kInf = 0x7f800000u;
constexpr uint32_t kSign = 0x80000000u;

using Wide = __int128;

double function(Table table, double x) {
  switch (table) {
    case Table::Rcp: return 1.0 / x;
    case Table::Rsq: return 1.0 / std::sqrt(x);
    case Table::RsqOdd: return 1.0 / std::sqrt(2.0 * x);
    case Table::Ex2: return std::exp2(x);
    default: return std::log2(x);
  }
}

// Quadratic through the three Chebyshev nodes of the segment, by divided differences
Coefficients build(Table table, unsigned segment) {
  const double pi = 3.14159265358979323846;
  double width = 1.0 / kSegments;
  double start = (table == Table::Ex2 ? 0.0 : 1.0) + double(segment) / kSegments;
  double h[3], f[3];
  for (int k = 0; k < 3; k++) {
    h[k] = width / 2 * (1 - std::cos((2 * k + 1) * pi / 6));
    f[k] = function(table, start + h[k]);
  }
  double d01 = (f[1] - f[0]) / (h[1] - h[0]);
  double d12 = (f[2] - f[1]) / (h[2] - h[1]);
  double c2 = (d12 - d01) / (h[2] - h[0]);
  double c1 = d01 - c2 * (h[0] + h[1]);
  double c0 = f[0] - h[0] * (c1 + c2 * h[0]);
  return Coefficients{int64_t(std::llround(c0 * (1 << 28))), int64_t(std::llround(c1 * (1 << 22))),
                      int64_t(std::llround(c2 * (1 << 14)))};
}

const std::array<std::array<Coefficients, kSegments>, 5>& tables() {
  static const auto all = [] {
    std::array<std::array<Coefficients, kSegments>, 5> built{};
    for (unsigned t = 0; t < 5; t++)
      for (unsigned i = 0; i < kSegments; i++) built[t][i] = build(Table(t), i);
    return built;
  }();
  return all;
}

// y in units of 2^-28; offset in units of 2^-30
int64_t evaluate(Table table, unsigned segment, int64_t offset) {
  const Coefficients& c = tables()[unsigned(table)][segment];
  int64_t cut = offset >> 7;
  int64_t square = (cut * cut) >> 16;
  Wide sum = Wide(c.c0) * (Wide(1) << 24) + Wide(c.c1) * offset + Wide(c.c2) * square * 256;
  return int64_t(sum >> 24);
}

// Rounds magnitude * 2^scale to binary32, nearest even, with subnormals
uint32_t pack(bool sign, uint64_t magnitude, int scale) {
  using UWide = unsigned __int128;
  uint32_t sign_bit = sign ? kSign : 0;
  if (magnitude == 0) return sign_bit;
  int msb = 63;
  while (!((magnitude >> msb) & 1)) msb--;
  int exponent = msb + scale;
  if (exponent > 127) return sign_bit | kInf;

  // Quantum of the result, 2^-149 below the normal range
  int shift = exponent < -126 ? -149 - scale : msb - 23;
  if (shift > 100) return sign_bit;
  UWide quotient;
  if (shift <= 0) {
    quotient = UWide(magnitude) << -shift;
  } else {
    quotient = UWide(magnitude) >> shift;
    UWide remainder = UWide(magnitude) & ((UWide(1) << shift) - 1);
    UWide halfway = UWide(1) << (shift - 1);
    if (remainder > halfway || (remainder == halfway && (quotient & 1))) quotient++;
  }

  // Exponent field and significand add up, so a carry moves to the next binade
  int biased = exponent < -126 ? 0 : exponent + 126;
  UWide bits = (UWide(biased) << 23) + quotient;
  if (bits >= kInf) return sign_bit | kInf;
  return sign_bit | uint32_t(bits);
}

// Splits a finite nonzero value into a 23-bit fraction of m in [1, 2) and e
void normalize(uint32_t a, uint32_t& fraction, int& exponent) {
  uint32_t field = (a >> 23) & 0xff;
  fraction = a & 0x7fffff;
  if (field != 0) {
    exponent = int(field) - 127;
    return;
  }
  exponent = -126;
  while (!(fraction & 0x800000)) {
    fraction <<= 1;
    exponent--;
  }
  fraction &= 0x7fffff;
}

bool is_nan(uint32_t a) { return (a & 0x7fffffff) > kInf; }
bool is_zero(uint32_t a) { return (a & 0x7fffffff) == 0; }
bool is_inf(uint32_t a) { return (a & 0x7fffffff) == kInf; }

int64_t mantissa_function(Table table, uint32_t fraction) {
  return evaluate(table, fraction >> 16, int64_t(fraction & 0xffff) << 7);
}

}  // namespace

Coefficients coefficients(Table table, unsigned segment) {
  return tables()[unsigned(table)][segment % kSegments];
}

uint32_t rcp(uint32_t a) {
  bool sign = a & kSign;
  if (is_nan(a)) return kNan;
  if (is_zero(a)) return (sign ? kSign : 0) | kInf;
  if (is_inf(a)) return sign ? kSign : 0;
  uint32_t fraction;
  int exponent;
  normalize(a, fraction, exponent);
  int64_t y = fraction == 0 ? (int64_t(1) << 28) : mantissa_function(Table::Rcp, fraction);
  return pack(sign, uint64_t(y), -28 - exponent);
}

uint32_t rsq(uint32_t a) {
  bool sign = a & kSign;
  if (is_nan(a)) return kNan;
  if (is_zero(a)) return (sign ? kSign : 0) | kInf;
  if (sign) return kNan;
  if (is_inf(a)) return 0;
  uint32_t fraction;
  int exponent;
  normalize(a, fraction, exponent);
  bool odd = exponent & 1;
  int64_t y;
  if (fraction == 0 && !odd)
    y = int64_t(1) << 28;
  else
    y = mantissa_function(odd ? Table::RsqOdd : Table::Rsq, fraction);
  int scale = odd ? -(exponent - 1) / 2 : -exponent / 2;
  return pack(false, uint64_t(y), -28 + scale);
}

uint32_t ex2(uint32_t a) {
  bool sign = a & kSign;
  if (is_nan(a)) return kNan;
  if (is_zero(a)) return 0x3f800000u;
  uint32_t magnitude_bits = a & 0x7fffffff;
  if (magnitude_bits >= 0x44000000u) return sign ? 0 : kInf;  // 512 and above, infinity included

  // Two's-complement fixed point with 30 fraction bits, magnitude truncated
  uint32_t fraction;
  int exponent;
  normalize(a, fraction, exponent);
  uint64_t significand = uint64_t(fraction) | 0x800000;
  int shift = exponent - 23 + 30;
  uint64_t fixed = shift >= 0 ? significand << shift : (shift > -64 ? significand >> -shift : 0);
  int64_t value = sign ? -int64_t(fixed) : int64_t(fixed);
  int64_t n = value >> 30;
  int64_t r = value & ((int64_t(1) << 30) - 1);

  int64_t y = r == 0 ? (int64_t(1) << 28) : evaluate(Table::Ex2, unsigned(r >> 23), r & 0x7fffff);
  return pack(false, uint64_t(y), -28 + int(n));
}

uint32_t lg2(uint32_t a) {
  bool sign = a & kSign;
  if (is_nan(a)) return kNan;
  if (is_zero(a)) return kSign | kInf;
  if (sign) return kNan;
  if (is_inf(a)) return kInf;
  uint32_t fraction;
  int exponent;
  normalize(a, fraction, exponent);
  int64_t y = fraction == 0 ? 0 : mantissa_function(Table::Lg2, fraction);
  int64_t sum = int64_t(exponent) * (int64_t(1) << 28) + y;
  if (sum == 0) return 0;
  bool negative = sum < 0;
  return pack(negative, uint64_t(negative ? -sum : sum), -28);
}

}  // namespace sfu
}  // namespace gsc
