// =============================================================================
// kcf_model_numerics.cpp
// Integer recipes of detection, correction, synthesis and weights
// =============================================================================

#include "kcf_model_numerics.h"

#include <algorithm>
#include <cmath>

namespace kcf {

namespace {

int64_t round_half_up(double value) {
  return static_cast<int64_t>(std::floor(value + 0.5));
}

int bit_length(uint64_t value) {
  int length = 0;
  while (value != 0) {
    ++length;
    value >>= 1;
  }
  return length;
}

int64_t saturate(int64_t value, int64_t limit) {
  return std::max(-limit, std::min(limit, value));
}

int16_t saturate16(int64_t value) {
  return static_cast<int16_t>(std::max<int64_t>(-32768, std::min<int64_t>(32767, value)));
}

}  // namespace

// =============================================================================
// Correction
// =============================================================================

const CorrectionTables& correction_tables() {
  static const CorrectionTables tables = [] {
    CorrectionTables built{};
    for (int n = 0; n < 96; ++n) {
      built.rs[n] = round_half_up(4096.0 / std::sqrt(2.0 * n + 65.0));
    }
    for (int n = 0; n < 64; ++n) {
      built.rc[n] = round_half_up(65536.0 / (2.0 * n + 129.0));
    }
    for (int n = 0; n < 32; ++n) {
      const double base = 2.0 * n + 257.0;
      built.c0[n] = round_half_up(std::ldexp(std::sqrt(base), 22));
      built.c1[n] = round_half_up(std::ldexp(1.0 / std::sqrt(base), 21));
      built.c2[n] = round_half_up(std::ldexp(1.0 / (base * std::sqrt(base)), 24));
    }
    return built;
  }();
  return tables;
}

Correction correction(const std::array<int32_t, 3>& d_i,
                      const std::array<int32_t, 3>& d_q, uint32_t threshold) {
  const CorrectionTables& table = correction_tables();

  // Energies and parabola terms
  const int64_t e0 = int64_t{d_i[0]} * d_i[0] + int64_t{d_q[0]} * d_q[0];
  const int64_t e1 = int64_t{d_i[1]} * d_i[1] + int64_t{d_q[1]} * d_q[1];
  const int64_t e2 = int64_t{d_i[2]} * d_i[2] + int64_t{d_q[2]} * d_q[2];
  const int64_t a = e2 - e0;
  const int64_t d = 2 * e1 - e0 - e2;
  const int64_t magnitude_a = a < 0 ? -a : a;
  if (e1 == 0) return Correction{0, 0, 0};

  // Reciprocal square root of E1
  const int z = 36 - bit_length(static_cast<uint64_t>(e1));
  const int k = z >> 1;
  const int64_t n = e1 << (2 * k);
  const int64_t y0 = table.rs[(n >> 29) - 32];
  const int64_t h0 = ((int64_t{1} << 34) - (n >> 18) * y0 * y0) >> 12;
  const int64_t y1 = (y0 << 8) + ((y0 * h0) >> 15);
  const int64_t h1 = ((int64_t{1} << 50) - (n >> 10) * ((y1 * y1) >> 8)) >> 22;
  const int64_t y2 = (y1 << 7) + ((y1 * h1) >> 22);

  // Parabola excess
  int64_t excess = 0;
  if (d > 0 && magnitude_a > 0) {
    const int w = 37 - bit_length(static_cast<uint64_t>(d));
    const int64_t m = d << w;
    const int64_t v0 = table.rc[(m >> 30) - 64];
    const int64_t g0 = ((int64_t{1} << 26) - (m >> 19) * v0) >> 4;
    const int64_t v1 = (v0 << 8) + ((v0 * g0) >> 14);
    const int64_t g1 = ((int64_t{1} << 51) - (m >> 2) * v1) >> 21;
    const int64_t v2 = (v1 << 7) + ((v1 * g1) >> 23);

    const int j = 36 - bit_length(static_cast<uint64_t>(magnitude_a));
    const int64_t h = magnitude_a << j;
    const int64_t x = ((h >> 11) * y2) >> 24;
    const int64_t x2 = (x * x) >> 24;
    const int64_t q = (x2 * v2) >> 24;
    const int s = w + 2 * k - 2 * j - 2;
    if (s > 0) {
      excess = int64_t{1} << 22;
    } else {
      const int64_t shifted = (-s >= 63) ? 0 : (q >> (-s));
      excess = std::min(int64_t{1} << 22, shifted);
    }
  }

  // Square root of 1 + u
  const int segment = static_cast<int>(std::min<int64_t>(excess >> 17, 31));
  const int64_t offset = excess - (int64_t{segment} << 17) - (int64_t{1} << 16);
  const int64_t root = table.c0[segment] + ((table.c1[segment] * offset) >> 16) -
                       ((table.c2[segment] * ((offset * offset) >> 15)) >> 22);

  // Gain
  const int64_t p = int64_t{threshold} * y2;
  const int64_t y = (k <= 16) ? (p >> (16 - k)) : (p << 1);
  const int64_t gain = (root > y) ? root - y : 0;

  // Correction and squared magnitude
  const int64_t limit = (int64_t{1} << 18) - 1;
  const int64_t half = int64_t{1} << 24;
  const int64_t c_i = saturate((int64_t{d_i[1]} * gain + half) >> 25, limit);
  const int64_t c_q = saturate((int64_t{d_q[1]} * gain + half) >> 25, limit);
  const int64_t csq = (c_i * c_i + c_q * c_q) >> 12;
  return Correction{static_cast<int32_t>(c_i), static_cast<int32_t>(c_q),
                    static_cast<uint32_t>(csq)};
}

std::complex<double> ideal_correction(const std::array<std::complex<double>, 3>& d,
                                      double threshold) {
  const double e0 = std::norm(d[0]);
  const double e1 = std::norm(d[1]);
  const double e2 = std::norm(d[2]);
  if (e1 == 0.0) return {0.0, 0.0};
  const double a = e2 - e0;
  const double dd = 2.0 * e1 - e0 - e2;
  double height = e1;
  if (dd > 0.0) height = std::min(e1 + a * a / (4.0 * dd), 1.25 * e1);
  const double root = std::sqrt(height);
  if (root <= threshold) return {0.0, 0.0};
  return d[1] / std::sqrt(e1) * (root - threshold);
}

// =============================================================================
// Detection
// =============================================================================

const Interpolator& Interpolator::get() {
  static const Interpolator filter = [] {
    Interpolator built;
    built.taps = {83263, -27277, 15806, -10711, 7759, -5800, 4393, -3335,
                  2516,  -1876,  1372,  -977,   672,  -440,  403};
    built.shift = 17;
    for (int32_t tap : built.taps) built.ideal.push_back(std::ldexp(tap, -17));
    return built;
  }();
  return filter;
}

uint32_t detection_energy(int32_t i, int32_t q) {
  return static_cast<uint32_t>((int64_t{i} * i + int64_t{q} * q) >> 14);
}

uint32_t threshold_power(uint32_t threshold) {
  return static_cast<uint32_t>((uint64_t{threshold} * threshold) >> 16);
}

bool above_threshold(uint32_t before, uint32_t center, uint32_t after, uint32_t power) {
  if (center > power) return true;
  const int64_t slope = int64_t{after} - before;
  const int64_t curvature = 2 * int64_t{center} - before - after;
  return 4 * curvature * (int64_t{power} - center) < slope * slope;
}

uint32_t target_threshold(uint32_t threshold, uint32_t level) {
  return static_cast<uint32_t>((uint64_t{threshold} * level + (uint64_t{1} << 14)) >> 15);
}

bool qualifies(const uint32_t* energy, int guard, uint32_t threshold, bool* guarded) {
  guard = std::max(4, std::min(64, guard));
  if (guarded != nullptr) *guarded = false;
  if (!(energy[1] > energy[0])) return false;
  if (!above_threshold(energy[0], energy[1], energy[2], threshold_power(threshold))) {
    return false;
  }
  for (int j = 1; j <= kSecondaryGuard; ++j) {
    if (energy[1 + j] > energy[1]) return false;
  }
  for (int j = kSecondaryGuard + 1; j <= guard; ++j) {
    if (energy[1 + j] > energy[1]) {
      if (guarded == nullptr) return false;
      *guarded = true;
      break;
    }
  }
  return true;
}

// =============================================================================
// Synthesis
// =============================================================================

const std::array<int32_t, 4096>& sine_table() {
  static const std::array<int32_t, 4096> table = [] {
    std::array<int32_t, 4096> built{};
    const double pi = std::acos(-1.0);
    for (int i = 0; i <= 1024; ++i) {
      const double value = 65536.0 * std::sin(2.0 * pi * i / 4096.0);
      built[i] = static_cast<int32_t>(std::round(value));
    }
    for (int i = 1025; i <= 2048; ++i) built[i] = built[2048 - i];
    for (int i = 2049; i < 4096; ++i) built[i] = -built[i - 2048];
    return built;
  }();
  return table;
}

int16_t prototype_coefficient(const uint32_t* words, int offset) {
  if (offset == 0) return 0;
  const uint32_t word = words[(offset - 1) >> 1];
  const uint32_t half = ((offset - 1) & 1) ? (word >> 16) : (word & 0xFFFF);
  return static_cast<int16_t>(half);
}

void synthesize(const std::vector<SynthCarrier>& carriers, Pulse& pulse) {
  const std::array<int32_t, 4096>& sine = sine_table();
  const int64_t modulus_mask = (int64_t{1} << 33) - 1;
  for (int u = -255; u <= 254; ++u) {
    const int magnitude = u < 0 ? -u : u;
    int64_t sum_i = 0;
    int64_t sum_q = 0;
    for (const SynthCarrier& carrier : carriers) {
      const int64_t p = (magnitude == 0) ? 32768 : prototype_coefficient(carrier.words, magnitude);
      const int64_t b = (int64_t{carrier.weight} * p + (int64_t{1} << 14)) >> 15;
      const int64_t theta =
          (int64_t{carrier.offset} * magnitude + (int64_t{1} << 20)) & modulus_mask;
      const int index = static_cast<int>(theta >> 21);
      const int64_t cosine = sine[(index + 1024) & 4095];
      const int64_t sine_value = sine[index];
      sum_i += b * cosine;
      sum_q += (u >= 0) ? b * sine_value : -b * sine_value;
    }
    const int64_t half = int64_t{1} << 18;
    const int phase = u & 1;
    const int tap = (u + 254 + phase) / 2;
    pulse.taps[phase][tap] =
        Sample{saturate16((sum_i + half) >> 19), saturate16((sum_q + half) >> 19)};
  }
}

std::vector<std::complex<double>> synthesize_ideal(
    const std::vector<SynthCarrier>& carriers) {
  const double pi = std::acos(-1.0);
  std::vector<std::complex<double>> composite(510);
  for (int u = -255; u <= 254; ++u) {
    const int magnitude = u < 0 ? -u : u;
    std::complex<double> sum = 0.0;
    for (const SynthCarrier& carrier : carriers) {
      const double p =
          (magnitude == 0) ? 1.0 : prototype_coefficient(carrier.words, magnitude) / 32768.0;
      const double weight = carrier.weight / 131072.0;
      const double angle = 2.0 * pi * static_cast<double>(carrier.offset) * u / 8589934592.0;
      sum += weight * p * std::polar(1.0, angle);
    }
    composite[u + 255] = sum;
  }
  return composite;
}

// =============================================================================
// Weights
// =============================================================================

std::vector<uint32_t> normalize(const std::vector<int16_t>& log_weight,
                                const std::vector<bool>& in_use) {
  static const int64_t constants[11] = {131028, 130983, 130895, 130718, 130364, 129660,
                                        128263, 125515, 120194, 110218, 92682};
  const size_t count = log_weight.size();
  std::vector<uint32_t> weight(count, 0);

  int64_t largest = 0;
  bool any = false;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    if (!any || log_weight[k] > largest) largest = log_weight[k];
    any = true;
  }
  if (!any) return weight;

