// =============================================================================
// test_model.cpp
// Self-test of the reference models on hand-worked cases
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "kcf_model.h"
#include "kcf_model_numerics.h"

namespace {

constexpr uint64_t kSeed = 20240601;

int passed = 0;
int failed = 0;
std::string current_case;
bool case_failed = false;

void check(bool condition, const std::string& what) {
  if (condition) return;
  if (!case_failed) std::printf("  %s: %s\n", current_case.c_str(), what.c_str());
  case_failed = true;
}

void run_case(const std::string& name, const std::function<void()>& body) {
  current_case = name;
  case_failed = false;
  body();
  std::printf("%s %s\n", case_failed ? "FAIL" : "PASS", name.c_str());
  if (case_failed) {
    ++failed;
  } else {
    ++passed;
  }
}

// =============================================================================
// Register addresses
// =============================================================================

constexpr uint32_t kBuild = 0x004;
constexpr uint32_t kLatency = 0x008;
constexpr uint32_t kCtrl = 0x010;
constexpr uint32_t kStatus = 0x014;
constexpr uint32_t kFlags = 0x018;
constexpr uint32_t kDpEnable = 0x020;
constexpr uint32_t kDpThreshold = 0x024;
constexpr uint32_t kDpGuard = 0x028;
constexpr uint32_t kActEnable = 0x030;
constexpr uint32_t kActGuard = 0x038;
constexpr uint32_t kProtoAddr = 0x050;
constexpr uint32_t kProtoData = 0x054;
constexpr uint32_t kPulseCenter = 0x060;
constexpr uint32_t kWindowCount = 0x064;
constexpr uint32_t kCarOffset = 0x100;
constexpr uint32_t kCarConfig = 0x104;
constexpr uint32_t kSlotEnergy = 0x300;
constexpr uint32_t kCarPower = 0x400;
constexpr uint32_t kCarWeight = 0x408;
constexpr uint32_t kAcceptedLast = 0x500;
constexpr uint32_t kMergedLast = 0x504;
constexpr uint32_t kDroppedLast = 0x508;
constexpr uint32_t kAcceptedTotal = 0x510;
constexpr uint32_t kResidualLast = 0x580;

// =============================================================================
// Port driver around the model
// =============================================================================

struct Carrier {
  int32_t offset;
  int slot;
};

class Driver {
 public:
  explicit Driver(const kcf::Config& config) : config_(config), model_(config) {
    model_.reset(0);
    model_.enable_double(true);
  }

  kcf::Model& model() { return model_; }
  const kcf::Config& config() const { return config_; }
  uint64_t cycle() const { return cycle_; }

  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF) {
    cycle_ += 2;
    return model_.apb_write(addr, data, strb, cycle_);
  }

  kcf::ReadResult read(uint32_t addr) {
    cycle_ += 2;
    return model_.apb_read(addr, cycle_);
  }

  void wait(uint64_t cycles) {
    cycle_ += cycles;
    model_.advance(cycle_);
  }

  void load_prototype(int slot, const std::vector<int16_t>& coefficients) {
    write(kProtoAddr, static_cast<uint32_t>(slot) << 8);
    for (int word = 0; word < 128; ++word) {
      const uint16_t low = static_cast<uint16_t>(coefficients[2 * word]);
      const uint16_t high = static_cast<uint16_t>(coefficients[2 * word + 1]);
      write(kProtoData, low | (static_cast<uint32_t>(high) << 16));
    }
  }

  // Program a table, commit it and wait until the pulse is ready
  void commit(const std::vector<Carrier>& carriers, uint16_t threshold, int guard) {
    write(kDpEnable, 1);
    write(kDpThreshold, threshold);
    write(kDpGuard, static_cast<uint32_t>(guard));
    for (int k = 0; k < config_.carriers; ++k) {
      const bool on = k < static_cast<int>(carriers.size());
      write(kCarOffset + 16 * k, on ? static_cast<uint32_t>(carriers[k].offset) : 0);
      write(kCarConfig + 16 * k, on ? (1u | (static_cast<uint32_t>(carriers[k].slot) << 8)) : 0);
    }
    write(kCtrl, 1);
    wait(5000);
  }

  void beat(const std::vector<kcf::Sample>& samples, bool marker) {
    ++cycle_;
    model_.push_beat(samples.data(), marker, cycle_);
    kcf::OutputBeat out;
    while (model_.pop_output(out)) outputs_.push_back(out);
  }

  // Sends a sample stream starting with a window marker
  void stream(const std::vector<kcf::Sample>& samples, bool marker) {
    const int lanes = config_.lanes;
    for (size_t n = 0; n < samples.size(); n += lanes) {
      std::vector<kcf::Sample> lane_samples(2, kcf::Sample{0, 0});
      for (int lane = 0; lane < lanes && n + lane < samples.size(); ++lane) {
        lane_samples[lane] = samples[n + lane];
      }
      beat(lane_samples, marker && n == 0);
    }
  }

  void zeros(int beats, bool marker) {
    stream(std::vector<kcf::Sample>(static_cast<size_t>(beats) * config_.lanes, kcf::Sample{0, 0}),
           marker);
  }

  void flush() {
    const std::vector<kcf::Sample> zero(2, kcf::Sample{0, 0});
    for (int index = 0; index < config_.latency + 8; ++index) beat(zero, false);
  }

  std::vector<kcf::Sample> output_samples() const {
    std::vector<kcf::Sample> samples;
    for (const kcf::OutputBeat& out : outputs_) {
      for (int lane = 0; lane < config_.lanes; ++lane) samples.push_back(out.samples[lane]);
    }
    return samples;
  }

  const std::vector<kcf::OutputBeat>& outputs() const { return outputs_; }

 private:
  kcf::Config config_;
  kcf::Model model_;
  uint64_t cycle_ = 10;
  std::vector<kcf::OutputBeat> outputs_;
};

