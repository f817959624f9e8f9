// =============================================================================
// kcf_dpd_model_obs_test.cpp
// Self-test of the capture and alignment model
// =============================================================================

#include <algorithm>
#include <cmath>
#include <complex>
#include <random>
#include <string>
#include <vector>

#include "kcf_dpd_model.h"
#include "kcf_dpd_model_obs.h"
#include "kcf_dpd_model_test.h"

using namespace kcf_dpd;
using kcf_dpd_test::check;

namespace {

constexpr double kPi = 3.14159265358979323846;
using Complex = std::complex<double>;

// =============================================================================
// Stimulus
// =============================================================================

// Random tones within +/- band of the sample rate, so that the value at any
// position, also between samples, is known exactly
class ToneSignal {
 public:
  ToneSignal(uint64_t seed, double band, double rms, int tones = 24) {
    std::mt19937_64 rng(seed);
    std::uniform_real_distribution<double> frequency(-band, band);
    std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
    for (int t = 0; t < tones; ++t) {
      frequencies_.push_back(frequency(rng));
      phases_.push_back(phase(rng));
    }
    scale_ = rms * 32768.0 / std::sqrt(static_cast<double>(tones));
  }

  Complex at(double position) const {
    Complex sum = 0.0;
    for (size_t t = 0; t < frequencies_.size(); ++t) {
      sum += std::polar(1.0, 2.0 * kPi * frequencies_[t] * position + phases_[t]);
    }
    return sum * scale_;
  }

  static Sample quantize(const Complex& value) {
    auto component = [](double x) {
      return static_cast<int16_t>(std::clamp(std::nearbyint(x), -32768.0, 32767.0));
    };
    return Sample{component(value.real()), component(value.imag())};
  }

 private:
  std::vector<double> frequencies_;
  std::vector<double> phases_;
  double scale_;
};

Complex to_value(Sample sample) { return Complex(sample.i, sample.q); }

// Drives the capture unit alone, one edge per call, with both streams moving
// unless told otherwise
class UnitDriver {
 public:
  explicit UnitDriver(const Config& config) : config_(config), unit_(config) {}

  ObsModel& unit() { return unit_; }
  uint64_t cycle() const { return cycle_; }

  Sample tap_sample(int64_t m) const { return tap_(m); }
  Sample obs_sample(int64_t n) const { return obs_(n); }

  void set_tap(Sample (*source)(int64_t)) { tap_ = source; }
  void set_obs(Sample (*source)(int64_t)) { obs_ = source; }

  ObsEvents edge(bool tap = true, bool orx = true, bool trigger = false,
                 bool user = false, uint16_t amp0 = 0, uint16_t amp1 = 0) {
    ObsEdge edge;
    edge.cycle = cycle_;
    edge.step = tap;
    edge.tap_valid = tap;
    for (int lane = 0; lane < config_.lanes; ++lane) {
      edge.tap_input[lane] = tap_(tap_count_ + lane);
      edge.tap_output[lane] = Sample{static_cast<int16_t>(-edge.tap_input[lane].i),
                                     edge.tap_input[lane].q};
      edge.orx[lane] = obs_(obs_count_ + lane);
    }
    edge.tap_amp[0] = amp0;
    edge.tap_amp[1] = amp1;
    edge.tap_user = user;
    edge.orx_valid = orx;
    edge.trigger = trigger;
    ObsEvents events;
    unit_.clock(edge, events);
    if (tap) tap_count_ += config_.lanes;
    if (orx) obs_count_ += config_.lanes;
    ++cycle_;
    return events;
  }

  void run(int cycles) {
    for (int n = 0; n < cycles; ++n) edge();
  }

  bool write(uint32_t addr, uint32_t data) {
    return unit_.access(addr, true, data, cycle_).error;
  }

  bool command(uint32_t bit) { return unit_.command(bit, cycle_); }

  uint32_t read(uint32_t addr) { return unit_.access(addr, false, 0, cycle_).rdata; }

 private:
  Config config_;
  ObsModel unit_;
  uint64_t cycle_ = 0;
  int64_t tap_count_ = 0;
  int64_t obs_count_ = 0;
  Sample (*tap_)(int64_t) = [](int64_t m) {
    return Sample{static_cast<int16_t>(m * 7 % 30011 - 15000),
                  static_cast<int16_t>(m * 13 % 29989 - 14000)};
  };
  Sample (*obs_)(int64_t) = [](int64_t n) {
    return Sample{static_cast<int16_t>(n * 11 % 20011 - 10000),
                  static_cast<int16_t>(-(n * 3 % 19997) + 9000)};
  };
};

bool same(Sample a, Sample b) { return a.i == b.i && a.q == b.q; }

Complex gain_value_of(int32_t gain_i, int32_t gain_q) {
  return Complex(gain_i / 65536.0, gain_q / 65536.0);
}

// Runs until the capture completes or aborts, returning the cycle of the pulse
uint64_t run_to_pulse(UnitDriver& driver, bool* aborted, int limit = 10000) {
  for (int n = 0; n < limit; ++n) {
    const uint64_t cycle = driver.cycle();
    const ObsEvents events = driver.edge();
    if (events.capture_done || events.capture_aborted) {
      *aborted = events.capture_aborted;
      return cycle;
    }
  }
  *aborted = true;
  return 0;
}

}  // namespace

// =============================================================================
// Fractional delay filter
// =============================================================================

