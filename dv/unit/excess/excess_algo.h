// =============================================================================
// excess_algo.h
// Integer correction algorithm for the unit testbench
// =============================================================================

#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>

namespace excess_algo {

// -----------------------------------------------------------------------------
// Constant tables
// -----------------------------------------------------------------------------

inline int64_t round_half_up(double value) { return static_cast<int64_t>(std::floor(value + 0.5)); }

inline int64_t rsqrt_seed(int index) { return round_half_up(4096.0 / std::sqrt(2.0 * index + 65.0)); }

inline int64_t recip_seed(int index) { return round_half_up(65536.0 / (2.0 * index + 129.0)); }

inline int64_t sqrt_c0(int index) { return round_half_up(4194304.0 * std::sqrt(2.0 * index + 257.0)); }

inline int64_t sqrt_c1(int index) { return round_half_up(2097152.0 / std::sqrt(2.0 * index + 257.0)); }

inline int64_t sqrt_c2(int index) {
  const double n = 2.0 * index + 257.0;
  return round_half_up(16777216.0 / (n * std::sqrt(n)));
}

// -----------------------------------------------------------------------------
// Helpers
// -----------------------------------------------------------------------------

// Leading zeros of value in a field of width bits
inline int lead_zeros(uint64_t value, int width) {
  int count = 0;
  for (int bit = width - 1; bit >= 0 && !((value >> bit) & 1); --bit) ++count;
  return count;
}

// Arithmetic shift right, rounding toward minus infinity
inline int64_t asr(int64_t value, int shift) { return value >> shift; }

// -----------------------------------------------------------------------------
// Algorithm
// -----------------------------------------------------------------------------

struct Request {
  int32_t before_i, before_q, center_i, center_q, after_i, after_q;
  uint32_t threshold;
  uint32_t level = 0x8000;  // Q1.15, at most 0x8000
};

// Threshold that the correction aims at
inline uint32_t target(const Request &req) {
  return uint32_t((uint64_t(req.threshold) * req.level + (uint64_t(1) << 14)) >> 15);
}

struct Result {
  int32_t c_i, c_q;
};

constexpr int64_t C_MAX = (1 << 18) - 1;
constexpr int64_t U_MAX = int64_t(1) << 22;

inline int64_t saturate(int64_t value) {
  if (value > C_MAX) return C_MAX;
  if (value < -C_MAX) return -C_MAX;
  return value;
}

inline Result compute(const Request &req) {
  const int64_t ci = req.center_i, cq = req.center_q;

  // Energies and parabola terms
  const int64_t e0 = int64_t(req.before_i) * req.before_i + int64_t(req.before_q) * req.before_q;
  const int64_t e1 = ci * ci + cq * cq;
  const int64_t e2 = int64_t(req.after_i) * req.after_i + int64_t(req.after_q) * req.after_q;
  const int64_t a = e2 - e0;
  const int64_t d = 2 * e1 - e0 - e2;
  const int64_t mag_a = a < 0 ? -a : a;

  Result res{0, 0};
  if (e1 == 0) return res;

  // Reciprocal square root of e1
  const int k = lead_zeros(uint64_t(e1), 36) >> 1;
  const int64_t n = e1 << (2 * k);
  const int64_t y0 = rsqrt_seed(int((n >> 29) - 32));
  const int64_t h0 = asr((int64_t(1) << 34) - (n >> 18) * (y0 * y0), 12);
  const int64_t y1 = (y0 << 8) + asr(y0 * h0, 15);
  const int64_t h1 = asr((int64_t(1) << 50) - (n >> 10) * ((y1 * y1) >> 8), 22);
  const int64_t y2 = (y1 << 7) + asr(y1 * h1, 22);

  // Reciprocal of d and the excess u
  int64_t u = 0;
  if (d > 0 && mag_a != 0) {
    const int w = lead_zeros(uint64_t(d), 37);
    const int64_t m = d << w;
    const int64_t v0 = recip_seed(int((m >> 30) - 64));
    const int64_t g0 = asr((int64_t(1) << 26) - (m >> 19) * v0, 4);
    const int64_t v1 = (v0 << 8) + asr(v0 * g0, 14);
    const int64_t g1 = asr((int64_t(1) << 51) - (m >> 2) * v1, 21);
    const int64_t v2 = (v1 << 7) + asr(v1 * g1, 23);

    const int j = lead_zeros(uint64_t(mag_a), 36);
    const int64_t h = mag_a << j;
    const int64_t x = ((h >> 11) * y2) >> 24;
    const int64_t x2 = (x * x) >> 24;
    const int64_t q = (x2 * v2) >> 24;
    const int s = w + 2 * k - 2 * j - 2;
    if (s > 0)
      u = U_MAX;
    else
      u = (-s >= 32) ? 0 : std::min(U_MAX, q >> (-s));
  }

  // Square root of 1 + u
  const int seg = int(std::min<int64_t>(u >> 17, 31));
  const int64_t x = u - (int64_t(seg) << 17) - (int64_t(1) << 16);
  const int64_t f = sqrt_c0(seg) + asr(sqrt_c1(seg) * x, 16) - ((sqrt_c2(seg) * ((x * x) >> 15)) >> 22);

  // Gain
  const int64_t p = int64_t(target(req)) * y2;
  const int64_t y = (k <= 16) ? (p >> (16 - k)) : (p << 1);
  const int64_t g = (f > y) ? f - y : 0;

  // Correction
  res.c_i = int32_t(saturate(asr(ci * g + (int64_t(1) << 24), 25)));
  res.c_q = int32_t(saturate(asr(cq * g + (int64_t(1) << 24), 25)));
  return res;
}

}  // namespace excess_algo
