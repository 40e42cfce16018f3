#include <algorithm>
#include <array>
#include <cmath>
#include <cstdint>
#include <cstring>
#include <functional>
#include <random>
#include <set>
#include <string>
#include <vector>

#include "../../asm/gsc_asm.h"
#include "../../model/gsc_model.h"
#include "check.h"

namespace {

using check::expect;
using check::hex;

constexpr uint32_t kCode = 0x1000;
constexpr uint32_t kData = 0x100000;

struct Kernel {
  gsc::Model model;
  gsc::CtaResult result;
  explicit Kernel(const gsc::ModelConfig& config = {}) : model(config), result{} {}
};

gsc::CtaDesc desc(uint32_t threads, uint32_t gang = 1, uint32_t smem = 0) {
  gsc::CtaDesc d;
  d.entry_pc = kCode;
  d.threads = threads;
  d.regs = 64;
  d.gang_size = gang;
  d.smem_bytes = smem;
  d.param_addr = kData;
  d.cta_id = 3;
  return d;
}

void run(Kernel& kernel, const std::string& source, const gsc::CtaDesc& d) {
  gsc::AsmResult code = gsc::assemble(source, kCode);
  expect(code.ok, "kernel assembles: " + code.error);
  kernel.model.memory().load64(kCode, code.code);
  kernel.result = kernel.model.run_cta(d);
}

uint32_t f2b(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

float b2f(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

// Integer ops against plain C++
void test_int_ops() {
  const char* source =
      "    s2r r1, tid\n"
      "    shl r2, r1, 2\n"
      "    s2r r3, param\n"
      "    add r2, r2, r3\n"
      "    ldg r4, [r2]\n"
      "    ldg r5, [r2 + 0x1000]\n"
      "    ldg r6, [r2 + 0x2000]\n"
      "    add r10, r4, r5\n    sub r11, r4, r5\n    and r12, r4, r5\n    or r13, r4, r5\n"
      "    xor r14, r4, r5\n    shl r15, r4, r5\n    shr r16, r4, r5\n    sra r17, r4, r5\n"
      "    min r18, r4, r5\n    max r19, r4, r5\n    minu r20, r4, r5\n    maxu r21, r4, r5\n"
      "    seteq r22, r4, r5\n    setne r23, r4, r5\n    setlt r24, r4, r5\n"
      "    setle r25, r4, r5\n    setltu r26, r4, r5\n    setleu r27, r4, r5\n"
      "    sel r28, r4, r5, r6\n    mullo r29, r4, r5\n    mulhi r30, r4, r5\n"
      "    mulhiu r31, r4, r5\n    sad r32, r4, r5, r6\n    avg r33, r4, r5\n"
      "    movi r34, 0xcafef00d\n    s2r r35, ctaid\n    s2r r36, ntid\n"
      "    add r37, r4, -100\n    shl r38, r4, 36\n"
      "    exit\n";
  const uint32_t threads = 200;
  Kernel kernel;
  std::mt19937 random(7);
  const uint32_t edges[] = {0, 1, 0x7fffffff, 0x80000000, 0xffffffff, 0x80, 0xff00ff00, 31, 32};
  std::vector<uint32_t> a(threads), b(threads), c(threads);
  for (uint32_t t = 0; t < threads; t++) {
    a[t] = t < 81 ? edges[t % 9] : uint32_t(random());
    b[t] = t < 81 ? edges[t / 9] : (t % 3 ? uint32_t(random()) : a[t]);
    c[t] = uint32_t(random());
  }
  kernel.model.memory().load(kData, a);
  kernel.model.memory().load(kData + 0x1000, b);
  kernel.model.memory().load(kData + 0x2000, c);
  run(kernel, source, desc(threads));
  expect(kernel.result.status == gsc::Status::Ok, "int ops complete");
  if (kernel.result.regs.size() != threads) return;

  for (uint32_t t = 0; t < threads; t++) {
    uint32_t x = a[t], y = b[t], z = c[t];
    int64_t sx = int32_t(x), sy = int32_t(y);
    uint32_t sad = z;
    uint32_t avg = 0;
    for (int k = 0; k < 4; k++) {
      int p = (x >> (8 * k)) & 255, q = (y >> (8 * k)) & 255;
      sad += uint32_t(std::abs(p - q));
      avg |= uint32_t((p + q + 1) / 2) << (8 * k);
    }
    const uint32_t want[] = {
        x + y, x - y, x & y, x | y, x ^ y, x << (y % 32), x >> (y % 32),
        uint32_t(int32_t(x) >> (y % 32)), uint32_t(std::min(sx, sy)), uint32_t(std::max(sx, sy)),
        std::min(x, y), std::max(x, y), x == y, x != y, sx < sy, sx <= sy, x < y, x <= y,
        x ? y : z, uint32_t(uint64_t(x) * y), uint32_t(uint64_t(sx * sy) >> 32),
        uint32_t((uint64_t(x) * y) >> 32), sad, avg, 0xcafef00d, 3, threads, x - 100, x << 4};
    for (unsigned k = 0; k < sizeof want / sizeof want[0]; k++) {
      uint32_t got = kernel.result.regs[t][10 + k];
      expect(got == want[k], "int op r" + std::to_string(10 + k) + " thread " + std::to_string(t) +
                                 " got " + hex(got) + " want " + hex(want[k]));
    }
    expect(kernel.result.retired[t] == 37, "int kernel retired count");
  }
}

// Nearest binary16 to an exact double with ties to even, where 0x7c00 stands for 65536
uint16_t nearest_half(double value) {
  static std::vector<double> magnitudes;
  if (magnitudes.empty())
    for (unsigned bits = 0; bits <= 0x7c00; bits++) {
      unsigned exponent = bits >> 10, fraction = bits & 0x3ff;
      magnitudes.push_back(exponent == 0 ? std::ldexp(fraction, -24)
                                         : std::ldexp(1024 + fraction, int(exponent) - 25));
    }
  bool sign = std::signbit(value);
  double m = std::fabs(value);
  if (m >= 65536.0) return uint16_t((sign ? 0x8000 : 0) | 0x7c00);
  auto above = std::lower_bound(magnitudes.begin(), magnitudes.end(), m);
  unsigned high = unsigned(above - magnitudes.begin());
  unsigned pick = high;
  if (high > 0 && magnitudes[high] != m) {
    double down = m - magnitudes[high - 1], up = magnitudes[high] - m;
    pick = (down < up || (down == up && ((high - 1) & 1) == 0)) ? high - 1 : high;
  }
  return uint16_t((sign ? 0x8000 : 0) | pick);
}

double half_value(uint16_t bits) {
  unsigned exponent = (bits >> 10) & 0x1f, fraction = bits & 0x3ff;
  double m = exponent == 0 ? std::ldexp(fraction, -24) : std::ldexp(1024 + fraction, int(exponent) - 25);
  return (bits & 0x8000) ? -m : m;
}

uint16_t random_half(std::mt19937& random, unsigned low_exponent, unsigned high_exponent) {
  unsigned exponent = low_exponent + random() % (high_exponent - low_exponent + 1);
  return uint16_t((random() & 1) << 15 | exponent << 10 | (random() & 0x3ff));
}

// FP16x2 against exact double arithmetic and an independent nearest search
void test_fp16() {
  const char* source =
      "    s2r r1, tid\n    shl r2, r1, 2\n    s2r r3, param\n    add r2, r2, r3\n"
      "    ldg r4, [r2]\n    ldg r5, [r2 + 0x1000]\n    ldg r6, [r2 + 0x2000]\n"
      "    hadd2 r10, r4, r5\n    hmul2 r11, r4, r5\n    hfma2 r12, r4, r5, r6\n"
      "    exit\n";
  const uint32_t threads = 1024;
  Kernel kernel;
  std::mt19937 random(99);
  std::vector<uint32_t> a(threads), b(threads), c(threads);
  for (uint32_t t = 0; t < threads; t++) {
    bool wide = t % 2 == 0;
    auto pick = [&](void) -> uint32_t {
      return wide ? random_half(random, 0, 30) : random_half(random, 10, 20);
    };
    a[t] = pick() | pick() << 16;
    b[t] = pick() | pick() << 16;
    c[t] = pick() | pick() << 16;
  }
  kernel.model.memory().load(kData, a);
  kernel.model.memory().load(kData + 0x1000, b);
  kernel.model.memory().load(kData + 0x2000, c);
  gsc::CtaDesc d = desc(threads);
  d.regs = 16;
  run(kernel, source, d);
  expect(kernel.result.status == gsc::Status::Ok, "fp16 kernel completes");
  if (kernel.result.regs.size() != threads) return;

  for (uint32_t t = 0; t < threads; t++) {
    for (int half = 0; half < 2; half++) {
      uint16_t x = uint16_t(a[t] >> (16 * half)), y = uint16_t(b[t] >> (16 * half)),
               z = uint16_t(c[t] >> (16 * half));
      double sum = half_value(x) + half_value(y);
      double product = half_value(x) * half_value(y);
      uint16_t want_add = sum == 0 ? uint16_t((x & y) & 0x8000) : nearest_half(sum);
      uint16_t want_mul = nearest_half(product);
      if (product == 0) want_mul = uint16_t((x ^ y) & 0x8000);
      uint16_t got_add = uint16_t(kernel.result.regs[t][10] >> (16 * half));
      uint16_t got_mul = uint16_t(kernel.result.regs[t][11] >> (16 * half));
      expect(got_add == want_add, "hadd2 " + hex(x) + " + " + hex(y) + " got " + hex(got_add) + " want " + hex(want_add));
      expect(got_mul == want_mul, "hmul2 " + hex(x) + " * " + hex(y) + " got " + hex(got_mul) + " want " + hex(want_mul));
      if (t % 2 == 1) {
        // Exponents 10 to 20 keep a * b + c exact in a double
        double fused = product + half_value(z);
        uint16_t want_fma = fused == 0 ? 0 : nearest_half(fused);
        uint16_t got_fma = uint16_t(kernel.result.regs[t][12] >> (16 * half));
        expect(got_fma == want_fma, "hfma2 got " + hex(got_fma) + " want " + hex(want_fma));
      }
    }
  }

  // Special operands and results (a, b, c, add, mul, fma)
  const uint32_t cases[][6] = {
      {0x7c00, 0xfc00, 0x0000, 0x7e00, 0xfc00, 0xfc00},
      {0x7c00, 0x0000, 0x3c00, 0x7c00, 0x7e00, 0x7e00},
      {0x7e01, 0x3c00, 0x3c00, 0x7e00, 0x7e00, 0x7e00},
      {0x8000, 0x8000, 0x8000, 0x8000, 0x0000, 0x0000},
      {0x8000, 0x3c00, 0x8000, 0x3c00, 0x8000, 0x8000},
      {0x7bff, 0x7bff, 0x7bff, 0x7c00, 0x7c00, 0x7c00},
      {0x0001, 0x3800, 0x8000, 0x3800, 0x0000, 0x0000},
      {0x0003, 0x3800, 0x0000, 0x3800, 0x0002, 0x0002},
      {0x3c00, 0xbc00, 0x3c00, 0x0000, 0xbc00, 0x0000},
      {0x7bff, 0x3c00, 0xfc00, 0x7bff, 0x7bff, 0xfc00},
      {0x7bff, 0x4c00, 0x8000, 0x7c00, 0x7c00, 0x7c00},
      {0x7bff, 0x4bc0, 0x0000, 0x7bff, 0x7c00, 0x7c00},
      {0xfbff, 0xcc00, 0x8000, 0xfc00, 0x7c00, 0x7c00},
  };
  Kernel specials;
  std::vector<uint32_t> sa, sb, sc;
  for (const auto& row : cases) {
    sa.push_back(row[0] | row[0] << 16);
    sb.push_back(row[1] | row[1] << 16);
    sc.push_back(row[2] | row[2] << 16);
  }
  specials.model.memory().load(kData, sa);
  specials.model.memory().load(kData + 0x1000, sb);
  specials.model.memory().load(kData + 0x2000, sc);
  d = desc(uint32_t(sa.size()));
  run(specials, source, d);
  for (size_t t = 0; t < sa.size() && t < specials.result.regs.size(); t++)
    for (int k = 0; k < 3; k++) {
      uint32_t want = cases[t][3 + k] | cases[t][3 + k] << 16;
      uint32_t got = specials.result.regs[t][10 + size_t(k)];
      expect(got == want, "fp16 special case " + std::to_string(t) + " op " + std::to_string(k) +
                              " got " + hex(got) + " want " + hex(want));
    }
}

// FP32 ops on directed operands with results worked out by hand
void test_fp32() {
  const char* source =
      "    s2r r1, tid\n    shl r2, r1, 2\n    s2r r3, param\n    add r2, r2, r3\n"
      "    ldg r4, [r2]\n    ldg r5, [r2 + 0x1000]\n    ldg r6, [r2 + 0x2000]\n"
      "    ffma r10, r4, r5, r6\n    fadd r11, r4, r5\n    fmul r12, r4, r5\n"
      "    fmin r13, r4, r5\n    fmax r14, r4, r5\n    fseteq r15, r4, r5\n"
      "    fsetlt r16, r4, r5\n    fsetle r17, r4, r5\n    f2i r18, r4\n    f2u r19, r4\n"
      "    i2f r20, r4\n    u2f r21, r4\n"
      "    exit\n";
  const uint32_t nan = 0x7fc00000, qnan_payload = 0x7fc12345, snan = 0xff800001;
  const uint32_t one = 0x3f800000, minus_zero = 0x80000000, tiny = 0x00000001;
  struct Row {
    uint32_t a, b, c;
    int64_t want[12];  // -1 skips a column
  };
  const Row rows[] = {
      // (1 + 2^-23)(1 - 2^-24) - 1 = 2^-24 - 2^-47, kept by the fused op, lost without fusion
      {0x3f800001, 0x3f7fffff, 0xbf800000,
       {0x337ffffe, 0x40000000, 0x3f800000, 0x3f7fffff, 0x3f800001, 0, 0, 0, 1, 1, 0x4e7e0000, 0x4e7e0000}},
      {qnan_payload, one, one, {nan, nan, nan, one, one, 0, 0, 0, 0, 0, 0x4eff8247, 0x4eff8247}},
      {snan, qnan_payload, 0, {nan, nan, nan, nan, nan, 0, 0, 0, 0, 0, -1, -1}},
      {minus_zero, 0, minus_zero, {minus_zero, 0, minus_zero, minus_zero, 0, 1, 0, 1, 0, 0, 0xcf000000, 0x4f000000}},
      {0x7f800000, 0, 0, {nan, 0x7f800000, nan, 0, 0x7f800000, 0, 0, 0, 0x7fffffff, 0xffffffff, 0x4eff0000, 0x4eff0000}},
      {tiny, tiny, 0, {0, 2, 0, tiny, tiny, 1, 0, 1, 0, 0, 0x3f800000, 0x3f800000}},
      {0x00800000, 0xbf000000, 0x80000000, {0x80400000, 0xbf000000, 0x80400000, 0xbf000000, 0x00800000, 0, 0, 0, 0, 0, 0x4b000000, 0x4b000000}},
      {0xcf000000, one, 0, {0xcf000000, 0xcf000000, 0xcf000000, 0xcf000000, one, 0, 1, 1, 0x80000000, 0, 0xce440000, 0x4f4f0000}},
      {0xcf000001, one, 0, {-1, -1, -1, -1, -1, 0, 1, 1, 0x80000000, 0, -1, -1}},
      {0x4f800000, 0xbfc00000, 0, {-1, -1, -1, -1, -1, 0, 0, 0, 0x7fffffff, 0xffffffff, -1, -1}},
      {0xc0600000, 0x7f7fffff, 0x7f7fffff, {0xff800000, 0x7f7fffff, 0xff800000, 0xc0600000, 0x7f7fffff, 0, 1, 1, 0xfffffffd, 0, -1, -1}},
      {0x40400001, one, 0, {-1, -1, -1, -1, -1, 0, 0, 0, 3, 3, -1, -1}},
      {0x01000001, one, 0, {-1, -1, -1, -1, -1, 0, 1, 1, 0, 0, 0x4b800000, 0x4b800000}},
      {0xffffffff, one, 0, {nan, nan, nan, one, one, 0, 0, 0, 0, 0, 0xbf800000, 0x4f800000}},
  };
  const size_t count = sizeof rows / sizeof rows[0];
  Kernel kernel;
  std::vector<uint32_t> a, b, c;
  for (const Row& row : rows) {
    a.push_back(row.a);
    b.push_back(row.b);
    c.push_back(row.c);
  }
  kernel.model.memory().load(kData, a);
  kernel.model.memory().load(kData + 0x1000, b);
  kernel.model.memory().load(kData + 0x2000, c);
  run(kernel, source, desc(uint32_t(count)));
  expect(kernel.result.status == gsc::Status::Ok, "fp32 kernel completes");
  for (size_t t = 0; t < count && t < kernel.result.regs.size(); t++)
    for (int k = 0; k < 12; k++) {
      if (rows[t].want[k] < 0) continue;
      uint32_t got = kernel.result.regs[t][10 + size_t(k)];
      expect(got == uint32_t(rows[t].want[k]), "fp32 row " + std::to_string(t) + " column " +
                                                   std::to_string(k) + " got " + hex(got) +
                                                   " want " + hex(uint64_t(rows[t].want[k])));
    }

  // Products and conversions, exact in a double and rounded once
  std::mt19937 random(5);
  Kernel sweep;
  std::vector<uint32_t> x(1024), y(1024);
  for (size_t i = 0; i < x.size(); i++) {
    x[i] = uint32_t(random());
    y[i] = i % 4 == 0 ? uint32_t(random()) & 0x807fffff : uint32_t(random());
  }
  sweep.model.memory().load(kData, x);
  sweep.model.memory().load(kData + 0x1000, y);
  run(sweep, source, desc(1024));
  for (size_t t = 0; t < x.size() && t < sweep.result.regs.size(); t++) {
    double product = double(b2f(x[t])) * double(b2f(y[t]));
    uint32_t want = std::isnan(product) ? nan : f2b(float(product));
    expect(sweep.result.regs[t][12] == want, "fmul sweep " + hex(x[t]) + " * " + hex(y[t]));
    expect(sweep.result.regs[t][20] == f2b(float(double(int32_t(x[t])))), "i2f sweep " + hex(x[t]));
    expect(sweep.result.regs[t][21] == f2b(float(double(x[t]))), "u2f sweep " + hex(x[t]));
  }
}

// if-else, merge and shuffle after the join, with merging on and off
void test_divergence(bool merge) {
  const char* source =
      "    s2r r1, tid\n"            // 1
      "    and r2, r1, 3\n"          // 2
      "    bra.nz r2, other, join\n" // 3
      "    add r3, r1, 100\n"        // 4a
      "    bra join, join\n"         // 5a
      "other:\n"
      "    mullo r3, r1, 3\n"        // 4b
      "    and r4, r1, 1\n"          // 5b
      "    bra.z r4, join, join\n"   // 6b
      "    add r3, r3, 1\n"          // 7b for odd threads
      "join:\n"
      "    shfl.xor r5, r3, 1\n"
      "    exit\n";
  gsc::ModelConfig config;
  config.merge_en = merge;
  Kernel kernel(config);
  const uint32_t threads = 22;
  run(kernel, source, desc(threads));
  expect(kernel.result.status == gsc::Status::Ok, "divergence kernel completes");
  if (kernel.result.regs.size() != threads) return;

  std::vector<uint32_t> value(threads);
  std::vector<int> path(threads);
  for (uint32_t t = 0; t < threads; t++) {
    if (t % 4 == 0) value[t] = t + 100, path[t] = 0;
    else if (t % 2 == 0) value[t] = 3 * t, path[t] = 1;
    else value[t] = 3 * t + 1, path[t] = 2;
  }
  for (uint32_t t = 0; t < threads; t++) {
    uint32_t partner = t ^ 1;
    bool partner_here = partner < threads;
    // Without merging, the shuffle runs per split, and threads 4k+1 and 4k+3 share one
    bool together = merge ? partner_here : partner_here && path[partner] == path[t];
    uint32_t want_shuffle = together ? value[partner] : value[t];
    uint64_t want_retired = path[t] == 0 ? 7 : path[t] == 1 ? 8 : 9;
    expect(kernel.result.regs[t][3] == value[t], "divergent value thread " + std::to_string(t));
    expect(kernel.result.regs[t][5] == want_shuffle,
           std::string(merge ? "merged" : "unmerged") + " shuffle thread " + std::to_string(t) +
               " got " + hex(kernel.result.regs[t][5]) + " want " + hex(want_shuffle));
    expect(kernel.result.retired[t] == want_retired, "divergent retired thread " + std::to_string(t));
  }
}

// Exits inside nested branches let the merge entries fire
void test_exit_merge(bool merge) {
  const char* source =
      "    s2r r1, tid\n"
      "    and r2, r1, 1\n"
      "    bra.nz r2, odd, join\n"
      "    and r3, r1, 2\n"
      "    bra.z r3, join, join\n"
      "    exit\n"
      "odd:\n"
      "    and r4, r1, 4\n"
      "    bra.z r4, join, join\n"
      "    exit\n"
      "join:\n"
      "    shfl.xor r5, r1, 1\n"
      "    exit\n";
  gsc::ModelConfig config;
  config.merge_en = merge;
  Kernel kernel(config);
  run(kernel, source, desc(16));
  expect(kernel.result.status == gsc::Status::Ok, "exit merge kernel completes");
  if (kernel.result.regs.size() != 16) return;
  auto survives = [](uint32_t t) { return t % 2 == 0 ? (t & 2) == 0 : (t & 4) == 0; };
  for (uint32_t t = 0; t < 16; t++) {
    uint32_t partner = t ^ 1;
    uint64_t want_retired = survives(t) ? 7 : 6;
    expect(kernel.result.retired[t] == want_retired, "exit merge retired thread " + std::to_string(t));
    if (!survives(t)) continue;
    uint32_t want = merge && survives(partner) ? partner : t;
    expect(kernel.result.regs[t][5] == want,
           std::string(merge ? "merged" : "unmerged") + " shuffle after exits, thread " + std::to_string(t));
  }
}

// A member that exits leaves the gang, and the survivor keeps its lane numbers
void test_gang_leave() {
  const char* source =
      "    s2r r1, tid\n"
      "    shr r2, r1, 3\n"
      "    bra.z r2, leave, join\n"
      "    nop\n"
      "join:\n"
      "    shfl.idx r3, r1, 3\n"
      "    shfl.idx r4, r1, 12\n"
      "    exit\n"
      "leave:\n"
      "    exit\n";
  Kernel kernel;
  run(kernel, source, desc(16, 2));
  expect(kernel.result.status == gsc::Status::Ok, "gang leave kernel completes");
  for (uint32_t t = 8; t < 16 && t < kernel.result.regs.size(); t++) {
    expect(kernel.result.regs[t][3] == t, "lane of the departed member reads own value, thread " + std::to_string(t));
    expect(kernel.result.regs[t][4] == 12, "re-joined survivor keeps group lane 8m + l, thread " + std::to_string(t));
  }
}

// Sparse memory and lanes that store to one word
void test_memory() {
  gsc::Memory memory;
  expect(memory.read32(0x1234) == 0 && memory.words().empty(), "unwritten memory reads zero");
  memory.load(0x100, {1, 2, 3});
  memory.load64(0x200, {0x1122334455667788ull});
  expect(memory.read32(0x104) == 2 && memory.read32(0x200) == 0x55667788 &&
             memory.read32(0x204) == 0x11223344 && memory.words().size() == 5,
         "memory load and load64 are little-endian words");

  // The lane with the highest group index wins
  Kernel kernel;
  run(kernel,
      "    s2r r1, tid\n    s2r r2, param\n    stg [r2 + 8], r1\n    sts [r0 + 4], r1\n"
      "    bar\n    lds r3, [r0 + 4]\n    exit\n",
      desc(32, 4, 64));
  expect(kernel.model.memory().read32(kData + 8) == 31, "global store collision");
  expect(kernel.result.regs.size() == 32 && kernel.result.regs[0][3] == 31, "shared store collision");

  // Register use past the descriptor's count is refused
  Kernel wide;
  gsc::CtaDesc d = desc(8);
  d.regs = 6;
  run(wide, "    movi r5, 1\n    add r6, r5, r5\n    exit\n", d);
  expect(wide.result.status == gsc::Status::Aborted && !wide.model.diagnostic().empty(),
         "register above the count aborts");
}

// SFU results that are exact, special operands, and the error bounds
double ulp_of(double exact) {
  double magnitude = std::fabs(exact);
  if (magnitude < std::ldexp(1.0, -126)) return std::ldexp(1.0, -149);
  int exponent;
  std::frexp(magnitude, &exponent);
  return std::ldexp(1.0, exponent - 24);
}

void test_sfu() {
  const char* source =
      "    s2r r1, tid\n    shl r2, r1, 2\n    s2r r3, param\n    add r2, r2, r3\n"
      "    ldg r4, [r2]\n    rcp r10, r4\n    rsq r11, r4\n    ex2 r12, r4\n    lg2 r13, r4\n"
      "    exit\n";
  const uint32_t nan = 0x7fc00000, inf = 0x7f800000, minus_inf = 0xff800000;
  struct Row {
    uint32_t a;
    int64_t want[4];  // rcp, rsq, ex2, lg2; -1 skips a column
  };
  std::vector<Row> rows = {
      {0x7fc00001, {nan, nan, nan, nan}},
      {0x00000000, {inf, inf, 0x3f800000, minus_inf}},
      {0x80000000, {minus_inf, minus_inf, 0x3f800000, minus_inf}},
      {inf, {0, 0, inf, inf}},
      {minus_inf, {0x80000000, nan, 0, nan}},
      {0xc0000000, {0xbf000000, nan, 0x3e800000, nan}},
      {0x3f800000, {0x3f800000, 0x3f800000, 0x40000000, 0}},
      {0x44000000, {0x3b000000, -1, inf, 0x41100000}},
      {0xc4000000, {0xbb000000, nan, 0, nan}},
      {0x43000000, {0x3c000000, -1, inf, 0x40e00000}},
      {0xc3150000, {-1, nan, 0x00000001, nan}},
      {0xc3160000, {-1, nan, 0, nan}},
      {0xc3140000, {-1, nan, 0x00000002, nan}},
      {0x7f000000, {0x00400000, -1, inf, 0x42fe0000}},
      {0x00000001, {inf, -1, 0x3f800000, 0xc3150000}},
      {0x00800000, {0x7e800000, 0x5f000000, 0x3f800000, 0xc2fc0000}},
  };

  // Powers of two and integers
  for (int e = -126; e <= 127; e++) {
    uint32_t bits = uint32_t(e + 127) << 23;
    int64_t rcp = -e >= -126 ? int64_t(uint32_t(-e + 127) << 23) : (-e > 127 ? int64_t(inf) : -1);
    int64_t rsq = e % 2 == 0 ? int64_t(uint32_t(-e / 2 + 127) << 23) : -1;
    rows.push_back(Row{bits, {rcp, rsq, -1, int64_t(f2b(float(e)))}});
  }
  for (int n = -149; n <= 127; n++) {
    uint32_t want = n >= -126 ? uint32_t(n + 127) << 23 : uint32_t(1) << (n + 149);
    rows.push_back(Row{f2b(float(n)), {-1, -1, want, -1}});
  }

  // Sweep over every segment with random exponents
  std::mt19937 random(31);
  size_t directed = rows.size();
  for (int i = 0; i < 6000; i++) {
    uint32_t fraction = uint32_t(i % 128) << 16 | (random() & 0xffff);
    uint32_t exponent = 1 + random() % 253;
    rows.push_back(Row{exponent << 23 | fraction, {-1, -1, -1, -1}});
  }
  for (int i = 0; i < 2000; i++) {
    float x = float(int(random() % 270000) - 148000) / 1000.0f + float(random() % 128) / 128.0f;
    rows.push_back(Row{f2b(x), {-1, -1, -1, -1}});
  }

  // One CTA per 1,024 operands
  std::vector<std::array<uint32_t, 64>> results;
  for (size_t first = 0; first < rows.size(); first += 1024) {
    size_t count = std::min<size_t>(1024, rows.size() - first);
    Kernel kernel;
    std::vector<uint32_t> operands;
    for (size_t i = 0; i < count; i++) operands.push_back(rows[first + i].a);
    kernel.model.memory().load(kData, operands);
    gsc::CtaDesc d = desc(uint32_t(count));
    d.regs = 16;
    run(kernel, source, d);
    expect(kernel.result.status == gsc::Status::Ok, "sfu kernel completes");
    if (kernel.result.regs.size() != count) return;
    results.insert(results.end(), kernel.result.regs.begin(), kernel.result.regs.end());
  }

  const char* const names[] = {"rcp", "rsq", "ex2", "lg2"};
  for (size_t t = 0; t < rows.size(); t++) {
    uint32_t a = rows[t].a;
    for (int k = 0; k < 4; k++) {
      uint32_t got = results[t][10 + size_t(k)];
      if (rows[t].want[k] >= 0) {
        expect(got == uint32_t(rows[t].want[k]), std::string(names[k]) + " of " + hex(a) +
                                                      " got " + hex(got) + " want " +
                                                      hex(uint64_t(rows[t].want[k])));
        continue;
      }
      if (t < directed && k != 2) continue;
      double x = b2f(a);
      double exact = k == 0 ? 1.0 / x : k == 1 ? 1.0 / std::sqrt(x) : k == 2 ? std::exp2(x) : std::log2(x);
      if (std::isnan(exact) || std::isinf(exact) || std::fabs(exact) >= 0x1.fffffep127) continue;
      double error = std::fabs(double(b2f(got)) - exact);
      bool near_one = k == 3 && x >= 0.5 && x <= 2.0;
      double bound = near_one ? std::ldexp(1.0, -24) : ulp_of(exact);
      expect(error <= bound, std::string(names[k]) + " of " + hex(a) + " off by " +
                                 std::to_string(error / bound) + " of its bound");
    }
  }
}

// Shuffles in a joined gang of four and in lone members after a split
void test_gang_shuffle() {
  const char* source =
      "    s2r r1, tid\n"
      "    mullo r2, r1, 7\n"
      "    shfl.down r3, r2, 9\n"
      "    shfl.idx r4, r2, 30\n"
      "    shr r5, r1, 4\n"
      "    and r5, r5, 1\n"
      "    bra.nz r5, upper, join\n"
      "    shfl.down r6, r2, 9\n"
      "    bra join, join\n"
      "upper:\n"
      "    shfl.up r6, r2, 1\n"
      "join:\n"
      "    shfl.xor r7, r2, 24\n"
      "    exit\n";
  const uint32_t threads = 60;  // the second gang lacks half a member
  Kernel kernel;
  run(kernel, source, desc(threads, 4));
  expect(kernel.result.status == gsc::Status::Ok, "gang shuffle completes");
  if (kernel.result.regs.size() != threads) return;
  for (uint32_t t = 0; t < threads; t++) {
    uint32_t gang_base = t / 32 * 32, lane = t % 32;
    auto value = [&](uint32_t group_lane, uint32_t base, uint32_t size) -> uint32_t {
      uint32_t source_thread = base + group_lane;
      if (group_lane >= size || source_thread >= threads) return 7 * t;
      return 7 * source_thread;
    };
    expect(kernel.result.regs[t][3] == value(lane + 9, gang_base, 32), "gang shfl.down thread " + std::to_string(t));
    expect(kernel.result.regs[t][4] == value(30, gang_base, 32), "gang shfl.idx thread " + std::to_string(t));
    // The branch is uniform per member but not per gang, so members run alone
    uint32_t warp_base = t / 8 * 8, warp_lane = t % 8;
    uint32_t want6 = (t / 16) % 2 == 0 ? value(warp_lane + 9, warp_base, 8)
                                       : (warp_lane == 0 ? 7 * t : value(warp_lane - 1, warp_base, 8));
    expect(kernel.result.regs[t][6] == want6, "member shuffle thread " + std::to_string(t));
    expect(kernel.result.regs[t][7] == value(lane ^ 24, gang_base, 32), "re-joined shuffle thread " + std::to_string(t));
  }
}

// Barrier with early exits and a shared exchange
void test_barrier() {
  const char* source =
      "    s2r r1, tid\n"
      "    and r2, r1, 1\n"
      "    bra.nz r2, gone, stay\n"
      "stay:\n"
      "    shr r7, r1, 3\n"
      "    seteq r7, r7, 7\n"
      "    mullo r7, r7, 50\n"
      "spin:\n"
      "    sub r7, r7, 1\n"
      "    setlt r8, r0, r7\n"
      "    bra.nz r8, spin, spun\n"
      "spun:\n"
      "    shl r3, r1, 2\n"
      "    mullo r4, r1, 11\n"
      "    sts [r3], r4\n"
      "    bar\n"
      "    add r5, r3, 40\n"
      "    and r5, r5, 0xff\n"
      "    lds r6, [r5]\n"
      "    exit\n"
      "gone:\n"
      "    exit\n";
  // Thread 56 is alone in the last warp and arrives long after the others
  const uint32_t threads = 57;
  Kernel kernel;
  run(kernel, source, desc(threads, 1, 256));
  expect(kernel.result.status == gsc::Status::Ok, "barrier kernel completes");
  for (uint32_t t = 0; t < threads && t < kernel.result.regs.size(); t += 2) {
    uint32_t other = (t + 10) % 64;
    uint32_t want = other % 2 || other >= threads ? 0 : 11 * other;
    expect(kernel.result.regs[t][6] == want, "barrier exchange thread " + std::to_string(t));
  }

  Kernel stuck;
  run(stuck,
      "    s2r r1, tid\n    and r2, r1, 1\n    bra.nz r2, wait, join\n    nop\n"
      "    bra join, join\nwait:\n    bar\njoin:\n    exit\n",
      desc(16));
  expect(stuck.result.status == gsc::Status::Killed && stuck.result.first_error.cls == 15,
         "barrier inside a divergent branch kills the CTA");
  const gsc::ErrorRecord& waiting = stuck.result.first_error;
  expect(waiting.warp == 0 && waiting.lane == 1 && waiting.thread == 1 && waiting.pc == kCode + 40,
         "barrier record names lane 1 of narrow warp 0 at the barrier");
}

// Misaligned load in a joined gang, store into an error line, invalid opcode
void test_faults() {
  Kernel misaligned;
  run(misaligned,
      "    s2r r1, tid\n    shl r2, r1, 2\n    seteq r3, r1, 13\n    add r2, r2, r3\n"
      "    movi r4, 5\n    ldg r4, [r2 + 0x100]\n    movi r4, 6\n    exit\n",
      desc(32, 2));
  const gsc::CtaResult& m = misaligned.result;
  expect(m.status == gsc::Status::Fault && m.has_error, "misaligned load faults");
  expect(m.first_error.cls == 11 && m.first_error.thread == 13 && m.first_error.pc == kCode + 40 &&
             m.first_error.addr == 13 * 4 + 1 + 0x100,
         "misaligned record");
  expect(m.first_error.warp == 0 && m.first_error.lane == 13, "gang record names member 0 and lane 8 + 5");
  for (uint32_t t = 0; t < 32 && t < m.regs.size(); t++) {
    bool in_gang = t < 16;
    expect(m.halted[t] == (in_gang ? 1 : 0), "halted flag thread " + std::to_string(t));
    expect(m.regs[t][4] == (in_gang ? 5u : 6u), "faulting load leaves r4, thread " + std::to_string(t));
    expect(m.retired[t] == (in_gang ? 6u : 8u), "retired with fault thread " + std::to_string(t));
  }

  Kernel store;
  store.model.add_error_region(gsc::ErrorRegion{kData + 0x80, 0x80, 2, false, true, false});
  run(store,
      "    s2r r1, tid\n    shl r2, r1, 4\n    s2r r3, param\n    add r2, r2, r3\n"
      "    movi r4, 0x77\n    stg [r2 + 0x40], r4\n    exit\n",
      desc(8));
  const gsc::CtaResult& s = store.result;
  expect(s.status == gsc::Status::Fault && s.first_error.cls == 9 && s.first_error.thread == 4 &&
             s.first_error.addr == kData + 0x80 && s.first_error.resp == 2,
         "store error record");
  for (uint32_t t = 0; t < 8; t++) {
    uint32_t addr = kData + 16 * t + 0x40;
    bool bad_line = addr >= kData + 0x80 && addr < kData + 0x100;
    expect(store.model.memory().read32(addr) == (bad_line ? 0u : 0x77u), "store lane " + std::to_string(t));
  }

  Kernel invalid;
  run(invalid, "    movi r1, 1\n    .word64 0x7f00000000000000\n    exit\n", desc(4));
  expect(invalid.result.status == gsc::Status::Fault && invalid.result.first_error.cls == 13 &&
             invalid.result.first_error.pc == kCode + 8 && invalid.result.retired[0] == 1,
         "invalid opcode halts without retiring");

  Kernel range;
  run(range, "    movi r1, 64\n    sts [r1], r1\n    exit\n", desc(4, 1, 64));
  expect(range.result.status == gsc::Status::Fault && range.result.first_error.cls == 12 &&
             range.result.first_error.addr == 64,
         "shared address at the allocation size faults");
}

// AXI_FILL and INVALID_OP name the lowest active lane of the halting group,
// which is lane 8m + l of a joined gang even when member 0 has left it
void test_fault_lanes() {
  const char* exits =
      "    s2r r1, tid\n    and r2, r1, 7\n    setltu r2, r2, 3\n    bra.nz r2, leave, stay\n"
      "stay:\n    .word64 0x7f00000000000000\n    exit\nleave:\n    exit\n";
  Kernel lone;
  run(lone, exits, desc(16));
  const gsc::CtaResult& l = lone.result;
  expect(l.status == gsc::Status::Fault && l.halts.size() == 2, "both lone warps halt at the invalid encoding");
  for (size_t i = 0; i < l.halts.size(); i++)
    expect(l.halts[i].cls == 13 && l.halts[i].warp == i && l.halts[i].lane == 3 &&
               l.halts[i].thread == 8 * i + 3 && l.halts[i].pc == kCode + 32 && l.halts[i].addr == kCode + 32,
           "INVALID_OP of warp " + std::to_string(i) + " names lane 3");
  expect(l.first_error.warp == 0 && l.first_error.lane == 3, "first error is warp 0 lane 3");

  const char* waits =
      "    s2r r1, tid\n    s2r r2, ntid\n    sub r2, r2, 5\n    setltu r2, r1, r2\n    bra.nz r2, join, join\n"
      "    bra far, far\njoin:\n    exit\n    nop\n    nop\n    nop\n    nop\n    nop\n    nop\n    nop\n"
      "    nop\n    nop\nfar:\n    bra join, join\n";
  Kernel split;
  split.model.add_error_region(gsc::ErrorRegion{kCode + 0x80, 0x80, 2, false, false, true});
  run(split, waits, desc(32, 4));
  const gsc::CtaResult& s = split.result;
  expect(s.status == gsc::Status::Fault && s.halts.size() == 1 && s.first_error.cls == 10 &&
             s.first_error.warp == 3 && s.first_error.lane == 3 && s.first_error.resp == 2 &&
             s.first_error.pc == kCode + 0x80,
         "AXI_FILL of a split gang names member 3 alone and its lane 3");

  const char* gang_exits =
      "    s2r r1, tid\n    setltu r2, r1, 11\n    bra.nz r2, leave, stay\n"
      "stay:\n    .word64 0x7f00000000000000\n    exit\nleave:\n    exit\n";
  Kernel pair;
  run(pair, gang_exits, desc(16, 2));
  expect(pair.result.halts.size() == 1 && pair.result.first_error.warp == 0 && pair.result.first_error.lane == 11,
         "INVALID_OP of a joined pair without member 0 names warp 0 and lane 11");

  // Member 1 hits its line and members 2 and 3 miss, so the gang splits, and
  // the invalid encoding after the ALU work re-joins it
  const char* load_split =
      "    s2r r1, tid\n    setltu r2, r1, 11\n    bra.nz r2, leave, stay\n"
      "stay:\n    s2r r3, param\n    shr r4, r1, 3\n    shl r5, r4, 7\n    add r5, r5, r3\n    ldg r6, [r5]\n"
      "    seteq r7, r4, 1\n    sub r7, r7, 1\n    and r7, r7, 0x1000\n    add r8, r5, r7\n    ldg r9, [r8]\n"
      "    add r10, r9, 1\n    .word64 0x7f00000000000000\n    exit\nleave:\n    exit\n";
  Kernel rejoin;
  run(rejoin, load_split, desc(32, 4));
  const gsc::CtaResult& r = rejoin.result;
  expect(r.load_splits == 1, "the second load splits the gang");
  expect(r.halts.size() == 1 && r.first_error.cls == 13 && r.first_error.warp == 0 && r.first_error.lane == 11,
         "INVALID_OP after a load split names the re-joined gang, warp 0 and lane 11");
}

// Planted double-bit errors: the consumer retires, writes nothing and kills the CTA
void test_poison() {
  const char* source =
      "    s2r r1, tid\n    movi r5, 2\n    movi r6, 7\n    add r7, r6, r1\n"
      "    add r8, r5, r1\n    movi r9, 1\n    exit\n";
  Kernel reg;
  reg.model.add_poison(gsc::Poison{3, false, 10, 5, kCode + 8, 0});
  run(reg, source, desc(16, 2));
  const gsc::CtaResult& r = reg.result;
  expect(r.status == gsc::Status::Killed && r.has_error && r.first_error.cls == 2 && r.first_error.thread == 10 &&
             r.first_error.pc == kCode + 32,
         "poisoned source kills at its consumer");
  expect(r.first_error.warp == 0 && r.first_error.lane == 10, "poison record names member 0 and lane 8 + 2");
  expect(r.retired[10] == 5 && r.regs[10][8] == 0 && r.regs[10][7] == 17, "consumer retires and writes nothing");

  Kernel rewritten;
  rewritten.model.add_poison(gsc::Poison{3, false, 2, 6, kCode + 8, 0});
  run(rewritten, source, desc(8));
  expect(rewritten.result.status == gsc::Status::Ok, "a write before the poison lands leaves no error");

  Kernel other_cta;
  other_cta.model.add_poison(gsc::Poison{4, false, 0, 5, kCode + 8, 0});
  run(other_cta, source, desc(8));
  expect(other_cta.result.status == gsc::Status::Ok, "poison of another CTA is ignored");

  Kernel shared;
  shared.model.add_poison(gsc::Poison{3, true, 0, 0, 0, 0x24});
  run(shared,
      "    s2r r1, tid\n    shl r2, r1, 2\n    sts [r2], r1\n    lds r3, [r2]\n"
      "    lds r4, [r2 + 0x20]\n    exit\n",
      desc(8, 1, 64));
  const gsc::CtaResult& m = shared.result;
  expect(m.status == gsc::Status::Killed && m.first_error.cls == 4 && m.first_error.thread == 1 &&
             m.first_error.pc == kCode + 32 && m.first_error.addr == 0x24,
         "poisoned shared word kills the load that reads it");

  Kernel stored;
  stored.model.add_poison(gsc::Poison{3, true, 0, 0, 0, 0x4});
  run(stored, "    s2r r1, tid\n    shl r2, r1, 2\n    sts [r2], r1\n    lds r3, [r2]\n    exit\n",
      desc(8, 1, 64));
  expect(stored.result.status == gsc::Status::Ok, "a store clears the poisoned shared word");
}

// A target row error kills at the load and names neither warp nor PC; a
// write data error kills at the store and names its group with lane 0
void test_lsu_errors() {
  const char* source =
      "    s2r r1, tid\n    s2r r2, param\n    shl r3, r1, 2\n    add r3, r3, r2\n"
      "    ldg r5, [r3]\n    add r6, r5, 1\n    stg [r3 + 0x100], r6\n    movi r7, 1\n    exit\n";
  Kernel target;
  gsc::LsuError target_error;
  target_error.cta_id = 3;
  target_error.cls = 25;
  target_error.pc = kCode + 32;
  target_error.thread = 9;
  target.model.add_lsu_error(target_error);
  run(target, source, desc(16));
  const gsc::CtaResult& t = target.result;
  expect(t.status == gsc::Status::Killed && t.first_error.cls == 25 && t.first_error.pc == 0 &&
             t.first_error.warp == 0 && t.first_error.lane == 0 && t.first_error.addr == 0,
         "target row error kills with a record of no warp or PC");
  expect(t.retired[9] == 5 && t.regs[9][5] == 0 && t.regs[9][6] == 0, "the load retires and writes nothing");

  Kernel wdata;
  gsc::LsuError wdata_error;
  wdata_error.cta_id = 3;
  wdata_error.cls = 27;
  wdata_error.pc = kCode + 48;
  wdata_error.thread = 13;
  wdata.model.add_lsu_error(wdata_error);
  run(wdata, source, desc(16, 2));
  const gsc::CtaResult& w = wdata.result;
  expect(w.status == gsc::Status::Killed && w.first_error.cls == 27 && w.first_error.pc == kCode + 48 &&
             w.first_error.warp == 0 && w.first_error.lane == 0,
         "write data error kills at the store and names the gang's member 0 with lane 0");
  expect(wdata.model.memory().read32(kData + 0x100 + 4 * 13) == 0, "the killed store writes nothing");

  Kernel later;
  gsc::LsuError second = wdata_error;
  second.thread = 0;
  second.occurrence = 1;
  later.model.add_lsu_error(second);
  run(later, source, desc(8));
  expect(later.result.status == gsc::Status::Ok, "an error on an issue that never comes leaves the CTA OK");
}

void test_launch() {
  struct Case {
    uint32_t threads, regs, gang, smem, slices;
    bool fits;
  };
  const Case cases[] = {
      {0, 8, 1, 0, 4, false},     {1025, 8, 1, 0, 4, false}, {64, 65, 1, 0, 4, false},
      {64, 8, 3, 0, 4, false},    {64, 8, 4, 0, 2, false},   {64, 8, 1, 65537, 4, false},
      {1024, 40, 1, 0, 4, false}, {1024, 32, 1, 0, 4, true}, {1024, 8, 4, 65536, 4, true},
  };
  for (const Case& c : cases) {
    gsc::ModelConfig config;
    config.num_slices = c.slices;
    Kernel kernel(config);
    gsc::CtaDesc d = desc(c.threads, c.gang, c.smem);
    d.regs = c.regs;
    run(kernel, "    exit\n", d);
    bool launched = kernel.result.status != gsc::Status::LaunchError;
    expect(launched == c.fits, "launch check threads " + std::to_string(c.threads) + " regs " +
                                   std::to_string(c.regs) + " gang " + std::to_string(c.gang));
  }

  // Reason bits: threads 1, regs 2, gang 4, smem 8, placement 16
  struct Reasons {
    uint32_t threads, regs, gang, smem;
    uint8_t bits;
  };
  const Reasons reasons[] = {
      {0, 8, 1, 0, 1},   {64, 65, 1, 0, 2},       {64, 8, 3, 0, 4},  {64, 8, 1, 65537, 8},
      {1024, 40, 1, 0, 16}, {0, 8, 3, 65537, 13}, {0, 0, 8, 0, 7},   {1024, 40, 3, 0, 20},
  };
  for (const Reasons& c : reasons) {
    Kernel kernel;
    gsc::CtaDesc d = desc(c.threads, c.gang, c.smem);
    d.regs = c.regs;
    run(kernel, "    exit\n", d);
    const gsc::ErrorRecord& record = kernel.result.first_error;
    expect(kernel.result.status == gsc::Status::LaunchError && record.cls == 16 && record.syndrome == c.bits &&
               record.pc == kCode && record.addr == d.cta_id && record.warp == 0 && record.lane == 0,
           "launch record reasons " + std::to_string(c.bits));
  }
}

}  // namespace

// With trace_pcs, each narrow warp lists the PCs of its own path only
void test_pc_trace() {
  const char* source =
      "    s2r r1, tid\n"
      "    shr r2, r1, 3\n"
      "    bra.nz r2, other, join\n"
      "    add r3, r1, 1\n"
      "    bra join, join\n"
      "other:\n"
      "    add r3, r1, 2\n"
      "join:\n"
      "    exit\n";
  gsc::ModelConfig config;
  config.trace_pcs = true;
  Kernel kernel(config);
  run(kernel, source, desc(16));
  const std::vector<std::set<uint32_t>> want = {{0x1000, 0x1008, 0x1010, 0x1018, 0x1020, 0x1030},
                                                {0x1000, 0x1008, 0x1010, 0x1028, 0x1030}};
  expect(kernel.result.warp_pcs == want, "PC trace of two warps on different paths");

  Kernel plain;
  run(plain, source, desc(16));
  expect(plain.result.warp_pcs.empty(), "no PC trace unless asked for");
}

void test_model() {
  test_int_ops();
  test_fp16();
  test_fp32();
  test_divergence(true);
  test_divergence(false);
  test_exit_merge(true);
  test_exit_merge(false);
  test_gang_shuffle();
  test_gang_leave();
  test_barrier();
  test_faults();
  test_fault_lanes();
  test_poison();
  test_lsu_errors();
  test_launch();
  test_memory();
  test_sfu();
  test_pc_trace();
}
