// =============================================================================
// kcf_tb_evm_study.cpp
// EVM estimators compared on the model alone
// =============================================================================

#include <algorithm>
#include <cmath>
#include <climits>
#include <cstdio>
#include <memory>
#include <string>

#include "kcf_tb_study.h"

namespace kcf_tb {

namespace {

constexpr double   kPi           = 3.14159265358979323846;
constexpr double   kLimitDb      = 0.5;
constexpr int      kFirstChecked = 2;     // as fairness and fair_estimate
constexpr uint64_t kReadBeats    = 4000;  // commit point of a swap, as the tests
constexpr double   kFullScale    = 1073741824.0;  // 2^30, LSB of D and P

// =============================================================================
// Candidates
// =============================================================================

enum class Kind { Present, PulseSplit, NoiseSpectrum, NoiseFixed, Oracle };
enum class Taper { Rect, Hann, Sine };

struct Candidate {
  const char* name;
  Kind kind;
  int points = 0;            // FFT length, 0 for the symbol grid
  bool fractional = false;   // edge bins weighted by their overlap with the band
  Taper taper = Taper::Hann;
  int stride = 1;            // every stride-th block of the d stream
  bool ratio = true;         // share of D rather than the energy itself
  int fold = 1;              // taper length in FFT lengths, folded before the FFT
  int input_lsb = 17;        // fixed point, FFT input LSB 2^-input_lsb in 18 bits
  double gain = 1.0;         // fixed point, d scaled before it is quantized
  bool early = false;        // a block belongs to the window of its first sample
};

// A 256-point FFT per lane, so 512 points in the large build
constexpr int kPerLane = -1;

int fft_points(const Candidate& candidate, int lanes) {
  return candidate.points == kPerLane ? 256 * lanes : candidate.points;
}

std::vector<Candidate> candidates() {
  return {
      {"(a) present split, w^2 E", Kind::Present},
      {"(b) pulse in band, symbol grid", Kind::PulseSplit, 0},
      {"(b) pulse in band, 256 points, edges", Kind::PulseSplit, 256, true},
      {"(c) 256 Hann, no overlap", Kind::NoiseSpectrum, 256, false, Taper::Hann, 2},
      {"(c) 256 rect", Kind::NoiseSpectrum, 256, false, Taper::Rect},
      {"(c) 1024 rect", Kind::NoiseSpectrum, 1024, false, Taper::Rect},
      {"(c) 256 sine, half overlap", Kind::NoiseSpectrum, 256, false, Taper::Sine},
      {"(c) 256 sine, 1 block in 4", Kind::NoiseSpectrum, 256, false, Taper::Sine, 4},
      {"(c) 128 of 256 folded, edges", Kind::NoiseSpectrum, 128, true, Taper::Sine, 1, true, 2},
      {"(c) 256 of 512 folded", Kind::NoiseSpectrum, 256, false, Taper::Sine, 1, true, 2},
      {"(c) 256 of 512 folded, edges", Kind::NoiseSpectrum, 256, true, Taper::Sine, 1, true, 2},
      {"(c) 512 of 1024 folded", Kind::NoiseSpectrum, 512, false, Taper::Sine, 1, true, 2},
      {"(c) 256 per lane folded", Kind::NoiseSpectrum, kPerLane, false, Taper::Sine, 1, true,
       2},
      {"(c) 256 per lane folded, energy", Kind::NoiseSpectrum, kPerLane, false, Taper::Sine, 1,
       false, 2},
      {"(c) 256 per lane, 18 bits, LSB 2^-17", Kind::NoiseFixed, kPerLane, false, Taper::Sine,
       1, true, 2, 17},
      {"(c) the same, d at -24 dB", Kind::NoiseFixed, kPerLane, false, Taper::Sine, 1, true, 2,
       17, 1.0 / 16},
      {"(c) the same, LSB 2^-16, d at -24 dB", Kind::NoiseFixed, kPerLane, false, Taper::Sine, 1,
       true, 2, 16, 1.0 / 16},
      {"(c) the same, block by its first sample", Kind::NoiseFixed, kPerLane, false, Taper::Sine,
       1, true, 2, 17, 1.0, true},
      {"(d) in-band error of the testbench", Kind::Oracle},
  };
}

// =============================================================================
// Bands and spectra
// =============================================================================

// Occupied band in subcarrier bins of the symbol, [low, high)
struct Band {
  double low;
  double high;
};

// Weight of bin j of an FFT of the given length for one band. The bin covers
// the subcarriers within half a bin of its centre.
double bin_weight(const Band& band, int j, int points, int symbol, bool fractional) {
  const int signed_bin = j < points / 2 ? j : j - points;
  const double span = static_cast<double>(symbol) / points;
  const double centre = signed_bin * span;
  if (!fractional) return (centre >= band.low && centre < band.high) ? 1.0 : 0.0;
  const double low = std::max(centre - 0.5 * span, band.low);
  const double high = std::min(centre + 0.5 * span, band.high);
  return std::max(0.0, high - low) / span;
}

std::vector<double> power_spectrum(std::vector<Complex> data) {
  fft(data, false);
  std::vector<double> power(data.size());
  for (size_t j = 0; j < data.size(); ++j) power[j] = std::norm(data[j]);
  return power;
}

// Energy in each band over the whole spectrum
std::vector<double> band_shares(const std::vector<double>& power, const std::vector<Band>& bands,
                                int symbol, bool fractional) {
  const int points = static_cast<int>(power.size());
  double total = 0.0;
  for (double value : power) total += value;
  std::vector<double> shares;
  for (const Band& band : bands) {
    double inside = 0.0;
    for (int j = 0; j < points; ++j) {
      const double weight = bin_weight(band, j, points, symbol, fractional);
      if (weight > 0.0) inside += weight * power[j];
    }
    shares.push_back(total > 0.0 ? inside / total : 0.0);
  }
  return shares;
}

// Phase 0 of the composite pulse at the sample rate, zero-padded
std::vector<Complex> pulse_phase(const kcf::Pulse& pulse, int points) {
  std::vector<Complex> taps(points, 0.0);
  for (int t = 0; t < 255; ++t) {
    taps[t] = Complex(pulse.taps[0][t].i, pulse.taps[0][t].q) / 16384.0;
  }
  return taps;
}

// Block spectra of d, added per band, and their total
struct BlockEnergy {
  std::vector<double> inside;
  double total = 0.0;
};

BlockEnergy block_energy(const std::vector<Complex>& d, size_t first, size_t end,
                         const std::vector<Band>& bands, int symbol, const Candidate& candidate,
                         int lanes) {
  const int points = fft_points(candidate, lanes);
  const int length = points * candidate.fold;
  const int hop = candidate.taper == Taper::Rect ? length : length / 2;
  std::vector<double> taper(length, 1.0);
  for (int i = 0; i < length; ++i) {
    if (candidate.taper == Taper::Hann) taper[i] = 0.5 - 0.5 * std::cos(2.0 * kPi * i / length);
    if (candidate.taper == Taper::Sine) taper[i] = std::sin(kPi * (i + 0.5) / length);
  }
  double taper_energy = 0.0;
  for (double value : taper) taper_energy += value * value;

  std::vector<std::vector<double>> weights(bands.size(), std::vector<double>(points));
  for (size_t k = 0; k < bands.size(); ++k) {
    for (int j = 0; j < points; ++j) {
      weights[k][j] = bin_weight(bands[k], j, points, symbol, candidate.fractional);
    }
  }

  // A block belongs to the window of the middle of its taper. A taper longer
  // than the FFT is folded onto it, which samples the spectrum of the block.
  BlockEnergy result;
  result.inside.assign(bands.size(), 0.0);
  int block = 0;
  const int64_t size = static_cast<int64_t>(d.size());
  for (int64_t start = static_cast<int64_t>(first) - length / 2;
       start + length / 2 < static_cast<int64_t>(end); start += hop, ++block) {
    if (block % candidate.stride != 0) continue;
    std::vector<Complex> data(points, 0.0);
    for (int i = 0; i < length; ++i) {
      if (start + i >= 0 && start + i < size) data[i % points] += d[start + i] * taper[i];
    }
    const std::vector<double> power = power_spectrum(std::move(data));
    for (int j = 0; j < points; ++j) {
      result.total += power[j];
      for (size_t k = 0; k < bands.size(); ++k) result.inside[k] += weights[k][j] * power[j];
    }
  }

  // Energy per sample of a white input, whatever the taper, hop and stride
  const double scale = static_cast<double>(hop) * candidate.stride / (points * taper_energy);
  result.total *= scale;
  for (double& value : result.inside) value *= scale;
  return result;
}

// =============================================================================
// Fixed-point FFT
// =============================================================================

struct Fixed {
  int64_t re;
  int64_t im;
};

int64_t round_shift(int64_t value, int shift) {
  return shift <= 0 ? value * (int64_t{1} << -shift)
                    : (value + (int64_t{1} << (shift - 1))) >> shift;
}

int64_t saturate(int64_t value, int bits, int& clipped) {
  const int64_t limit = int64_t{1} << (bits - 1);
  if (value >= limit || value < -limit) ++clipped;
  return std::clamp(value, -limit, limit - 1);
}

struct FixedStats {
  int clipped = 0;          // FFT inputs saturated
  int64_t largest = 0;      // largest component at a rotator input
  double difference = 0.0;  // largest distance from the same variant in double, dB
};

// Radix-2^2 decimation in frequency. Each butterfly pair drops its two bits
// of growth before the rotator, twiddles are Q1.16, and every product is
// rounded back to the LSB of its input.
std::vector<Fixed> fixed_fft(const std::vector<Fixed>& x, FixedStats& stats) {
  const int length = static_cast<int>(x.size());
  const int quarter = length / 4;
  std::vector<std::vector<Fixed>> parts(4, std::vector<Fixed>(quarter));
  for (int n = 0; n < quarter; ++n) {
    const Fixed a = x[n], b = x[n + quarter], c = x[n + 2 * quarter], d = x[n + 3 * quarter];
    const Fixed sum_ac{a.re + c.re, a.im + c.im}, dif_ac{a.re - c.re, a.im - c.im};
    const Fixed sum_bd{b.re + d.re, b.im + d.im}, dif_bd{b.re - d.re, b.im - d.im};
    Fixed y[4] = {{sum_ac.re + sum_bd.re, sum_ac.im + sum_bd.im},
                  {dif_ac.re + dif_bd.im, dif_ac.im - dif_bd.re},
                  {sum_ac.re - sum_bd.re, sum_ac.im - sum_bd.im},
                  {dif_ac.re - dif_bd.im, dif_ac.im + dif_bd.re}};
    for (int k = 0; k < 4; ++k) {
      y[k] = Fixed{round_shift(y[k].re, 2), round_shift(y[k].im, 2)};
      stats.largest = std::max({stats.largest, std::abs(y[k].re), std::abs(y[k].im)});
      const int exponent = n * ((k & 1) + 2 * (k >> 1));
      if (exponent != 0) {
        const double angle = 2.0 * kPi * exponent / length;
        const int64_t c_re = std::llround(65536.0 * std::cos(angle));
        const int64_t c_im = std::llround(-65536.0 * std::sin(angle));
        y[k] = Fixed{round_shift(y[k].re * c_re - y[k].im * c_im, 16),
                     round_shift(y[k].re * c_im + y[k].im * c_re, 16)};
      }
      parts[(k & 1) + 2 * (k >> 1)][n] = y[k];
    }
  }
  if (quarter == 1) {
    return {parts[0][0], parts[1][0], parts[2][0], parts[3][0]};
  }
  std::vector<Fixed> result(length);
  for (int k = 0; k < 4; ++k) {
    const std::vector<Fixed> inner = fixed_fft(parts[k], stats);
    for (int m = 0; m < quarter; ++m) result[k + 4 * m] = inner[m];
  }
  return result;
}

// Twiddle W^k of an FFT of the given length, Q1.16, times a value
Fixed rotate(const Fixed& value, int k, int length) {
  const double angle = 2.0 * kPi * k / length;
  const int64_t c_re = std::llround(65536.0 * std::cos(angle));
  const int64_t c_im = std::llround(-65536.0 * std::sin(angle));
  return Fixed{round_shift(value.re * c_re - value.im * c_im, 16),
               round_shift(value.re * c_im + value.im * c_re, 16)};
}

// One 256-point FFT per lane on the lane's samples of the folded block. Two
// lanes are joined by one radix-2 stage that also drops its bit of growth.
std::vector<Fixed> lane_fft(const std::vector<Fixed>& block, int lanes, FixedStats& stats) {
  if (lanes == 1) return fixed_fft(block, stats);
  const int half = static_cast<int>(block.size()) / 2;
  std::vector<Fixed> even(half), odd(half);
  for (int n = 0; n < half; ++n) {
    even[n] = block[2 * n];
    odd[n] = block[2 * n + 1];
  }
  const std::vector<Fixed> first = fixed_fft(even, stats);
  const std::vector<Fixed> second = fixed_fft(odd, stats);
  std::vector<Fixed> result(2 * half);
  for (int k = 0; k < half; ++k) {
    const Fixed turned = rotate(second[k], k, 2 * half);
    result[k] =
        Fixed{round_shift(first[k].re + turned.re, 1), round_shift(first[k].im + turned.im, 1)};
    result[k + half] =
        Fixed{round_shift(first[k].re - turned.re, 1), round_shift(first[k].im - turned.im, 1)};
  }
  return result;
}

// The sine taper folded onto the FFT, with a block every half taper, and the
// FFT in integers, with bins taken by their centres. d is in units of full
// scale, so 32768 d is the integer difference.
BlockEnergy fixed_energy(const std::vector<Complex>& d, size_t first, size_t end,
                         const std::vector<Band>& bands, int symbol, const Candidate& candidate,
                         int lanes, FixedStats& stats) {
  const int points = fft_points(candidate, lanes);
  const int length = points * candidate.fold;
  std::vector<int64_t> taper(length);
  for (int i = 0; i < length; ++i) {
    taper[i] = std::min<int64_t>(std::llround(131072.0 * std::sin(kPi * (i + 0.5) / length)),
                                 131071);
  }
  std::vector<std::vector<double>> weights(bands.size(), std::vector<double>(points));
  for (size_t k = 0; k < bands.size(); ++k) {
    for (int j = 0; j < points; ++j) weights[k][j] = bin_weight(bands[k], j, points, symbol, false);
  }

  BlockEnergy result;
  result.inside.assign(bands.size(), 0.0);
  const int shift = 32 - candidate.input_lsb;
  const int64_t size = static_cast<int64_t>(d.size());
  const int64_t lead = candidate.early ? 0 : length / 2;
  for (int64_t start = static_cast<int64_t>(first) - lead;
       start + lead < static_cast<int64_t>(end); start += length / 2) {
    std::vector<Fixed> data(points, Fixed{0, 0});
    for (int i = 0; i < length; ++i) {
      if (start + i < 0 || start + i >= size) continue;
      const int64_t d_re = std::llround(d[start + i].real() * 32768.0 * candidate.gain);
      const int64_t d_im = std::llround(d[start + i].imag() * 32768.0 * candidate.gain);
      data[i % points].re += round_shift(d_re * taper[i], shift);
      data[i % points].im += round_shift(d_im * taper[i], shift);
    }
    for (Fixed& value : data) {
      value = Fixed{saturate(value.re, 18, stats.clipped), saturate(value.im, 18, stats.clipped)};
    }
    const std::vector<Fixed> spectrum = lane_fft(data, lanes, stats);
    for (int j = 0; j < points; ++j) {
      const double power = static_cast<double>(spectrum[j].re) * spectrum[j].re +
                           static_cast<double>(spectrum[j].im) * spectrum[j].im;
      result.total += power;
      for (size_t k = 0; k < bands.size(); ++k) result.inside[k] += weights[k][j] * power;
    }
  }
  return result;
}

// =============================================================================
// Error tally
// =============================================================================

// Estimate minus measurement in dB, split into the mean over the carriers of
// a window and the rest
struct Tally {
  std::vector<double> sum;
  std::vector<double> worst_carrier;
  int windows = 0;
  int cases = 0;
  int over = 0;
  double worst = 0.0;
  double mean = 0.0;
  double common_worst = 0.0;
  double spread_worst = 0.0;