KCF_DPD_MODEL_CASE(frac_table) {
  const FracTable& table = frac_coefficients();
  const int32_t half[8] = {-401, 2551, -9339, 39957, 39957, -9339, 2551, -401};
  for (int k = 0; k < kFracTaps; ++k) {
    check(table[0][k] == (k == 3 ? 65536 : 0), "phase 0 is the identity");
    check(table[32][k] == half[k], "phase 32 tap " + std::to_string(k));
  }
  int32_t worst_sum = 0;
  int64_t worst_magnitude = 0;
  for (int phase = 0; phase < kPhases; ++phase) {
    int32_t sum = 0;
    int64_t magnitude = 0;
    for (int k = 0; k < kFracTaps; ++k) {
      sum += table[phase][k];
      magnitude += std::abs(table[phase][k]);
      check(table[phase][k] >= -131072 && table[phase][k] <= 131071, "18-bit tap");
    }
    worst_sum = std::max(worst_sum, std::abs(sum - 65536));
    worst_magnitude = std::max(worst_magnitude, magnitude);
  }
  check(worst_sum <= 4, "every phase sums to one within rounding");
  check(worst_magnitude <= static_cast<int64_t>(1.5945 * 65536.0 + 1.0),
        "magnitudes sum to at most 1.5945");
}

KCF_DPD_MODEL_CASE(frac_delay_error) {
  // A tone set within 0.1 Fs, delayed by every phase, against the exact value
  const ToneSignal signal(11, 0.1, 0.3);
  double worst = -200.0;
  for (int phase = 0; phase < kPhases; ++phase) {
    double error = 0.0;
    double power = 0.0;
    for (int s = 100; s < 600; ++s) {
      std::array<Sample, kFracTaps> window{};
      for (int k = 0; k < kFracTaps; ++k) {
        window[k] = ToneSignal::quantize(signal.at(s + kFracAhead - k));
      }
      const Complex word = to_value(frac_filter(window, phase));
      const Complex exact = signal.at(s - phase / 64.0);
      error += std::norm(word - exact);
      power += std::norm(exact);
    }
    worst = std::max(worst, 10.0 * std::log10(error / power));
  }
  check(worst < -60.0, "error of the delay within 0.1 Fs below -60 dB, " +
                           std::to_string(worst));
}

KCF_DPD_MODEL_CASE(gain_product_hand) {
  check(same(gain_product(Sample{1000, -2000}, 0x10000, 0), Sample{1000, -2000}),
        "unity gain");
  check(same(gain_product(Sample{1000, -2000}, 0, 0x10000), Sample{2000, 1000}),
        "gain j");
  check(same(gain_product(Sample{1, 0}, 32768, 0), Sample{1, 0}), "half rounds up");
  check(same(gain_product(Sample{-1, 0}, 32768, 0), Sample{0, 0}),
        "minus half rounds up to zero");
  check(same(gain_product(Sample{3, 0}, 32768, 0), Sample{2, 0}), "1.5 rounds to 2");
  check(same(gain_product(Sample{32767, 32767}, 131071, 131071), Sample{0, 32767}),
        "saturation of Q");
  check(same(gain_product(Sample{-32768, 0}, -131072, 0), Sample{32767, 0}),
        "saturation of the most negative product");
  check(same(gain_product(Sample{-32768, -32768}, 131071, 0), Sample{-32768, -32768}),
        "negative limit");
}

// =============================================================================
// Capture control
// =============================================================================

KCF_DPD_MODEL_CASE(capture_software_words) {
  for (const Config& config : {Config::large(), Config::small()}) {
    UnitDriver driver(config);
    check(!driver.write(reg::kCapDelay, 5 | (0u << 16)), "delay write");
    check(!driver.write(reg::kCapGainI, 0x8000), "gain write");
    driver.run(10);

    // Arm, wait for the fill, trigger
    check(!driver.command(reg::kCmdArm), "arm accepted");
    const uint64_t arm_cycle = driver.cycle();
    driver.edge();
    check(driver.unit().status_bits() & reg::kStatusArmed, "armed after the arm");
    check(driver.write(reg::kCapDelay, 7), "settings locked while armed");
    driver.run(3);
    check(!driver.command(reg::kCmdTrigger), "software trigger");
    const uint64_t trigger_cycle = driver.cycle();
    driver.edge();
    const int lanes = config.lanes;
    const int64_t moved = static_cast<int64_t>(trigger_cycle - arm_cycle - 1) * lanes;
    check(moved < 5 + kFillMargin, "trigger before the fill is done");
    check(driver.unit().state() == ObsModel::State::kArmed, "remembered, still armed");
    while (driver.unit().state() == ObsModel::State::kArmed) driver.edge();
    const uint64_t start = driver.unit().start_cycle();
    const int64_t fill_at_start = static_cast<int64_t>(start - arm_cycle - 1) * lanes;
    check(fill_at_start >= 5 + kFillMargin && fill_at_start - lanes < 5 + kFillMargin,
          "start in the first cycle with F >= D + 8");

    bool aborted = false;
    const uint64_t pulse = run_to_pulse(driver, &aborted);
    check(!aborted, "completes");
    check(pulse == start + capture_span(config, 0) + 1, "done in c_end + 1");
    check(driver.unit().valid(), "valid after completion");

    const int64_t m0 = driver.unit().start_tap_sample();
    const int64_t n0 = driver.unit().start_obs_sample();
    bool words = true;
    for (int k = 0; k < kCaptureSamples; ++k) {
      const Sample tap = driver.tap_sample(m0 + k - 5);
      const Sample obs = driver.obs_sample(n0 + k);
      const Sample half = gain_product(obs, 0x8000, 0);
      words &= same(driver.unit().tx_words()[k], tap);
      words &= same(driver.unit().obs_words()[k], half);
    }
    check(words, "words are t(m0 + k - D) and g o(n0 + k)");
  }
}

