// =============================================================================
// kcf_tb_signal.cpp
// OFDM stimulus, prototypes and signal measurements
// =============================================================================

#include "kcf_tb_signal.h"

#include <algorithm>
#include <cmath>
#include <fstream>
#include <functional>
#include <sstream>
#include <stdexcept>

namespace kcf_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kSubcarrierSpacing = 30e3;
constexpr double kBandEdge = 0.45;
constexpr int kQamLevels = 16;
constexpr int kInterpolation = 4;
constexpr int kInterpolationHalfSpan = 48;  // input samples each side
constexpr double kInterpolationBeta = 10.0;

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

// Resource blocks at 30 kHz subcarrier spacing, TS 38.104 table 5.3.2-1
int resource_blocks(int bandwidth_mhz) {
  switch (bandwidth_mhz) {
    case 20:  return 51;
    case 40:  return 106;
    case 50:  return 133;
    case 60:  return 162;
    case 80:  return 217;
    case 100: return 273;
    default:  throw std::invalid_argument("unsupported carrier bandwidth");
  }
}

int16_t quantize(double value) {
  const double code = std::nearbyint(value * 32768.0);
  return static_cast<int16_t>(std::clamp(code, -32768.0, 32767.0));
}

}  // namespace

// =============================================================================
// FFT
// =============================================================================

