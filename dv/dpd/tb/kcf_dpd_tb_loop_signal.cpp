// =============================================================================
// kcf_dpd_tb_loop_signal.cpp
// OFDM test carriers and linearity measurements
// =============================================================================

#include <algorithm>
#include <cmath>
#include <functional>
#include <stdexcept>

#include "kcf_dpd_tb_loop.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kSpacing = 30e3;
constexpr int kResourceBlocks = 273;  // 100 MHz at 30 kHz, TS 38.104
constexpr double kChannelHz = 100e6;
constexpr int kQamLevels = 16;        // per axis, 256QAM

int wrap_bin(int bin, int length) { return ((bin % length) + length) % length; }

}  // namespace

// =============================================================================
// FFT
// =============================================================================

void loop_fft(Signal& data, bool inverse) {
  const size_t n = data.size();
  if (n == 0 || (n & (n - 1)) != 0) {
    throw std::invalid_argument("fft length must be a power of two");
  }

  // Bit reversal
  for (size_t i = 1, j = 0; i < n; ++i) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(data[i], data[j]);
  }

  // Butterflies
  const double sign = inverse ? 1.0 : -1.0;
  for (size_t span = 2; span <= n; span <<= 1) {
    std::vector<Complex> twiddle(span / 2);
    for (size_t k = 0; k < span / 2; ++k) {
      twiddle[k] = std::polar(1.0, sign * 2.0 * kPi * static_cast<double>(k) /
                                       static_cast<double>(span));
    }
    for (size_t base = 0; base < n; base += span) {
      for (size_t k = 0; k < span / 2; ++k) {
        const Complex upper = data[base + k];
        const Complex lower = data[base + k + span / 2] * twiddle[k];
        data[base + k] = upper + lower;
        data[base + k + span / 2] = upper - lower;
      }
    }
  }
}

// =============================================================================
// OFDM carriers
// =============================================================================

kcf_dpd::Sample quantize_sample(const Complex& value, bool* limited) {
  auto component = [&](double x) {
    const double code = std::nearbyint(x * 32768.0);
    if ((code > 32767.0 || code < -32768.0) && limited != nullptr) *limited = true;
    return static_cast<int16_t>(std::clamp(code, -32768.0, 32767.0));
  };
  return kcf_dpd::Sample{component(value.real()), component(value.imag())};
}

CarrierSignal::CarrierSignal(const CarrierPlan& plan, uint64_t seed)
    : plan_(plan),
      symbol_length_(static_cast<int>(std::lround(plan.sample_rate / kSpacing))),
      width_(12 * kResourceBlocks),
      rng_(seed) {
  if ((symbol_length_ & (symbol_length_ - 1)) != 0) {
    throw std::invalid_argument("symbol length is not a power of two");
  }
  if (plan_.offsets_hz.empty()) throw std::invalid_argument("no carrier");

  for (double offset : plan_.offsets_hz) {
    const int center = static_cast<int>(std::lround(offset / kSpacing));
    if (std::abs(center) + width_ / 2 > 0.45 * symbol_length_) {
      throw std::invalid_argument("carrier outside the band");
    }
    centers_.push_back(center);
  }

  // Amplitude per subcarrier for the composite power, with the inverse FFT
  // unscaled
  const double power = std::pow(10.0, plan_.rms_dbfs / 10.0);
  amplitude_ = std::sqrt(power / (static_cast<double>(width_) * carriers()));
}

void CarrierSignal::add_symbols(int count) {
  const int n = symbol_length_;
  std::uniform_int_distribution<int> level(0, kQamLevels - 1);
  const double qam_scale = 1.0 / std::sqrt(170.0);

  for (int symbol = 0; symbol < count; ++symbol) {
    Signal bins(n, 0.0);
    for (int center : centers_) {
      for (int b = 0; b < width_; ++b) {
        const double re = 2 * level(rng_) - (kQamLevels - 1);
        const double im = 2 * level(rng_) - (kQamLevels - 1);
        bins[wrap_bin(center - width_ / 2 + b, n)] =
            Complex(re, im) * qam_scale * amplitude_;
      }
    }
    loop_fft(bins, true);
    for (const Complex& value : bins) samples_.push_back(quantize_sample(value));
  }
}