KCF_DPD_MODEL_CASE(capture_level_lane1) {
  UnitDriver driver(Config::large());
  driver.write(reg::kCapCtrl, kTriggerLevel);
  driver.write(reg::kCapLevel, 20000);
  driver.command(reg::kCmdArm);
  driver.edge();
  driver.run(6);

  // Equal to the level is no trigger; above it in lane 1 starts at lane 1
  driver.edge(true, true, false, false, 20000, 20000);
  check(driver.unit().state() == ObsModel::State::kArmed, "a = L does not trigger");
  const uint64_t start = driver.cycle();
  driver.edge(true, true, false, false, 100, 20001);
  check(driver.unit().state() == ObsModel::State::kCapture, "a > L in lane 1 starts");
  check(driver.unit().start_lane() == 1, "start lane 1");
  check(driver.unit().start_tap_sample() % 2 == 1, "m0 is odd");
  bool aborted = false;
  const uint64_t pulse = run_to_pulse(driver, &aborted);
  check(!aborted && pulse == start + 2058 + 1 + 1, "c_end = c0 + 2058 + l0");
  const int64_t m0 = driver.unit().start_tap_sample();
  const int64_t n0 = driver.unit().start_obs_sample();
  check(n0 == m0, "coincident start on free-running streams");
  check(same(driver.unit().tx_words()[0], driver.tap_sample(m0)), "first word");
  check(same(driver.unit().tx_words()[4095], driver.tap_sample(m0 + 4095)),
        "last word");
}

KCF_DPD_MODEL_CASE(capture_marker_before_fill) {
  UnitDriver driver(Config::small());
  driver.write(reg::kCapCtrl, kTriggerMarker);
  driver.write(reg::kCapDelay, 20);
  driver.command(reg::kCmdArm);
  driver.edge();
  driver.edge(true, true, false, true);
  driver.run(40);
  check(driver.unit().state() == ObsModel::State::kArmed, "marker before the fill is lost");
  driver.edge(true, true, false, true);
  check(driver.unit().state() == ObsModel::State::kCapture, "marker after the fill starts");
}

KCF_DPD_MODEL_CASE(capture_external_and_sources) {
  UnitDriver driver(Config::large());
  driver.write(reg::kCapCtrl, kTriggerExternal);
  driver.command(reg::kCmdArm);
  driver.edge();
  driver.run(10);
  driver.command(reg::kCmdTrigger);
  driver.edge();
  check(driver.unit().state() == ObsModel::State::kArmed, "software trigger ignored");
  driver.edge(false, true, true);
  check(driver.unit().state() == ObsModel::State::kArmed,
        "external trigger without a tap move is remembered");
  driver.edge();
  check(driver.unit().state() == ObsModel::State::kCapture,
        "remembered trigger starts on the next move");
}

KCF_DPD_MODEL_CASE(capture_abort_rules) {
  for (const Config& config : {Config::large(), Config::small()}) {
    UnitDriver driver(config);
    driver.command(reg::kCmdArm);
    driver.edge();
    driver.run(8);
    driver.command(reg::kCmdTrigger);
    driver.edge();
    check(driver.unit().state() == ObsModel::State::kCapture, "started");
    driver.run(100);
    const uint64_t gap = driver.cycle();
    driver.edge(true, false);
    check(driver.unit().state() == ObsModel::State::kIdle, "observation gap aborts");
    const ObsEvents events = driver.edge();
    check(events.capture_aborted && !events.capture_done, "aborting in the next cycle");
    check(driver.cycle() == gap + 2, "pulse one cycle after the gap");
    check(driver.unit().aborted() && !driver.unit().valid(), "aborted flag");
    check(!driver.unit().words_known(), "words of an aborted capture unknown");

    // A transmit stall in the last write cycle aborts with no done
    driver.command(reg::kCmdArm);
    driver.edge();
    check(!driver.unit().aborted(), "arm clears the aborted flag");
    driver.run(8);
    driver.command(reg::kCmdTrigger);
    const uint64_t start = driver.cycle();
    driver.edge();
    driver.run(capture_span(config, 0) - 1);
    driver.edge(false, true);
    const ObsEvents last = driver.edge();
    check(driver.cycle() == start + capture_span(config, 0) + 2, "stall in c_end");
    check(last.capture_aborted && !last.capture_done, "abort in c_end, no done");

    // Start with the observation stream idle
    driver.command(reg::kCmdArm);
    driver.edge();
    driver.run(8);
    driver.command(reg::kCmdTrigger);
    driver.edge(true, false);
    check(driver.unit().aborted(), "start and abort in c0");
    check(driver.edge().capture_aborted, "aborting in c0 + 1");
  }
}