// Lowpass prototype at twice the sample rate with its center at 1.0
std::vector<int16_t> lowpass_prototype(double cutoff) {
  const double pi = std::acos(-1.0);
  std::vector<int16_t> coefficients(256, 0);
  for (int v = 1; v <= 255; ++v) {
    const double x = pi * cutoff * v;
    const double sinc = std::sin(x) / x;
    const double window = 0.5 + 0.5 * std::cos(pi * v / 256.0);
    coefficients[v - 1] = static_cast<int16_t>(std::lround(32768.0 * sinc * window));
  }
  return coefficients;
}

std::vector<int16_t> impulse_prototype() { return std::vector<int16_t>(256, 0); }

// =============================================================================
// Independent cancellation from the logged starts
// =============================================================================

// Applies every logged start, iteration by iteration, with the formulas of
// the generator output and the cancellation, and returns the block output.
// The input is zero-extended by 128 samples into the past, where the pulses
// of early peaks reach and later iterations see them.
std::vector<kcf::Sample> replay(const std::vector<kcf::Sample>& input,
                                const std::vector<kcf::StartEvent>& starts,
                                const std::function<const kcf::Pulse&(uint64_t)>& pulse_of,
                                int iterations) {
  const int64_t pad = 128;
  std::vector<kcf::Sample> signal(static_cast<size_t>(pad), kcf::Sample{0, 0});
  signal.insert(signal.end(), input.begin(), input.end());
  for (int iteration = 0; iteration < iterations; ++iteration) {
    std::vector<int64_t> sum_i(signal.size(), 0);
    std::vector<int64_t> sum_q(signal.size(), 0);
    for (const kcf::StartEvent& start : starts) {
      if (start.iteration != iteration) continue;
      const int64_t s = start.m / 2 + pad;
      const int phase = static_cast<int>(start.m % 2);
      const kcf::Pulse& pulse = pulse_of(start.window);
      for (int tap = 0; tap < 255; ++tap) {
        const int64_t n = s + tap - 127;
        if (n < 0 || n >= static_cast<int64_t>(signal.size())) continue;
        const kcf::Sample p = pulse.taps[phase][tap];
        const int64_t y_i = int64_t{p.i} * start.c_i - int64_t{p.q} * start.c_q;
        const int64_t y_q = int64_t{p.i} * start.c_q + int64_t{p.q} * start.c_i;
        sum_i[n] += (y_i + 4096) >> 13;
        sum_q[n] += (y_q + 4096) >> 13;
      }
    }
    for (size_t n = 0; n < signal.size(); ++n) {
      const int64_t out_i = signal[n].i - ((sum_i[n] + 2) >> 2);
      const int64_t out_q = signal[n].q - ((sum_q[n] + 2) >> 2);
      signal[n].i = static_cast<int16_t>(std::clamp<int64_t>(out_i, -32768, 32767));
      signal[n].q = static_cast<int16_t>(std::clamp<int64_t>(out_q, -32768, 32767));
    }
  }
  return std::vector<kcf::Sample>(signal.begin() + pad, signal.end());
}

std::vector<kcf::Sample> replay(const std::vector<kcf::Sample>& input,
                                const std::vector<kcf::StartEvent>& starts,
                                const kcf::Pulse& pulse, int iterations) {
  return replay(input, starts, [&pulse](uint64_t) -> const kcf::Pulse& { return pulse; },
                iterations);
}

// Runs one window of samples after a committed one-carrier table and returns
// the block output of the window's samples
struct WindowRun {
  std::vector<kcf::Sample> input;
  std::vector<kcf::Sample> output;
  std::vector<kcf::StartEvent> starts;
  std::vector<kcf::PeakEvent> peaks;
  kcf::Pulse pulse;
};

WindowRun run_window(const kcf::Config& config, const std::vector<kcf::Sample>& window_samples,
                     uint16_t threshold, int guard, const std::vector<int16_t>& prototype) {
  Driver driver(config);
  driver.load_prototype(0, prototype);
  driver.commit({{0, 0}}, threshold, guard);
  const int beats = 8192 + 64;
  std::vector<kcf::Sample> samples(static_cast<size_t>(beats) * config.lanes, kcf::Sample{0, 0});
  for (size_t n = 0; n < window_samples.size(); ++n) samples[n] = window_samples[n];
  driver.stream(samples, true);
  driver.flush();

  WindowRun run;
  run.input = samples;
  run.starts = driver.model().starts();
  run.peaks = driver.model().peaks();
  run.pulse = driver.model().bank_pulse(1);
  std::vector<kcf::Sample> all = driver.output_samples();
  all.resize(samples.size());
  run.output = all;
  return run;
}

bool same_samples(const std::vector<kcf::Sample>& left, const std::vector<kcf::Sample>& right) {
  if (left.size() != right.size()) return false;
  for (size_t n = 0; n < left.size(); ++n) {
    if (left[n].i != right[n].i || left[n].q != right[n].q) return false;
  }
  return true;
}

int count_outcome(const std::vector<kcf::PeakEvent>& peaks, int iteration,
                  kcf::PeakOutcome outcome) {
  int count = 0;
  for (const kcf::PeakEvent& peak : peaks) {
    if (peak.iteration == iteration && peak.outcome == outcome) ++count;
  }
  return count;
}

std::vector<int64_t> qualified_indices(const std::vector<kcf::PeakEvent>& peaks, int iteration) {
  std::vector<int64_t> indices;
  for (const kcf::PeakEvent& peak : peaks) {
    if (peak.iteration == iteration) indices.push_back(peak.m);
  }
  return indices;
}

const char* build_name(const kcf::Config& config) { return config.lanes == 2 ? "large" : "small"; }

// =============================================================================
// Correction
// =============================================================================

std::complex<double> exact_correction(const std::array<int32_t, 3>& d_i,
                                      const std::array<int32_t, 3>& d_q, uint32_t threshold) {
  std::array<std::complex<double>, 3> d;
  for (int j = 0; j < 3; ++j) d[j] = std::complex<double>(d_i[j], d_q[j]) / 32768.0;
  const double limit = (262143.0) / 65536.0;
  std::complex<double> c = kcf::ideal_correction(d, threshold / 65536.0);
  c = std::complex<double>(std::max(-limit, std::min(limit, c.real())),
                           std::max(-limit, std::min(limit, c.imag())));
  return c;
}