  std::vector<int64_t> share(count, 0);
  int64_t total = 0;
  int reference = -1;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    const int64_t difference = largest - log_weight[k];
    const int64_t whole = difference >> 11;
    const int64_t fraction = difference & 2047;
    int64_t x = 131072;
    for (int i = 10; i >= 0; --i) {
      if ((fraction >> i) & 1) x = (x * constants[i] + (int64_t{1} << 16)) >> 17;
    }
    share[k] = (whole >= 18) ? 0 : (x >> whole);
    total += share[k];
    if (difference == 0 && reference < 0) reference = static_cast<int>(k);
  }

  const int64_t reciprocal = (int64_t{1} << 34) / total;
  int64_t assigned = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k] || static_cast<int>(k) == reference) continue;
    weight[k] = static_cast<uint32_t>((share[k] * reciprocal + (int64_t{1} << 16)) >> 17);
    assigned += weight[k];
  }
  weight[reference] = static_cast<uint32_t>((int64_t{1} << 17) - assigned);
  return weight;
}

uint32_t prototype_energy(const uint32_t* words, double beta) {
  std::vector<double> p(511);
  for (int u = -255; u <= 255; ++u) {
    const int magnitude = u < 0 ? -u : u;
    p[u + 255] = (magnitude == 0) ? 1.0 : prototype_coefficient(words, magnitude) / 32768.0;
  }
  double sum = 0.0;
  if (beta >= 1.0) {
    for (double value : p) sum += value * value;
  } else {
    const double pi = std::acos(-1.0);
    std::vector<double> kernel(1021);
    for (int lag = -510; lag <= 510; ++lag) {
      const double x = pi * beta * lag;
      kernel[lag + 510] = (lag == 0) ? beta : beta * std::sin(x) / x;
    }
    for (int u = 0; u < 511; ++u) {
      if (p[u] == 0.0) continue;
      double inner = 0.0;
      for (int v = 0; v < 511; ++v) inner += p[v] * kernel[u - v + 510];
      sum += p[u] * inner;
    }
  }
  return static_cast<uint32_t>(round_half_up(std::ldexp(sum, 15)));
}