KCF_DPD_MODEL_CASE(capture_arm_meets) {
  const Config config = Config::large();
  UnitDriver driver(config);
  driver.command(reg::kCmdArm);
  driver.edge();
  driver.run(8);
  driver.command(reg::kCmdTrigger);
  const uint64_t start = driver.cycle();
  driver.edge();
  driver.run(capture_span(config, 0) - 1);

  // Arm in c_end: armed, no done, not valid
  driver.command(reg::kCmdArm);
  driver.edge();
  check(driver.unit().state() == ObsModel::State::kArmed, "armed");
  const ObsEvents after = driver.edge();
  check(!after.capture_done && !after.capture_aborted, "no pulse");
  check(!driver.unit().valid(), "not valid");
  check(driver.cycle() == start + capture_span(config, 0) + 2, "arm met c_end");

  // Trigger with the arm: ignored, and not remembered
  driver.run(20);
  driver.command(reg::kCmdArm);
  driver.command(reg::kCmdTrigger);
  driver.edge();
  driver.run(20);
  check(driver.unit().state() == ObsModel::State::kArmed, "trigger with the arm ignored");

  // Alignment refused while armed
  check(driver.command(reg::kCmdAlign), "align refused while armed");
}

// =============================================================================
// Alignment
// =============================================================================

namespace {

struct Pair {
  std::vector<Sample> tx;
  std::vector<Sample> obs;
};

// Observation = gain times the transmit signal delay samples later
Pair make_pair(uint64_t seed, double delay, Complex gain, double band = 0.05) {
  const ToneSignal signal(seed, band, 0.2);
  Pair pair;
  for (int n = 0; n < kCaptureSamples; ++n) {
    pair.tx.push_back(ToneSignal::quantize(signal.at(n)));
    pair.obs.push_back(ToneSignal::quantize(gain * signal.at(n - delay)));
  }
  return pair;
}

AlignSettings range(int first, int count) {
  AlignSettings settings;
  settings.first = first;
  settings.count = count;
  return settings;
}

}  // namespace

KCF_DPD_MODEL_CASE(align_integer_and_gain) {
  const Complex gain = std::polar(0.5, 1.0);
  const Pair pair = make_pair(3, 7.0, gain);
  const AlignResult result =
      align_captures(pair.tx, pair.obs, range(-20, 64), 0, 0, 0x10000, 0);
  check(!result.not_found, "found");
  check(result.lag == 7 && result.frac == 0, "lag 7 fraction 0, got " +
                                                   std::to_string(result.lag) + " " +
                                                   std::to_string(result.frac));
  const Complex measured(result.gain_i / 65536.0, result.gain_q / 65536.0);
  check(std::abs(measured - gain) < 1e-3, "gain within 1e-3");
  check(result.metric > 65000, "metric near one");
}

KCF_DPD_MODEL_CASE(align_fraction) {
  int worst = 0;
  for (int sixtyfourths = -40; sixtyfourths <= 40; sixtyfourths += 5) {
    const double delay = 100.0 + sixtyfourths / 64.0;
    const Pair pair = make_pair(21 + sixtyfourths, delay, std::polar(1.3, -2.0));
    const AlignResult result =
        align_captures(pair.tx, pair.obs, range(90, 20), 0, 0, 0x10000, 0);
    const int measured = 64 * result.lag + result.frac;
    worst = std::max(worst, std::abs(measured - (6400 + sixtyfourths)));
  }
  check(worst <= 2, "fraction within 2/64 in one run, worst " + std::to_string(worst));
}

KCF_DPD_MODEL_CASE(align_not_found_cases) {
  const Pair pair = make_pair(5, 7.0, Complex(1.0, 0.0));

  // Peak at the first lag
  AlignResult edge = align_captures(pair.tx, pair.obs, range(7, 10), 0, 0, 0x10000, 0);
  check(edge.not_found && edge.edge && edge.lag == 7 && edge.frac == 0 &&
            edge.gain_i == 0 && edge.metric == 0,
        "peak at the first lag");
  edge = align_captures(pair.tx, pair.obs, range(-2, 10), 0, 0, 0x10000, 0);
  check(edge.not_found && edge.edge && edge.lag == 7, "peak at the last lag");

  // Floor: an unrelated tone set 20 dB down keeps the metric below one
  Pair noisy = pair;
  const ToneSignal other(77, 0.05, 0.02);
  for (int n = 0; n < kCaptureSamples; ++n) {
    noisy.obs[n] = ToneSignal::quantize(to_value(pair.obs[n]) + other.at(n));
  }
  const AlignResult open = align_captures(noisy.tx, noisy.obs, range(0, 16), 0, 0, 0x10000, 0);
  check(!open.not_found && open.metric < 0xFFFF && open.metric > 0xF000, "metric near 0.99");
  AlignSettings strict = range(0, 16);
  strict.floor = static_cast<uint16_t>(open.metric + 1);
  const AlignResult floor = align_captures(noisy.tx, noisy.obs, strict, 0, 0, 0x10000, 0);
  check(floor.not_found && floor.gain_i == open.gain_i && floor.metric == open.metric,
        "metric below the floor keeps the values");
  strict.floor = open.metric;
  check(!align_captures(noisy.tx, noisy.obs, strict, 0, 0, 0x10000, 0).not_found,
        "metric equal to the floor is found");

  // Silent observation
  const std::vector<Sample> silent(kCaptureSamples);
  const AlignResult quiet = align_captures(pair.tx, silent, range(0, 16), 0, 0, 0x10000, 0);
  check(quiet.not_found && quiet.gain_i == 0 && quiet.metric == 0, "O = 0");

  // Write-back out of range
  AlignSettings back = range(0, 16);
  back.write_back = true;
  const AlignResult far = align_captures(pair.tx, pair.obs, back, 1020, 0, 0x10000, 0);
  check(far.not_found && !far.written_back, "composed delay above 1023 63/64");
  const AlignResult fits = align_captures(pair.tx, pair.obs, back, 1016, 63, 0x10000, 0);
  check(!fits.not_found && fits.written_back && fits.idelay == 1023 && fits.fdelay == 63,
        "composed delay at the top of the range");
}