void test_correction_hand() {
  // Flat neighbours, |d| = 0.5 and T = 0.375, so g = 1 - 0.75 and c = 0.125
  const kcf::Correction flat = kcf::correction({8192, 16384, 8192}, {0, 0, 0}, 0x6000);
  check(flat.c_i == 8192 && flat.c_q == 0, "flat real peak gives c = 0.125 exactly, got " +
                                               std::to_string(flat.c_i) + " " +
                                               std::to_string(flat.c_q));
  check(flat.csq == 16384, "csq of 0.125 is 2^14, got " + std::to_string(flat.csq));

  // Real peak with a parabola through e = 0.09, 0.25 and 0.16
  const std::array<int32_t, 3> d_i = {9830, 16384, 13107};
  const kcf::Correction curved = kcf::correction(d_i, {0, 0, 0}, 0x6000);
  const double b = 9830.0 / 32768.0;
  const double c = 16384.0 / 32768.0;
  const double a = 13107.0 / 32768.0;
  const double slope = a * a - b * b;
  const double curvature = 2 * c * c - b * b - a * a;
  const double height = c * c + slope * slope / (8 * curvature);
  const double expected = std::sqrt(height) - 0.375;
  const double error = std::abs(curved.c_i / 65536.0 - expected);
  check(error < std::ldexp(1.0, -15), "curved real peak error " + std::to_string(error * 32768.0) +
                                          " x 2^-15 against sqrt(eh) - T");
  check(curved.c_q == 0, "real peak gives a real correction");

  // Below threshold
  const kcf::Correction low = kcf::correction({100, 200, 100}, {0, 0, 0}, 0x8000);
  check(low.c_i == 0 && low.c_q == 0 && low.csq == 0, "peak below T gives zero");
  const kcf::Correction zero = kcf::correction({0, 0, 0}, {0, 0, 0}, 0);
  check(zero.c_i == 0 && zero.c_q == 0, "zero center gives zero");
}

void test_correction_sweep() {
  std::mt19937_64 random(kSeed);
  std::uniform_int_distribution<int32_t> component(-131072, 131071);
  std::uniform_int_distribution<int32_t> small_component(-40000, 40000);
  std::uniform_int_distribution<uint32_t> threshold_value(0, 65535);
  double worst = 0.0;
  for (int trial = 0; trial < 200000; ++trial) {
    std::array<int32_t, 3> d_i;
    std::array<int32_t, 3> d_q;
    for (int j = 0; j < 3; ++j) {
      d_i[j] = (trial & 1) ? component(random) : small_component(random);
      d_q[j] = (trial & 1) ? component(random) : small_component(random);
    }
    // Every other trial is a local maximum with a parabola
    if (trial % 4 < 2) {
      d_i[1] = d_i[1] >= 0 ? std::max(d_i[1], std::abs(d_i[0]) + std::abs(d_i[2]))
                           : std::min(d_i[1], -std::abs(d_i[0]) - std::abs(d_i[2]));
      d_i[1] = std::max(-131072, std::min(131071, d_i[1]));
    }
    const uint32_t threshold = threshold_value(random);
    const kcf::Correction got = kcf::correction(d_i, d_q, threshold);
    const std::complex<double> want = exact_correction(d_i, d_q, threshold);
    const double error = std::abs(std::complex<double>(got.c_i, got.c_q) / 65536.0 - want);
    worst = std::max(worst, error);
    const int64_t csq = (int64_t{got.c_i} * got.c_i + int64_t{got.c_q} * got.c_q) >> 12;
    if (csq != got.csq) check(false, "csq formula");
  }
  std::printf("  correction sweep (seed %llu): worst error %.4f x 2^-15\n",
              static_cast<unsigned long long>(kSeed), worst * 32768.0);
  check(worst < std::ldexp(1.0, -15), "correction error reaches 2^-15");
}

void test_tables() {
  const kcf::CorrectionTables& table = kcf::correction_tables();
  check(table.rs[0] == 508 && table.rs[95] == 257, "RS range 257 to 508");
  check(table.rc[0] == 508 && table.rc[63] == 257, "RC range 257 to 508");
  const std::array<int32_t, 4096>& sine = kcf::sine_table();
  check(sine[0] == 0 && sine[1024] == 65536 && sine[2048] == 0 && sine[3072] == -65536,
        "sine table quarter points");
  check(sine[(0 + 1024) & 4095] == 65536, "C[0] = 65536");

  // No table value lies near a rounding tie
  double closest = 1.0;
  auto near_tie = [&closest](double value) {
    closest = std::min(closest, std::abs(value - std::floor(value) - 0.5));
  };
  for (int n = 0; n < 96; ++n) near_tie(4096.0 / std::sqrt(2.0 * n + 65.0));
  for (int n = 0; n < 64; ++n) near_tie(65536.0 / (2.0 * n + 129.0));
  for (int n = 0; n < 32; ++n) {
    const double base = 2.0 * n + 257.0;
    near_tie(std::ldexp(std::sqrt(base), 22));
    near_tie(std::ldexp(1.0 / std::sqrt(base), 21));
    near_tie(std::ldexp(1.0 / (base * std::sqrt(base)), 24));
  }
  check(closest > 1e-3, "a correction table value lies within 1e-3 of a tie");
}

// =============================================================================
// Weights and synthesis
// =============================================================================

void test_normalize_equal() {
  const std::vector<uint32_t> weight =
      kcf::normalize({0, 0, 0, 0}, {true, true, true, false});
  check(weight[0] == 43692 && weight[1] == 43690 && weight[2] == 43690 && weight[3] == 0,
        "three equal carriers give 43692, 43690, 43690");
  const std::vector<uint32_t> single = kcf::normalize({100, -2000}, {false, true});
  check(single[0] == 0 && single[1] == 131072, "one carrier gets 2^17");

  // Log weights one octave apart: shares 2^17 and 2^16, S = 3 2^16
  const std::vector<uint32_t> octave = kcf::normalize({0, -2048}, {true, true});
  check(octave[1] == 43691 && octave[0] == 87381, "octave pair gives 87381 and 43691");
}