  void add(const std::vector<double>& errors) {
    if (sum.empty()) {
      sum.assign(errors.size(), 0.0);
      worst_carrier.assign(errors.size(), 0.0);
    }
    double common = 0.0;
    for (double error : errors) common += error;
    common /= static_cast<double>(errors.size());
    common_worst = std::max(common_worst, std::fabs(common));
    for (size_t k = 0; k < errors.size(); ++k) {
      sum[k] += errors[k];
      worst_carrier[k] = std::max(worst_carrier[k], std::fabs(errors[k]));
      worst = std::max(worst, std::fabs(errors[k]));
      spread_worst = std::max(spread_worst, std::fabs(errors[k] - common));
      mean += errors[k];
      if (std::fabs(errors[k]) > kLimitDb) ++over;
      ++cases;
    }
    ++windows;
  }

  void merge(const Tally& other) {
    worst = std::max(worst, other.worst);
    common_worst = std::max(common_worst, other.common_worst);
    spread_worst = std::max(spread_worst, other.spread_worst);
    mean += other.mean;
    over += other.over;
    cases += other.cases;
    windows += other.windows;
  }
};

void print_tally(Bench& bench, const std::string& name, const Tally& tally, bool per_carrier) {
  char text[320];
  std::snprintf(text, sizeof text,
                "%-42s worst %.2f, mean %+.2f, common %.2f, per carrier %.2f, over %d of %d",
                name.c_str(), tally.worst, tally.cases ? tally.mean / tally.cases : 0.0,
                tally.common_worst, tally.spread_worst, tally.over, tally.cases);
  std::string line = text;
  if (per_carrier) {
    line += ", mean/worst by carrier";
    for (size_t k = 0; k < tally.sum.size(); ++k) {
      std::snprintf(text, sizeof text, " %+.2f/%.2f", tally.sum[k] / tally.windows,
                    tally.worst_carrier[k]);
      line += text;
    }
  }
  bench.note(line);
}

// =============================================================================
// Model runs
// =============================================================================

void schedule_moves(Scenario& scenario, const EvmStudyPlan& plan) {
  if (plan.swap_window < 0) return;
  for (size_t k = 0; k < plan.setup.carriers.size(); ++k) {
    const CarrierSpec& after = plan.swapped.carriers[k];
    if (after.offset_hz == plan.setup.carriers[k].offset_hz &&
        after.power_db == plan.setup.carriers[k].power_db) {
      continue;
    }
    scenario.source().schedule(
        CarrierChange{plan.swap_window + 1, static_cast<int>(k), after.offset_hz, after.power_db});
  }
}

// The model with the same programming, reports and commit point as the tests
void run_model(Scenario& scenario, Replay& replay, const EvmStudyPlan& plan) {
  Bench& bench = scenario.bench();
  const uint64_t symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
  std::vector<uint64_t> markers;
  for (int w = 0; w <= plan.windows; ++w) markers.push_back(w * symbol_beats);
  if (plan.swap_window >= 0) {
    replay.push_until(markers[plan.swap_window] + bench.latency() + kReadBeats, markers);
    replay.apply(scenario.table_writes(plan.swapped));
    replay.commit();
  }
  replay.push_until(plan.windows * symbol_beats, markers);
  replay.flush();
}

// The record of the bank that a window used
const kcf::BuildRecord* bank_record(const kcf::Model& model, const kcf::WindowRecord& window) {
  const kcf::BuildRecord* found = nullptr;
  for (const kcf::BuildRecord& build : model.builds()) {
    if (build.abandoned || build.bank != window.bank) continue;
    if (build.complete_cycle > window.start_cycle) break;
    found = &build;
  }
  return found;
}

struct Shares {
  std::vector<double> present;
  std::vector<double> pulse;
  std::vector<double> measured;
  int windows = 0;
};

// =============================================================================
// One plan
// =============================================================================

void study_plan(TestContext& context, const EvmStudyPlan& plan, std::vector<Tally>& tallies,
                std::vector<FixedStats>& fixed, double& injected_mismatch) {
  Bench& bench = context.bench;
  const std::vector<Candidate> list = candidates();
  const int lanes = bench.config().lanes;
  const int carriers = static_cast<int>(plan.setup.carriers.size());

  // The double-precision form of the fixed-point variants
  size_t reference = list.size();
  for (size_t c = 0; c < list.size(); ++c) {
    const Candidate& candidate = list[c];
    if (candidate.kind == Kind::NoiseSpectrum && candidate.points == kPerLane &&
        candidate.ratio && !candidate.fractional && candidate.fold == 2) {
      reference = c;
    }
  }
  Shares shares;
  shares.present.assign(carriers, 0.0);
  shares.pulse.assign(carriers, 0.0);
  shares.measured.assign(carriers, 0.0);

  for (int s = 0; s < context.estimate_seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    Scenario scenario(seeded, plan.setup);
    schedule_moves(scenario, plan);
    Replay replay(scenario, true);
    run_model(scenario, replay, plan);

    const OfdmSource& source = scenario.source();
    const kcf::Model& model = replay.model();
    const int symbol = source.symbol_length();
    const uint64_t symbol_beats = symbol / lanes;
    const std::vector<Complex>& output = replay.output();
    std::vector<Complex> d(output.size());
    for (size_t n = 0; n < output.size(); ++n) {
      d[n] = Complex(source.i()[n], source.q()[n]) / 32768.0 - output[n];
    }

    for (const kcf::UpdateRecord& update : model.updates()) {
      if (update.commit || !update.started) continue;
      const kcf::WindowRecord& window = model.windows()[update.measured_window];
      if (window.first_beat < 0) continue;
      const int w = static_cast<int>(window.first_beat / static_cast<int64_t>(symbol_beats));
      if (w < kFirstChecked || w >= plan.windows - 1) continue;
      const kcf::BuildRecord* record = bank_record(model, window);
      if (record == nullptr) bench.fail(plan.name + ": window without a bank record");

      // Window span, D and the reports in full-scale units
      const size_t first = static_cast<size_t>(window.first_beat) * lanes;
      const size_t end = first + static_cast<size_t>(update.length) * lanes;
      const double samples = static_cast<double>(update.length) * lanes;
      const double injected = update.injected / kFullScale;
      double direct = 0.0;
      for (size_t n = first; n < end; ++n) direct += std::norm(d[n]);
      injected_mismatch = std::max(injected_mismatch, std::fabs(direct - injected) / injected);

      // Bands from the table of the record and the occupied widths
      std::vector<Band> bands;
      for (int k = 0; k < carriers; ++k) {
        const int64_t offset = record->table[k].offset;
        const double centre = std::nearbyint(offset * static_cast<double>(symbol) / 4294967296.0);
        const int width = source.subcarriers(k);
        bands.push_back(Band{centre - width / 2 - 0.5, centre - width / 2 + width - 0.5});
      }

      // Measured EVM and the testbench's own error energy per sample
      std::vector<double> measured(carriers);
      std::vector<double> error_energy(carriers);
      for (int k = 0; k < carriers; ++k) {
        measured[k] = measure_evm2(source, k, output, w, w + 1);
        double reference = 0.0;
        for (const Complex& value : source.reference(w, k)) reference += std::norm(value);
        error_energy[k] = measured[k] * reference;
      }

      // Pulse spectrum on the symbol grid, and the present split in double
      const std::vector<double> pulse_grid =
          power_spectrum(pulse_phase(record->pulse, symbol));
      const std::vector<double> pulse_share = band_shares(pulse_grid, bands, symbol, false);
      double split = 0.0;
      std::vector<double> present_share(carriers);
      for (int k = 0; k < carriers; ++k) {
        present_share[k] = record->table[k].enable
                               ? std::pow(record->weight[k] / 131072.0, 2) * record->energy[k]
                               : 0.0;
        split += present_share[k];
      }
      for (int k = 0; k < carriers; ++k) {
        shares.present[k] += present_share[k] / split;
        shares.pulse[k] += pulse_share[k];
        shares.measured[k] += error_energy[k] * samples / injected;
      }
      ++shares.windows;

      std::vector<std::vector<double>> window_errors(list.size());
      for (size_t c = 0; c < list.size(); ++c) {
        const Candidate& candidate = list[c];
        std::vector<double> estimate(carriers, 0.0);  // EVM^2
        switch (candidate.kind) {
          case Kind::Present:
            for (int k = 0; k < carriers; ++k) {
              estimate[k] = injected * present_share[k] / split /
                            (samples * update.power[k] / kFullScale);
            }
            break;
          case Kind::PulseSplit: {
            const std::vector<double> share =
                candidate.points == 0
                    ? pulse_share
                    : band_shares(power_spectrum(pulse_phase(record->pulse, candidate.points)),
                                  bands, symbol, candidate.fractional);
            for (int k = 0; k < carriers; ++k) {
              estimate[k] = injected * share[k] / (samples * update.power[k] / kFullScale);
            }
            break;
          }
          case Kind::NoiseSpectrum: {
            const BlockEnergy energy =
                block_energy(d, first, end, bands, symbol, candidate, lanes);
            for (int k = 0; k < carriers; ++k) {
              const double inside =
                  candidate.ratio ? injected * energy.inside[k] / energy.total : energy.inside[k];
              estimate[k] = inside / (samples * update.power[k] / kFullScale);
            }
            break;
          }
          case Kind::NoiseFixed: {
            const BlockEnergy energy =
                fixed_energy(d, first, end, bands, symbol, candidate, lanes, fixed[c]);
            for (int k = 0; k < carriers; ++k) {
              estimate[k] = injected * energy.inside[k] / energy.total /
                            (samples * update.power[k] / kFullScale);
            }
            break;
          }
          case Kind::Oracle:
            for (int k = 0; k < carriers; ++k) {
              estimate[k] = error_energy[k] / (update.power[k] / kFullScale);
            }
            break;
        }

        // CAR_EVM resolution, log2 of EVM^2 in Q8.8
        std::vector<double> errors(carriers);
        for (int k = 0; k < carriers; ++k) {
          const double code = std::nearbyint(256.0 * std::log2(estimate[k]));
          errors[k] = 10.0 * std::log10(2.0) * code / 256.0 - to_db(measured[k]);
        }
        tallies[c].add(errors);
        window_errors[c] = errors;
      }
      for (size_t c = 0; c < list.size() && reference < list.size(); ++c) {
        if (list[c].kind != Kind::NoiseFixed || list[c].early) continue;
        for (int k = 0; k < carriers; ++k) {
          fixed[c].difference = std::max(
              fixed[c].difference, std::fabs(window_errors[c][k] - window_errors[reference][k]));
        }
      }
    }
  }

  // Where the injected energy lands, mean share of D per carrier
  char text[80];
  std::string line = plan.name + ": share of D by carrier, present split / pulse / measured:";
  for (int k = 0; k < carriers; ++k) {
    std::snprintf(text, sizeof text, " %.3f/%.3f/%.3f", shares.present[k] / shares.windows,
                  shares.pulse[k] / shares.windows, shares.measured[k] / shares.windows);
    line += text;
  }
  bench.note(line);
}

// Bands of the plan's rule on the symbol grid: lo = (offset >> 16) - W / 2,
// hi = lo + W, in units of Fs / 2^16, with W the occupied width
std::vector<Band> plan_bands(const OfdmSource& source, const std::vector<kcf::CarrierEntry>& table,
                             int carriers) {
  const int symbol = source.symbol_length();
  std::vector<Band> bands;
  for (int k = 0; k < carriers; ++k) {
    const int64_t width = std::llround(source.subcarriers(k) * 65536.0 / symbol);
    const int64_t low = (int64_t{table[k].offset} >> 16) - (width >> 1);
    const double scale = symbol / 65536.0;
    bands.push_back(Band{low * scale, (low + width) * scale});
  }
  return bands;
}

// Band sums of a window by the recipes of the specification, from the
// differences of every output beat
kcf::BandSums recipe_sums(const std::vector<std::array<Complex, 2>>& difference, int64_t first,
                          int64_t end, const std::vector<kcf::BandEdges>& bands, int lanes) {
  kcf::BandSums sums;
  sums.band.assign(bands.size(), 0);
  const int64_t size = static_cast<int64_t>(difference.size());
  for (int64_t h = (first + 255) / 256; 256 * h < end; ++h) {
    std::vector<kcf::BandValue> blocks[2];
    for (int lane = 0; lane < lanes; ++lane) {
      kcf::BandFold fold(lanes, lane);
      for (int64_t beat = 256 * (h - 1); beat < 256 * h + 256; ++beat) {
        const Complex value =
            beat >= 0 && beat < size ? difference[beat][lane] : Complex(0.0, 0.0);
        fold.push(static_cast<int32_t>(value.real()), static_cast<int32_t>(value.imag()),
                  blocks[lane]);
      }
    }
    const std::vector<kcf::BandValue> spectrum =
        lanes == 2 ? kcf::band_join(kcf::band_fft(blocks[0]), kcf::band_fft(blocks[1]))
                   : kcf::band_fft(blocks[0]);
    kcf::add_block_power(spectrum, bands, lanes, sums);
  }
  return sums;
}

}  // namespace

// =============================================================================
// Band estimate in the loop
// =============================================================================

// The model's own band sums of every window update, checked against the
// recipes run on each block apart and against the study form, and the loop
// gain that the estimate gives. The hook returns nothing, so the model keeps
// its estimate.
void use_band_estimate(Scenario& scenario, Replay& replay, LoopGain* gain) {
  Bench& bench = scenario.bench();
  const int lanes = bench.config().lanes;
  const int carriers = scenario.source().carriers();
  const OfdmSource* source = &scenario.source();
  Bench* checker = &bench;
  if (gain != nullptr && gain->xx.empty()) {
    gain->xx.assign(carriers, 0.0);
    gain->xy.assign(carriers, 0.0);
    gain->yy.assign(carriers, 0.0);
  }
  struct Previous {
    int64_t end_beat = -1;
    std::vector<int32_t> offsets;
    std::vector<double> log_weight;
    std::vector<double> log_evm;
  };
  auto previous = std::make_shared<Previous>();
  Candidate candidate{"band", Kind::NoiseFixed, kPerLane, false, Taper::Sine, 1, true, 2, 17};
  replay.model().set_estimate_hook([=](const kcf::EstimateQuery& query) {
    const std::vector<Band> bands = plan_bands(*source, query.table, carriers);
    const size_t end = static_cast<size_t>(query.end_beat) * lanes;
    if (query.difference->size() * lanes < end) {
      checker->fail("differences of the window incomplete at its update");
    }
    std::vector<Complex> d(end);
    for (size_t n = 0; n < end; ++n) d[n] = (*query.difference)[n / lanes][n % lanes] / 32768.0;
    FixedStats stats;
    const BlockEnergy energy =
        fixed_energy(d, static_cast<size_t>(query.first_beat) * lanes, end, bands,
                     source->symbol_length(), candidate, lanes, stats);

    // The recipes, the study form and the model's sums must agree
    std::vector<kcf::BandEdges> edges;
    for (int k = 0; k < carriers; ++k) {
      const int width = static_cast<int>(
          std::llround(source->subcarriers(k) * 65536.0 / source->symbol_length()));
      edges.push_back(kcf::band_edges(query.table[k].enable, query.table[k].offset,
                                      static_cast<uint16_t>(width)));
    }
    const kcf::BandSums sums =
        recipe_sums(*query.difference, query.first_beat, query.end_beat, edges, lanes);
    if (static_cast<double>(sums.total) != energy.total || sums.total != query.band_total) {
      checker->fail("band sums of the recipes, the study form and the model differ");
    }
    for (int k = 0; k < carriers; ++k) {
      if (static_cast<double>(sums.band[k]) != energy.inside[k] ||
          sums.band[k] != query.band.at(k)) {
        checker->fail("band sum of carrier " + std::to_string(k) +
                      " differs between the recipes, the study form and the model");
      }
    }

    std::vector<double> evm2(carriers, 0.0);
    const double samples = static_cast<double>(query.length) * lanes;
    for (int k = 0; k < carriers; ++k) {
      if (!query.table[k].enable || query.power[k] == 0 || sums.band[k] == 0) continue;
      evm2[k] = (query.injected / kFullScale) * static_cast<double>(sums.band[k]) /
                static_cast<double>(sums.total) / (samples * query.power[k] / kFullScale);
    }

    // Loop gain as the change of log2 EVM^2 against the change of log2 w
    // between consecutive windows of one table, both against their mean
    std::vector<int32_t> offsets;
    std::vector<double> log_weight(carriers), log_evm(carriers);
    bool usable = true;
    for (int k = 0; k < carriers; ++k) {
      offsets.push_back(query.table[k].enable ? query.table[k].offset : INT32_MIN);
      usable = usable && query.table[k].enable && evm2[k] > 0.0 && query.weight[k] > 0;
      log_weight[k] = usable ? std::log2(static_cast<double>(query.weight[k])) : 0.0;
      log_evm[k] = usable ? std::log2(evm2[k]) : 0.0;
    }
    if (gain != nullptr && usable && previous->end_beat == query.first_beat &&
        previous->offsets == offsets) {
      double mean_x = 0.0, mean_y = 0.0;
      for (int k = 0; k < carriers; ++k) {
        mean_x += (log_weight[k] - previous->log_weight[k]) / carriers;
        mean_y += (log_evm[k] - previous->log_evm[k]) / carriers;
      }
      for (int k = 0; k < carriers; ++k) {
        const double x = log_weight[k] - previous->log_weight[k] - mean_x;
        const double y = log_evm[k] - previous->log_evm[k] - mean_y;
        gain->xx[k] += x * x;
        gain->xy[k] += x * y;
        gain->yy[k] += y * y;
      }
      ++gain->pairs;
    }
    *previous = Previous{usable ? query.end_beat : -1, offsets, log_weight, log_evm};
    return std::vector<double>{};
  });
}

void print_loop_gain(Bench& bench, const LoopGain& gain) {
  std::string line = "loop gain d lg EVM^2 / d lg w by carrier (least squares, " +
                     std::to_string(gain.pairs) + " window pairs):";
  double xx = 0.0, xy = 0.0;
  char text[64];
  for (size_t k = 0; k < gain.xx.size(); ++k) {
    std::snprintf(text, sizeof text, " %.2f", gain.xx[k] > 0.0 ? gain.xy[k] / gain.xx[k] : 0.0);
    line += text;
    xx += gain.xx[k];
    xy += gain.xy[k];
  }
  std::snprintf(text, sizeof text, ", pooled %.2f", xx > 0.0 ? xy / xx : 0.0);
  bench.note(line + text);
}

// =============================================================================
// Study over the plans of a test
// =============================================================================

void study_evm(TestContext& context, const std::vector<EvmStudyPlan>& plans) {
  Bench& bench = context.bench;
  const std::vector<Candidate> list = candidates();
  std::vector<FixedStats> fixed(list.size());
  double injected_mismatch = 0.0;
  char text[240];

  // Further sets outside the tests, run with fair_estimate: its single
  // carriers at three further offsets across a bin of a 256-point FFT, two
  // carriers 10 dB apart whose channels touch, and carriers at both band edges
  std::vector<EvmStudyPlan> further;
  for (const EvmStudyPlan& plan : plans) {
    if (plan.setup.carriers.size() != 1 || plan.swap_window >= 0) continue;
    for (int quarter = 1; quarter < 4; ++quarter) {
      EvmStudyPlan copy = plan;
      copy.setup.carriers[0].offset_hz += quarter * bench.sample_rate() / 1024.0;
      copy.name = plan.name + ", " + std::to_string(quarter) + "/4 bin higher";
      further.push_back(copy);
    }
  }
  if (!further.empty()) {
    const bool large = bench.config().lanes == 2;
    EvmStudyPlan touching;
    touching.name = "100 and 20 MHz channels touching, 10 dB apart";
    touching.setup.carriers = {carrier_at(100, 0.0), carrier_at(20, 60e6)};
    touching.setup.carriers[1].power_db = -10.0;
    touching.setup.rms_dbfs = -13.0;
    touching.setup.threshold_db = 6.0;
    further.push_back(touching);
    EvmStudyPlan edges = touching;
    edges.name = "100 and 20 MHz channels at the band edges, 10 dB apart";
    edges.setup.carriers = {carrier_at(100, large ? 392e6 : 171e6),
                            carrier_at(20, large ? -432e6 : -211e6)};
    edges.setup.carriers[1].power_db = -10.0;
    further.push_back(edges);
  }

  auto run_group = [&](const std::vector<EvmStudyPlan>& group, const char* summary) {
    std::vector<Tally> overall(list.size());
    for (const EvmStudyPlan& plan : group) {
      std::vector<Tally> tallies(list.size());
      study_plan(context, plan, tallies, fixed, injected_mismatch);
      std::snprintf(text, sizeof text,
                    "%s, %d seeds from %llu: estimate minus measured EVM in dB", plan.name.c_str(),
                    context.estimate_seeds, static_cast<unsigned long long>(context.seed));
      bench.note(text);
      for (size_t c = 0; c < list.size(); ++c) {
        print_tally(bench, list[c].name, tallies[c], true);
        overall[c].merge(tallies[c]);
      }
    }
    if (group.size() < 2) return;
    bench.note(summary);
    for (size_t c = 0; c < list.size(); ++c) print_tally(bench, list[c].name, overall[c], false);
  };
  run_group(plans, "every set of the test:");
  run_group(further, "every further set:");
  for (size_t c = 0; c < list.size(); ++c) {
    if (list[c].kind != Kind::NoiseFixed) continue;
    std::snprintf(text, sizeof text, "%s: %d inputs saturated, largest rotator input %lld",
                  list[c].name, fixed[c].clipped, static_cast<long long>(fixed[c].largest));
    std::string line = text;
    if (!list[c].early) {
      std::snprintf(text, sizeof text, ", at most %.2f dB from double precision",
                    fixed[c].difference);
      line += text;
    }
    bench.note(line);
  }
  std::snprintf(text, sizeof text, "D against the sum of |x - y|^2, largest difference %.1e",
                injected_mismatch);
  bench.note(text);
  if (injected_mismatch > 1e-9) {
    bench.fail("injected energy of the model does not match the output");
  }
}

}  // namespace kcf_tb