KCF_DPD_MODEL_CASE(align_write_back_compose) {
  // Residual 3 - 10/64 samples: a borrow from the integer part
  const Complex gain = std::polar(2.0, 0.5);
  const Pair pair = make_pair(9, 3.0 - 10.0 / 64.0, gain);
  AlignSettings settings = range(-4, 16);
  settings.write_back = true;
  const AlignResult result =
      align_captures(pair.tx, pair.obs, settings, 40, 5, 0x8000, 0x1000);
  check(result.written_back, "written back");
  const int expected = 64 * 40 + 5 + 64 * 3 - 10;
  const int composed = 64 * result.idelay + result.fdelay;
  check(std::abs(composed - expected) <= 1, "composed delay 64 D + f + 64 lag + frac");
  check(result.lag == 2 && result.frac >= 53 && result.frac <= 55, "lag 2, fraction 54");

  // New gain C / g
  const Complex old_gain(0x8000 / 65536.0, 0x1000 / 65536.0);
  const Complex composed_gain(result.cap_gain_i / 65536.0, result.cap_gain_q / 65536.0);
  check(std::abs(composed_gain - old_gain / gain) < 2e-4, "gain C / g");
}

KCF_DPD_MODEL_CASE(align_run_time) {
  check(align_cycles(Config::large(), 512, false) == 136286, "512 lags, large");
  check(align_cycles(Config::small(), 512, false) == 140776, "512 lags, small");
  check(align_cycles(Config::large(), 3, true) == 2 + 1028 + 40, "edge, large");
  check(align_cycles(Config::small(), 9, false) == 2 + 2 * 2062 + 40 + 8206 + 560,
        "9 lags, small");
}

KCF_DPD_MODEL_CASE(align_unit_timing) {
  const Config config = Config::small();
  UnitDriver driver(config);
  check(driver.command(reg::kCmdAlign), "align refused without a capture");
  driver.write(reg::kAlignCtrl, 1);
  check(driver.write(reg::kAlignRange, (600u << 16)), "count above 512 refused");
  check(driver.write(reg::kAlignRange, (100u << 16) | 1000u), "last lag above 1023 refused");
  check(!driver.write(reg::kAlignRange, (8u << 16) | 0x7FCu), "range -4, 8 lags");

  driver.command(reg::kCmdArm);
  driver.edge();
  driver.run(8);
  driver.command(reg::kCmdTrigger);
  driver.edge();
  bool aborted = false;
  run_to_pulse(driver, &aborted);
  check(!aborted && driver.unit().valid(), "capture valid");

  check(!driver.command(reg::kCmdAlign), "align accepted");
  const uint64_t start = driver.cycle();
  driver.edge();
  check(driver.unit().align_busy(), "busy from s + 1");
  check(driver.command(reg::kCmdArm), "arm refused while busy");
  check(driver.write(reg::kCapDelay, 1), "capture settings locked while busy");
  uint64_t done = 0;
  for (int n = 0; n < 200000 && done == 0; ++n) {
    const uint64_t cycle = driver.cycle();
    if (driver.edge().align_done) done = cycle;
  }
  const AlignResult& result = driver.unit().result();
  check(done == start + align_cycles(config, 8, result.edge), "completes in s + R");
  check(driver.unit().align_valid() && !driver.unit().align_busy(), "valid after");

  AlignSettings settings = range(-4, 8);
  settings.write_back = true;
  const AlignResult expected = align_captures(driver.unit().tx_words(),
                                              driver.unit().obs_words(), settings,
                                              0, 0, 0x10000, 0);
  check(result.lag_word() == expected.lag_word() && result.gain_i == expected.gain_i &&
            result.gain_q == expected.gain_q && result.metric == expected.metric &&
            result.not_found == expected.not_found,
        "published result of the words");
  check(driver.unit().valid() == !expected.written_back,
        "valid cleared only by a write-back");
}

// =============================================================================
// Write-back after a settings change
// =============================================================================