Signal CarrierSignal::signal() const {
  Signal result(samples_.size());
  for (size_t n = 0; n < samples_.size(); ++n) {
    result[n] = kcf_dpd::to_complex(samples_[n]);
  }
  return result;
}

std::vector<int> CarrierSignal::carrier_bins(int carrier) const {
  std::vector<int> bins;
  for (int b = 0; b < width_; ++b) {
    bins.push_back(wrap_bin(centers_[carrier] - width_ / 2 + b, symbol_length_));
  }
  return bins;
}

std::vector<int> CarrierSignal::adjacent_bins(bool upper) const {
  const int edge = upper ? *std::max_element(centers_.begin(), centers_.end())
                         : *std::min_element(centers_.begin(), centers_.end());
  const int step = static_cast<int>(std::lround(kChannelHz / kSpacing));
  const int center = edge + (upper ? step : -step);
  std::vector<int> bins;
  for (int b = 0; b < width_; ++b) {
    bins.push_back(wrap_bin(center - width_ / 2 + b, symbol_length_));
  }
  return bins;
}

// =============================================================================
// Measurements
// =============================================================================

double power_db(double ratio) { return 10.0 * std::log10(ratio); }

double measure_aclr_db(const CarrierSignal& plan, const Signal& signal) {
  const int n = plan.symbol_length();
  const size_t symbols = signal.size() / static_cast<size_t>(n);
  if (symbols == 0) throw std::invalid_argument("ACLR record shorter than a symbol");

  std::vector<double> spectrum(n, 0.0);
  for (size_t symbol = 0; symbol < symbols; ++symbol) {
    Signal bins(signal.begin() + symbol * n, signal.begin() + (symbol + 1) * n);
    loop_fft(bins, false);
    for (int b = 0; b < n; ++b) spectrum[b] += std::norm(bins[b]);
  }

  auto band_power = [&](const std::vector<int>& bins) {
    double sum = 0.0;
    for (int bin : bins) sum += spectrum[bin];
    return sum;
  };

  // Each side against the carrier next to it
  int lowest = 0;
  int highest = 0;
  for (int k = 1; k < plan.carriers(); ++k) {
    if (plan.center_bin(k) < plan.center_bin(lowest)) lowest = k;
    if (plan.center_bin(k) > plan.center_bin(highest)) highest = k;
  }
  const double lower = band_power(plan.carrier_bins(lowest)) /
                       band_power(plan.adjacent_bins(false));
  const double upper = band_power(plan.carrier_bins(highest)) /
                       band_power(plan.adjacent_bins(true));
  return power_db(std::min(lower, upper));
}

Complex ls_gain(const Signal& output, const Signal& input, size_t begin,
                size_t end) {
  Complex cross = 0.0;
  double energy = 0.0;
  for (size_t n = begin; n < end; ++n) {
    cross += output[n] * std::conj(input[n]);
    energy += std::norm(input[n]);
  }
  if (energy == 0.0) throw std::invalid_argument("gain of a silent record");
  return cross / energy;
}

double measure_nmse_db(const Signal& output, const Signal& input, size_t begin,
                       size_t end) {
  const Complex gain = ls_gain(output, input, begin, end);
  double error = 0.0;
  double energy = 0.0;
  for (size_t n = begin; n < end; ++n) {
    error += std::norm(output[n] / gain - input[n]);
    energy += std::norm(input[n]);
  }
  return power_db(error / energy);
}

double ccdf_amplitude(const Signal& signal, double probability) {
  std::vector<double> amplitude(signal.size());
  for (size_t n = 0; n < signal.size(); ++n) amplitude[n] = std::abs(signal[n]);
  const size_t rank = static_cast<size_t>(probability * amplitude.size());
  std::nth_element(amplitude.begin(), amplitude.begin() + rank, amplitude.end(),
                   std::greater<double>());
  return amplitude[rank];
}

}  // namespace kcf_dpd_tb
