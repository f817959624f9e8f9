// =============================================================================
// kcf_dpd_model.cpp
// Actuator numerics, tables and double-precision evaluation
// =============================================================================

#include <cmath>
#include <stdexcept>

#include "kcf_dpd_model.h"

namespace kcf_dpd {

// =============================================================================
// Build configuration
// =============================================================================

Config Config::large() { return Config{2, 12, kLatency}; }

Config Config::small() { return Config{1, 8, kLatency}; }

Config Config::build(const std::string& name) {
  if (name == "large") return large();
  if (name == "small") return small();
  throw std::invalid_argument("unknown build " + name);
}

// =============================================================================
// Formats
// =============================================================================

uint64_t pack_beat(const Beat& beat, int lanes) {
  uint64_t word = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    word |= static_cast<uint64_t>(pack_sample(beat[lane])) << (32 * lane);
  }
  return word;
}

Beat unpack_beat(uint64_t word, int lanes) {
  Beat beat{};
  for (int lane = 0; lane < lanes; ++lane) {
    beat[lane] = unpack_sample(static_cast<uint32_t>(word >> (32 * lane)));
  }
  return beat;
}

std::complex<double> to_complex(Sample sample) {
  return {sample.i / 32768.0, sample.q / 32768.0};
}

int32_t coef_from_word(uint32_t word) {
  const uint32_t value = word & 0x3FFFF;
  return (value & 0x20000) ? static_cast<int32_t>(value) - 0x40000
                           : static_cast<int32_t>(value);
}

uint32_t coef_to_word(int32_t value) {
  return static_cast<uint32_t>(value) & 0x3FFFF;
}

// =============================================================================
// Fixed-point numerics
// =============================================================================

namespace {

uint64_t isqrt(uint64_t value) {
  uint64_t root = static_cast<uint64_t>(std::sqrt(static_cast<double>(value)));
  while (root * root > value) --root;
  while ((root + 1) * (root + 1) <= value) ++root;
  return root;
}

int64_t floor_shift(int64_t value, int shift) {
  // Arithmetic shift of a negative value rounds toward minus infinity
  return value >= 0 ? value >> shift : -((-value + (int64_t{1} << shift) - 1) >> shift);
}

}  // namespace

uint32_t amplitude_ext(Sample sample) {
  const int64_t i = sample.i;
  const int64_t q = sample.q;
  const uint64_t power4 = 4 * static_cast<uint64_t>(i * i + q * q);
  if (power4 >= (uint64_t{1} << 32)) return 65536;
  return static_cast<uint32_t>(isqrt(power4));
}

uint16_t amplitude(Sample sample) {
  const uint32_t value = amplitude_ext(sample);
  return static_cast<uint16_t>(value > 65535 ? 65535 : value);
}

Position position(Sample sample) {
  const uint32_t value = amplitude_ext(sample);
  return Position{static_cast<int>(value >> 10), static_cast<int>(value & 1023)};
}

Coef interpolate(const Coef& lower, const Coef& upper, int frac) {
  const int64_t d_i = static_cast<int64_t>(upper.i) - lower.i;
  const int64_t d_q = static_cast<int64_t>(upper.q) - lower.q;
  Coef value;
  value.i = static_cast<int32_t>(lower.i + floor_shift(frac * d_i + 512, 10));
  value.q = static_cast<int32_t>(lower.q + floor_shift(frac * d_q + 512, 10));
  return value;
}

int16_t round_saturate(int64_t sum, bool* limited) {
  const int64_t value = floor_shift(sum + (int64_t{1} << 15), 16);
  if (value > 32767) {
    *limited = true;
    return 32767;
  }
  if (value < -32768) {
    *limited = true;
    return -32768;
  }
  return static_cast<int16_t>(value);
}

// =============================================================================
// Banked settings and tables
// =============================================================================

uint32_t BranchSetting::word() const {
  return (enable ? reg::kBranchEnable : 0u) |
         (static_cast<uint32_t>(data_delay & 7) << reg::kBranchDataDelayShift) |
         (static_cast<uint32_t>(env_delay & 7) << reg::kBranchEnvDelayShift);
}