namespace {

// One tone set on the tap, and its observation through a path of 12.4 or
// 1030.4 samples with a gain
const ToneSignal& path_signal() {
  static const ToneSignal signal(41, 0.05, 0.2);
  return signal;
}

Sample path_tap(int64_t m) { return ToneSignal::quantize(path_signal().at(m)); }

Sample path_near(int64_t n) {
  return ToneSignal::quantize(Complex(0.6, 0.35) * path_signal().at(n - 12.4));
}

Sample path_far(int64_t n) {
  return ToneSignal::quantize(Complex(0.6, 0.35) * path_signal().at(n - 1030.4));
}

struct ObsSettings {
  int idelay;
  int fdelay;
  int32_t gain_i;
  int32_t gain_q;
};

void write_settings(UnitDriver& driver, const ObsSettings& settings) {
  const bool refused =
      driver.write(reg::kCapDelay, static_cast<uint32_t>(settings.idelay) |
                                       (static_cast<uint32_t>(settings.fdelay) << 16)) ||
      driver.write(reg::kCapGainI, static_cast<uint32_t>(settings.gain_i) & 0x3FFFF) ||
      driver.write(reg::kCapGainQ, static_cast<uint32_t>(settings.gain_q) & 0x3FFFF);
  check(!refused, "settings write accepted");
}

bool reads_back(UnitDriver& driver, const ObsSettings& settings) {
  const uint32_t delay = driver.read(reg::kCapDelay);
  return static_cast<int>(delay & 0x3FF) == settings.idelay &&
         static_cast<int>((delay >> 16) & 0x3F) == settings.fdelay &&
         sign_extend(driver.read(reg::kCapGainI), 18) == settings.gain_i &&
         sign_extend(driver.read(reg::kCapGainQ), 18) == settings.gain_q;
}

// Capture with the first settings, then the second written while idle
void capture_then_rewrite(UnitDriver& driver, const ObsSettings& armed,
                          const ObsSettings& written) {
  write_settings(driver, armed);
  driver.command(reg::kCmdArm);
  driver.edge();
  driver.command(reg::kCmdTrigger);
  driver.edge();
  bool aborted = false;
  run_to_pulse(driver, &aborted);
  check(!aborted && driver.unit().valid(), "capture valid");
  write_settings(driver, written);
  check(reads_back(driver, written), "registers read the settings written after the capture");
}

const AlignResult& align_to_end(UnitDriver& driver) {
  check(!driver.command(reg::kCmdAlign), "align accepted");
  bool done = false;
  for (int n = 0; n < 200000 && !done; ++n) done = driver.edge().align_done;
  check(done, "alignment completes");
  return driver.unit().result();
}

AlignSettings write_back_range(bool write_back) {
  AlignSettings settings = range(-4, 32);
  settings.write_back = write_back;
  return settings;
}

}  // namespace

KCF_DPD_MODEL_CASE(align_armed_settings) {
  const ObsSettings armed{3, 20, 0x16000, -0x2000};
  const ObsSettings written{1020, 50, 0x5000, 0x7000};
  for (const Config& config : {Config::large(), Config::small()}) {
    UnitDriver driver(config);
    driver.set_tap(&path_tap);
    driver.set_obs(&path_near);
    check(!driver.write(reg::kAlignRange, (32u << 16) | (static_cast<uint32_t>(-4) & 0x7FF)),
          "range -4, 32 lags");
    check(!driver.write(reg::kAlignCtrl, 1), "write-back on");
    capture_then_rewrite(driver, armed, written);

    // Composition with the settings of the arm; the written ones would leave
    // the delay range
    const AlignSettings settings = write_back_range(true);
    const AlignResult expected =
        align_captures(driver.unit().tx_words(), driver.unit().obs_words(), settings,
                       armed.idelay, armed.fdelay, armed.gain_i, armed.gain_q);
    const AlignResult stale =
        align_captures(driver.unit().tx_words(), driver.unit().obs_words(), settings,
                       written.idelay, written.fdelay, written.gain_i, written.gain_q);
    check(expected.written_back && stale.not_found, "case separates the two settings");
    const AlignResult& result = align_to_end(driver);
    check(result.written_back && !result.not_found, "written back");
    check(64 * result.idelay + result.fdelay ==
              64 * armed.idelay + armed.fdelay + 64 * result.peak + result.steps,
          "delay 64 D0 + f0 + 64 p + u");
    check(reads_back(driver, {expected.idelay, expected.fdelay, expected.cap_gain_i,
                              expected.cap_gain_q}),
          "registers hold the composition with the armed settings");
    const Complex gain = gain_value_of(armed.gain_i, armed.gain_q) /
                         gain_value_of(result.gain_i, result.gain_q);
    check(std::abs(gain - gain_value_of(expected.cap_gain_i, expected.cap_gain_q)) < 1e-3,
          "gain G0 / g");
    check(!driver.unit().valid(), "write-back clears valid");
  }
}

KCF_DPD_MODEL_CASE(align_armed_out_of_range) {
  const ObsSettings armed{1020, 0, 0x10000, 0};
  const ObsSettings written{500, 7, 0xC000, -0x1000};
  UnitDriver driver(Config::large());
  driver.set_tap(&path_tap);
  driver.set_obs(&path_far);
  driver.write(reg::kAlignRange, (32u << 16) | (static_cast<uint32_t>(-4) & 0x7FF));
  driver.write(reg::kAlignCtrl, 1);
  capture_then_rewrite(driver, armed, written);

  // 64 D0 + f0 plus a residual of 10.4 lies above 65535, the written
  // settings would fit
  const AlignSettings settings = write_back_range(true);
  const AlignResult stale =
      align_captures(driver.unit().tx_words(), driver.unit().obs_words(), settings,
                     written.idelay, written.fdelay, written.gain_i, written.gain_q);
  check(stale.written_back, "case separates the two settings");
  const AlignResult& result = align_to_end(driver);
  check(result.not_found && !result.written_back, "refused as not found");
  check(result.lag == 10 && result.gain_i != 0, "lag and gain published");
  check(reads_back(driver, written), "registers keep the written settings");
  check(driver.unit().valid(), "capture stays valid");

  // Without write-back the same capture is found, and the registers stay
  driver.write(reg::kAlignCtrl, 0);
  const AlignResult& open = align_to_end(driver);
  check(!open.not_found && !open.written_back && open.lag == 10, "found without write-back");
  check(reads_back(driver, written), "registers kept without write-back");
  check(driver.unit().valid(), "capture valid without write-back");
}