// =============================================================================
// Weight loop
// =============================================================================

int64_t log2_fixed(uint64_t value) {
  if (value == 0) return 0;
  const int top = bit_length(value) - 1;
  uint64_t mantissa = (top < 17) ? (value << (17 - top)) : (value >> (top - 17));
  int64_t fraction = 0;
  for (int j = 1; j <= 16; ++j) {
    const uint64_t square = mantissa * mantissa;
    if (square >= (uint64_t{1} << 35)) {
      fraction |= int64_t{1} << (16 - j);
      mantissa = square >> 18;
    } else {
      mantissa = square >> 17;
    }
  }
  return (int64_t{top} << 16) + fraction;
}

int64_t divide(int64_t value, int64_t count) { return count == 0 ? 0 : value / count; }

int64_t LogLimits::clamp(int64_t value) const { return std::min(std::max(value, floor), ceiling); }

Estimate estimate(const EstimateInput& input) {
  const size_t count = input.enable.size();
  Estimate result;
  result.measured.assign(count, false);
  result.v.assign(count, 0);
  result.rho.assign(count, 0);
  result.evm.assign(count, 0);
  if (input.injected == 0 || input.band_total == 0) return result;

  const int64_t common = log2_fixed(input.injected) - log2_fixed(input.band_total) -
                         log2_fixed(input.length) - (int64_t{input.lambda} << 16);
  for (size_t k = 0; k < count; ++k) {
    if (!input.enable[k] || input.power[k] == 0 || input.band[k] == 0) continue;
    const int64_t v = common + log2_fixed(input.band[k]) - log2_fixed(input.power[k]);
    result.measured[k] = true;
    result.v[k] = v;
    result.rho[k] = v - 2 * log2_fixed(input.budget[k]) + (int64_t{32} << 16);
    result.evm[k] = saturate16((v + 128) >> 8);
  }
  return result;
}

