// =============================================================================
// kcf_dpd_tb_pa.cpp
// Power amplifier and observation receiver models
// =============================================================================

#include "kcf_dpd_tb_pa.h"

#include <cmath>
#include <stdexcept>

namespace kcf_dpd_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;

// Share of the static curve held by taps 1 to 3, for the linear term and for
// the nonlinear terms
const Complex kLinearMemory[3] = {std::polar(0.04, 0.4), std::polar(-0.015, 0.0),
                                  std::polar(0.006, -0.3)};
const Complex kNonlinearMemory[3] = {std::polar(0.30, -0.6), std::polar(0.12, 0.9),
                                     std::polar(0.05, -1.2)};

// The static curve is fitted on input amplitudes up to this multiple of the
// reference, past the largest drive that a predistorter asks for
constexpr double kFitSpan = 2.2;
constexpr int kFitPoints = 441;

double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 60; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
    if (term < 1e-17 * sum) break;
  }
  return sum;
}

}  // namespace

// =============================================================================
// Power amplifier
// =============================================================================

PaModel::PaModel(const PaShape& shape) : shape_(shape) {
  // Soft limiter u / sqrt(1 + (u / s)^2), compressed by the given amount at
  // u = 1, with u the amplitude over the reference
  const double excess = std::pow(10.0, shape_.compression_db / 10.0) - 1.0;
  if (excess <= 0.0) throw std::invalid_argument("PA compression must be positive");
  const double knee2 = 1.0 / excess;
  const double phase_ref = shape_.am_pm_deg * kPi / 180.0;

  // Static gain polynomial in the amplitude, fitted by least squares
  std::vector<std::vector<Complex>> columns(kOrders);
  std::vector<Complex> rhs;
  for (int point = 0; point < kFitPoints; ++point) {
    const double u = kFitSpan * point / (kFitPoints - 1);
    const double r = u * shape_.reference;
    const double magnitude = 1.0 / std::sqrt(1.0 + u * u / knee2);
    rhs.push_back(std::polar(magnitude, phase_ref * u * u));
    for (int k = 0; k < kOrders; ++k) columns[k].push_back(std::pow(r, k));
  }
  const std::vector<Complex> polynomial = solve_least_squares(columns, rhs);

  // Spread over the memory taps, keeping the static curve
  for (int k = 0; k < kOrders; ++k) {
    Complex rest = 1.0;
    for (int m = 1; m < kTaps; ++m) {
      const Complex share = k == 0 ? kLinearMemory[m - 1] : kNonlinearMemory[m - 1];
      coefficients_[m][k] = polynomial[k] * share;
      rest -= share;
    }
    coefficients_[0][k] = polynomial[k] * rest;
  }
}

Signal PaModel::apply(const Signal& input) const {
  Signal output(input.size(), 0.0);
  for (size_t n = 0; n < input.size(); ++n) {
    Complex sum = 0.0;
    for (int m = 0; m < kTaps && static_cast<size_t>(m) <= n; ++m) {
      const Complex x = input[n - m];
      const double r = std::abs(x);
      Complex gain = 0.0;
      for (int k = kOrders; k-- > 0;) gain = gain * r + coefficients_[m][k];
      sum += x * gain;
    }
    output[n] = sum;
  }
  return output;
}

Complex PaModel::static_gain(double amplitude) const {
  Complex sum = 0.0;
  for (int m = 0; m < kTaps; ++m) {
    Complex gain = 0.0;
    for (int k = kOrders; k-- > 0;) gain = gain * amplitude + coefficients_[m][k];
    sum += gain;
  }
  return sum;
}

double PaModel::compression_db(double amplitude) const {
  return -20.0 * std::log10(std::abs(static_gain(amplitude)) /
                            std::abs(static_gain(0.0)));
}

bool PaModel::monotonic_to(double amplitude) const {
  double last = 0.0;
  for (int point = 1; point <= 1000; ++point) {
    const double r = amplitude * point / 1000.0;
    const double out = r * std::abs(static_gain(r));
    if (out <= last) return false;
    last = out;
  }
  return true;
}

// =============================================================================
// Observation receiver
// =============================================================================

Signal delay_signal(const Signal& input, double delay, int half_taps) {
  if (delay < 0.0) throw std::invalid_argument("negative path delay");
  const long whole = static_cast<long>(std::floor(delay));
  const double fraction = delay - static_cast<double>(whole);

  // Kaiser-windowed sinc around the fraction, taps t = -half_taps + 1 to
  // half_taps, output(n) = sum h(t) input(n - whole - t)
  const double beta = 8.0;
  std::vector<double> filter;
  for (int t = -half_taps + 1; t <= half_taps; ++t) {
    const double x = static_cast<double>(t) - fraction;
    const double sinc = x == 0.0 ? 1.0 : std::sin(kPi * x) / (kPi * x);
    const double ratio = x / (half_taps + 1.0);
    const double window =
        bessel_i0(beta * std::sqrt(std::max(0.0, 1.0 - ratio * ratio))) /
        bessel_i0(beta);
    filter.push_back(fraction == 0.0 ? (t == 0 ? 1.0 : 0.0) : sinc * window);
  }

  Signal output(input.size(), 0.0);
  const long length = static_cast<long>(input.size());
  for (long n = 0; n < length; ++n) {
    Complex sum = 0.0;
    for (int t = -half_taps + 1; t <= half_taps; ++t) {
      const long source = n - whole - t;
      if (source < 0 || source >= length) continue;
      sum += filter[t + half_taps - 1] * input[source];
    }
    output[n] = sum;
  }
  return output;
}

ObservationPath::ObservationPath(const PathSettings& settings, uint64_t seed)
    : settings_(settings), rng_(seed) {}

std::vector<kcf_dpd::Sample> ObservationPath::apply(const Signal& pa_output) {
  const Complex gain = std::polar(std::pow(10.0, settings_.gain_db / 20.0),
                                  settings_.phase_deg * kPi / 180.0);
  Signal observed = delay_signal(pa_output, settings_.delay, kHalfTaps);
  double power = 0.0;
  for (Complex& value : observed) {
    value *= gain;
    power += std::norm(value);
  }
  signal_power_ = observed.empty() ? 0.0 : power / observed.size();

  std::normal_distribution<double> normal(0.0, 1.0);
  const double sigma =
      std::sqrt(signal_power_ * std::pow(10.0, -settings_.snr_db / 10.0) / 2.0);
  std::vector<kcf_dpd::Sample> samples(observed.size());
  clipped_ = 0;
  for (size_t n = 0; n < observed.size(); ++n) {
    Complex value = observed[n];
    if (settings_.noise) value += Complex(normal(rng_), normal(rng_)) * sigma;
    bool limited = false;
    samples[n] = quantize_sample(value, &limited);
    if (limited) ++clipped_;
  }
  return samples;
}

}  // namespace kcf_dpd_tb
