// =============================================================================
// kcf_dpd_tb_software.cpp
// Table conversion, shadow-bank programming and test signals
// =============================================================================

#include <algorithm>
#include <cmath>

#include "kcf_dpd_tb_bench.h"

namespace kcf_dpd_tb {

// =============================================================================
// Coefficients to tables
// =============================================================================

namespace {

int32_t quantize_q216(double value) {
  const double scaled = std::nearbyint(value * 65536.0);
  return static_cast<int32_t>(std::clamp(scaled, -131072.0, 131071.0));
}

}  // namespace

kcf_dpd::Table table_from_polynomial(const std::vector<Complex>& coefficients) {
  kcf_dpd::Table table{};
  for (int k = 0; k < kcf_dpd::kEntries; ++k) {
    const double r = k / 64.0;
    Complex value = 0.0;
    double power = 1.0;
    for (const Complex& a : coefficients) {
      value += a * power;
      power *= r;
    }
    table[k].i = quantize_q216(value.real());
    table[k].q = quantize_q216(value.imag());
  }
  return table;
}

// =============================================================================
// Shadow-bank programming
// =============================================================================

bool write_setting(Bench& bench, int branch,
                   const kcf_dpd::BranchSetting& setting) {
  return bench.write(reg::branch(branch), setting.word());
}

bool write_entry(Bench& bench, int branch, int entry, const Coef& value) {
  const bool error_i =
      bench.write(reg::table_i(branch, entry), kcf_dpd::coef_to_word(value.i));
  const bool error_q =
      bench.write(reg::table_q(branch, entry), kcf_dpd::coef_to_word(value.q));
  return error_i || error_q;
}

bool write_table(Bench& bench, int branch, const kcf_dpd::Table& table) {
  bool error = false;
  for (int k = 0; k < kcf_dpd::kEntries; ++k) {
    error = write_entry(bench, branch, k, table[k]) || error;
  }
  return error;
}

bool swap(Bench& bench) { return !bench.write(reg::kCmd, reg::kCmdSwap); }

// The pending state ends only with steps, so the caller keeps beats queued
void wait_swap_done(Bench& bench, uint64_t limit) {
  const uint64_t end = bench.cycle() + limit;
  while ((bench.read(reg::kStatus) & reg::kStatusSwapPending) != 0) {
    if (bench.cycle() >= end) {
      bench.fail("swap still pending after " + std::to_string(limit) + " cycles");
    }
  }
}

bool load_program(Bench& bench, const std::vector<BranchProgram>& program) {
  bool error = false;
  for (int b = 0; b < bench.branches(); ++b) {
    kcf_dpd::BranchSetting setting;
    if (b < static_cast<int>(program.size())) {
      const BranchProgram& branch = program[b];
      setting.enable = branch.enable;
      setting.data_delay = branch.data_delay;
      setting.env_delay = branch.env_delay;
      if (branch.enable || !branch.coefficients.empty()) {
        error = write_table(bench, b, table_from_polynomial(branch.coefficients)) ||
                error;
      }
    }
    error = write_setting(bench, b, setting) || error;
  }
  if (error) return false;
  return swap(bench);
}

// =============================================================================
// Test signals
// =============================================================================

std::vector<Sample> ofdm_like(std::mt19937_64& rng, size_t samples,
                              double rms_dbfs, double occupied) {
  constexpr int kTones = 96;
  constexpr double kPi = 3.14159265358979323846;
  std::uniform_real_distribution<double> frequency(-occupied / 2, occupied / 2);
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  std::vector<double> frequencies(kTones);
  std::vector<double> phases(kTones);
  for (int t = 0; t < kTones; ++t) {
    frequencies[t] = frequency(rng);
    phases[t] = phase(rng);
  }

  // Unit power per tone before scaling
  const double scale = std::pow(10.0, rms_dbfs / 20.0) * 32768.0 / std::sqrt(kTones);
  std::vector<Sample> signal(samples);
  for (size_t n = 0; n < samples; ++n) {
    Complex value = 0.0;
    for (int t = 0; t < kTones; ++t) {
      value += std::polar(1.0, 2.0 * kPi * frequencies[t] * n + phases[t]);
    }
    value *= scale;
    signal[n].i = static_cast<int16_t>(
        std::clamp(std::nearbyint(value.real()), -32768.0, 32767.0));
    signal[n].q = static_cast<int16_t>(
        std::clamp(std::nearbyint(value.imag()), -32768.0, 32767.0));
  }
  return signal;
}

std::vector<Sample> random_samples(std::mt19937_64& rng, size_t samples) {
  std::vector<Sample> signal(samples);
  for (Sample& sample : signal) {
    const uint32_t word = static_cast<uint32_t>(rng());
    sample = kcf_dpd::unpack_sample(word);
  }
  return signal;
}

}  // namespace kcf_dpd_tb