// =============================================================================
// Disarm
// =============================================================================

namespace {

using State = ObsModel::State;

// Arms with the source given and waits until the fill allows a start
void arm_and_fill(UnitDriver& driver, int source, uint16_t level = 0xFFFF) {
  check(!driver.write(reg::kCapCtrl, static_cast<uint32_t>(source)), "source write");
  check(!driver.write(reg::kCapLevel, level), "level write");
  check(!driver.command(reg::kCmdArm), "arm accepted");
  driver.edge();
  driver.run(kFillMargin);
  check(driver.unit().state() == State::kArmed, "armed");
}

// The pulses of the next cycles, which a disarm must not leave behind
bool quiet_after(UnitDriver& driver, int cycles) {
  bool quiet = true;
  for (int n = 0; n < cycles; ++n) {
    const ObsEvents events = driver.edge();
    quiet &= !events.capture_done && !events.capture_aborted;
  }
  return quiet && driver.unit().state() == State::kIdle;
}

// Starts a software capture and runs it for the cycles given
uint64_t start_software(UnitDriver& driver, int cycles) {
  arm_and_fill(driver, kTriggerSoftware);
  check(!driver.command(reg::kCmdTrigger), "trigger");
  for (int n = 0; n < 2000 && driver.unit().state() == State::kArmed; ++n) driver.edge();
  check(driver.unit().state() == State::kCapture, "capture started");
  driver.run(cycles);
  return driver.unit().start_cycle();
}

}  // namespace

KCF_DPD_MODEL_CASE(capture_disarm_armed) {
  for (const Config& config : {Config::large(), Config::small()}) {
    for (int source = kTriggerSoftware; source <= kTriggerLevel; ++source) {
      const std::string name = config.name() + " source " + std::to_string(source);
      UnitDriver driver(config);
      check(!driver.write(reg::kCapDelay, 12 | (5u << 16)), "delay write");
      arm_and_fill(driver, source);

      // Full-scale amplitudes never exceed the reset level; no marker, no pulse
      for (int n = 0; n < 2000; ++n) driver.edge(true, true, false, false, 0xFFFF, 0xFFFF);
      check(driver.unit().state() == State::kArmed, name + ": still armed");
      check(driver.write(reg::kCapCtrl, 0), name + ": CAP_CTRL locked while armed");
      check(driver.unit().access(reg::cap_tx(0), false, 0, driver.cycle()).error,
            name + ": window closed while armed");
      check(!driver.command(reg::kCmdArm), name + ": second arm accepted");
      driver.edge();
      driver.run(kFillMargin + 12);
      if (source != kTriggerSoftware) {
        check(!driver.command(reg::kCmdTrigger), name + ": trigger accepted");
        driver.edge(true, true, false, false, 0xFFFF, 0xFFFF);
        check(driver.unit().state() == State::kArmed,
              name + ": trigger counts only for the software source");
      }

      // Disarm: Idle from the next cycle, no pulse, nothing counted
      check(!driver.command(reg::kCmdDisarm), name + ": disarm accepted");
      driver.edge();
      check(driver.unit().state() == State::kIdle, name + ": idle after the disarm");
      check(driver.unit().status_bits() == 0, name + ": STATUS bits clear");
      check(quiet_after(driver, 5), name + ": no pulse after the disarm");
      check(driver.unit().completions() == 0 && driver.unit().aborts() == 0,
            name + ": nothing counted");
      check(driver.unit().disarms() == 1, name + ": one disarm");
      check(driver.unit().capture_settings().idelay == 12 &&
                driver.unit().capture_settings().fdelay == 5,
            name + ": settings of the arm kept");

      // Settings and window open again; a new arm takes the new settings
      check(!driver.write(reg::kCapDelay, 3), name + ": CAP_DELAY open after the disarm");
      check(!driver.unit().access(reg::cap_obs(4095), false, 0, driver.cycle()).error,
            name + ": window open after the disarm");
      arm_and_fill(driver, kTriggerSoftware);
      check(driver.unit().capture_settings().idelay == 3, name + ": new settings taken");
      check(!driver.command(reg::kCmdTrigger), name + ": trigger");
      driver.edge();
      bool aborted = false;
      run_to_pulse(driver, &aborted);
      check(!aborted && driver.unit().valid(), name + ": capture after the disarm");
      const int64_t m0 = driver.unit().start_tap_sample();
      check(same(driver.unit().tx_words()[100], driver.tap_sample(m0 + 100 - 3)),
            name + ": words of the new settings");
    }
  }
}

KCF_DPD_MODEL_CASE(capture_disarm_capture) {
  for (const Config& config : {Config::large(), Config::small()}) {
    UnitDriver driver(config);
    start_software(driver, 700);
    check(!driver.command(reg::kCmdDisarm), "disarm accepted");
    driver.edge();
    check(driver.unit().state() == State::kIdle, "idle after the disarm");
    check(!driver.unit().valid() && !driver.unit().aborted(), "flags clear");
    check(!driver.unit().words_known(), "words of a stopped capture unknown");
    check(quiet_after(driver, capture_span(config, 0)), "no pulse up to c_end and after");
    check(driver.unit().completions() == 0 && driver.unit().aborts() == 0,
          "nothing counted");
    check(driver.command(reg::kCmdAlign), "align refused");
  }
}