void test_energy() {
  std::vector<uint32_t> words(128, 0);
  check(kcf::prototype_energy(words.data()) == 32768, "impulse energy is 2^15");
  words[0] = 0x4000;  // offset 1 at 0.5
  check(kcf::prototype_energy(words.data()) == 49152, "energy 2^16 (1 + 2 0.25) / 2");
}

void test_pulse_center(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(3, lowpass_prototype(0.2));
  driver.commit({{0x12345678, 3}}, 0x6000, 16);
  const kcf::ReadResult center = driver.read(kPulseCenter);
  check(center.exact && center.data == 0x00004000,
        std::string(build_name(config)) + " PULSE_CENTER reads 16384");
  const kcf::ReadResult weight = driver.read(kCarWeight);
  check(weight.data == 131072, "single carrier weight 2^17");
  check(driver.model().builds().empty(), "no build is taken before a window start");
  const kcf::ReadResult status = driver.read(kStatus);
  check(status.data == 0x4, "STATUS reads PULSE_READY only before the window start");

  driver.stream(std::vector<kcf::Sample>(2 * config.lanes, kcf::Sample{0, 0}), true);
  driver.wait(10);
  check(driver.model().builds().size() == 1, "window start takes the build");
  if (driver.model().builds().empty()) return;
  const kcf::Pulse& pulse = driver.model().builds().front().pulse;
  check(pulse.taps[0][127].i == 16384 && pulse.taps[0][127].q == 0, "center tap is (16384, 0)");
  const kcf::ReadResult after = driver.read(kStatus);
  check(after.data == (0x1 | 0x8), "STATUS reads BANK_VALID and ACTIVE_BANK 1");
}

void test_normalize_model(const kcf::Config& config) {
  Driver driver(config);
  for (int slot = 0; slot < 3; ++slot) driver.load_prototype(slot, lowpass_prototype(0.1));
  driver.commit({{10000000, 0}, {-20000000, 1}, {0, 2}}, 0x6000, 16);
  const uint32_t expected[3] = {43692, 43690, 43690};
  for (int k = 0; k < 3; ++k) {
    const kcf::ReadResult weight = driver.read(kCarWeight + 16 * k);
    check(weight.exact && weight.data == expected[k], "CAR_WEIGHT of three equal carriers");
  }
  const kcf::ReadResult center = driver.read(kPulseCenter);
  check(center.data == 0x00004000, "three-carrier center 16384");
}

// =============================================================================
// Detection and allocation through the model
// =============================================================================

void test_positions(const kcf::Config& config) {
  const int positions = 2 * config.lanes;
  for (int position = 0; position < positions; ++position) {
    const int lane = position / 2;
    const bool odd = (position & 1) != 0;
    const int64_t n = 2000 * config.lanes + lane;
    std::vector<kcf::Sample> samples(static_cast<size_t>(n + 4), kcf::Sample{0, 0});
    samples[n] = kcf::Sample{20000, -12000};
    if (odd) samples[n + 1] = kcf::Sample{20000, -12000};
    const WindowRun run = run_window(config, samples, 0x6000, 8, lowpass_prototype(0.3));
    const std::vector<int64_t> found = qualified_indices(run.peaks, 0);
    const int64_t m = 2 * n + (odd ? 1 : 0);
    check(found.size() == 1 && found[0] == m,
          std::string(build_name(config)) + " one qualified peak at position " +
              std::to_string(position));
    check(count_outcome(run.peaks, 0, kcf::PeakOutcome::Started) == 1, "peak is started");
    // Odd detection samples next to an impulse are h0 x, rounded
    auto half_band = [](int64_t twice) {
      return static_cast<int32_t>((83263 * twice + 65536) >> 17);
    };
    const std::array<int32_t, 3> even_i = {half_band(20000), 20000, half_band(20000)};
    const std::array<int32_t, 3> even_q = {half_band(-12000), -12000, half_band(-12000)};
    const std::array<int32_t, 3> odd_i = {20000, half_band(40000), 20000};
    const std::array<int32_t, 3> odd_q = {-12000, half_band(-24000), -12000};
    for (const kcf::StartEvent& start : run.starts) {
      if (start.iteration != 0) continue;
      check(start.d_i == (odd ? odd_i : even_i) && start.d_q == (odd ? odd_q : even_q),
            "detection samples around the peak");
      check(start.generator == 0, "first peak takes generator 0");
      check(start.bank == 1, "first build is in bank 1");
      const std::complex<double> want = exact_correction(start.d_i, start.d_q, 0x6000);
      const double error = std::abs(std::complex<double>(start.c_i, start.c_q) / 65536.0 - want);
      check(error < std::ldexp(1.0, -15), "start correction within 2^-15");
    }
    const std::vector<kcf::Sample> expected =
        replay(run.input, run.starts, run.pulse, config.iterations);
    check(same_samples(expected, run.output), "output equals the replayed cancellation");
  }
}

// A peak in the first samples after reset: its pulse reaches back before the
// stream, and the later iterations see that tail as their earlier input
void test_early_peak(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0x08000000, 0}}, 0x3000, 4);
  std::vector<kcf::Sample> samples(static_cast<size_t>(8192 * config.lanes), kcf::Sample{0, 0});
  samples[3] = kcf::Sample{30000, 12000};
  samples[4] = kcf::Sample{-20000, 25000};
  samples[40] = kcf::Sample{26000, -9000};
  driver.stream(samples, true);
  driver.flush();
  const std::vector<kcf::StartEvent>& starts = driver.model().starts();
  int later = 0;
  for (const kcf::StartEvent& start : starts) later += start.iteration > 0 ? 1 : 0;
  check(later > 0, "later iterations start pulses");
  std::vector<kcf::Sample> output = driver.output_samples();
  output.resize(samples.size());
  const std::vector<kcf::Sample> expected =
      replay(samples, starts, driver.model().bank_pulse(1), config.iterations);
  check(same_samples(expected, output),
        std::string(build_name(config)) + " output equals the replay with the early tails");
}