std::vector<int16_t> control(const std::vector<int16_t>& log_weight,
                             const std::vector<int64_t>& rho,
                             const std::vector<bool>& in_use, uint16_t step,
                             const LogLimits& limits) {
  const size_t count = log_weight.size();
  std::vector<int16_t> next = log_weight;
  int64_t users = 0;
  int64_t high = 0;
  int64_t low = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    high = (users == 0) ? rho[k] : std::max(high, rho[k]);
    low = (users == 0) ? rho[k] : std::min(low, rho[k]);
    ++users;
  }
  if (users < 2) return next;

  // Moves about the midpoint
  const int64_t middle = (high + low) >> 1;
  std::vector<int64_t> move(count, 0);
  int64_t move_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    const int64_t error =
        std::min<int64_t>(131071, std::max<int64_t>(-131072, (rho[k] - middle) >> 5));
    move[k] = -((int64_t{step} * error + (int64_t{1} << 15)) >> 16);
    move_sum += move[k];
  }

  // Mean move removed, its remainder one LSB each to the lowest-numbered
  // carriers in use
  const int64_t mean_move = divide(move_sum, users);
  int64_t remainder = move_sum - users * mean_move;
  std::vector<int64_t> trial(count, 0);
  int64_t old_sum = 0;
  int64_t trial_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    int64_t give = 0;
    if (remainder != 0) {
      give = remainder > 0 ? 1 : -1;
      remainder -= give;
    }
    trial[k] = limits.clamp(int64_t{log_weight[k]} + move[k] - mean_move - give);
    old_sum += log_weight[k];
    trial_sum += trial[k];
  }

  // Recentring shift, its remainder given back in the same way
  const int64_t lost = old_sum - trial_sum;
  const int64_t shift = divide(lost, users);
  int64_t rest = lost - users * shift;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    int64_t give = 0;
    if (rest != 0) {
      give = rest > 0 ? 1 : -1;
      rest -= give;
    }
    next[k] = static_cast<int16_t>(limits.clamp(trial[k] + shift + give));
  }
  return next;
}

