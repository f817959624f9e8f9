// =============================================================================
// kcf_dpd_tb_pa.h
// Power amplifier and observation receiver models
// =============================================================================

#ifndef KCF_DPD_TB_PA_H
#define KCF_DPD_TB_PA_H

#include <array>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

#include "kcf_dpd_tb_loop.h"

namespace kcf_dpd_tb {

// =============================================================================
// Power amplifier
// =============================================================================

// Memory polynomial of odd and even orders 1 to 7 over the present sample and
// three past ones. The static curve, the sum over the memory taps, is a soft
// limiter with the given compression at the reference amplitude and an AM/PM
// that grows with the square of the amplitude.
struct PaShape {
  double compression_db = 1.5;
  double am_pm_deg = 4.0;  // phase shift at the reference amplitude
  double reference = 0.5;  // input amplitude, full scale 1
};

class PaModel {
 public:
  static constexpr int kOrders = 7;
  static constexpr int kTaps = 4;

  explicit PaModel(const PaShape& shape);

  // Whole record, zero before its start
  Signal apply(const Signal& input) const;

  // Static gain at an amplitude, the sum over the memory taps
  Complex static_gain(double amplitude) const;
  double compression_db(double amplitude) const;
  // True when the static output amplitude rises up to the given input
  bool monotonic_to(double amplitude) const;

  const PaShape& shape() const { return shape_; }

 private:
  PaShape shape_;
  // coefficients_[m][k] multiplies y(n - m) |y(n - m)|^k
  std::array<std::array<Complex, kOrders>, kTaps> coefficients_{};
};

// =============================================================================
// Observation receiver
// =============================================================================

// What the observation receiver does to the PA output before s_orx
struct PathSettings {
  double delay = 0.0;     // samples, at least zero
  double gain_db = 0.0;
  double phase_deg = 0.0;
  double snr_db = 45.0;   // noise below the observed signal power
  bool noise = true;
};

class ObservationPath {
 public:
  static constexpr int kHalfTaps = 48;  // windowed-sinc fractional delay

  ObservationPath(const PathSettings& settings, uint64_t seed);

  // The observed record from a PA output record, quantized to Q1.15. Sample n
  // is gain times pa(n - delay) plus noise, with pa zero before its start.
  std::vector<kcf_dpd::Sample> apply(const Signal& pa_output);

  // Noise power is set from the observed signal power of this record
  double signal_power() const { return signal_power_; }
  int clipped() const { return clipped_; }
  const PathSettings& settings() const { return settings_; }

 private:
  PathSettings settings_;
  std::mt19937_64 rng_;
  double signal_power_ = 0.0;
  int clipped_ = 0;
};

// Fractional delay of a record by a windowed sinc, zero before its start
Signal delay_signal(const Signal& input, double delay, int half_taps);

}  // namespace kcf_dpd_tb

#endif