KCF_DPD_MODEL_CASE(capture_disarm_meets) {
  for (const Config& config : {Config::large(), Config::small()}) {
    const std::string name = config.name();

    // External trigger in the disarm cycle with the start conditions met
    {
      UnitDriver driver(config);
      arm_and_fill(driver, kTriggerExternal);
      driver.command(reg::kCmdDisarm);
      driver.edge(true, true, true);
      check(driver.unit().state() == State::kIdle, name + ": trigger in the disarm cycle");
      check(quiet_after(driver, 20), name + ": no capture after the trigger");
    }

    // A remembered trigger and the first tap move in the disarm cycle
    {
      UnitDriver driver(config);
      arm_and_fill(driver, kTriggerExternal);
      driver.edge(false, true, true);
      check(driver.unit().state() == State::kArmed, name + ": trigger remembered");
      driver.command(reg::kCmdDisarm);
      driver.edge();
      check(driver.unit().state() == State::kIdle, name + ": remembered start refused");
      check(quiet_after(driver, 20), name + ": no capture from the remembered trigger");
    }

    // Level above L in the disarm cycle
    {
      UnitDriver driver(config);
      arm_and_fill(driver, kTriggerLevel, 1000);
      driver.command(reg::kCmdDisarm);
      driver.edge(true, true, false, false, 2000, 2000);
      check(driver.unit().state() == State::kIdle, name + ": level in the disarm cycle");
    }

    // Disarm in cycle c_end: no done, not valid
    {
      UnitDriver driver(config);
      const uint64_t start = start_software(driver, 0);
      const uint64_t end = start + static_cast<uint64_t>(capture_span(config, 0));
      while (driver.cycle() < end) driver.edge();
      driver.command(reg::kCmdDisarm);
      driver.edge();
      check(driver.unit().state() == State::kIdle && !driver.unit().valid(),
            name + ": disarm in c_end");
      check(quiet_after(driver, 3), name + ": no done after c_end");
      check(driver.unit().completions() == 0, name + ": c_end not counted");
    }

    // Disarm with an observation gap in its cycle: no aborting, not aborted
    {
      UnitDriver driver(config);
      start_software(driver, 300);
      driver.command(reg::kCmdDisarm);
      driver.edge(true, false);
      check(driver.unit().state() == State::kIdle && !driver.unit().aborted(),
            name + ": disarm with a gap");
      check(quiet_after(driver, 3), name + ": no aborting");
      check(driver.unit().aborts() == 0, name + ": gap not counted");
    }

    // Disarm in the start cycle with the observation idle: no start, no abort
    {
      UnitDriver driver(config);
      arm_and_fill(driver, kTriggerExternal);
      driver.command(reg::kCmdDisarm);
      driver.edge(true, false, true);
      check(driver.unit().state() == State::kIdle && !driver.unit().aborted(),
            name + ": start with an idle observation");
      check(quiet_after(driver, 3), name + ": no aborting from c0");
    }
  }
}

KCF_DPD_MODEL_CASE(capture_disarm_idle) {
  const Config config = Config::small();
  UnitDriver driver(config);
  driver.set_tap(&path_tap);
  driver.set_obs(&path_near);
  driver.write(reg::kAlignRange, 32u << 16);
  driver.write(reg::kAlignCtrl, 1);

  // Valid capture: nothing changes
  start_software(driver, 0);
  bool aborted = false;
  run_to_pulse(driver, &aborted);
  check(!aborted && driver.unit().valid(), "capture valid");
  const std::vector<Sample> words = driver.unit().tx_words();
  check(!driver.command(reg::kCmdDisarm), "disarm accepted in Idle");
  driver.edge();
  check(driver.unit().state() == State::kIdle && driver.unit().valid(), "valid kept");
  check(driver.unit().words_known(), "words kept");
  check(driver.unit().disarms() == 0, "no disarm counted in Idle");
  bool same_words = true;
  for (int k = 0; k < kCaptureSamples; ++k) {
    same_words &= same(words[k], driver.unit().tx_words()[k]);
  }
  check(same_words, "RAM words kept");

  // Disarm while an alignment runs and in its completion cycle, which
  // writes back and clears valid
  check(!driver.command(reg::kCmdAlign), "align accepted");
  driver.edge();
  check(!driver.command(reg::kCmdDisarm), "disarm accepted while aligning");
  driver.edge();
  check(driver.unit().align_busy(), "alignment goes on");
  const uint64_t end = driver.unit().align_end_cycle();
  while (driver.cycle() < end) driver.edge();
  driver.command(reg::kCmdDisarm);
  const ObsEvents events = driver.edge();
  check(events.align_done && driver.unit().result().written_back, "write-back");
  check(!driver.unit().valid() && driver.unit().state() == State::kIdle,
        "clear_valid in the disarm cycle clears valid");

  // Aborted flag kept
  start_software(driver, 100);
  driver.edge(true, false);
  driver.edge();
  check(driver.unit().aborted(), "aborted");
  driver.command(reg::kCmdDisarm);
  driver.edge();
  check(driver.unit().aborted() && driver.unit().state() == State::kIdle,
        "aborted kept by a disarm in Idle");
}
