// FP32 and FP16 arithmetic of the FMA pipe, bit-exact
#pragma once

#include <cstdint>

namespace gsc {
namespace fp {

constexpr uint32_t kCanonicalNan = 0x7fc00000u;
constexpr uint16_t kCanonicalNanHalf = 0x7e00u;

// Clears flush-to-zero and denormals-are-zero and selects round to nearest
void set_host_mode();

uint32_t ffma(uint32_t a, uint32_t b, uint32_t c);
uint32_t fadd(uint32_t a, uint32_t b);
uint32_t fmul(uint32_t a, uint32_t b);
uint32_t fmin(uint32_t a, uint32_t b);
uint32_t fmax(uint32_t a, uint32_t b);
uint32_t fseteq(uint32_t a, uint32_t b);
uint32_t fsetlt(uint32_t a, uint32_t b);
uint32_t fsetle(uint32_t a, uint32_t b);
uint32_t f2i(uint32_t a);
uint32_t f2u(uint32_t a);
uint32_t i2f(uint32_t a);
uint32_t u2f(uint32_t a);

uint16_t hfma(uint16_t a, uint16_t b, uint16_t c);
uint16_t hadd(uint16_t a, uint16_t b);
uint16_t hmul(uint16_t a, uint16_t b);

uint32_t hfma2(uint32_t a, uint32_t b, uint32_t c);
uint32_t hadd2(uint32_t a, uint32_t b);
uint32_t hmul2(uint32_t a, uint32_t b);

}  // namespace fp
}  // namespace gsc