BranchSetting BranchSetting::from_word(uint32_t word) {
  BranchSetting setting;
  setting.enable = (word & reg::kBranchEnable) != 0;
  setting.data_delay = static_cast<int>((word >> reg::kBranchDataDelayShift) & 7);
  setting.env_delay = static_cast<int>((word >> reg::kBranchEnvDelayShift) & 7);
  return setting;
}

void Bank::resize(int branches) {
  settings.assign(branches, BranchSetting{});
  tables.resize(branches);
  written.resize(branches);
  clear_written();
  defined.resize(branches);
  for (auto& table : defined) {
    for (auto& entry : table) entry = {false, false};
  }
}

void Bank::clear_written() {
  for (auto& table : written) {
    for (auto& entry : table) entry = {false, false};
  }
}

bool Bank::complete() const {
  for (size_t b = 0; b < settings.size(); ++b) {
    if (!settings[b].enable) continue;
    for (const auto& entry : written[b]) {
      if (!entry[0] || !entry[1]) return false;
    }
  }
  return true;
}

// =============================================================================
// Actuator datapath
// =============================================================================

Actuator::Actuator(const Config& config) : config_(config) { reset(); }

void Actuator::reset() {
  samples_.assign(kMaxDelay + kMaxLanes, Sample{});
}

void Actuator::push(const Beat& beat) {
  for (int lane = 0; lane < config_.lanes; ++lane) {
    samples_.push_front(beat[lane]);
  }
  while (samples_.size() > static_cast<size_t>(kMaxDelay + kMaxLanes)) {
    samples_.pop_back();
  }
}

Sample Actuator::history(int back) const { return samples_[back]; }

std::complex<double> ideal_gain(const Table& table, Sample sample) {
  const double scaled = std::abs(to_complex(sample)) * 64.0;
  if (scaled >= 64.0) {
    return {table[64].i / 65536.0, table[64].q / 65536.0};
  }
  const int index = static_cast<int>(scaled);
  const double frac = scaled - index;
  const Coef& lower = table[index];
  const Coef& upper = table[index + 1];
  return {(lower.i + frac * (upper.i - lower.i)) / 65536.0,
          (lower.q + frac * (upper.q - lower.q)) / 65536.0};
}

ActuatorResult Actuator::compute(const Bank& bank, bool bypass) const {
  ActuatorResult result{};
  const int lanes = config_.lanes;
  for (int lane = 0; lane < lanes; ++lane) {
    // Lane 0 is the earlier sample, so it lies further back in the history
    const int back = lanes - 1 - lane;
    const Sample input = samples_[back];
    if (bypass) {
      result.output[lane] = input;
      result.ideal[lane] = to_complex(input);
      continue;
    }

    int64_t sum_i = 0;
    int64_t sum_q = 0;
    std::complex<double> ideal = 0.0;
    for (int b = 0; b < config_.branches; ++b) {
      const BranchSetting& setting = bank.settings[b];
      if (!setting.enable) continue;
      const Sample data = samples_[back + setting.data_delay];
      const Sample envelope = samples_[back + setting.env_delay];
      const Position where = position(envelope);
      const Table& table = bank.tables[b];
      const int upper = where.index < 64 ? where.index + 1 : 64;
      const Coef gain = interpolate(table[where.index], table[upper], where.frac);
      sum_i += static_cast<int64_t>(data.i) * gain.i -
               static_cast<int64_t>(data.q) * gain.q;
      sum_q += static_cast<int64_t>(data.i) * gain.q +
               static_cast<int64_t>(data.q) * gain.i;
      ideal += to_complex(data) * ideal_gain(table, envelope);
    }

    bool limited = false;
    result.output[lane].i = round_saturate(sum_i, &limited);
    result.output[lane].q = round_saturate(sum_q, &limited);
    result.saturated[lane] = limited;
    result.ideal[lane] = ideal;
  }
  return result;
}

}  // namespace kcf_dpd