void test_plateau() {
  // Equal neighbours: only the first sample of a plateau is a peak
  const uint32_t threshold = 0x4000;
  const uint32_t plateau[10] = {1000, 50000, 50000, 1000, 900, 800, 700, 600, 500, 400};
  check(kcf::qualifies(plateau, 4, threshold), "first sample of a plateau qualifies");
  check(!kcf::qualifies(plateau + 1, 4, threshold), "second sample of a plateau does not");
  const uint32_t later[10] = {1000, 50000, 900, 800, 700, 600, 50001, 500, 400, 300};
  check(!kcf::qualifies(later, 5, threshold), "a larger sample within G disqualifies");
  check(kcf::qualifies(later, 4, threshold), "a larger sample beyond G does not");
  const uint32_t between[6] = {30000, 32000, 31000, 100, 100, 100};
  check(kcf::qualifies(between, 4, 45809), "parabola vertex above T qualifies");
  check(!kcf::qualifies(between, 4, 45840), "parabola vertex below T does not");
  const uint32_t low[6] = {100, 200, 100, 50, 40, 30};
  check(!kcf::qualifies(low, 4, 0x8000), "a peak below T does not qualify");
}

void test_merge(const kcf::Config& config) {
  const int guard = 8;
  for (int gap : {guard, guard + 2}) {
    const int64_t n = 3000;
    std::vector<kcf::Sample> samples(static_cast<size_t>(n + 40), kcf::Sample{0, 0});
    samples[n] = kcf::Sample{24000, 0};
    samples[n + gap / 2] = kcf::Sample{22000, 0};
    const WindowRun run = run_window(config, samples, 0x6000, guard, lowpass_prototype(0.3));
    const std::vector<int64_t> found = qualified_indices(run.peaks, 0);
    check(found.size() == 2, "two qualified peaks, gap " + std::to_string(gap));
    if (found.size() != 2) continue;
    const int merged = count_outcome(run.peaks, 0, kcf::PeakOutcome::Merged);
    const int started = count_outcome(run.peaks, 0, kcf::PeakOutcome::Started);
    if (gap <= guard) {
      check(merged == 1 && started == 1, "peak G after the first is merged");
    } else {
      check(merged == 0 && started == 2, "peak G + 2 after the first is accepted");
    }
    const std::vector<kcf::Sample> expected =
        replay(run.input, run.starts, run.pulse, config.iterations);
    check(same_samples(expected, run.output), "output equals the replayed cancellation");
  }
}

void test_exhaustion(const kcf::Config& config) {
  const int guard = 4;
  const int spacing = 3;  // samples, 6 detection samples apart
  const int64_t first = 4000;
  const int count = 220;
  std::vector<kcf::Sample> samples(static_cast<size_t>(first + spacing * count + 64),
                                   kcf::Sample{0, 0});
  for (int k = 0; k < count; ++k) samples[first + spacing * k] = kcf::Sample{24000, 0};
  const WindowRun run = run_window(config, samples, 0x6000, guard, lowpass_prototype(0.3));

  // Hand allocation: a generator given a peak of beat b is free from b + B
  std::vector<int64_t> free_beat(config.generators, 0);
  int dropped = 0;
  std::vector<int> expected_generator;
  for (int k = 0; k < count; ++k) {
    const int64_t beat = (first + spacing * k) / config.lanes;
    int chosen = -1;
    for (int g = 0; g < config.generators && chosen < 0; ++g) {
      if (free_beat[g] <= beat) chosen = g;
    }
    if (chosen >= 0) free_beat[chosen] = beat + config.busy_beats;
    if (chosen < 0) ++dropped;
    expected_generator.push_back(chosen);
  }

  std::vector<int> got;
  for (const kcf::PeakEvent& peak : run.peaks) {
    if (peak.iteration != 0) continue;
    got.push_back(peak.outcome == kcf::PeakOutcome::Started ? peak.generator : -1);
  }
  check(got == expected_generator, std::string(build_name(config)) +
                                       " generators and drops follow the busy period");
  check(count_outcome(run.peaks, 0, kcf::PeakOutcome::Dropped) == dropped && dropped > 0,
        "drop count " + std::to_string(dropped));
  const std::vector<kcf::Sample> expected =
      replay(run.input, run.starts, run.pulse, config.iterations);
  check(same_samples(expected, run.output), "output equals the replayed cancellation");
}

void test_saturation(const kcf::Config& config) {
  // A strong negative side lobe one sample from the peak pushes the
  // neighbour past full scale
  std::vector<int16_t> prototype = impulse_prototype();
  prototype[1] = -16384;  // offset 2, one sample
  const int64_t n = 5000;
  std::vector<kcf::Sample> samples(static_cast<size_t>(n + 8), kcf::Sample{0, 0});
  samples[n] = kcf::Sample{32767, 32767};
  samples[n + 1] = kcf::Sample{32767, -20000};
  const WindowRun run = run_window(config, samples, 0x4000, 4, prototype);
  check(count_outcome(run.peaks, 0, kcf::PeakOutcome::Started) >= 1, "full-scale peak is started");
  // Later iterations see the saturated neighbour as a peak, so the
  // saturation is checked on the first iteration alone
  const std::vector<kcf::Sample> first = replay(run.input, run.starts, run.pulse, 1);
  check(first[n + 1].i == 32767,
        std::string(build_name(config)) + " neighbour saturates at full scale");
  int64_t pushed = 0;
  for (const kcf::StartEvent& start : run.starts) {
    if (start.iteration == 0 && start.m == 2 * n) pushed = start.c_i;
  }
  check(pushed > 8, "the side lobe pushes the neighbour beyond full scale");
  const std::vector<kcf::Sample> expected =
      replay(run.input, run.starts, run.pulse, config.iterations);
  check(same_samples(expected, run.output), "output equals the replayed cancellation");
}