Placement place(const std::vector<int16_t>& log_weight, const PlacementTable& in_force,
                const PlacementTable& committed, const std::vector<uint32_t>& power,
                const LogLimits& limits) {
  const size_t count = log_weight.size();
  auto target = [&power](const PlacementTable& table, size_t k) {
    return 2 * log2_fixed(table.budget[k]) + log2_fixed(power[k]) - log2_fixed(table.energy[k]);
  };

  // Carriers in use for the seed
  int64_t users = 0;
  int64_t seed_sum = 0;
  int64_t active = 0;
  int64_t active_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_force.enable[k]) continue;
    ++active;
    active_sum += log_weight[k];
    if (in_force.budget[k] == 0 || in_force.energy[k] == 0 || power[k] == 0) continue;
    ++users;
    seed_sum += 64 * int64_t{log_weight[k]} - target(in_force, k);
  }
  const int64_t seed = divide(seed_sum, users);

  // Retained and seeded carriers
  Placement result;
  result.log_weight = log_weight;
  result.placed.assign(count, false);
  std::vector<int64_t> position(count, 0);
  int64_t placed = 0;
  int64_t position_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!committed.enable[k]) continue;
    if (in_force.enable[k]) {
      const bool complete = in_force.budget[k] != 0 && in_force.energy[k] != 0 &&
                            committed.budget[k] != 0 && committed.energy[k] != 0;
      position[k] = 64 * int64_t{log_weight[k]};
      if (complete) position[k] += target(committed, k) - target(in_force, k);
    } else {
      if (users < 1 || committed.budget[k] == 0 || committed.energy[k] == 0 || power[k] == 0) {
        continue;
      }
      position[k] = seed + target(committed, k);
    }
    result.placed[k] = true;
    ++placed;
    position_sum += position[k];
  }

  // Shift that keeps the mean log weight of the table in force
  int64_t shift = 0;
  if (active >= 1 && placed >= 1) {
    shift = divide(64 * active_sum, active) - divide(position_sum, placed);
  }
  for (size_t k = 0; k < count; ++k) {
    if (!result.placed[k]) continue;
    result.log_weight[k] = static_cast<int16_t>(limits.clamp((position[k] + shift + 32) >> 6));
  }
  return result;
}

