// =============================================================================
// align_ref.h
// Bit-exact reference of the capture alignment
// =============================================================================

#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdlib>
#include <vector>

namespace align_ref {

// -----------------------------------------------------------------------------
// Types and helpers
// -----------------------------------------------------------------------------

typedef __int128 wide_t;

struct Sample {
  int i;
  int q;
};

struct Complex {
  int64_t re;
  int64_t im;
};

struct Settings {
  int lanes;  // samples per beat of the build
  int first_lag;
  int lag_count;
  bool write_back;
  int floor;
  int delay;  // CAP_DELAY integer part
  int fraction;
  int gain_i;  // CAP_GAIN
  int gain_q;
};

struct Result {
  int peak;
  int lag;
  int frac;
  int gain_i;
  int gain_q;
  int metric;
  bool not_found;
  bool write_back;
  int new_delay;
  int new_fraction;
  int new_gain_i;
  int new_gain_q;
  long cycles;  // start to completion
  // Intermediate values for diagnosis
  Complex sum_minus, sum_zero, sum_plus;
  int64_t energy_tx, energy_obs;
  int u;
};

inline int bitlen(wide_t value) {
  int bits = 0;
  while (value > 0) {
    value >>= 1;
    ++bits;
  }
  return bits;
}

inline int norm_shift(wide_t value) { return std::max(0, bitlen(value) - 17); }

// floor(x / 2^k) for either sign, and x 2^k for a negative k
inline wide_t shift_floor(wide_t value, int shift) {
  if (shift >= 0) {
    wide_t div = (wide_t)1 << shift;
    wide_t q = value / div;
    if ((value % div) != 0 && value < 0) q -= 1;
    return q;
  }
  return value * ((wide_t)1 << (-shift));
}

inline wide_t wabs(wide_t value) { return value < 0 ? -value : value; }

// rnd(num / den) for den > 0, half away from zero
inline wide_t round_div(wide_t num, wide_t den) {
  wide_t mag = (2 * wabs(num) + den) / (2 * den);
  return num < 0 ? -mag : mag;
}

// rnd(a 2^s / b) with a power of two that may be negative
inline wide_t round_scaled(wide_t num, int shift, wide_t den) {
  if (shift >= 0) return round_div(num * ((wide_t)1 << shift), den);
  return round_div(num, den * ((wide_t)1 << (-shift)));
}

inline int sat18(wide_t value) {
  if (value > 131071) return 131071;
  if (value < -131072) return -131072;
  return (int)value;
}

inline int sgn(wide_t value) { return value > 0 ? 1 : (value < 0 ? -1 : 0); }

// -----------------------------------------------------------------------------
// Run length
// -----------------------------------------------------------------------------

inline int lags_per_pass(int lanes) { return 8 / lanes; }
inline int read_ahead(int lanes) { return lanes == 2 ? 2 : 7; }
inline long search_pass_cycles(int lanes) { return 2L * (1024 / lanes + read_ahead(lanes)); }
inline long full_pass_cycles(int lanes) { return 2L * (4096 / lanes + read_ahead(lanes)); }

const long EDGE_EXTRA = 40;
const long POST_EXTRA = 560;

inline long run_cycles(int lanes, int count, bool edge) {
  int per_pass = lags_per_pass(lanes);
  long passes = (count + per_pass - 1) / per_pass;
  long cycles = 2 + passes * search_pass_cycles(lanes) + EDGE_EXTRA;
  if (!edge) cycles += full_pass_cycles(lanes) + POST_EXTRA;
  return cycles;
}

// -----------------------------------------------------------------------------
// Alignment
// -----------------------------------------------------------------------------

inline Complex correlate(const std::vector<Sample> &tx, const std::vector<Sample> &obs, int first,
                         int last, int lag) {
  Complex sum = {0, 0};
  for (int n = first; n <= last; ++n) {
    const Sample &o = obs[n];
    const Sample &t = tx[n - lag];
    sum.re += (int64_t)o.i * t.i + (int64_t)o.q * t.q;
    sum.im += (int64_t)o.q * t.i - (int64_t)o.i * t.q;
  }
  return sum;
}

inline wide_t search_key(const Complex &sum) {
  wide_t re = wabs(sum.re);
  wide_t im = wabs(sum.im);
  int shift = norm_shift(std::max(re, im));
  wide_t a = re >> shift;
  wide_t b = im >> shift;
  return (a * a + b * b) << (2 * shift);
}

inline Result align(const std::vector<Sample> &tx, const std::vector<Sample> &obs,
                    const Settings &set) {
  Result res = {};

  // Lag search on the segment
  int best = set.first_lag;
  wide_t best_key = -1;
  for (int k = 0; k < set.lag_count; ++k) {
    int lag = set.first_lag + k;
    wide_t key = search_key(correlate(tx, obs, 1536, 2559, lag));
    if (key > best_key) {
      best_key = key;
      best = lag;
    }
  }
  res.peak = best;
  int p = best;

  if (p == set.first_lag || p == set.first_lag + set.lag_count - 1) {
    res.lag = p;
    res.not_found = true;
    res.cycles = run_cycles(set.lanes, set.lag_count, true);
    return res;
  }

  // Full-length sums
  int first = std::max(0, p + 1);
  int last = std::min(4095, 4094 + p);
  Complex sums[3];
  for (int j = 0; j < 3; ++j) sums[j] = correlate(tx, obs, first, last, p - 1 + j);
  int64_t energy_tx = 0;
  int64_t energy_obs = 0;
  for (int n = first; n <= last; ++n) {
    const Sample &t = tx[n - p];
    const Sample &o = obs[n];
    energy_tx += (int64_t)t.i * t.i + (int64_t)t.q * t.q;
    energy_obs += (int64_t)o.i * o.i + (int64_t)o.q * o.q;
  }
  res.sum_minus = sums[0];
  res.sum_zero = sums[1];
  res.sum_plus = sums[2];
  res.energy_tx = energy_tx;
  res.energy_obs = energy_obs;

  // Mantissas
  wide_t largest = 0;
  for (int j = 0; j < 3; ++j) {
    largest = std::max(largest, wabs(sums[j].re));
    largest = std::max(largest, wabs(sums[j].im));
  }
  int e = norm_shift(largest);
  wide_t x[3], y[3], power[3];
  for (int j = 0; j < 3; ++j) {
    x[j] = shift_floor(sums[j].re, e);
    y[j] = shift_floor(sums[j].im, e);
    power[j] = x[j] * x[j] + y[j] * y[j];
  }
  int e_tx = norm_shift(energy_tx);
  wide_t t_mant = (wide_t)energy_tx >> e_tx;
  int e_obs = norm_shift(energy_obs);
  wide_t o_mant = (wide_t)energy_obs >> e_obs;

  // Fractional lag
  wide_t num = power[2] - power[0];
  wide_t den = 2 * power[1] - power[0] - power[2];
  int u;
  if (den <= 0 || wabs(num) >= den) {
    u = 32 * sgn(num);
  } else {
    int k = norm_shift(den);
    wide_t q = den >> k;
    wide_t n = wabs(num) >> k;
    u = sgn(num) * (int)((64 * n + q) / (2 * q));
  }
  res.u = u;
  res.lag = u < 0 ? p - 1 : p;
  res.frac = u < 0 ? 64 + u : u;

  // Interpolated correlation and gain
  wide_t xi = 8192 * x[1] + 64 * (wide_t)u * (x[2] - x[0]) +
              (wide_t)(u * u) * (x[2] - 2 * x[1] + x[0]);
  wide_t yi = 8192 * y[1] + 64 * (wide_t)u * (y[2] - y[0]) +
              (wide_t)(u * u) * (y[2] - 2 * y[1] + y[0]);
  bool no_energy = (energy_tx == 0) || (energy_obs == 0);
  int gi = 0, gq = 0;
  if (!no_energy) {
    gi = sat18(round_scaled(xi, e + 3 - e_tx, t_mant));
    gq = sat18(round_scaled(yi, e + 3 - e_tx, t_mant));
  }
  res.gain_i = gi;
  res.gain_q = gq;

  // Reciprocal
  int hi = 0, hq = 0;
  if (gi != 0 || gq != 0) {
    wide_t mag = (wide_t)gi * gi + (wide_t)gq * gq;
    int e_v = norm_shift(mag);
    wide_t v = mag >> e_v;
    hi = sat18(round_scaled(gi, 32 - e_v, v));
    hq = sat18(round_scaled(-(wide_t)gq, 32 - e_v, v));
  }

  // Metric
  int metric = 0;
  if (!no_energy) {
    int k_i = norm_shift(std::max(wabs(xi), wabs(yi)));
    wide_t a = wabs(xi) >> k_i;
    wide_t b = wabs(yi) >> k_i;
    wide_t s = a * a + b * b;
    wide_t product = t_mant * o_mant;
    int e_w = norm_shift(product);
    wide_t w = product >> e_w;
    int shift = 2 * k_i + 2 * e - 10 - e_tx - e_obs - e_w;
    wide_t value;
    if (shift >= 0)
      value = (s << shift) / w;
    else
      value = s / (w << (-shift));
    metric = (int)std::min<wide_t>(value, 65535);
  }
  res.metric = metric;

  // Not-found rules and write-back
  res.not_found = no_energy || (gi == 0 && gq == 0) || metric < set.floor;
  long composed = 64L * set.delay + set.fraction + 64L * p + u;
  if (!res.not_found && set.write_back) {
    if (composed < 0 || composed > 65535) {
      res.not_found = true;
    } else {
      res.write_back = true;
      res.new_delay = (int)(composed >> 6);
      res.new_fraction = (int)(composed & 63);
      wide_t re = (wide_t)set.gain_i * hi - (wide_t)set.gain_q * hq;
      wide_t im = (wide_t)set.gain_i * hq + (wide_t)set.gain_q * hi;
      res.new_gain_i = sat18(shift_floor(re + 32768, 16));
      res.new_gain_q = sat18(shift_floor(im + 32768, 16));
    }
  }
  res.cycles = run_cycles(set.lanes, set.lag_count, false);
  return res;
}

}  // namespace align_ref
