// Stimulus, host reference and scoreboard for the gsc_exec testbench
#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <map>
#include <random>
#include <string>

#include "svdpi.h"

namespace {

constexpr int kLanes = 8;
constexpr int kIntLatency = 3;
constexpr int kFmaLatency = 4;
constexpr int kSfuLatency = 6 + 3;
constexpr uint32_t kCanonicalNan = 0x7fc00000u;
constexpr uint16_t kCanonicalNanHalf = 0x7e00u;
constexpr int kMaxReports = 20;

enum Pipe { kPipeInt = 0, kPipeFma = 1, kPipeSfu = 2, kPipes = 3 };

struct Request {
  bool valid = false;
  bool wr_rd = false;
  uint32_t op = 0;
  uint32_t slot = 0;
  uint32_t cta = 0;
  uint32_t rd = 0;
  uint32_t mask = 0;
  uint32_t a[kLanes] = {};
  uint32_t b[kLanes] = {};
  uint32_t c[kLanes] = {};
};

struct Expected {
  uint64_t due = 0;
  uint32_t op = 0;
  uint32_t slot = 0;
  uint32_t cta = 0;
  uint32_t rd = 0;
  uint32_t mask = 0;
  uint32_t data[kLanes] = {};
  uint32_t a[kLanes] = {};
  uint32_t b[kLanes] = {};
  uint32_t c[kLanes] = {};
};

std::mt19937_64 rng(1);
// CTA slots come from a stream of their own, so the operand vectors of a seed
// are the same with or without them
std::mt19937 cta_rng(1);
Request current[kPipes];
std::deque<Expected> pending[kPipes];
uint32_t observed[kPipes][kLanes];
uint64_t passed = 0;
uint64_t failed = 0;
uint64_t vectors[kPipes] = {0, 0, 0};
std::map<uint32_t, uint64_t> op_vectors;
int reports = 0;

enum EdgeClass {
  kSubnormalInput,
  kInfinityInput,
  kNanInput,
  kZeroInput,
  kSubnormalResult,
  kZeroResult,
  kOverflow,
  kInvalid,
  kCancellation,
  kTie,
  kEdgeClasses
};

const char* const kEdgeNames[kEdgeClasses] = {
    "subnormal input", "infinity input", "NaN input",   "zero input", "subnormal result",
    "zero result",     "overflow",       "invalid",     "cancellation", "exact tie"};
uint64_t edge_counts[kEdgeClasses] = {};

uint32_t bits_of(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float float_of(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t random32() { return static_cast<uint32_t>(rng()); }

uint32_t pick(uint32_t range) { return static_cast<uint32_t>(rng() % range); }

// ---------------------------------------------------------------------------
// INT reference
// ---------------------------------------------------------------------------

uint32_t int_reference(uint32_t op, uint32_t a, uint32_t b, uint32_t c) {
  const int32_t sa = static_cast<int32_t>(a);
  const int32_t sb = static_cast<int32_t>(b);
  const uint32_t shift = b & 31;
  switch (op) {
    case 0x01: return a + b;
    case 0x02: return a - b;
    case 0x03: return a & b;
    case 0x04: return a | b;
    case 0x05: return a ^ b;
    case 0x06: return a << shift;
    case 0x07: return a >> shift;
    case 0x08: return static_cast<uint32_t>(sa >> shift);
    case 0x09: return static_cast<uint32_t>(sa < sb ? sa : sb);
    case 0x0a: return static_cast<uint32_t>(sa > sb ? sa : sb);
    case 0x0b: return a < b ? a : b;
    case 0x0c: return a > b ? a : b;
    case 0x0d: return a == b;
    case 0x0e: return a != b;
    case 0x0f: return sa < sb;
    case 0x10: return sa <= sb;
    case 0x11: return a < b;
    case 0x12: return a <= b;
    case 0x13: return a != 0 ? b : c;
    case 0x14: return a * b;
    case 0x15: return static_cast<uint32_t>((static_cast<int64_t>(sa) * sb) >> 32);
    case 0x16: return static_cast<uint32_t>((static_cast<uint64_t>(a) * b) >> 32);
    case 0x17: {
      uint32_t total = c;
      for (int i = 0; i < 4; ++i) {
        const int da = (a >> (8 * i)) & 0xff;
        const int db = (b >> (8 * i)) & 0xff;
        total += static_cast<uint32_t>(std::abs(da - db));
      }
      return total;
    }
    case 0x18: {
      uint32_t out = 0;
      for (int i = 0; i < 4; ++i) {
        const uint32_t da = (a >> (8 * i)) & 0xff;
        const uint32_t db = (b >> (8 * i)) & 0xff;
        out |= ((da + db + 1) >> 1) << (8 * i);
      }
      return out;
    }
    case 0x19: return b;
    case 0x1a: return a;
    default: return 0;
  }
}

// ---------------------------------------------------------------------------
// FP reference
// ---------------------------------------------------------------------------

uint32_t canonical(float value) {
  return std::isnan(value) ? kCanonicalNan : bits_of(value);
}

bool is_nan_bits(uint32_t bits) { return (bits & 0x7fffffffu) > 0x7f800000u; }

uint32_t order_key(uint32_t bits) {
  return (bits & 0x80000000u) ? ~bits : (bits | 0x80000000u);
}

uint32_t float_min_max(uint32_t a, uint32_t b, bool want_max) {
  const bool a_nan = is_nan_bits(a);
  const bool b_nan = is_nan_bits(b);
  if (a_nan && b_nan) return kCanonicalNan;
  if (a_nan) return b;
  if (b_nan) return a;
  const bool a_less = order_key(a) < order_key(b);
  return (a_less != want_max) ? a : b;
}

uint32_t float_to_signed(uint32_t bits) {
  const float value = float_of(bits);
  if (std::isnan(value)) return 0;
  const double truncated = std::trunc(static_cast<double>(value));
  if (truncated >= 2147483648.0) return 0x7fffffffu;
  if (truncated < -2147483648.0) return 0x80000000u;
  return static_cast<uint32_t>(static_cast<int32_t>(truncated));
}

uint32_t float_to_unsigned(uint32_t bits) {
  const float value = float_of(bits);
  if (std::isnan(value)) return 0;
  const double truncated = std::trunc(static_cast<double>(value));
  if (truncated >= 4294967296.0) return 0xffffffffu;
  if (truncated <= 0.0) return 0;
  return static_cast<uint32_t>(truncated);
}

double half_value(uint16_t bits) {
  const int sign = bits >> 15;
  const int field = (bits >> 10) & 0x1f;
  const int fraction = bits & 0x3ff;
  double magnitude;
  if (field == 0x1f) {
    magnitude = fraction ? NAN : INFINITY;
  } else if (field == 0) {
    magnitude = std::ldexp(static_cast<double>(fraction), -24);
  } else {
    magnitude = std::ldexp(static_cast<double>(fraction + 1024), field - 25);
  }
  return sign ? -magnitude : magnitude;
}

// Round a double to binary16, nearest even
uint16_t half_bits(double value) {
  if (std::isnan(value)) return kCanonicalNanHalf;
  const uint16_t sign = std::signbit(value) ? 0x8000 : 0;
  double magnitude = std::fabs(value);
  if (std::isinf(magnitude)) return sign | 0x7c00;
  if (magnitude == 0.0) return sign;
  int exponent;
  std::frexp(magnitude, &exponent);
  exponent -= 1;
  const int quantum = exponent < -14 ? -24 : exponent - 10;
  const double count = std::nearbyint(std::ldexp(magnitude, -quantum));
  const double rounded = std::ldexp(count, quantum);
  if (rounded >= 65536.0) return sign | 0x7c00;
  if (rounded < std::ldexp(1.0, -14)) {
    return sign | static_cast<uint16_t>(count);
  }
  std::frexp(rounded, &exponent);
  exponent -= 1;
  const uint32_t mantissa = static_cast<uint32_t>(std::ldexp(rounded, 10 - exponent)) - 1024;
  return sign | static_cast<uint16_t>(((exponent + 15) << 10) | mantissa);
}

uint16_t half_fma(uint16_t a, uint16_t b, uint16_t c) {
  const long double exact = std::fma(static_cast<long double>(half_value(a)),
                                     static_cast<long double>(half_value(b)),
                                     static_cast<long double>(half_value(c)));
  return half_bits(static_cast<double>(exact));
}

uint32_t half_pair(uint32_t op, uint32_t a, uint32_t b, uint32_t c) {
  uint32_t out = 0;
  for (int h = 0; h < 2; ++h) {
    const uint16_t ha = static_cast<uint16_t>(a >> (16 * h));
    const uint16_t hb = static_cast<uint16_t>(b >> (16 * h));
    const uint16_t hc = static_cast<uint16_t>(c >> (16 * h));
    uint16_t result;
    if (op == 0x30) {
      result = half_fma(ha, hb, hc);
    } else if (op == 0x31) {
      result = half_bits(half_value(ha) + half_value(hb));
    } else {
      result = half_bits(half_value(ha) * half_value(hb));
    }
    out |= static_cast<uint32_t>(result) << (16 * h);
  }
  return out;
}

uint32_t fma_reference(uint32_t op, uint32_t a, uint32_t b, uint32_t c) {
  const float fa = float_of(a);
  const float fb = float_of(b);
  const float fc = float_of(c);
  switch (op) {
    case 0x20: return canonical(std::fma(fa, fb, fc));
    case 0x21: return canonical(fa + fb);
    case 0x22: return canonical(fa * fb);
    case 0x23: return float_min_max(a, b, false);
    case 0x24: return float_min_max(a, b, true);
    case 0x25: return fa == fb;
    case 0x26: return fa < fb;
    case 0x27: return fa <= fb;
    case 0x28: return float_to_signed(a);
    case 0x29: return float_to_unsigned(a);
    case 0x2a: return bits_of(static_cast<float>(static_cast<int32_t>(a)));
    case 0x2b: return bits_of(static_cast<float>(a));
    case 0x30:
    case 0x31:
    case 0x32: return half_pair(op, a, b, c);
    default: return 0;
  }
}

// Exact midpoint between two floats, for values known exactly in long double
bool is_tie(long double exact) {
  const float nearest = static_cast<float>(exact);
  if (!std::isfinite(nearest) || static_cast<long double>(nearest) == exact) return false;
  const float other = std::nextafter(nearest, exact > nearest ? INFINITY : -INFINITY);
  return static_cast<long double>(nearest) + static_cast<long double>(other) == 2.0L * exact;
}

void classify(uint32_t op, uint32_t a, uint32_t b, uint32_t c, uint32_t result) {
  if (op < 0x20 || op > 0x22) return;
  const uint32_t operands[3] = {a, b, op == 0x20 ? c : 0u};
  const int count = op == 0x20 ? 3 : 2;
  int max_exponent = 0;
  for (int i = 0; i < count; ++i) {
    const uint32_t field = (operands[i] >> 23) & 0xff;
    const uint32_t fraction = operands[i] & 0x7fffff;
    if (field == 0 && fraction != 0) ++edge_counts[kSubnormalInput];
    if (field == 0xff && fraction == 0) ++edge_counts[kInfinityInput];
    if (field == 0xff && fraction != 0) ++edge_counts[kNanInput];
    if (field == 0 && fraction == 0) ++edge_counts[kZeroInput];
    if (i != 1 || op != 0x22) max_exponent = std::max(max_exponent, static_cast<int>(field));
  }
  const uint32_t field = (result >> 23) & 0xff;
  const bool inputs_finite = std::isfinite(float_of(a)) && std::isfinite(float_of(b)) &&
                             (op != 0x20 || std::isfinite(float_of(c)));
  if (field == 0 && (result & 0x7fffff) != 0) ++edge_counts[kSubnormalResult];
  if ((result & 0x7fffffff) == 0) ++edge_counts[kZeroResult];
  if (inputs_finite && (result & 0x7fffffff) == 0x7f800000) ++edge_counts[kOverflow];
  if (result == kCanonicalNan && !is_nan_bits(a) && !is_nan_bits(b) &&
      (op != 0x20 || !is_nan_bits(c))) {
    ++edge_counts[kInvalid];
  }
  if (op != 0x22 && inputs_finite && field != 0 && static_cast<int>(field) + 24 < max_exponent) {
    ++edge_counts[kCancellation];
  }
  if (inputs_finite) {
    const long double la = float_of(a);
    const long double lb = float_of(b);
    const long double lc = float_of(c);
    long double exact = 0;
    bool known = true;
    if (op == 0x22) {
      exact = la * lb;
    } else {
      const long double addend = op == 0x20 ? lc : lb;
      const long double product = op == 0x20 ? la * lb : la;
      exact = product + addend;
      known = (exact - product == addend) && (exact - addend == product);
    }
    if (known && is_tie(exact)) ++edge_counts[kTie];
  }
}

// ---------------------------------------------------------------------------
// SFU accuracy
// ---------------------------------------------------------------------------

// Error bounds of the SFU: ulp of the exact result, and for LG2 of arguments
// in [0.5, 2] an absolute error
constexpr double kSfuUlpBound[4] = {1.0, 1.0, 1.0, 1.0};
constexpr double kLg2AbsoluteBound = 0x1p-24;
const char* const kSfuNames[4] = {"RCP", "RSQ", "EX2", "LG2"};
double sfu_max_ulp[4] = {0, 0, 0, 0};
double sfu_max_absolute = 0;
uint64_t sfu_special_checks = 0;

double sfu_exact(uint32_t op, double x) {
  switch (op) {
    case 0x40: return 1.0 / x;
    case 0x41: return 1.0 / std::sqrt(x);
    case 0x42: return std::exp2(x);
    default: return std::log2(x);
  }
}

double result_value(uint32_t bits) {
  if ((bits & 0x7fffffffu) == 0x7f800000u) return std::copysign(0x1p128, float_of(bits));
  return static_cast<double>(float_of(bits));
}

double ulp_of(double value) {
  const double magnitude = std::fabs(value);
  if (magnitude < 0x1p-126) return 0x1p-149;
  int exponent;
  std::frexp(magnitude, &exponent);
  return std::ldexp(1.0, std::min(exponent - 1, 127) - 23);
}

// Bit-exact model of the SFU algorithm: 128 segments per table, quadratic
// through three Chebyshev nodes, fixed-point evaluation and rounding
constexpr int kSegments = 128;
constexpr int kTables = 5;
int64_t sfu_coefficients[kTables][kSegments][3];

double table_function(int table, double x) {
  switch (table) {
    case 0: return 1.0 / x;
    case 1: return 1.0 / std::sqrt(x);
    case 2: return 1.0 / std::sqrt(2.0 * x);
    case 3: return std::pow(2.0, x);
    default: return std::log2(x);
  }
}

int64_t scale_round(double value, int frac) {
  return static_cast<int64_t>(std::floor(value * static_cast<double>(int64_t{1} << frac) + 0.5));
}

void build_sfu_tables() {
  const double width = 1.0 / kSegments;
  const double pi = std::acos(-1.0);
  for (int table = 0; table < kTables; ++table) {
    for (int i = 0; i < kSegments; ++i) {
      const double start = (table == 3 ? 0.0 : 1.0) + i * width;
      double nodes[3];
      double values[3];
      for (int k = 0; k < 3; ++k) {
        nodes[k] = width / 2 * (1 - std::cos((2 * k + 1) * pi / 6));
        values[k] = table_function(table, start + nodes[k]);
      }
      const double first01 = (values[1] - values[0]) / (nodes[1] - nodes[0]);
      const double first12 = (values[2] - values[1]) / (nodes[2] - nodes[1]);
      const double c2 = (first12 - first01) / (nodes[2] - nodes[0]);
      const double c1 = first01 - c2 * (nodes[0] + nodes[1]);
      const double c0 = values[0] - c1 * nodes[0] - c2 * nodes[0] * nodes[0];
      sfu_coefficients[table][i][0] = scale_round(c0, 28);
      sfu_coefficients[table][i][1] = scale_round(c1, 22);
      sfu_coefficients[table][i][2] = scale_round(c2, 14);
    }
  }
}

int64_t interpolate(int table, int index, int64_t offset) {
  const int64_t* coefficient = sfu_coefficients[table][index];
  const int64_t cut = offset >> 7;
  const int64_t square = (cut * cut) >> 16;
  return (coefficient[0] * (int64_t{1} << 24) + coefficient[1] * offset + coefficient[2] * square * 256) >> 24;
}

// Round a significand with its leading one at bit 29 to binary32
uint32_t sfu_pack(bool sign, int exponent, uint64_t significand, bool sticky) {
  const uint32_t sign_bit = sign ? 0x80000000u : 0;
  if (exponent >= 255) return sign_bit | 0x7f800000u;
  uint32_t field = static_cast<uint32_t>(exponent);
  if (exponent < 1) {
    const int shift = std::min(1 - exponent, 31);
    sticky = sticky || (significand & ((uint64_t{1} << shift) - 1)) != 0;
    significand >>= shift;
    field = 0;
  }
  const bool round = (significand >> 5) & 1;
  sticky = sticky || (significand & 0x1f) != 0;
  const uint32_t mantissa = static_cast<uint32_t>(significand >> 6);
  uint32_t packed = (field << 23) | (mantissa & 0x7fffffu);
  if (round && (sticky || (mantissa & 1))) ++packed;
  return sign_bit | packed;
}

uint32_t sfu_model(uint32_t op, uint32_t a) {
  const bool sign = a >> 31;
  const uint32_t field = (a >> 23) & 0xff;
  const uint32_t fraction = a & 0x7fffff;
  const bool nan = field == 0xff && fraction != 0;
  const bool infinity = field == 0xff && fraction == 0;
  const bool zero = (a & 0x7fffffff) == 0;
  if (nan) return kCanonicalNan;

  // Normalized m = 1.f and exponent e
  int exponent = static_cast<int>(field) - 127;
  uint32_t normalized = fraction;
  if (field == 0 && !zero) {
    exponent = -126;
    while (!(normalized & 0x800000u)) {
      normalized <<= 1;
      --exponent;
    }
    normalized &= 0x7fffffu;
  }

  int table = 0;
  int index = static_cast<int>(normalized >> 16);
  int64_t offset = static_cast<int64_t>(normalized & 0xffff) << 7;
  bool exact = normalized == 0;
  int exponent_base = 127 - exponent;
  bool result_sign = false;
  switch (op) {
    case 0x40:
      if (zero) return (sign ? 0x80000000u : 0) | 0x7f800000u;
      if (infinity) return sign ? 0x80000000u : 0;
      result_sign = sign;
      break;
    case 0x41: {
      if (sign && !zero) return kCanonicalNan;
      if (zero) return (sign ? 0x80000000u : 0) | 0x7f800000u;
      if (infinity) return 0;
      const bool odd = (exponent & 1) != 0;
      table = odd ? 2 : 1;
      exact = exact && !odd;
      exponent_base = 127 - (exponent >> 1);
      break;
    }
    case 0x42: {
      const uint32_t effective = field == 0 ? 1 : field;
      if (infinity || effective >= 136) return sign ? 0 : 0x7f800000u;
      const uint64_t mantissa = (field != 0 ? 0x800000u : 0) | fraction;
      uint64_t magnitude = 0;
      if (effective >= 120) {
        magnitude = mantissa << (effective - 120);
      } else if (120 - effective < 24) {
        magnitude = mantissa >> (120 - effective);
      }
      const int64_t fixed = sign ? -static_cast<int64_t>(magnitude) : static_cast<int64_t>(magnitude);
      const int64_t fraction_bits = fixed & ((int64_t{1} << 30) - 1);
      table = 3;
      index = static_cast<int>(fraction_bits >> 23);
      offset = fraction_bits & 0x7fffff;
      exact = fraction_bits == 0;
      exponent_base = 127 + static_cast<int>(fixed >> 30);
      break;
    }
    default: {
      if (sign && !zero) return kCanonicalNan;
      if (zero) return 0xff800000u;
      if (infinity) return 0x7f800000u;
      table = 4;
      int64_t y = exact ? 0 : interpolate(table, index, offset);
      const int64_t sum = static_cast<int64_t>(exponent) * (int64_t{1} << 28) + y;
      if (sum == 0) return 0;
      const uint64_t magnitude = static_cast<uint64_t>(sum < 0 ? -sum : sum);
      int top = 63;
      while (!((magnitude >> top) & 1)) --top;
      const uint64_t significand = top >= 29 ? magnitude >> (top - 29) : magnitude << (29 - top);
      const bool sticky = top > 29 && (magnitude & ((uint64_t{1} << (top - 29)) - 1)) != 0;
      return sfu_pack(sum < 0, 127 + top - 28, significand, sticky);
    }
  }
  const int64_t y = exact ? (int64_t{1} << 28) : interpolate(table, index, offset);
  if (y >= (int64_t{1} << 28)) {
    return sfu_pack(result_sign, exponent_base, static_cast<uint64_t>(y) << 1, false);
  }
  return sfu_pack(result_sign, exponent_base - 1, static_cast<uint64_t>(y) << 2, false);
}

// Exactly known SFU results: NaN, infinities, zeros and powers of two
bool sfu_exact_case(uint32_t op, uint32_t a, uint32_t* expected) {
  const float x = float_of(a);
  const double exact = sfu_exact(op, static_cast<double>(x));
  if (std::isnan(x) || std::isnan(exact)) {
    *expected = kCanonicalNan;
    return true;
  }
  if (std::isinf(x) || x == 0.0f) {
    *expected = bits_of(static_cast<float>(exact));
    return true;
  }
  const bool power_of_two = (a & 0x7fffffu) == 0 && ((a >> 23) & 0xff) != 0;
  const bool integer = std::trunc(x) == x;
  bool known = false;
  if (op == 0x40) known = power_of_two;
  if (op == 0x41) known = power_of_two && (((a >> 23) & 0xff) % 2 == 1);
  if (op == 0x42) known = integer;
  if (op == 0x43) known = power_of_two;
  if (known) *expected = bits_of(static_cast<float>(exact));
  return known;
}

bool sfu_within_bound(uint32_t op, uint32_t a, uint32_t result) {
  if (result != sfu_model(op, a)) return false;
  uint32_t expected;
  if (sfu_exact_case(op, a, &expected)) {
    ++sfu_special_checks;
    return result == expected;
  }
  const int function = static_cast<int>(op - 0x40);
  const double x = static_cast<double>(float_of(a));
  double exact = sfu_exact(op, x);
  if (std::fabs(exact) > 0x1p128) exact = std::copysign(0x1p128, exact);
  const double error = std::fabs(result_value(result) - exact);
  if (op == 0x43 && x >= 0.5 && x <= 2.0) {
    sfu_max_absolute = std::max(sfu_max_absolute, error);
    return error <= kLg2AbsoluteBound;
  }
  const double ulps = error / ulp_of(exact);
  sfu_max_ulp[function] = std::max(sfu_max_ulp[function], ulps);
  return ulps <= kSfuUlpBound[function];
}

// ---------------------------------------------------------------------------
// Stimulus
// ---------------------------------------------------------------------------

const uint32_t kEdgeSingles[] = {
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007fffff, 0x807fffff, 0x00800000,
    0x80800000, 0x00800001, 0x3f800000, 0xbf800000, 0x3f800001, 0x3f7fffff, 0x7f7fffff,
    0xff7fffff, 0x7f800000, 0xff800000, 0x7fc00000, 0xffc00000, 0x7f800001, 0x7fbfffff,
    0x4f000000, 0xcf000000, 0x4f800000, 0x4effffff, 0xcf000001, 0x4f7fffff, 0x3f000000,
    0xbf000000, 0x33800000, 0x34000000, 0x00400000, 0x7f000000, 0x01000000, 0x0d800000,
};

const uint32_t kEdgeIntegers[] = {
    0x00000000, 0x00000001, 0xffffffff, 0x80000000, 0x7fffffff, 0x01000001, 0x01000003,
    0x02000005, 0xfefffffd, 0x00ffffff, 0x01000000, 0x80000001, 0xffff0000, 0x0000ffff,
};

const uint16_t kEdgeHalves[] = {0x0000, 0x8000, 0x0001, 0x8001, 0x03ff, 0x0400, 0x3c00,
                                0xbc00, 0x3c01, 0x7bff, 0xfbff, 0x7c00, 0xfc00, 0x7e00,
                                0x7c01, 0x7800, 0x1400, 0x0200};

uint32_t single_near(int low_exponent, int high_exponent) {
  const uint32_t field = static_cast<uint32_t>(low_exponent) +
                         pick(static_cast<uint32_t>(high_exponent - low_exponent + 1));
  return (random32() & 0x807fffffu) | (field << 23);
}

// Few significant bits, so products land on exact ties
uint32_t single_short() {
  const uint32_t keep = 1 + pick(13);
  const uint32_t fraction = random32() & (0x7fffffu & ~((1u << (23 - keep)) - 1));
  const uint32_t field = 100 + pick(55);
  return (random32() & 0x80000000u) | (field << 23) | fraction;
}

uint32_t single_operand() {
  switch (pick(10)) {
    case 0:
    case 1:
    case 2: return random32();
    case 3:
    case 4: return kEdgeSingles[pick(sizeof kEdgeSingles / 4)];
    case 5: return random32() & 0x807fffffu;
    case 6: return single_near(1, 30);
    case 7: return single_short();
    case 8: return single_near(220, 254);
    default: return single_near(115, 140);
  }
}

uint32_t half_operand() {
  if (pick(3) == 0) return kEdgeHalves[pick(sizeof kEdgeHalves / 2)];
  if (pick(3) == 0) return (random32() & 0x83ffu) | ((10 + pick(10)) << 10);
  return random32() & 0xffffu;
}

uint32_t integer_operand() {
  switch (pick(6)) {
    case 0: return kEdgeIntegers[pick(sizeof kEdgeIntegers / 4)];
    case 1: return random32() >> pick(32);
    case 2: return static_cast<uint32_t>(-static_cast<int32_t>(random32() >> pick(32)));
    default: return random32();
  }
}

uint32_t fma_op() {
  static const uint32_t ops[] = {0x20, 0x20, 0x20, 0x20, 0x20, 0x21, 0x21, 0x22, 0x22, 0x23,
                                 0x24, 0x25, 0x26, 0x27, 0x28, 0x29, 0x2a, 0x2b, 0x30, 0x30,
                                 0x31, 0x32};
  return ops[pick(sizeof ops / 4)];
}

void fill_fma_lane(Request& request, int lane) {
  const uint32_t op = request.op;
  uint32_t a;
  uint32_t b;
  uint32_t c;
  if (op >= 0x30) {
    a = half_operand() | (half_operand() << 16);
    b = half_operand() | (half_operand() << 16);
    c = half_operand() | (half_operand() << 16);
  } else if (op == 0x2a || op == 0x2b) {
    a = integer_operand();
    b = random32();
    c = random32();
  } else {
    a = single_operand();
    b = pick(8) == 0 ? a : single_operand();
    c = single_operand();
    const uint32_t style = pick(8);
    if (style == 0) {
      // Cancellation: the addend is close to minus the product
      const float product = float_of(a) * float_of(b);
      c = bits_of(-product) + static_cast<uint32_t>(static_cast<int>(pick(5)) - 2);
    } else if (style == 1 && op == 0x21) {
      // Exact tie: b is half an ulp of a
      const uint32_t field = (a >> 23) & 0xff;
      if (field > 24 && field < 255) b = (random32() & 0x80000000u) | ((field - 24) << 23);
    } else if (style == 2 && (op == 0x28 || op == 0x29)) {
      a = single_near(120, 162);
    } else if (style == 3) {
      // Invalid operations: infinity times zero, or infinities of opposite sign
      const uint32_t infinity = 0x7f800000u | (random32() & 0x80000000u);
      if (pick(2)) {
        a = infinity;
        b = random32() & 0x80000000u;
      } else {
        a = infinity;
        c = infinity ^ ((a ^ b) & 0x80000000u) ^ 0x80000000u;
        if (op == 0x21) b = a ^ 0x80000000u;
      }
    }
  }
  request.a[lane] = a;
  request.b[lane] = b;
  request.c[lane] = c;
}

// Sweep of the reduced argument through every table segment, with random
// exponents in the range where the function result is finite and nonzero
uint64_t sweep_step = 0;

uint32_t sfu_operand(uint32_t op) {
  const uint32_t fraction = static_cast<uint32_t>((sweep_step++ * 2654435761u) & 0x7fffffu);
  const uint32_t choice = pick(10);
  if (choice == 0) {
    return kEdgeSingles[pick(sizeof kEdgeSingles / 4)];
  }
  if (choice == 1) return random32();
  if (choice == 2) return random32() & 0x807fffffu;
  uint32_t field;
  uint32_t sign = 0;
  switch (op) {
    case 0x40:
      // Arguments of 2^126 and up give subnormal reciprocals
      field = pick(4) == 0 ? 250 + pick(5) : 1 + pick(254);
      sign = random32() & 0x80000000u;
      break;
    case 0x41: field = 1 + pick(254); break;
    case 0x42:
      if (pick(4) == 0) {
        // Subnormal results, arguments between -150 and -126
        const float argument = -126.0f - static_cast<float>(pick(24)) - float_of(fraction | 0x3f000000u);
        return bits_of(argument);
      }
      field = 100 + pick(35);
      sign = random32() & 0x80000000u;
      break;
    default: field = pick(3) == 0 ? 1 + pick(254) : 125 + pick(3); break;
  }
  return sign | (field << 23) | fraction;
}

uint32_t int_op() {
  if (pick(20) == 0) return 0x00;
  return 1 + pick(0x1a);
}

void fill_int_lane(Request& request, int lane) {
  request.a[lane] = pick(4) == 0 ? (pick(2) ? 0u : 0x80000000u) : integer_operand();
  request.b[lane] = pick(6) == 0 ? request.a[lane] : integer_operand();
  request.c[lane] = integer_operand();
}

void report_mismatch(int pipe, const std::string& what, const Expected* expected, int lane,
                     uint32_t got) {
  if (reports++ >= kMaxReports) return;
  if (expected && lane >= 0) {
    std::printf("MISMATCH %s pipe %d op %02x lane %d a %08x b %08x c %08x: expected %08x got %08x\n",
                what.c_str(), pipe, expected->op, lane, expected->a[lane], expected->b[lane],
                expected->c[lane], expected->data[lane], got);
  } else {
    std::printf("MISMATCH %s pipe %d\n", what.c_str(), pipe);
  }
}

}  // namespace

extern "C" {

void tb_seed(long long seed) {
  rng.seed(static_cast<uint64_t>(seed));
  cta_rng.seed(static_cast<uint32_t>(seed));
  build_sfu_tables();
}

// Build the next request of a pipe and queue its expected writeback
int tb_generate(int pipe, long long cycle, int idle) {
  Request& request = current[pipe];
  request = Request();
  request.valid = !idle && pick(100) < 85;
  request.op = pipe == kPipeInt ? int_op() : pipe == kPipeFma ? fma_op() : 0x40 + pick(4);
  request.wr_rd = request.op != 0x00 && pick(20) != 0;
  request.slot = pick(32);
  request.cta = cta_rng() % 16;
  request.rd = pick(64);
  request.mask = pick(4) == 0 ? pick(256) : 0xff;
  for (int lane = 0; lane < kLanes; ++lane) {
    if (pipe == kPipeInt) {
      fill_int_lane(request, lane);
    } else if (pipe == kPipeFma) {
      fill_fma_lane(request, lane);
    } else {
      request.a[lane] = sfu_operand(request.op);
      request.b[lane] = random32();
      request.c[lane] = random32();
    }
  }
  if (request.valid && request.wr_rd) {
    Expected expected;
    expected.due = static_cast<uint64_t>(cycle) +
                   (pipe == kPipeInt ? kIntLatency : pipe == kPipeFma ? kFmaLatency : kSfuLatency);
    expected.op = request.op;
    expected.slot = request.slot;
    expected.cta = request.cta;
    expected.rd = request.rd;
    expected.mask = request.mask;
    for (int lane = 0; lane < kLanes; ++lane) {
      expected.a[lane] = request.a[lane];
      expected.b[lane] = request.b[lane];
      expected.c[lane] = request.c[lane];
      if (pipe == kPipeInt) {
        expected.data[lane] = int_reference(request.op, request.a[lane], request.b[lane], request.c[lane]);
      } else if (pipe == kPipeFma) {
        expected.data[lane] = fma_reference(request.op, request.a[lane], request.b[lane], request.c[lane]);
      } else {
        expected.data[lane] = sfu_model(request.op, request.a[lane]);
      }
    }
    pending[pipe].push_back(expected);
  }
  return static_cast<int>(request.valid) | (static_cast<int>(request.wr_rd) << 1) |
         static_cast<int>(request.op << 2) | static_cast<int>(request.slot << 9) |
         static_cast<int>(request.rd << 14) | static_cast<int>(request.mask << 20) |
         static_cast<int>(request.cta << 28);
}

int tb_operand(int pipe, int lane, int which) {
  const Request& request = current[pipe];
  const uint32_t value = which == 0 ? request.a[lane] : which == 1 ? request.b[lane] : request.c[lane];
  return static_cast<int>(value);
}

void tb_observe(int pipe, int lane, int data) { observed[pipe][lane] = static_cast<uint32_t>(data); }

// Compare the writeback of a pipe in this cycle with the queue
void tb_check(int pipe, long long cycle, int valid, int slot, int cta, int rd, int mask, int sb_clear) {
  const bool due = !pending[pipe].empty() && pending[pipe].front().due == static_cast<uint64_t>(cycle);
  if (!due) {
    if (valid) {
      ++failed;
      report_mismatch(pipe, "unexpected writeback", nullptr, -1, 0);
    }
    return;
  }
  const Expected expected = pending[pipe].front();
  pending[pipe].pop_front();
  if (!valid || !sb_clear || static_cast<uint32_t>(slot) != expected.slot ||
      static_cast<uint32_t>(cta) != expected.cta || static_cast<uint32_t>(rd) != expected.rd || static_cast<uint32_t>(mask) != expected.mask) {
    ++failed;
    report_mismatch(pipe, "missing or wrong writeback tag", nullptr, -1, 0);
    return;
  }
  for (int lane = 0; lane < kLanes; ++lane) {
    ++vectors[pipe];
    ++op_vectors[expected.op];
    if (pipe == kPipeFma) {
      classify(expected.op, expected.a[lane], expected.b[lane], expected.c[lane], expected.data[lane]);
    }
    const bool good = pipe == kPipeSfu
                          ? sfu_within_bound(expected.op, expected.a[lane], observed[pipe][lane])
                          : observed[pipe][lane] == expected.data[lane];
    if (good) {
      ++passed;
    } else {
      ++failed;
      report_mismatch(pipe, "data", &expected, lane, observed[pipe][lane]);
    }
  }
}

int tb_outstanding() {
  return static_cast<int>(pending[0].size() + pending[1].size() + pending[2].size());
}

void tb_flush() {
  for (auto& queue : pending) queue.clear();
}

long long tb_vectors(int pipe) { return static_cast<long long>(vectors[pipe]); }

void tb_summary(int extra_failures) {
  failed += static_cast<uint64_t>(extra_failures);
  std::printf("INT vectors %llu, FMA vectors %llu, SFU vectors %llu\n",
              static_cast<unsigned long long>(vectors[0]), static_cast<unsigned long long>(vectors[1]),
              static_cast<unsigned long long>(vectors[2]));
  for (int i = 0; i < 4; ++i) {
    std::printf("  SFU %s max error %.3f ulp (bound %.1f)\n", kSfuNames[i], sfu_max_ulp[i], kSfuUlpBound[i]);
  }
  std::printf("  SFU LG2 on [0.5, 2] max absolute error 2^%.2f (bound 2^-24)\n",
              std::log2(std::max(sfu_max_absolute, 0x1p-60)));
  std::printf("  SFU exactly known results checked %llu\n",
              static_cast<unsigned long long>(sfu_special_checks));
  for (const auto& entry : op_vectors) {
    std::printf("  op %02x: %llu\n", entry.first, static_cast<unsigned long long>(entry.second));
  }
  for (int i = 0; i < kEdgeClasses; ++i) {
    std::printf("  FP32 %s: %llu\n", kEdgeNames[i], static_cast<unsigned long long>(edge_counts[i]));
  }
  std::printf("%llu passed, %llu failed\n", static_cast<unsigned long long>(passed),
              static_cast<unsigned long long>(failed));
  std::fflush(stdout);
  if (failed != 0 || passed == 0) std::exit(1);
}

}  // extern "C"