std::vector<uint32_t> normalize_placed(std::vector<int16_t>& log_weight,
                                       const std::vector<bool>& in_use,
                                       const std::vector<bool>& placed) {
  int64_t placed_sum = 0;
  int64_t placed_count = 0;
  for (size_t k = 0; k < log_weight.size(); ++k) {
    if (!placed[k]) continue;
    placed_sum += log_weight[k];
    ++placed_count;
  }
  const int64_t mean = divide(placed_sum, placed_count);
  for (size_t k = 0; k < log_weight.size(); ++k) {
    if (in_use[k] && !placed[k]) log_weight[k] = static_cast<int16_t>(mean);
  }
  return normalize(log_weight, in_use);
}

// =============================================================================
// Band energy
// =============================================================================

namespace {

constexpr double kBandPi = 3.14159265358979323846;

int32_t saturate18(int64_t value) {
  return static_cast<int32_t>(std::clamp<int64_t>(value, -131072, 131071));
}

int64_t taper_product(int32_t difference, uint32_t weight) {
  return (static_cast<int64_t>(difference) * weight + (int64_t{1} << 14)) >> 15;
}

// One butterfly pair over sections of the given length, then its twiddles
std::vector<BandValue> butterfly_pair(const std::vector<BandValue>& x, int length, bool rotate) {
  const int quarter = length / 4;
  std::vector<BandValue> result(length);
  for (int n = 0; n < quarter; ++n) {
    const BandValue a = x[n], b = x[n + quarter], c = x[n + 2 * quarter], e = x[n + 3 * quarter];
    const int64_t sum_ac_re = int64_t{a.re} + c.re, sum_ac_im = int64_t{a.im} + c.im;
    const int64_t dif_ac_re = int64_t{a.re} - c.re, dif_ac_im = int64_t{a.im} - c.im;
    const int64_t sum_be_re = int64_t{b.re} + e.re, sum_be_im = int64_t{b.im} + e.im;
    const int64_t dif_be_re = int64_t{b.re} - e.re, dif_be_im = int64_t{b.im} - e.im;
    const int64_t y_re[4] = {sum_ac_re + sum_be_re, dif_ac_re + dif_be_im, sum_ac_re - sum_be_re,
                             dif_ac_re - dif_be_im};
    const int64_t y_im[4] = {sum_ac_im + sum_be_im, dif_ac_im - dif_be_re, sum_ac_im - sum_be_im,
                             dif_ac_im + dif_be_re};
    for (int r = 0; r < 4; ++r) {
      BandValue y{saturate18((y_re[r] + 2) >> 2), saturate18((y_im[r] + 2) >> 2)};
      if (rotate && r * n != 0) y = band_rotate(y, r * n, length);
      result[r * quarter + n] = y;
    }
  }
  return result;
}

}  // namespace

const std::vector<uint32_t>& band_taper(int lanes) {
  static std::vector<uint32_t> tables[3];
  std::vector<uint32_t>& table = tables[lanes];
  if (table.empty()) {
    const int size = 256 * lanes;
    for (int i = 0; i < size; ++i) {
      const double value = std::sin(kBandPi * (i + 0.5) / (512.0 * lanes));
      table.push_back(static_cast<uint32_t>(
          std::min<int64_t>(std::llround(131072.0 * value), 131071)));
    }
  }
  return table;
}

BandFold::BandFold(int lanes, int lane) : lanes_(lanes), lane_(lane) { clear(); }

void BandFold::clear() {
  position_ = 0;
  held_.assign(256, BandValue{0, 0});
  block_.assign(256, BandValue{0, 0});
}

bool BandFold::push(int32_t d_i, int32_t d_q, std::vector<BandValue>& block) {
  const std::vector<uint32_t>& taper = band_taper(lanes_);
  const int p = static_cast<int>(position_ % 256);
  const uint32_t first = taper[lanes_ * p + lane_];
  const uint32_t second = taper[256 * lanes_ - 1 - lanes_ * p - lane_];
  block_[p] = BandValue{saturate18(held_[p].re + taper_product(d_i, second)),
                        saturate18(held_[p].im + taper_product(d_q, second))};
  held_[p] = BandValue{static_cast<int32_t>(taper_product(d_i, first)),
                       static_cast<int32_t>(taper_product(d_q, first))};
  ++position_;
  if (p != 255) return false;
  block = block_;
  return true;
}