void fft(std::vector<Complex>& data, bool inverse) {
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
    const double angle = sign * 2.0 * kPi / static_cast<double>(span);
    const Complex step(std::cos(angle), std::sin(angle));
    std::vector<Complex> twiddle(span / 2);
    twiddle[0] = 1.0;
    for (size_t k = 1; k < span / 2; ++k) {
      // Recompute every 64 steps to keep rounding from accumulating
      twiddle[k] = (k % 64 == 0)
                       ? std::polar(1.0, angle * static_cast<double>(k))
                       : twiddle[k - 1] * step;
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
// Prototypes
// =============================================================================

const Prototype& PrototypeSet::find(int bandwidth_mhz) const {
  for (const Prototype& prototype : prototypes) {
    if (prototype.bandwidth_mhz == bandwidth_mhz) return prototype;
  }
  throw std::runtime_error("no prototype for " +
                           std::to_string(bandwidth_mhz) + " MHz");
}

PrototypeSet load_prototypes(const std::string& path) {
  std::ifstream file(path);
  if (!file) throw std::runtime_error("cannot open " + path);

  PrototypeSet set;
  std::string line;
  while (std::getline(file, line)) {
    if (line.empty() || line[0] == '#') continue;
    std::istringstream fields(line);
    std::string key;
    fields >> key;
    if (key == "rate") {
      fields >> set.sample_rate;
    } else if (key == "proto") {
      Prototype prototype;
      fields >> prototype.bandwidth_mhz >> prototype.resource_blocks >>
          prototype.energy;
      set.prototypes.push_back(prototype);
    } else if (!set.prototypes.empty()) {
      set.prototypes.back().words.push_back(
          static_cast<uint32_t>(std::stoul(key, nullptr, 16)));
    } else {
      throw std::runtime_error("bad line in " + path + ": " + line);
    }
  }

  for (const Prototype& prototype : set.prototypes) {
    if (prototype.words.size() != 128) {
      throw std::runtime_error("prototype of " +
                               std::to_string(prototype.bandwidth_mhz) +
                               " MHz in " + path + " is not 128 words");
    }
  }
  return set;
}

// =============================================================================
// OFDM carriers
// =============================================================================

OfdmSource::OfdmSource(double sample_rate,
                       const std::vector<CarrierSpec>& carriers,
                       double rms_dbfs, uint64_t seed)
    : sample_rate_(sample_rate),
      symbol_length_(static_cast<int>(std::lround(sample_rate /
                                                  kSubcarrierSpacing))),
      carriers_(carriers),
      rng_(seed) {
  if ((symbol_length_ & (symbol_length_ - 1)) != 0) {
    throw std::invalid_argument("symbol length is not a power of two");
  }

  // Grid placement
  double weight_sum = 0.0;
  for (const CarrierSpec& carrier : carriers_) {
    const int width = 12 * resource_blocks(carrier.bandwidth_mhz);
    centers_.push_back(grid_center(carrier.offset_hz, width));
    widths_.push_back(width);
    weight_sum += std::pow(10.0, carrier.power_db / 10.0);
  }

  // Amplitude per subcarrier for the composite power
  const double total = std::pow(10.0, rms_dbfs / 10.0);
  for (size_t k = 0; k < carriers_.size(); ++k) {
    const double power =
        total * std::pow(10.0, carriers_[k].power_db / 10.0) / weight_sum;
    amplitudes_.push_back(std::sqrt(power / widths_[k]));
  }
  carrier_energy_.assign(carriers_.size(), std::vector<double>(1, 0.0));
}

int OfdmSource::grid_center(double offset_hz, int width) const {
  const int center = static_cast<int>(std::lround(offset_hz / kSubcarrierSpacing));
  if (std::abs(center) + width / 2 > kBandEdge * symbol_length_) {
    throw std::invalid_argument("carrier outside the band");
  }
  return center;
}

void OfdmSource::schedule(const CarrierChange& change) {
  if (change.symbol < symbols_) {
    throw std::logic_error("carrier change for a symbol already made");
  }
  if (change.index < 0 || change.index >= carriers()) {
    throw std::out_of_range("carrier change for an unknown carrier");
  }
  grid_center(change.offset_hz, widths_[change.index]);
  changes_.push_back(change);
}

void OfdmSource::next_symbol() {
  const int n = symbol_length_;

  // Changes that take effect with this symbol
  for (const CarrierChange& change : changes_) {
    if (change.symbol != symbols_) continue;
    CarrierSpec& carrier = carriers_[change.index];
    centers_[change.index] = grid_center(change.offset_hz, widths_[change.index]);
    amplitudes_[change.index] *= std::pow(10.0, (change.power_db - carrier.power_db) / 20.0);
    carrier.offset_hz = change.offset_hz;
    carrier.power_db = change.power_db;
  }
  symbol_centers_.push_back(centers_);
  std::uniform_int_distribution<int> level(0, kQamLevels - 1);
  const double qam_scale = 1.0 / std::sqrt(170.0);
  std::vector<Complex> composite(n, 0.0);
  std::vector<std::vector<Complex>> symbol_references;

  for (size_t k = 0; k < carriers_.size(); ++k) {
    std::vector<Complex> bins(n, 0.0);
    std::vector<Complex> reference(widths_[k]);
    for (int b = 0; b < widths_[k]; ++b) {
      const double re = 2 * level(rng_) - (kQamLevels - 1);
      const double im = 2 * level(rng_) - (kQamLevels - 1);
      reference[b] = Complex(re, im) * qam_scale * amplitudes_[k];
      const int bin = centers_[k] - widths_[k] / 2 + b;
      bins[(bin % n + n) % n] = reference[b];
    }
    fft(bins, true);

    std::vector<double>& energy = carrier_energy_[k];
    for (int s = 0; s < n; ++s) {
      composite[s] += bins[s];
      energy.push_back(energy.back() + std::norm(bins[s]));
    }
    symbol_references.push_back(std::move(reference));
  }

  for (int s = 0; s < n; ++s) {
    i_.push_back(quantize(composite[s].real()));
    q_.push_back(quantize(composite[s].imag()));
  }
  references_.push_back(std::move(symbol_references));
  ++symbols_;
}

void OfdmSource::overwrite(size_t n, int16_t i, int16_t q) {
  i_.at(n) = i;
  q_.at(n) = q;
}

double OfdmSource::carrier_power(int index, size_t begin, size_t end) const {
  const std::vector<double>& energy = carrier_energy_[index];
  if (end <= begin || end >= energy.size()) {
    throw std::out_of_range("carrier power span outside the record");
  }
  return (energy[end] - energy[begin]) / static_cast<double>(end - begin);
}

const std::vector<Complex>& OfdmSource::reference(int symbol,
                                                  int index) const {
  return references_.at(symbol).at(index);
}

int32_t OfdmSource::offset_code(int index) const {
  // Exact on the 30 kHz grid because the symbol length is a power of two
  const int64_t code = static_cast<int64_t>(centers_[index]) *
                       ((int64_t{1} << 32) / symbol_length_);
  return static_cast<int32_t>(static_cast<uint32_t>(code));
}

// =============================================================================
// Measurements
// =============================================================================

double measure_evm2(const OfdmSource& source, int carrier,
                    const std::vector<Complex>& output, int first_symbol,
                    int last_symbol) {
  const int n = source.symbol_length();
  double error = 0.0;
  double reference_power = 0.0;
  for (int symbol = first_symbol; symbol < last_symbol; ++symbol) {
    const size_t begin = static_cast<size_t>(symbol) * n;
    if (begin + n > output.size()) {
      throw std::out_of_range("EVM symbol beyond the output record");
    }

    // Bin shift by the carrier center is the down-conversion
    std::vector<Complex> bins(output.begin() + begin,
                              output.begin() + begin + n);
    fft(bins, false);
    const std::vector<Complex>& reference = source.reference(symbol, carrier);
    const int width = source.subcarriers(carrier);
    for (int b = 0; b < width; ++b) {
      const int bin = source.center_bin(symbol, carrier) - width / 2 + b;
      const Complex received = bins[(bin % n + n) % n] / static_cast<double>(n);
      error += std::norm(received - reference[b]);
      reference_power += std::norm(reference[b]);
    }
  }
  return error / reference_power;
}

double measure_papr_db(const std::vector<Complex>& signal,
                       double probability) {
  // Windowed sinc, exact at the input samples
  const int span = kInterpolationHalfSpan;
  const int taps = 2 * span * kInterpolation + 1;
  std::vector<double> filter(taps);
  for (int t = 0; t < taps; ++t) {
    const double x = static_cast<double>(t - span * kInterpolation) /
                     kInterpolation;
    const double sinc = (x == 0.0) ? 1.0 : std::sin(kPi * x) / (kPi * x);
    const double ratio = 2.0 * t / (taps - 1) - 1.0;
    const double window =
        bessel_i0(kInterpolationBeta * std::sqrt(1.0 - ratio * ratio)) /
        bessel_i0(kInterpolationBeta);
    filter[t] = sinc * window;
  }

  std::vector<double> power;
  power.reserve(signal.size() * kInterpolation);
  for (size_t n = span; n + span < signal.size(); ++n) {
    power.push_back(std::norm(signal[n]));
    for (int phase = 1; phase < kInterpolation; ++phase) {
      Complex sum = 0.0;
      for (int j = -span + 1; j <= span; ++j) {
        sum += signal[n + j] *
               filter[span * kInterpolation + phase - kInterpolation * j];
      }
      power.push_back(std::norm(sum));
    }
  }
  if (power.empty()) throw std::invalid_argument("PAPR record too short");

  double mean = 0.0;
  for (double value : power) mean += value;
  mean /= static_cast<double>(power.size());

  const size_t rank = static_cast<size_t>(probability * power.size());
  std::nth_element(power.begin(), power.begin() + rank, power.end(),
                   std::greater<double>());
  return to_db(power[rank] / mean);
}

double measure_sample_papr_db(const std::vector<Complex>& signal,
                              double probability) {
  if (signal.empty()) throw std::invalid_argument("PAPR record too short");
  std::vector<double> power;
  power.reserve(signal.size());
  double mean = 0.0;
  for (const Complex& sample : signal) {
    power.push_back(std::norm(sample));
    mean += power.back();
  }
  mean /= static_cast<double>(power.size());

  const size_t rank = static_cast<size_t>(probability * power.size());
  std::nth_element(power.begin(), power.begin() + rank, power.end(),
                   std::greater<double>());
  return to_db(power[rank] / mean);
}

double to_db(double ratio) { return 10.0 * std::log10(ratio); }

}  // namespace kcf_tb