// =============================================================================
// Windows and statistics
// =============================================================================

void test_statistics(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x6000, 8);

  // Window 1: a merged pair, then a burst that exhausts the generators
  const int64_t beats = 8192;
  std::vector<kcf::Sample> samples(static_cast<size_t>(beats * config.lanes), kcf::Sample{0, 0});
  samples[1000] = kcf::Sample{24000, 0};
  samples[1003] = kcf::Sample{22000, 0};
  const int burst = 40;
  for (int k = 0; k < burst; ++k) samples[3000 + 5 * k] = kcf::Sample{24000, 0};
  driver.stream(samples, true);
  const int iterations = config.iterations;

  // Window 2 starts; its first beat leaves after N more beats
  driver.zeros(16, true);
  driver.flush();

  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 3, "three windows");
  if (windows.size() != 3) return;
  const kcf::WindowRecord& record = windows[1];
  const std::vector<kcf::PeakEvent>& peaks = driver.model().peaks();
  for (int i = 0; i < iterations; ++i) {
    uint32_t accepted = 0;
    uint32_t merged = 0;
    uint32_t dropped = 0;
    for (const kcf::PeakEvent& peak : peaks) {
      if (peak.iteration != i || peak.window != 1) continue;
      accepted += (peak.outcome == kcf::PeakOutcome::Started ||
                   peak.outcome == kcf::PeakOutcome::Dropped) ? 1 : 0;
      merged += peak.outcome == kcf::PeakOutcome::Merged ? 1 : 0;
      dropped += peak.outcome == kcf::PeakOutcome::Dropped ? 1 : 0;
    }
    check(driver.read(kAcceptedLast + 32 * i).data == accepted, "ACCEPTED_LAST");
    check(driver.read(kMergedLast + 32 * i).data == merged, "MERGED_LAST");
    check(driver.read(kDroppedLast + 32 * i).data == dropped, "DROPPED_LAST");
    check(driver.read(kAcceptedTotal + 32 * i).data == accepted, "ACCEPTED_TOTAL");
    if (i == 0) {
      check(accepted == 1 + burst && merged == 1, "iteration 0 counts accepted and merged");
      const int expected_drops = burst - config.generators;
      check(dropped == static_cast<uint32_t>(expected_drops), "iteration 0 drops");
    }
  }
  check(record.accepted[0] == 1 + burst, "window record accepted");

  // Residual overs counted by hand from the model output
  uint32_t overs = 0;
  const std::vector<kcf::Sample> out = driver.output_samples();
  for (size_t n = 0; n < samples.size(); ++n) {
    const int64_t power = 4 * (int64_t{out[n].i} * out[n].i + int64_t{out[n].q} * out[n].q);
    if (power > int64_t{0x6000} * 0x6000) ++overs;
  }
  check(driver.read(kResidualLast).data == overs, "RESIDUAL_LAST " + std::to_string(overs));
  check(overs > 0, "dropped peaks leave residual overs");
  check(driver.read(kWindowCount).data == 2, "WINDOW_COUNT counts windows 0 and 1");

  // Statistics clear
  driver.write(kCtrl, 2);
  check(driver.read(kWindowCount).data == 0, "STATS_CLEAR clears WINDOW_COUNT");
  check(driver.read(kAcceptedTotal).data == 0, "STATS_CLEAR clears totals");
  check(driver.read(kAcceptedLast).data == 1 + burst, "STATS_CLEAR keeps _LAST");
}

void test_short_window(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x6000, 8);
  driver.zeros(100, true);
  driver.zeros(100, true);
  driver.wait(10);
  check(driver.model().windows().size() == 2, "a marker inside 8192 beats starts no window");
  check((driver.read(kFlags).data & 0x20) != 0, "SHORT_WINDOW set");
  check(driver.outputs().size() + driver.model().beats_pushed() > 0, "stream runs");
}

void test_empty_commit(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x6000, 8);
  driver.zeros(8192, true);
  driver.write(kCarConfig, 0);
  check(driver.read(kStatus).data == 0x9, "bank 1 valid and active");
  driver.write(kCtrl, 1);
  driver.wait(3000);
  check(driver.read(kStatus).data == 0x9, "empty commit does not build");
  check(driver.read(kCtrl).data == 1, "commit pending");
  check(driver.write(kDpGuard, 20), "shadow write while pending is refused");
  driver.zeros(64, true);
  driver.wait(10);
  check(driver.read(kCtrl).data == 0, "empty commit taken at the window start");
  check((driver.read(kStatus).data & 1) == 0, "window without a valid bank");
  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 3 && !windows[2].bank_valid, "window 2 has no bank");
}

// =============================================================================
// Build timing
// =============================================================================

void test_build_timing(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.load_prototype(1, lowpass_prototype(0.2));
  driver.write(kCarConfig, 1);
  driver.write(kCarConfig + 16, 1u | (1u << 8));
  kcf::Model& model = driver.model();

  // Register file entries from the access cycle a of the commit; a read sees
  // an entry from the cycle after it
  const uint64_t commit = driver.cycle() + 10;
  model.apb_write(kCtrl, 1, 0xF, commit);
  const uint64_t normalize = 27 * static_cast<uint64_t>(config.carriers) + 44;
  const uint64_t ready = commit + 12 + normalize + 2 * 510;
  check(model.apb_read(kStatus, commit + 2).data == 0, "BUILDING not yet seen at a + 2");
  check(model.apb_read(kStatus, commit + 3).data == 2, "BUILDING seen at a + 3");
  check(model.apb_read(kCarWeight, commit + 2 + normalize).data == 0,
        "weights not yet seen at a + 2 + C_N");
  check(model.apb_read(kCarWeight, commit + 3 + normalize).data == 65536,
        "weights seen at a + 3 + C_N");
  check(model.apb_read(kStatus, ready).data == 2, "PULSE_READY not yet seen at its entry");
  const kcf::ReadResult status = model.apb_read(kStatus, ready + 1);
  check(status.exact && status.data == 4, "PULSE_READY seen at a + 13 + C_N + 510 N");
  check(model.hazards().empty(), "no hazard");
}