BandValue band_rotate(BandValue value, int exponent, int length) {
  const double angle = 2.0 * kBandPi * exponent / length;
  const int64_t c = std::llround(65536.0 * std::cos(angle));
  const int64_t s = std::llround(-65536.0 * std::sin(angle));
  const int64_t re = value.re * c - value.im * s;
  const int64_t im = value.re * s + value.im * c;
  return BandValue{saturate18((re + (int64_t{1} << 15)) >> 16),
                   saturate18((im + (int64_t{1} << 15)) >> 16)};
}

// Section r of length M / 4 sits at r M / 4 after a pair, and output r + 4 m
// of a section is output m of its section r
std::vector<BandValue> band_fft(const std::vector<BandValue>& block) {
  std::vector<BandValue> data = block;
  for (int length = 256; length >= 4; length /= 4) {
    std::vector<BandValue> next(256);
    for (int start = 0; start < 256; start += length) {
      const std::vector<BandValue> section(data.begin() + start, data.begin() + start + length);
      const std::vector<BandValue> done = butterfly_pair(section, length, length > 4);
      std::copy(done.begin(), done.end(), next.begin() + start);
    }
    data = next;
  }

  // Undo the section order: digit reversal in base 4
  std::vector<BandValue> result(256);
  for (int index = 0; index < 256; ++index) {
    int reversed = 0;
    for (int digit = 0, rest = index; digit < 4; ++digit, rest /= 4) {
      reversed = reversed * 4 + rest % 4;
    }
    result[reversed] = data[index];
  }
  return result;
}

std::vector<BandValue> band_join(const std::vector<BandValue>& first,
                                 const std::vector<BandValue>& second) {
  std::vector<BandValue> result(512);
  for (int k = 0; k < 256; ++k) {
    const BandValue turned = k == 0 ? second[k] : band_rotate(second[k], k, 512);
    result[k] = BandValue{static_cast<int32_t>((int64_t{first[k].re} + turned.re + 1) >> 1),
                          static_cast<int32_t>((int64_t{first[k].im} + turned.im + 1) >> 1)};
    result[k + 256] =
        BandValue{static_cast<int32_t>((int64_t{first[k].re} - turned.re + 1) >> 1),
                  static_cast<int32_t>((int64_t{first[k].im} - turned.im + 1) >> 1)};
  }
  return result;
}

BandEdges band_edges(bool enable, int32_t offset, uint16_t width) {
  const int32_t low = (offset >> 16) - (width >> 1);
  return BandEdges{enable, low, low + width};
}

bool bin_in_band(int bin, const BandEdges& band, int lanes) {
  const int points = 256 * lanes;
  const int signed_bin = bin < points / 2 ? bin : bin - points;
  const int32_t centre = signed_bin * (65536 / points);
  return band.enable && band.low <= centre && centre < band.high;
}

// The lowest bin centre at or above low, compared with high and the top bin
bool band_empty(const BandEdges& band, int lanes) {
  if (!band.enable) return true;
  const int points = 256 * lanes;
  const int32_t spacing = 65536 / points;
  const int32_t first = -((-band.low) >> (lanes == 2 ? 7 : 8));
  const int32_t lowest = std::max(first, -points / 2);
  return lowest > points / 2 - 1 || lowest * spacing >= band.high;
}

void add_block_power(const std::vector<BandValue>& spectrum, const std::vector<BandEdges>& bands,
                     int lanes, BandSums& sums) {
  sums.band.resize(bands.size(), 0);
  for (int k = 0; k < static_cast<int>(spectrum.size()); ++k) {
    const uint64_t power = static_cast<uint64_t>(int64_t{spectrum[k].re} * spectrum[k].re +
                                                 int64_t{spectrum[k].im} * spectrum[k].im);
    sums.total += power;
    for (size_t j = 0; j < bands.size(); ++j) {
      if (bin_in_band(k, bands[j], lanes)) sums.band[j] += power;
    }
  }
}

}  // namespace kcf
