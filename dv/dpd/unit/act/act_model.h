// =============================================================================
// act_model.h
// Actuator output from the branch product and sum formulas
// =============================================================================

#pragma once

#include <cstdint>
#include <vector>

namespace act_model {

static const int MAX_DELAY = 7;

struct Complex {
  int32_t i;
  int32_t q;
};

struct Branch {
  bool enable;
  int data_delay;
  int env_delay;
};

// Table values and tags that one beat carries out of the interpolation
struct Beat {
  bool bank;
  bool bypass;
  std::vector<Branch> branch;                // [b]
  std::vector<std::vector<Complex>> gain;    // [b][lane]
};

struct Sample {
  Complex y;
  bool saturated;
};

static inline int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) quotient--;
  return quotient;
}

static inline int32_t sat16(int64_t value, bool &limited) {
  if (value > 32767) {
    limited = true;
    return 32767;
  }
  if (value < -32768) {
    limited = true;
    return -32768;
  }
  return int32_t(value);
}

// y(n) = sat16(floor((sum over enabled b of x(n - l_b) F_b + 2^15) / 2^16)),
// or x(n) unchanged when the beat is bypassed. Samples before index 0 are zero.
static inline Sample evaluate(const std::vector<Complex> &samples, int64_t n, const Beat &beat) {
  auto sample_at = [&](int64_t index) -> Complex {
    if (index < 0) return Complex{0, 0};
    return samples[size_t(index)];
  };
  const int lanes = int(beat.gain.empty() ? 1 : beat.gain[0].size());
  const int lane = int(((n % lanes) + lanes) % lanes);

  Sample out{};
  if (beat.bypass) {
    out.y = sample_at(n);
    out.saturated = false;
    return out;
  }

  int64_t sum_i = 0;
  int64_t sum_q = 0;
  for (size_t b = 0; b < beat.branch.size(); b++) {
    if (!beat.branch[b].enable) continue;
    const Complex x = sample_at(n - beat.branch[b].data_delay);
    const Complex f = beat.gain[b][size_t(lane)];
    sum_i += int64_t(x.i) * f.i - int64_t(x.q) * f.q;
    sum_q += int64_t(x.i) * f.q + int64_t(x.q) * f.i;
  }
  bool limited = false;
  out.y.i = sat16(floor_div(sum_i + 32768, 65536), limited);
  out.y.q = sat16(floor_div(sum_q + 32768, 65536), limited);
  out.saturated = limited;
  return out;
}

}  // namespace act_model