void test_overrun(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x6000, 8);
  driver.zeros(8192, true);

  // A second commit, then a window start in the middle of its pass
  driver.write(kCarOffset, 0x01000000);
  const uint64_t commit = driver.cycle() + 2;
  driver.model().apb_write(kCtrl, 1, 0xF, commit);
  const uint64_t normalize = 27 * static_cast<uint64_t>(config.carriers) + 44;
  const uint64_t start = commit + 2 + normalize + 300;
  driver.wait(start - 1 - driver.cycle());
  driver.zeros(3, true);
  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 3 && windows[2].overrun && windows[2].bank == 1,
        "window 2 keeps bank 1 and records the overrun");

  // The first beat enters the pipeline in cycle t = start + 1, and the pass
  // starts again in t + 2, so PULSE_READY is seen from t + 2 + 510 + 10
  const uint64_t ready = start + 1 + 2 + 510 + 10;
  const uint32_t building = driver.model().apb_read(kStatus, ready - 1).data;
  check(building == (0x9 | 0x2), "still building, STATUS " + std::to_string(building));
  check(driver.model().apb_read(kStatus, ready).data == (0x9 | 0x4), "ready after the restart");
  check((driver.model().apb_read(kFlags, ready + 1).data & 1) != 0, "FLAGS.OVERRUN set");
  driver.wait(ready + 2 - driver.cycle());
  driver.zeros(8189, false);
  driver.zeros(64, true);
  check(driver.model().windows().size() == 4 && driver.model().windows()[3].bank == 0,
        "window 3 takes bank 0");
  check(driver.read(kCtrl).data == 0, "commit cleared");
  check(driver.model().hazards().empty(),
        "no hazard: " + (driver.model().hazards().empty() ? std::string()
                                                          : driver.model().hazards()[0].what));
}

// A window start whose first beat may wait in the input slice while its pass
// completes is flagged, unless an output transfer bounds the wait
void test_stall_hazard(const kcf::Config& config) {
  for (bool bounded : {false, true}) {
    Driver driver(config);
    driver.load_prototype(0, lowpass_prototype(0.3));
    driver.commit({{0, 0}}, 0x6000, 8);
    driver.zeros(8192, true);
    driver.write(kCarOffset, 0x02000000);
    const uint64_t commit = driver.cycle() + 2;
    driver.model().apb_write(kCtrl, 1, 0xF, commit);
    const uint64_t normalize = 27 * static_cast<uint64_t>(config.carriers) + 44;
    const uint64_t ready = commit + 12 + normalize + 510;
    driver.wait(ready - 4 - driver.cycle());
    driver.zeros(1, true);
    if (bounded) {
      const uint64_t outputs = driver.model().beats_pushed() - config.latency;
      for (uint64_t beat = 0; beat < outputs; ++beat) driver.model().output_taken(driver.cycle() + 2);
    }
    driver.wait(100);
    driver.zeros(4, false);
    const bool flagged = !driver.model().hazards().empty();
    check(flagged != bounded, bounded ? "bounded wait is not flagged" : "long wait is flagged");
    check(driver.model().windows().back().bank == 1, "the window keeps bank 1");
  }
}

// Windows with different pulses: every start uses the pulse of its window
void test_swap_in_flight(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.load_prototype(1, lowpass_prototype(0.15));
  driver.commit({{0, 0}}, 0x6000, 8);

  const int64_t beats = 8192;
  const int64_t length = beats * config.lanes;
  std::vector<kcf::Sample> first(static_cast<size_t>(length), kcf::Sample{0, 0});
  for (int k = 0; k < 3; ++k) first[length - 40 - 9 * k] = kcf::Sample{24000, 5000};
  driver.stream(first, true);

  // Commit a moved carrier while window 1 runs; window 2 takes it
  driver.write(kCarOffset, 0x20000000);
  driver.write(kCarConfig, 1u | (1u << 8));
  driver.write(kCtrl, 1);
  driver.wait(4000);
  std::vector<kcf::Sample> second(static_cast<size_t>(length), kcf::Sample{0, 0});
  for (int k = 0; k < 6; ++k) second[10 + 9 * k] = kcf::Sample{24000, -5000};
  driver.stream(second, true);
  driver.flush();

  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 3 && windows[1].bank == 1 && windows[2].bank == 0,
        "windows 1 and 2 use banks 1 and 0");
  const std::vector<kcf::BuildRecord>& builds = driver.model().builds();
  check(builds.size() == 2, "two builds taken");
  if (builds.size() != 2 || windows.size() != 3) return;

  std::vector<kcf::Sample> input = first;
  input.insert(input.end(), second.begin(), second.end());
  int bank_checks = 0;
  for (const kcf::StartEvent& start : driver.model().starts()) {
    check(start.bank == (start.window == 1 ? 1 : 0), "start uses the bank of its window");
    bank_checks += start.window == 2 ? 1 : 0;
  }
  const std::vector<kcf::Sample> signal =
      replay(input, driver.model().starts(),
             [&builds](uint64_t window) -> const kcf::Pulse& {
               return builds[window == 1 ? 0 : 1].pulse;
             },
             config.iterations);
  check(bank_checks > 0, "starts in both windows");
  std::vector<kcf::Sample> output = driver.output_samples();
  output.resize(input.size());
  check(same_samples(signal, output), "output equals the replay with each window's pulse");
  check(driver.model().hazards().empty(), "no hazard");
}

// =============================================================================
// Registers
// =============================================================================

