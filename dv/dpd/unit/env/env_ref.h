// =============================================================================
// env_ref.h
// Reference amplitude of one transmit sample
// =============================================================================

#ifndef ENV_REF_H
#define ENV_REF_H

#include <cmath>
#include <cstdint>

namespace env_ref {

static const int AMP_MAX = 65535;
static const int AMPX_FULL = 65536;
static const int FRAC_W = 10;

// Integer square root rounded down, from the floating-point root corrected
// by exact integer comparisons
inline uint64_t isqrt(uint64_t value) {
  uint64_t root = uint64_t(std::sqrt(double(value)));
  while (root > 0 && root * root > value) root--;
  while ((root + 1) * (root + 1) <= value) root++;
  return root;
}

// A = isqrt(4 S) below 2^32, else 65536
inline int amplitude_ext(int i, int q) {
  const uint64_t power = uint64_t(int64_t(i) * i + int64_t(q) * q);
  const uint64_t radicand = 4 * power;
  if (radicand >= (uint64_t(1) << 32)) return AMPX_FULL;
  return int(isqrt(radicand));
}

inline int amplitude(int i, int q) {
  const int a = amplitude_ext(i, q);
  return a > AMP_MAX ? AMP_MAX : a;
}

inline int index_of(int ampx) { return ampx >> FRAC_W; }
inline int frac_of(int ampx) { return ampx & ((1 << FRAC_W) - 1); }

}  // namespace env_ref

#endif
