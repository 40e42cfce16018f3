#include "gsc_fp.h"

#include <cfenv>
#include <cmath>
#include <cstring>

#if defined(__x86_64__) || defined(__i386__)
#include <xmmintrin.h>
#endif

namespace gsc {
namespace fp {

namespace {

float to_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t to_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t canonical(float value) { return std::isnan(value) ? kCanonicalNan : to_bits(value); }

bool is_nan(uint32_t bits) { return (bits & 0x7f800000u) == 0x7f800000u && (bits & 0x007fffffu); }

// Half values as exact multiples of 2^-48
using Wide = __int128;
using UWide = unsigned __int128;

struct Half {
  bool sign, nan, inf, zero;
  uint32_t mantissa;  // value = mantissa * 2^scale
  int scale;
};

Half unpack(uint16_t bits) {
  Half h{};
  h.sign = bits >> 15;
  unsigned exponent = (bits >> 10) & 0x1f;
  unsigned fraction = bits & 0x3ff;
  h.nan = exponent == 0x1f && fraction != 0;
  h.inf = exponent == 0x1f && fraction == 0;
  if (exponent == 0) {
    h.mantissa = fraction;
    h.scale = -24;
  } else {
    h.mantissa = fraction | 0x400;
    h.scale = int(exponent) - 25;
  }
  h.zero = !h.nan && !h.inf && h.mantissa == 0;
  return h;
}

uint16_t make_inf(bool sign) { return uint16_t((sign ? 0x8000 : 0) | 0x7c00); }

// Round |magnitude| * 2^-48 to binary16, nearest even
uint16_t round_half(bool sign, UWide magnitude) {
  uint16_t sign_bit = sign ? 0x8000 : 0;
  if (magnitude == 0) return sign_bit;
  int msb = 127;
  while (!((magnitude >> msb) & 1)) msb--;

  // A quantum of 2^-24 covers the subnormals and the lowest binade
  int shift = msb - 10 < 24 ? 24 : msb - 10;
  UWide quotient = magnitude >> shift;
  UWide remainder = magnitude & ((UWide(1) << shift) - 1);
  UWide halfway = UWide(1) << (shift - 1);
  if (remainder > halfway || (remainder == halfway && (quotient & 1))) quotient++;

  // Exponent field and significand add up, so a carry moves to the next binade
  UWide encoded = (UWide(shift - 24) << 10) + quotient;
  if (encoded >= 0x7c00) return make_inf(sign);
  return uint16_t(sign_bit | uint16_t(encoded));
}

Wide term(bool sign, uint32_t mantissa, int scale) {
  Wide value = Wide(mantissa) << (scale + 48);
  return sign ? -value : value;
}

Wide product(const Half& a, const Half& b) {
  Wide value = Wide(uint64_t(a.mantissa) * b.mantissa) << (a.scale + b.scale + 48);
  return (a.sign != b.sign) ? -value : value;
}

uint16_t finish(Wide sum, bool left_zero, bool left_sign, bool right_zero, bool right_sign) {
  if (sum == 0) {
    // An exact zero keeps a sign that both terms share and is +0 otherwise
    if (left_zero && right_zero && left_sign == right_sign) return left_sign ? 0x8000 : 0;
    return 0;
  }
  bool sign = sum < 0;
  return round_half(sign, static_cast<UWide>(sign ? -sum : sum));
}

}  // namespace

void set_host_mode() {
  std::fesetround(FE_TONEAREST);
#if defined(__x86_64__) || defined(__i386__)
  _mm_setcsr(_mm_getcsr() & ~0x8040u);
#endif
}

uint32_t ffma(uint32_t a, uint32_t b, uint32_t c) {
  return canonical(std::fma(to_float(a), to_float(b), to_float(c)));
}

uint32_t fadd(uint32_t a, uint32_t b) {
  return canonical(to_float(a) + to_float(b));
}

uint32_t fmul(uint32_t a, uint32_t b) {
  return canonical(to_float(a) * to_float(b));
}

uint32_t fmin(uint32_t a, uint32_t b) {
  if (is_nan(a) && is_nan(b)) return kCanonicalNan;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  float x = to_float(a), y = to_float(b);
  if (x == 0.0f && y == 0.0f) return (a & 0x80000000u) ? a : b;
  return x < y ? a : b;
}

uint32_t fmax(uint32_t a, uint32_t b) {
  if (is_nan(a) && is_nan(b)) return kCanonicalNan;
  if (is_nan(a)) return b;
  if (is_nan(b)) return a;
  float x = to_float(a), y = to_float(b);
  if (x == 0.0f && y == 0.0f) return (a & 0x80000000u) ? b : a;
  return x > y ? a : b;
}

uint32_t fseteq(uint32_t a, uint32_t b) { return to_float(a) == to_float(b); }
uint32_t fsetlt(uint32_t a, uint32_t b) { return to_float(a) < to_float(b); }
uint32_t fsetle(uint32_t a, uint32_t b) { return to_float(a) <= to_float(b); }

uint32_t f2i(uint32_t a) {
  if (is_nan(a)) return 0;
  double value = std::trunc(double(to_float(a)));
  if (value >= 2147483648.0) return 0x7fffffffu;
  if (value < -2147483648.0) return 0x80000000u;
  return uint32_t(int32_t(value));
}

uint32_t f2u(uint32_t a) {
  if (is_nan(a)) return 0;
  double value = std::trunc(double(to_float(a)));
  if (value <= 0.0) return 0;
  if (value >= 4294967296.0) return 0xffffffffu;
  return uint32_t(value);
}

uint32_t i2f(uint32_t a) {
  return to_bits(float(int32_t(a)));
}

uint32_t u2f(uint32_t a) {
  return to_bits(float(a));
}

uint16_t hfma(uint16_t a, uint16_t b, uint16_t c) {
  Half x = unpack(a), y = unpack(b), z = unpack(c);
  if (x.nan || y.nan || z.nan) return kCanonicalNanHalf;
  bool product_sign = x.sign != y.sign;
  if (x.inf || y.inf) {
    if (x.zero || y.zero) return kCanonicalNanHalf;
    if (z.inf && z.sign != product_sign) return kCanonicalNanHalf;
    return make_inf(product_sign);
  }
  if (z.inf) return c;
  bool product_zero = x.zero || y.zero;
  return finish(product(x, y) + term(z.sign, z.mantissa, z.scale), product_zero, product_sign,
                z.zero, z.sign);
}

uint16_t hadd(uint16_t a, uint16_t b) {
  Half x = unpack(a), y = unpack(b);
  if (x.nan || y.nan) return kCanonicalNanHalf;
  if (x.inf && y.inf && x.sign != y.sign) return kCanonicalNanHalf;
  if (x.inf) return a;
  if (y.inf) return b;
  return finish(term(x.sign, x.mantissa, x.scale) + term(y.sign, y.mantissa, y.scale), x.zero,
                x.sign, y.zero, y.sign);
}

uint16_t hmul(uint16_t a, uint16_t b) {
  Half x = unpack(a), y = unpack(b);
  if (x.nan || y.nan) return kCanonicalNanHalf;
  bool sign = x.sign != y.sign;
  if (x.inf || y.inf) {
    if (x.zero || y.zero) return kCanonicalNanHalf;
    return make_inf(sign);
  }
  Wide value = product(x, y);
  if (value == 0) return sign ? 0x8000 : 0;
  return round_half(sign, static_cast<UWide>(value < 0 ? -value : value));
}

uint32_t hfma2(uint32_t a, uint32_t b, uint32_t c) {
  return hfma(uint16_t(a), uint16_t(b), uint16_t(c)) |
         uint32_t(hfma(uint16_t(a >> 16), uint16_t(b >> 16), uint16_t(c >> 16))) << 16;
}

uint32_t hadd2(uint32_t a, uint32_t b) {
  return hadd(uint16_t(a), uint16_t(b)) | uint32_t(hadd(uint16_t(a >> 16), uint16_t(b >> 16)))
                                              << 16;
}

uint32_t hmul2(uint32_t a, uint32_t b) {
  return hmul(uint16_t(a), uint16_t(b)) | uint32_t(hmul(uint16_t(a >> 16), uint16_t(b >> 16)))
                                              << 16;
}

}  // namespace fp
}  // namespace gsc