void test_registers(const kcf::Config& config) {
  Driver driver(config);
  const uint32_t build = config.lanes == 2 ? 0x108832 : 0x084621;
  check(driver.read(0x000).data == 0x4B434601, "ID");
  check(driver.read(kBuild).data == build, "BUILD fields");
  check(driver.read(kLatency).data == static_cast<uint32_t>(config.latency), "LATENCY");
  check(driver.read(kDpThreshold).data == 0x8000, "DP_THRESHOLD reset");
  check(driver.read(kDpGuard).data == 16, "DP_GUARD reset");
  check(driver.read(0x044).data == 0xE000, "FAIR_FLOOR reset");
  check(driver.read(0x108).data == 0x1000, "CAR_BUDGET reset");
  check(driver.read(0x208).data == 0x1000, "ACT_BUDGET reset");

  check(driver.write(0x000, 1), "write to RO returns pslverr");
  check(driver.write(kDpEnable, 1, 0x7), "write with a strobe clear returns pslverr");
  check(driver.read(kDpEnable).data == 0, "refused write changes nothing");
  check(driver.write(0x0FC, 1), "unmapped write returns pslverr");
  const kcf::ReadResult unmapped = driver.read(0x0FC);
  check(unmapped.error && unmapped.data == 0, "unmapped read is zero with pslverr");
  check(driver.write(kDpGuard, 3) && driver.write(kDpGuard, 65), "guard outside 4 to 64");
  check(!driver.write(kDpGuard, 64) && driver.read(kDpGuard).data == 64, "guard 64 accepted");
  const uint32_t beyond_carrier = 0x100 + 16 * config.carriers;
  check(driver.write(beyond_carrier, 0) && driver.read(beyond_carrier).error,
        "carrier beyond the build is unmapped");
  const uint32_t beyond_iteration = 0x500 + 32 * config.iterations;
  check(driver.read(beyond_iteration).error, "iteration beyond the build is unmapped");

  // Prototype address increments and wraps
  driver.write(kProtoAddr, (2u << 8) | 127u);
  driver.write(kProtoData, 0xAAAA5555);
  check(driver.read(kProtoAddr).data == (2u << 8), "word wraps from 127 to 0");
  driver.write(kProtoAddr, (2u << 8) | 127u);
  const kcf::ReadResult word = driver.read(kProtoData);
  check(word.data == 0xAAAA5555 && word.known == 0xFFFFFFFF, "prototype word reads back");
  const kcf::ReadResult unknown = driver.read(kProtoData);
  check(unknown.known == 0, "unwritten word is unknown");

  // Slot in use by the shadow table is refused
  driver.write(kCarConfig, 1u | (2u << 8));
  driver.write(kProtoAddr, (2u << 8) | 5u);
  check(driver.write(kProtoData, 1), "write to a slot in use is refused");
  check(driver.read(kProtoAddr).data == ((2u << 8) | 5u), "refused write keeps the address");
  check((driver.read(kFlags).data & 0x8) != 0, "PROTO_REFUSED set");
  check(driver.write(kSlotEnergy + 8, 5), "energy write to a slot in use is refused");
  check(!driver.write(kFlags, 0x8) && (driver.read(kFlags).data & 0x8) == 0, "W1C clears");
  if (config.slots < 16) {
    driver.write(kProtoAddr, static_cast<uint32_t>(config.slots) << 8);
    check(driver.read(kProtoData).error, "slot beyond the build is refused");
    check(driver.write(kCarConfig + 16, 1u | (static_cast<uint32_t>(config.slots) << 8)),
          "CAR_CONFIG with a slot beyond the build returns pslverr");
  }

  // Power reports: the register holds the value from the cycle after the
  // transfer, and a read sees it one cycle later
  const uint64_t transfer = driver.cycle() + 1;
  driver.model().power_beat(1, 0x12345, true, transfer);
  check(driver.model().apb_read(kCarPower + 16, transfer + 1).data == 0,
        "CAR_POWER not yet seen at T + 1");
  check(driver.model().apb_read(kCarPower + 16, transfer + 2).data == 0x12345,
        "CAR_POWER seen at T + 2");
  driver.wait(4);
  if (config.carriers < 8) {
    driver.model().power_beat(config.carriers, 7, true, driver.cycle() + 1);
    driver.wait(4);
    check((driver.read(kFlags).data & 0x10) != 0, "SIDEBAND_INDEX set");
  }

  // Commit and active controls
  driver.write(kDpGuard, 32);
  driver.write(kCtrl, 1);
  check(driver.read(kCtrl).data == 1, "CTRL.COMMIT reads 1 while pending");
  check(driver.write(kDpGuard, 20), "shadow write while pending is refused");
  check(driver.read(kActGuard).data == 16, "guard in force unchanged before the window");
  check(driver.read(kActEnable).data == 0, "enable in force is clear");
}

}  // namespace

int main() {
  std::printf("test_model seed %llu\n", static_cast<unsigned long long>(kSeed));
  const kcf::Config builds[2] = {kcf::Config::large(), kcf::Config::small()};

  run_case("correction_hand", test_correction_hand);
  run_case("correction_sweep", test_correction_sweep);
  run_case("tables", test_tables);
  run_case("normalize_equal", test_normalize_equal);
  run_case("energy", test_energy);
  run_case("plateau", test_plateau);
  for (const kcf::Config& config : builds) {
    const std::string suffix = std::string("_") + build_name(config);
    run_case("registers" + suffix, [&] { test_registers(config); });
    run_case("pulse_center" + suffix, [&] { test_pulse_center(config); });
    run_case("normalize_model" + suffix, [&] { test_normalize_model(config); });
    run_case("positions" + suffix, [&] { test_positions(config); });
    run_case("merge" + suffix, [&] { test_merge(config); });
    run_case("exhaustion" + suffix, [&] { test_exhaustion(config); });
    run_case("early_peak" + suffix, [&] { test_early_peak(config); });
    run_case("saturation" + suffix, [&] { test_saturation(config); });
    run_case("statistics" + suffix, [&] { test_statistics(config); });
    run_case("short_window" + suffix, [&] { test_short_window(config); });
    run_case("empty_commit" + suffix, [&] { test_empty_commit(config); });
    run_case("build_timing" + suffix, [&] { test_build_timing(config); });
    run_case("overrun" + suffix, [&] { test_overrun(config); });
    run_case("stall_hazard" + suffix, [&] { test_stall_hazard(config); });
    run_case("swap_in_flight" + suffix, [&] { test_swap_in_flight(config); });
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
