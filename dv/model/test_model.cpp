// =============================================================================
// test_model.cpp
// Self-test of the reference models on hand-worked cases
// =============================================================================

#include <algorithm>
#include <array>
#include <climits>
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
constexpr uint32_t kActThreshold = 0x034;
constexpr uint32_t kActGuard = 0x038;
constexpr uint32_t kProtoAddr = 0x050;
constexpr uint32_t kProtoData = 0x054;
constexpr uint32_t kPulseCenter = 0x060;
constexpr uint32_t kWindowCount = 0x064;
constexpr uint32_t kCarOffset = 0x100;
constexpr uint32_t kCarConfig = 0x104;
constexpr uint32_t kSlotEnergy = 0x300;
constexpr uint32_t kSlotWidth = 0x340;
constexpr uint32_t kCarPower = 0x400;
constexpr uint32_t kCarWeight = 0x408;
constexpr uint32_t kAcceptedLast = 0x500;
constexpr uint32_t kMergedLast = 0x504;
constexpr uint32_t kDroppedLast = 0x508;
constexpr uint32_t kAcceptedTotal = 0x510;
constexpr uint32_t kResidualLast = 0x580;
constexpr uint32_t kResidualTotal = 0x584;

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
  const kcf::Model& model() const { return model_; }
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
    wait(7000);
  }

  // The sink takes output beat k - N - 2 in the cycle that beat k is accepted
  void set_sink(bool on) { sink_ = on; }

  // Moves the driver's clock without a model call, so the next access or beat
  // can land on a chosen cycle
  void set_cycle(uint64_t cycle) { cycle_ = cycle; }

  void beat(const std::vector<kcf::Sample>& samples, bool marker) {
    ++cycle_;
    model_.push_beat(samples.data(), marker, cycle_);
    accepted_.push_back(cycle_);
    const uint64_t pushed = model_.beats_pushed();
    while (sink_ && taken_ + config_.latency + 3 <= pushed) {
      model_.output_taken(cycle_);
      ++taken_;
    }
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
  const std::vector<uint64_t>& accepted() const { return accepted_; }

 private:
  kcf::Config config_;
  kcf::Model model_;
  uint64_t cycle_ = 10;
  bool sink_ = true;
  uint64_t taken_ = 0;
  std::vector<kcf::OutputBeat> outputs_;
  std::vector<uint64_t> accepted_;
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
  const double height = c * c + slope * slope / (4 * curvature);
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
      check(start.target == kcf::target_threshold(0x6000, 0x799A), "first iteration aims at 0.95 T");
      const std::complex<double> want = exact_correction(start.d_i, start.d_q, start.target);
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
// Allocation rules replayed from the peak log of every iteration: m_last,
// m_start, the reserve and the first-iteration rule
int check_allocation(const std::vector<kcf::PeakEvent>& peaks, const kcf::Config& config,
                     int guard) {
  int primary_merged = 0;
  for (int iteration = 0; iteration < config.iterations; ++iteration) {
    bool has_last = false;
    bool has_start = false;
    int64_t last = 0;
    int64_t start = 0;
    std::vector<int64_t> free_beat(config.generators, 0);
    bool ok = true;
    for (const kcf::PeakEvent& peak : peaks) {
      if (peak.iteration != iteration || peak.outcome == kcf::PeakOutcome::Ignored) continue;
      const bool secondary = peak.guarded || (has_last && peak.m - last <= guard);
      int free = 0;
      for (int64_t beat : free_beat) free += beat <= peak.beat;
      kcf::PeakOutcome want;
      if (has_start && peak.m - start <= 4) {
        want = kcf::PeakOutcome::Merged;
        primary_merged += !secondary;
      } else if (!secondary) {
        want = free > 0 ? kcf::PeakOutcome::Started : kcf::PeakOutcome::Dropped;
      } else if (iteration > 0 && free > 3) {
        want = kcf::PeakOutcome::Started;
      } else {
        want = kcf::PeakOutcome::Merged;
      }
      ok &= peak.outcome == want && peak.secondary == secondary;
      if (!secondary) {
        has_last = true;
        last = peak.m;
      }
      if (peak.outcome == kcf::PeakOutcome::Started) {
        ok &= peak.generator >= 0 && free_beat[peak.generator] <= peak.beat;
        free_beat[peak.generator] = peak.beat + config.busy_beats;
        has_start = true;
        start = peak.m;
      }
    }
    check(ok, "allocation of iteration " + std::to_string(iteration) + " follows the rules");
  }
  return primary_merged;
}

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
  const std::vector<kcf::PeakEvent>& peaks = driver.model().peaks();
  check(!peaks.empty() && peaks.front().m <= 8 &&
            peaks.front().outcome == kcf::PeakOutcome::Started,
        "first peak after reset is started, no start before it");
  check_allocation(peaks, config, 4);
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
  // Doubled excess: the vertex lies at 32000 + 1000^2 / (4 x 3000)
  const uint32_t between[6] = {30000, 32000, 31000, 100, 100, 100};
  check(kcf::qualifies(between, 4, 45854), "parabola vertex above T qualifies");
  check(!kcf::qualifies(between, 4, 45855), "parabola vertex below T does not");
  const uint32_t low[6] = {100, 200, 100, 50, 40, 30};
  check(!kcf::qualifies(low, 4, 0x8000), "a peak below T does not qualify");
}

void test_guarded() {
  const uint32_t threshold = 0x4000;
  uint32_t energy[10] = {1000, 50000, 900, 800, 700, 600, 50001, 500, 400, 300};
  bool guarded = false;
  check(kcf::qualifies(energy, 8, threshold, &guarded) && guarded,
        "a larger power five positions on makes a guarded peak");
  check(!kcf::qualifies(energy, 8, threshold), "a guarded peak is not a full-guard peak");
  check(kcf::qualifies(energy, 4, threshold, &guarded) && !guarded, "guard 4 guards nothing");
  energy[5] = 50001;
  check(!kcf::qualifies(energy, 8, threshold, &guarded),
        "a larger power within four positions disqualifies");
}

void test_target() {
  check(kcf::target_threshold(0x8000, 0x8000) == 0x8000, "level 1.0 keeps T");
  check(kcf::target_threshold(0x6000, 0x799A) == 23348, "0.95 of 0x6000 is 23348");
  check(kcf::target_threshold(0x8000, 0x799A) == 0x799A, "0.95 of 0.5 is 0x799A");
  check(kcf::target_threshold(1, 0x4000) == 1, "a half LSB rounds up");
  check(kcf::target_threshold(0x1234, 0) == 0, "level zero aims at zero");
  check(kcf::target_threshold(0xFFFF, 0x8000) == 0xFFFF, "level 1.0 keeps the largest T");
}

// Three peaks within the guard: the first iteration starts the first and
// merges the others, the second starts the middle one as a primary peak and
// the last as a secondary one
void test_secondary(const kcf::Config& config) {
  const int guard = 40;
  const int64_t n = 3000;
  std::vector<kcf::Sample> samples(static_cast<size_t>(n + 64), kcf::Sample{0, 0});
  for (int k = 0; k < 3; ++k) samples[n + 6 * k] = kcf::Sample{22000, 0};
  const WindowRun run = run_window(config, samples, 0x6000, guard, lowpass_prototype(0.3));
  check(count_outcome(run.peaks, 0, kcf::PeakOutcome::Started) == 1 &&
            count_outcome(run.peaks, 0, kcf::PeakOutcome::Merged) == 2,
        "first iteration starts one peak and merges two");
  int primary = 0;
  int secondary = 0;
  for (const kcf::PeakEvent& peak : run.peaks) {
    if (peak.iteration == 0) {
      check(!peak.secondary || peak.outcome != kcf::PeakOutcome::Started,
            "no secondary peak starts in the first iteration");
    }
    if (peak.iteration != 1 || peak.outcome != kcf::PeakOutcome::Started) continue;
    if (peak.secondary) {
      ++secondary;
      check(peak.m == 2 * (n + 12), "secondary peak at the third impulse");
    } else {
      ++primary;
      check(peak.m == 2 * (n + 6), "primary peak at the second impulse");
    }
  }
  check(primary == 1 && secondary == 1, "second iteration starts a primary and a secondary peak");
  check_allocation(run.peaks, config, guard);
  for (const kcf::StartEvent& start : run.starts) {
    const uint32_t level = start.iteration < 2 ? 0x799A : 0x8000;
    check(start.target == kcf::target_threshold(0x6000, level), "target of the iteration");
  }
  const std::vector<kcf::Sample> expected =
      replay(run.input, run.starts, run.pulse, config.iterations);
  check(same_samples(expected, run.output), "output equals the replayed cancellation");
}

// A dense train of peaks in which the second iteration runs short of
// generators: a secondary peak starts only while more than three are free
void test_reserve(const kcf::Config& config) {
  const int guard = 16;
  const int64_t first = 3000;
  const int count = 300;
  std::vector<kcf::Sample> samples(static_cast<size_t>(first + 3 * count + 64),
                                   kcf::Sample{0, 0});
  for (int k = 0; k < count; ++k) samples[first + 3 * k] = kcf::Sample{24000, 0};
  const WindowRun run = run_window(config, samples, 0x6000, guard, lowpass_prototype(0.3));

  std::vector<int64_t> free_beat(config.generators, 0);
  int64_t last_start = -1000;
  int started = 0;
  int refused = 0;
  for (const kcf::PeakEvent& peak : run.peaks) {
    if (peak.iteration != 1) continue;
    int free = 0;
    for (int64_t beat : free_beat) free += beat <= peak.beat;
    if (peak.secondary && peak.m - last_start > 4) {
      const bool start = peak.outcome == kcf::PeakOutcome::Started;
      check(start == (free > 3), "secondary peak starts exactly when more than three are free");
      started += start;
      refused += !start;
    }
    if (peak.outcome == kcf::PeakOutcome::Started) {
      free_beat[peak.generator] = peak.beat + config.busy_beats;
      last_start = peak.m;
    }
  }
  check(started > 0 && refused > 0, "secondary peaks both started and refused, " +
                                        std::to_string(started) + " and " +
                                        std::to_string(refused));
  check_allocation(run.peaks, config, guard);
  const std::vector<kcf::Sample> expected =
      replay(run.input, run.starts, run.pulse, config.iterations);
  check(same_samples(expected, run.output), "output equals the replayed cancellation");
}

// Dense random peaks: every allocation rule is met many times, including a
// primary peak merged next to a secondary start
void test_allocation_random(const kcf::Config& config) {
  const int guard = 8;
  std::mt19937_64 rng(4242);
  std::normal_distribution<double> normal(0.0, 3000.0);
  std::vector<kcf::Sample> samples(static_cast<size_t>(8000 * config.lanes));
  for (kcf::Sample& sample : samples) {
    sample = kcf::Sample{static_cast<int16_t>(normal(rng)), static_cast<int16_t>(normal(rng))};
  }
  const WindowRun run = run_window(config, samples, 0x2800, guard, lowpass_prototype(0.4));
  const int primary_merged = check_allocation(run.peaks, config, guard);
  check(primary_merged > 0, "primary peaks merged next to a start: " +
                                std::to_string(primary_merged));
  int secondary = 0;
  for (const kcf::PeakEvent& peak : run.peaks) {
    secondary += peak.secondary && peak.outcome == kcf::PeakOutcome::Started;
  }
  check(secondary > 0, "secondary peaks started: " + std::to_string(secondary));
  const std::vector<kcf::Sample> expected =
      replay(run.input, run.starts, run.pulse, config.iterations);
  check(same_samples(expected, run.output), "output equals the replayed cancellation");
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
  const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
  const uint64_t ready = commit + 11 + normalize + 2 * 510;
  check(model.apb_read(kStatus, commit + 2).data == 0, "BUILDING not yet seen at a + 2");
  check(model.apb_read(kStatus, commit + 3).data == 2, "BUILDING seen at a + 3");
  check(model.apb_read(kCarWeight, commit + 1 + normalize).data == 0,
        "weights not yet seen at a + 1 + C_N");
  check(model.apb_read(kCarWeight, commit + 2 + normalize).data == 65536,
        "weights seen at a + 2 + C_N");
  check(model.apb_read(kStatus, ready).data == 2, "PULSE_READY not yet seen at its entry");
  const kcf::ReadResult status = model.apb_read(kStatus, ready + 1);
  check(status.exact && status.data == 4, "PULSE_READY seen at a + 12 + C_N + 510 N");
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
  const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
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
// completes is flagged, unless the output transfers bound the wait
void test_stall_hazard(const kcf::Config& config) {
  for (bool bounded : {false, true}) {
    Driver driver(config);
    driver.set_sink(bounded);
    driver.load_prototype(0, lowpass_prototype(0.3));
    driver.commit({{0, 0}}, 0x6000, 8);
    driver.zeros(8192, true);
    driver.write(kCarOffset, 0x02000000);
    const uint64_t commit = driver.cycle() + 2;
    driver.model().apb_write(kCtrl, 1, 0xF, commit);
    const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
    const uint64_t ready = commit + 12 + normalize + 510;
    driver.wait(ready - 4 - driver.cycle());
    driver.zeros(1, true);
    driver.wait(100);
    driver.zeros(4, false);
    const bool flagged = !driver.model().hazards().empty();
    check(flagged != bounded, bounded ? "bounded wait is not flagged" : "long wait is flagged");
    check(driver.model().windows().back().bank == 1, "the window keeps bank 1");
  }
}

// Last step of the bank hold of a window from the table of the Bank holds
// section, from its last beat and the starts logged for it
int64_t last_held_step(const kcf::Config& config, const std::vector<kcf::StartEvent>& starts,
                       uint64_t window, int64_t end_beat) {
  const bool large = config.lanes == 2;
  const int64_t spacing = large ? 160 : 239;
  const int64_t assign = large ? 43 : 59;
  const int64_t hold = large ? 222 : 364;
  int64_t last = end_beat - 1 + spacing * (config.iterations - 1) + assign;
  for (const kcf::StartEvent& start : starts) {
    if (start.window != window) continue;
    last = std::max(last, start.beat + spacing * start.iteration + hold);
  }
  return last;
}

// A commit right after a swap, with the input stopped, waits for the old bank
// until the step after its last hold
void test_bank_wait(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x6000, 8);
  const int64_t length = 8192 * config.lanes;
  std::vector<kcf::Sample> first(static_cast<size_t>(length), kcf::Sample{0, 0});
  for (int k = 0; k < 4; ++k) first[length - 30 - 9 * k] = kcf::Sample{24000, 5000};
  driver.stream(first, true);
  driver.write(kCarOffset, 0x01000000);
  driver.write(kCtrl, 1);
  driver.wait(4000);
  driver.zeros(64, true);
  check(driver.model().windows().size() == 3 && driver.model().windows()[2].bank == 0,
        "window 2 takes bank 0");

  // Third commit while the old bank is held, then the input resumes
  driver.write(kCarOffset, 0x02000000);
  driver.write(kCtrl, 1);
  const uint64_t commit = driver.cycle();
  const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
  driver.wait(normalize + 1500);
  const kcf::ReadResult waiting = driver.read(kStatus);
  check(waiting.exact && waiting.data == (0x1 | 0x2), "building while the bank is held");
  driver.zeros(700, false);

  const int64_t held = last_held_step(config, driver.model().starts(), 1, 8192);
  const uint64_t free = driver.accepted().at(static_cast<size_t>(held)) + 3;
  check(free > commit + 1 + normalize, "the pass waited for the bank");
  const uint64_t ready = free + 1 + 510 + 9;
  const kcf::ReadResult before = driver.model().apb_read(kStatus, ready);
  const kcf::ReadResult after = driver.model().apb_read(kStatus, ready + 1);
  check(before.exact && before.data == (0x1 | 0x2), "not ready in the cycle before p + 510 N + 9");
  check(after.exact && after.data == (0x1 | 0x4), "ready from p + 510 N + 9");
  check(driver.model().hazards().empty(), "no hazard");
}

// Window starts in the cycle before, in and after the one in which the pulse
// of a commit is ready
void test_start_at_ready(const kcf::Config& config) {
  for (int offset = -1; offset <= 1; ++offset) {
    Driver driver(config);
    driver.load_prototype(0, lowpass_prototype(0.3));
    driver.commit({{0, 0}}, 0x6000, 8);
    driver.zeros(8192, true);
    driver.write(kCarOffset, 0x01000000);
    driver.write(kCtrl, 1);
    const uint64_t commit = driver.cycle();
    const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
    const uint64_t ready = commit + 11 + normalize + 510;
    const uint64_t start = ready + offset;
    driver.set_cycle(start - 2);
    driver.zeros(64, true);
    const std::string when = "start " + std::to_string(offset) + " from ready";
    const kcf::WindowRecord& window = driver.model().windows().back();
    check(window.first_beat == 8192, when + ": window starts");
    if (offset < 0) {
      check(window.overrun && window.bank == 1 && !window.committed,
            when + ": overrun, bank 1 kept");
      const uint64_t again = start + 2 + 510 + 9;
      check(driver.model().apb_read(kStatus, again).data == (0x9 | 0x2),
            when + ": building after the restart");
      check(driver.model().apb_read(kStatus, again + 1).data == (0x9 | 0x4),
            when + ": ready after the restart");
    } else {
      check(!window.overrun && window.bank == 0 && window.committed, when + ": takes bank 0");
    }
    check(driver.model().hazards().empty(), when + ": no hazard");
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
// Commit and register timing
// =============================================================================

// A write of 1 to CTRL.COMMIT while a commit is pending changes nothing
void test_recommit(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x4000, 8);
  driver.zeros(8192, true);
  driver.write(kDpThreshold, 0x5000);
  driver.write(kCtrl, 1);
  driver.wait(5000);
  check(driver.read(kStatus).data == 0xD, "second pulse complete and waiting");
  check(!driver.write(kCtrl, 1), "commit write while pending has no error");
  driver.wait(300);
  check(driver.read(kStatus).data == 0xD, "the complete pulse is kept");
  driver.zeros(64, true);
  driver.wait(10);
  check(driver.read(kActThreshold).data == 0x5000, "the window takes the committed threshold");
  check(driver.read(kCtrl).data == 0, "commit cleared");
  check((driver.read(kFlags).data & 1) == 0, "no overrun");
  check(driver.read(kStatus).data == 0x1, "bank 0 valid and active");
  for (const kcf::BuildRecord& build : driver.model().builds()) {
    check(!build.abandoned, "no build abandoned");
  }
  check(driver.model().builds().size() == 2, "two builds taken");
  check(driver.model().hazards().empty(), "no hazard");
}

// A commit written in access cycle a is seen by window starts from a + 2 on
void test_commit_visibility(const kcf::Config& config) {
  for (int offset = 0; offset < 2; ++offset) {
    Driver driver(config);
    driver.load_prototype(0, lowpass_prototype(0.3));
    driver.commit({{0, 0}}, 0x4000, 8);
    driver.zeros(8192, true);
    driver.write(kCarConfig, 0);
    driver.write(kCtrl, 1);

    // First beat accepted in cycle a + offset enters the pipeline one later
    const uint64_t commit = driver.cycle();
    driver.set_cycle(commit + offset - 1);
    driver.zeros(64, true);
    driver.wait(10);
    const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
    const std::string start = "window start at a + " + std::to_string(offset + 1);
    check(windows.size() == 3, "three windows");
    if (windows.size() != 3) return;
    check(windows[2].committed == (offset == 1), start + " takes the commit only from a + 2");
    check(windows[2].bank_valid == (offset == 0), start + " bank");
    check(driver.read(kCtrl).data == (offset == 0 ? 1u : 0u), start + " CTRL.COMMIT");
    check(driver.model().hazards().empty(), "no hazard");
  }
}

// A window start shows to reads from setup cycle t + 1, and other flags
// between setup cycles e + 1 and e + 3
void test_register_timing(const kcf::Config& config) {
  Driver driver(config);
  kcf::Model& model = driver.model();
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.commit({{0, 0}}, 0x4000, 8);
  const uint64_t accept = driver.cycle() + 1;
  driver.zeros(1, true);
  const uint64_t start = accept + 1;
  const kcf::ReadResult early = model.apb_read(kStatus, start + 1);
  const kcf::ReadResult late = model.apb_read(kStatus, start + 2);
  check(early.exact && early.data == 0x4, "window start not seen with setup cycle t");
  check(late.exact && late.data == 0x9, "window start seen with setup cycle t + 1");
  driver.set_cycle(start + 3);

  // Refused prototype write in access cycle a
  driver.wait(10);
  model.apb_write(kProtoAddr, 0, 0xF, driver.cycle() + 1);
  const uint64_t refused = driver.cycle() + 3;
  check(model.apb_write(kProtoData, 1, 0xF, refused), "slot in use refused");
  const kcf::ReadResult before = model.apb_read(kFlags, refused + 1);
  check(before.exact && before.data == 0, "flag not seen at a + 1");
  for (uint64_t cycle = refused + 2; cycle <= refused + 3; ++cycle) {
    const kcf::ReadResult open = model.apb_read(kFlags, cycle);
    check(!open.exact && (open.data | open.alternate) == 0x8, "flag open at a + 2 and a + 3");
  }
  const kcf::ReadResult after = model.apb_read(kFlags, refused + 4);
  check(after.exact && after.data == 0x8, "flag seen at a + 4");

  // A flag set in the cycle of its W1C write stays set
  const uint64_t again = refused + 7;
  model.apb_write(kProtoData, 1, 0xF, again);
  model.apb_write(kFlags, 0x8, 0xF, again + 2);
  check(!model.hazards().empty(), "a clear inside the open cycles is a hazard");
  model.clear_logs();
  driver.set_cycle(again + 20);
  driver.wait(1);
  const uint64_t third = driver.cycle() + 1;
  model.apb_write(kProtoData, 1, 0xF, third);
  check(model.apb_read(kFlags, third + 5).data == 0x8, "flag set again");
  check(!model.apb_write(kFlags, 0x8, 0xF, third + 7), "W1C accepted");
  check(model.apb_read(kFlags, third + 9).data == 0, "flag cleared");
  check(model.hazards().empty(), "no hazard");
}

// A write in the access cycle of the window start that takes a commit still
// finds the commit pending, and a write in the next cycle does not
void test_write_at_window_start(const kcf::Config& config) {
  for (const uint32_t target : {kDpThreshold, kCtrl}) {
    for (int offset = 0; offset < 2; ++offset) {
      Driver driver(config);
      kcf::Model& model = driver.model();
      driver.load_prototype(0, lowpass_prototype(0.3));
      driver.commit({{0, 0}}, 0x4000, 8);
      driver.zeros(8192, true);
      driver.write(kDpThreshold, 0x4001);
      driver.write(kCtrl, 1);
      driver.wait(7000);

      // First beat accepted in cycle t - 1
      const uint64_t start = driver.cycle() + 2;
      driver.zeros(1, true);
      const uint64_t access = start + static_cast<uint64_t>(offset);
      const uint32_t data = target == kCtrl ? 1u : 0x4002u;
      const bool error = model.apb_write(target, data, 0xF, access);
      driver.set_cycle(access);
      driver.wait(10);

      const std::string when = std::string(target == kCtrl ? "commit" : "shadow write") +
                               " at t + " + std::to_string(offset);
      check(driver.read(kActThreshold).data == 0x4001, when + ": window takes the commit");
      if (target == kCtrl) {
        check(!error, when + ": CTRL write accepted");
        check(driver.read(kCtrl).data == (offset == 0 ? 0u : 1u), when + ": CTRL.COMMIT");
      } else {
        check(error == (offset == 0), when + ": pslverr only while pending");
        check(driver.read(kDpThreshold).data == (offset == 0 ? 0x4001u : 0x4002u),
              when + ": DP_THRESHOLD");
      }
      check(model.hazards().empty(), "no hazard");
    }
  }
}

// Totals and WINDOW_COUNT of a publication in the cycle of a statistics clear
void test_clear_publication(const kcf::Config& config) {
  for (int offset = -1; offset <= 1; ++offset) {
    Driver driver(config);
    kcf::Model& model = driver.model();
    driver.load_prototype(0, lowpass_prototype(0.3));
    driver.commit({{0, 0}}, 0x6000, 8);
    std::vector<kcf::Sample> samples(static_cast<size_t>(8192 * config.lanes), kcf::Sample{0, 0});
    samples[1000] = kcf::Sample{24000, 0};
    driver.stream(samples, true);
    check(driver.read(kWindowCount).data == 1, "window 0 published");

    // Beat b + N + 4 is accepted in cycle s - 1, so its step is s
    driver.zeros(config.latency + 4, true);
    driver.zeros(1, false);
    const uint64_t step = driver.cycle() + 1;

    // The clear holds from a + 1 and the publication from s + 1
    const uint64_t clear = static_cast<uint64_t>(static_cast<int64_t>(step) + offset);
    driver.set_cycle(clear);
    check(!model.apb_write(kCtrl, 2, 0xF, clear), "STATS_CLEAR accepted");
    driver.wait(10);
    const uint32_t accepted = driver.model().windows()[1].accepted[0];
    const std::string when = "clear at s + (" + std::to_string(offset) + ")";
    check(accepted == 1, "one peak accepted in window 1");
    check(driver.read(kAcceptedLast).data == accepted, when + ": _LAST takes the counts");
    check(driver.read(kAcceptedTotal).data == (offset < 0 ? accepted : 0u), when + ": total");
    check(driver.read(kWindowCount).data == (offset < 0 ? 1u : 0u), when + ": WINDOW_COUNT");
    check(model.hazards().empty(), "no hazard");
  }
}

// Residual overs count in an enabled window without a valid bank
void test_residual_without_bank(const kcf::Config& config) {
  Driver driver(config);
  driver.commit({}, 0x4000, 8);
  std::vector<kcf::Sample> samples(static_cast<size_t>(8192 * config.lanes), kcf::Sample{0, 0});
  for (int n = 0; n < 100; ++n) samples[2000 + n] = kcf::Sample{20000, -3000};
  driver.stream(samples, true);
  driver.zeros(16, true);
  driver.flush();
  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 3 && windows[1].enable && !windows[1].bank_valid,
        "window 1 enabled without a bank");
  check(count_outcome(driver.model().peaks(), 0, kcf::PeakOutcome::Ignored) > 0,
        "peaks ignored");
  check(driver.model().starts().empty(), "no pulse");
  check(driver.read(kResidualLast).data == 100, "RESIDUAL_LAST counts 100 overs");
  check(driver.read(kResidualTotal).data == 100, "RESIDUAL_TOTAL counts 100 overs");
  check(driver.model().hazards().empty(), "no hazard");
}

// =============================================================================
// Band energy
// =============================================================================

using Spectrum = std::vector<std::complex<double>>;

Spectrum reference_dft(const std::vector<kcf::BandValue>& x) {
  const int size = static_cast<int>(x.size());
  Spectrum result(size);
  for (int k = 0; k < size; ++k) {
    std::complex<double> sum = 0.0;
    for (int n = 0; n < size; ++n) {
      sum += std::complex<double>(x[n].re, x[n].im) *
             std::polar(1.0, -2.0 * M_PI * static_cast<double>(k) * n / size);
    }
    result[k] = sum / static_cast<double>(size);
  }
  return result;
}

double largest_distance(const std::vector<kcf::BandValue>& got, const Spectrum& want) {
  double worst = 0.0;
  for (size_t k = 0; k < got.size(); ++k) {
    worst = std::max(worst, std::abs(std::complex<double>(got[k].re, got[k].im) - want[k]));
  }
  return worst;
}

void test_band_fft() {
  std::vector<kcf::BandValue> impulse(256, kcf::BandValue{0, 0});
  impulse[0] = kcf::BandValue{65536, -32768};
  for (const kcf::BandValue& bin : kcf::band_fft(impulse)) {
    check(bin.re == 256 && bin.im == -128, "impulse gives 256 - 128j in every bin");
  }

  // A tone on bin 37 at half scale lands on that bin alone
  std::vector<kcf::BandValue> tone(256);
  for (int n = 0; n < 256; ++n) {
    const std::complex<double> value = std::polar(65536.0, 2.0 * M_PI * 37.0 * n / 256.0);
    tone[n] = kcf::BandValue{static_cast<int32_t>(std::lround(value.real())),
                             static_cast<int32_t>(std::lround(value.imag()))};
  }
  const std::vector<kcf::BandValue> tone_bins = kcf::band_fft(tone);
  check(std::abs(tone_bins[37].re - 65536) <= 4 && std::abs(tone_bins[37].im) <= 4,
        "tone reaches bin 37 at full amplitude");
  check(largest_distance(tone_bins, reference_dft(tone)) < 4.0, "tone within 4 LSB of the DFT");

  // Random full-scale blocks stay within the rounding bound and Parseval
  std::mt19937_64 random(kSeed);
  std::uniform_int_distribution<int32_t> value(-131072, 131071);
  double worst = 0.0;
  for (int trial = 0; trial < 20; ++trial) {
    std::vector<kcf::BandValue> block(256);
    for (kcf::BandValue& sample : block) sample = kcf::BandValue{value(random), value(random)};
    const std::vector<kcf::BandValue> bins = kcf::band_fft(block);
    worst = std::max(worst, largest_distance(bins, reference_dft(block)));
    double power = 0.0;
    for (const kcf::BandValue& bin : bins) power += double(bin.re) * bin.re + double(bin.im) * bin.im;
    check(power < std::ldexp(1.0, 35) * 1.001, "block power within 2^35");
  }
  check(worst < 4.0, "random blocks within 4 LSB of the DFT, got " + std::to_string(worst));
}

void test_band_join() {
  std::mt19937_64 random(kSeed + 1);
  std::uniform_int_distribution<int32_t> value(-65536, 65535);
  std::vector<kcf::BandValue> samples(512);
  for (kcf::BandValue& sample : samples) sample = kcf::BandValue{value(random), value(random)};
  std::vector<kcf::BandValue> lane[2];
  for (int n = 0; n < 512; ++n) lane[n % 2].push_back(samples[n]);
  const std::vector<kcf::BandValue> joined =
      kcf::band_join(kcf::band_fft(lane[0]), kcf::band_fft(lane[1]));
  const double worst = largest_distance(joined, reference_dft(samples));
  check(worst < 4.0, "joined lanes within 4 LSB of a 512-point DFT, got " + std::to_string(worst));
}

void test_band_fold() {
  for (int lanes : {1, 2}) {
    const std::vector<uint32_t>& taper = kcf::band_taper(lanes);
    check(taper.size() == static_cast<size_t>(256 * lanes), "taper length 256 L");
    for (int i = 0; i < 256 * lanes; ++i) {
      const double first = taper[i];
      const double second = taper[256 * lanes - 1 - i];
      const double sum = (first * first + second * second) / std::ldexp(1.0, 34);
      if (std::fabs(sum - 1.0) > 2e-5) check(false, "taper halves add to unit energy");
    }

    // Constant input: the first block holds only the second half of the
    // taper, and every later block both halves
    kcf::BandFold fold(lanes, lanes - 1);
    std::vector<kcf::BandValue> block;
    int blocks = 0;
    for (int beat = 0; beat < 1024; ++beat) {
      if (!fold.push(16384, -16384, block)) continue;
      const int p = 100;
      const int index_a = lanes * p + lanes - 1;
      const int index_b = 256 * lanes - 1 - lanes * p - (lanes - 1);
      auto part = [](int64_t d, uint32_t weight) { return (d * weight + 16384) >> 15; };
      const int64_t want_re =
          part(16384, taper[index_b]) + (blocks == 0 ? 0 : part(16384, taper[index_a]));
      const int64_t want_im =
          part(-16384, taper[index_b]) + (blocks == 0 ? 0 : part(-16384, taper[index_a]));
      check(block[p].re == want_re && block[p].im == want_im, "fold of a constant input");
      ++blocks;
    }
    check(blocks == 4, "a block every 256 beats");

    // Full-scale input saturates the fold sum
    kcf::BandFold full(lanes, 0);
    for (int beat = 0; beat < 512; ++beat) full.push(65535, -65536, block);
    bool limited = false;
    for (const kcf::BandValue& sample : block) limited = limited || sample.re == 131071;
    check(limited, "full-scale difference saturates the fold sum");
  }
}

void test_band_edges() {
  // 20 MHz band of 1224 units: 9 bin centres at offset 0, 10 at +32 units
  auto count = [](const kcf::BandEdges& band, int lanes) {
    int bins = 0;
    for (int k = 0; k < 256 * lanes; ++k) bins += kcf::bin_in_band(k, band, lanes) ? 1 : 0;
    return bins;
  };
  const kcf::BandEdges centred = kcf::band_edges(true, 0, 1224);
  check(centred.low == -612 && centred.high == 612, "edges -612 and 612");
  check(count(centred, 2) == 9, "9 bins at offset 0");
  check(count(kcf::band_edges(true, 32 << 16, 1224), 2) == 10, "10 bins at 32 units");

  // Touching bands share no bin, and the shared centre goes to the upper band
  const kcf::BandEdges lower{true, -1280, 0};
  const kcf::BandEdges upper{true, 0, 1280};
  check(kcf::bin_in_band(0, upper, 2) && !kcf::bin_in_band(0, lower, 2),
        "bin centre on a shared edge belongs to the upper band");
  check(count(lower, 2) == 10 && count(upper, 2) == 10, "touching bands of 10 bins each");

  // Empty bands: disabled, zero width, narrower than a bin, past the top
  check(kcf::band_empty(kcf::band_edges(false, 0, 1224), 2), "disabled band is empty");
  check(kcf::band_empty(kcf::band_edges(true, 0, 0), 2), "zero width is empty");
  check(kcf::band_empty(kcf::BandEdges{true, 1, 127}, 2), "band between two centres is empty");
  check(!kcf::band_empty(kcf::BandEdges{true, 0, 1}, 2), "band holding one centre");
  check(kcf::band_empty(kcf::BandEdges{true, 32641, 40000}, 2), "band above the top centre");
  check(!kcf::band_empty(kcf::BandEdges{true, 32512, 40000}, 1), "top centre of the small build");
  for (int lanes : {1, 2}) {
    for (int32_t low = -33000; low < 33000; low += 37) {
      for (int32_t width : {0, 1, 100, 200, 300, 1224}) {
        const kcf::BandEdges band{true, low, low + width};
        if (kcf::band_empty(band, lanes) != (count(band, lanes) == 0)) {
          check(false, "band_empty agrees with the bin count");
        }
      }
    }
  }

  // Sums of one block over two bands
  std::vector<kcf::BandValue> spectrum(512, kcf::BandValue{3, 4});
  kcf::BandSums sums;
  kcf::add_block_power(spectrum, {centred, kcf::band_edges(false, 0, 1224)}, 2, sums);
  check(sums.total == 512 * 25 && sums.band[0] == 9 * 25 && sums.band[1] == 0,
        "block sums over all bins and the bins of each band");
}

// =============================================================================
// Weight loop arithmetic, worked by hand
// =============================================================================

// The recipes below restate the section on carrier weights apart from the
// model, so the model-level cases have an expected value of their own
int64_t doc_log2(uint64_t x) {
  if (x == 0) return 0;
  int top = 63;
  while (((x >> top) & 1) == 0) --top;
  uint64_t m = top < 17 ? x << (17 - top) : x >> (top - 17);
  int64_t fraction = 0;
  for (int j = 1; j <= 16; ++j) {
    const uint64_t q = m * m;
    const bool one = q >= (uint64_t{1} << 35);
    if (one) fraction += int64_t{1} << (16 - j);
    m = one ? q >> 18 : q >> 17;
  }
  return (int64_t{top} << 16) + fraction;
}

std::vector<uint32_t> doc_normalize(const std::vector<int64_t>& lw, const std::vector<bool>& use) {
  static const int64_t constants[11] = {131028, 130983, 130895, 130718, 130364, 129660,
                                        128263, 125515, 120194, 110218, 92682};
  int64_t top = INT64_MIN;
  for (size_t k = 0; k < lw.size(); ++k) {
    if (use[k]) top = std::max(top, lw[k]);
  }
  std::vector<int64_t> share(lw.size(), 0);
  int64_t total = 0;
  int reference = -1;
  for (size_t k = 0; k < lw.size(); ++k) {
    if (!use[k]) continue;
    const int64_t d = top - lw[k];
    int64_t x = 131072;
    for (int i = 10; i >= 0; --i) {
      if ((d % 2048 >> i) & 1) x = (x * constants[i] + 65536) >> 17;
    }
    share[k] = (d >> 11) >= 18 ? 0 : x >> (d >> 11);
    total += share[k];
    if (d == 0 && reference < 0) reference = static_cast<int>(k);
  }
  std::vector<uint32_t> weight(lw.size(), 0);
  const int64_t r = (int64_t{1} << 34) / total;
  int64_t sum = 0;
  for (size_t k = 0; k < lw.size(); ++k) {
    if (!use[k] || static_cast<int>(k) == reference) continue;
    weight[k] = static_cast<uint32_t>((share[k] * r + 65536) >> 17);
    sum += weight[k];
  }
  weight[reference] = static_cast<uint32_t>(131072 - sum);
  return weight;
}

// Controller steps 1 to 6 with floor and ceiling
std::vector<int64_t> doc_control(const std::vector<int64_t>& lw, const std::vector<int64_t>& rho,
                                 const std::vector<bool>& use, int64_t mu, int64_t floor,
                                 int64_t ceiling) {
  auto clamp = [floor, ceiling](int64_t x) { return std::min(std::max(x, floor), ceiling); };
  int64_t high = INT64_MIN;
  int64_t low = INT64_MAX;
  std::vector<size_t> users;
  for (size_t k = 0; k < lw.size(); ++k) {
    if (!use[k]) continue;
    high = std::max(high, rho[k]);
    low = std::min(low, rho[k]);
    users.push_back(k);
  }
  const int64_t n = static_cast<int64_t>(users.size());
  if (n < 2) return lw;
  const int64_t c = (high + low) >> 1;
  std::vector<int64_t> v(lw.size(), 0);
  int64_t v_sum = 0;
  for (size_t k : users) {
    const int64_t e = std::clamp<int64_t>((rho[k] - c) >> 5, -131072, 131071);
    v[k] = -((mu * e + 32768) >> 16);
    v_sum += v[k];
  }

  // sgn(r) for the |r| lowest-numbered carriers in use
  auto spread = [&users](int64_t r) {
    std::vector<int64_t> part(users.size(), 0);
    for (int64_t j = 0; j < std::abs(r); ++j) part[j] = r > 0 ? 1 : -1;
    return part;
  };
  const int64_t vbar = v_sum / n;
  const std::vector<int64_t> a = spread(v_sum - n * vbar);
  std::vector<int64_t> t = lw;
  int64_t big_s = 0;
  for (size_t j = 0; j < users.size(); ++j) {
    const size_t k = users[j];
    t[k] = clamp(lw[k] + v[k] - vbar - a[j]);
    big_s += lw[k] - t[k];
  }
  const int64_t s = big_s / n;
  const std::vector<int64_t> b = spread(big_s - n * s);
  std::vector<int64_t> next = lw;
  for (size_t j = 0; j < users.size(); ++j) next[users[j]] = clamp(t[users[j]] + s + b[j]);
  return next;
}

void test_log2() {
  check(kcf::log2_fixed(0) == 0 && kcf::log2_fixed(1) == 0, "lg(0) = lg(1) = 0");
  check(kcf::log2_fixed(uint64_t{1} << 47) == (int64_t{47} << 16), "lg(2^47) = 47");
  check(kcf::log2_fixed(3) == 103872, "lg(3) = 103872, exact 103872.10");
  check(kcf::log2_fixed(0x123456789) == 2109355, "lg(0x123456789) = 2109355");

  // Never above the exact value and at most 2.4 LSB below it
  std::mt19937_64 random(kSeed + 1);
  double worst = 0.0;
  for (int trial = 0; trial < 100000; ++trial) {
    const int bits = 1 + static_cast<int>(random() % 48);
    const uint64_t x = (random() >> (64 - bits)) | (uint64_t{1} << (bits - 1));
    const double exact = std::log2(static_cast<double>(x)) * 65536.0;
    const double below = exact - static_cast<double>(kcf::log2_fixed(x));
    if (below < -1e-6 || below > 2.4) check(false, "lg error outside 0 to 2.4 LSB");
    worst = std::max(worst, below);
    if (kcf::log2_fixed(x) != doc_log2(x)) check(false, "lg differs from the restated recipe");
  }
  std::printf("  lg sweep (seed %llu): worst %.3f LSB below\n",
              static_cast<unsigned long long>(kSeed + 1), worst);
}

// Two carriers with powers of two everywhere, so every logarithm is exact:
// D = 2^40, L = 2^13, F = 2^30, F_k = 2^28 and 2^27, P = 2^20 and 2^18,
// B = 2^12. V = (40 + 28 - 30 - 13 - 20 - lambda) 2^16 for carrier 0 and
// (40 + 27 - 30 - 13 - 18 - lambda) 2^16 for carrier 1, and
// rho = V - 24 2^16 + 32 2^16.
void test_estimate_hand() {
  for (int lambda = 0; lambda < 2; ++lambda) {
    kcf::EstimateInput input;
    input.injected = uint64_t{1} << 40;
    input.length = 1u << 13;
    input.lambda = lambda;
    input.band_total = uint64_t{1} << 30;
    input.band = {uint64_t{1} << 28, uint64_t{1} << 27, uint64_t{1} << 20};
    input.enable = {true, true, false};
    input.budget = {4096, 4096, 4096};
    input.power = {1u << 20, 1u << 18, 1u << 18};
    const kcf::Estimate result = kcf::estimate(input);
    const int64_t v0 = 5 - lambda;
    check(result.measured[0] && result.measured[1] && !result.measured[2],
          "carriers 0 and 1 measured");
    check(result.v[0] == (v0 << 16) && result.v[1] == ((v0 + 1) << 16),
          "V = 5 - lambda and 6 - lambda");
    check(result.rho[0] == ((v0 + 8) << 16) && result.rho[1] == ((v0 + 9) << 16),
          "rho = 13 - lambda and 14 - lambda");
    check(result.evm[0] == 256 * v0 && result.evm[1] == 256 * (v0 + 1), "CAR_EVM 256 V");
  }

  // A zero power or band sum leaves a carrier unmeasured, and D or F zero
  // leaves every carrier unmeasured
  kcf::EstimateInput input;
  input.injected = 1;
  input.length = 1;
  input.lambda = 1;
  input.band_total = 1;
  input.band = {0, 1, 1};
  input.enable = {true, true, false};
  input.budget = {0, 0, 0};
  input.power = {1, 0, 1};
  const kcf::Estimate none = kcf::estimate(input);
  check(!none.measured[0] && !none.measured[1] && !none.measured[2], "zero inputs not measured");
  input.power = {1, 1, 1};
  input.band = {1, 1, 1};
  check(kcf::estimate(input).measured[1], "carrier 1 measured");
  input.band_total = 0;
  check(!kcf::estimate(input).measured[1], "F = 0 measures no carrier");
  input.band_total = 1;
  input.injected = 0;
  check(!kcf::estimate(input).measured[1], "D = 0 measures no carrier");
}

// From rho = 11 and 13 (2^16) the midpoint is 12, e = -2048 and 2048, and
// with mu = 1/8 the moves are 256 and -256. The normalization of 256 and
// -256 gives shares 2^17 and 110218 (K_9), T = 241290, R = 71200, so
// w1 = (110218 R + 2^16) >> 17 = 59872 and w0 = 2^17 - w1 = 71200.
void test_control_hand() {
  const kcf::LogLimits limits{-8192, 8192};
  const std::vector<int16_t> moved =
      kcf::control({0, 0, 0}, {11 << 16, 13 << 16, 0}, {true, true, false}, 0x2000, limits);
  check(moved[0] == 256 && moved[1] == -256 && moved[2] == 0, "moves +256 and -256");
  const std::vector<uint32_t> weight = kcf::normalize(moved, {true, true, false});
  check(weight[0] == 71200 && weight[1] == 59872 && weight[2] == 0, "weights 71200 and 59872");

  // rho = 0, 16 and 8 (2^16): e = -16384, 16384, 0, moves 2048, -2048, 0.
  // Trial weights clamp(10148) = 8192, -2148 and 0; s = div(8000 - 6044, 3) =
  // 652, so the new log weights are 8192, -1496 and 652.
  const std::vector<int16_t> clamped =
      kcf::control({8100, -100, 0}, {0, 16 << 16, 8 << 16}, {true, true, true}, 0x2000, limits);
  check(clamped[0] == 8192 && clamped[1] == -1496 && clamped[2] == 652,
        "clamp and recentring give 8192, -1496, 652");
  check(kcf::normalize(clamped, {true, true, true}) ==
            std::vector<uint32_t>({117491, 4425, 9156}),
        "weights 117491, 4425, 9156");

  // Moves of 0, 0 and -1 leave r = -1, which goes to carrier 0, so the
  // new log weights 1, 0 and -1 keep the sum at zero
  const std::vector<int16_t> one_back =
      kcf::control({0, 0, 0}, {0, 0, 256}, {true, true, true}, 0x2000, limits);
  check(one_back == std::vector<int16_t>({1, 0, -1}), "r = -1 goes to carrier 0");

  // With carrier 0 out of use, r = -2 goes to carriers 1 and 2
  const std::vector<int16_t> two_back =
      kcf::control({100, 0, 0, 0}, {0, 0, 256, 256}, {false, true, true, true}, 0x2000, limits);
  check(two_back == std::vector<int16_t>({100, 1, 0, -1}), "r = -2 goes to carriers 1 and 2");

  // As the clamped case above with lw_0 = 8102: S = 1958, s = 652 and r' = 2,
  // so carriers 0 and 1 take one LSB more, 8192 (clamped) and -1495
  const std::vector<int16_t> shift_back =
      kcf::control({8102, -100, 0}, {0, 16 << 16, 8 << 16}, {true, true, true}, 0x2000, limits);
  check(shift_back == std::vector<int16_t>({8192, -1495, 652}), "r' = 2 goes to carriers 0 and 1");

  // One carrier in use does not move, and a ceiling below the floor wins
  const std::vector<int16_t> single =
      kcf::control({100, 0}, {5 << 16, 9 << 16}, {true, false}, 0x2000, limits);
  check(single[0] == 100 && single[1] == 0, "one carrier in use keeps its log weight");
  const kcf::LogLimits inverted{100, -100};
  check(inverted.clamp(0) == -100 && inverted.clamp(500) == -100, "the ceiling wins");

  // The restated recipe agrees on random cases
  std::mt19937_64 random(kSeed + 2);
  std::uniform_int_distribution<int> log_value(-9000, 9000);
  std::uniform_int_distribution<int64_t> rho_value(-(int64_t{1} << 24), int64_t{1} << 24);
  for (int trial = 0; trial < 2000; ++trial) {
    std::vector<int16_t> lw(4);
    std::vector<int64_t> wide(4);
    std::vector<int64_t> rho(4);
    std::vector<bool> use(4);
    for (int k = 0; k < 4; ++k) {
      lw[k] = static_cast<int16_t>(log_value(random));
      wide[k] = lw[k];
      rho[k] = rho_value(random);
      use[k] = (random() & 3) != 0;
    }
    const uint16_t mu = static_cast<uint16_t>(random());
    const std::vector<int16_t> got = kcf::control(lw, rho, use, mu, limits);
    const std::vector<int64_t> want = doc_control(wide, rho, use, mu, -8192, 8192);
    for (int k = 0; k < 4; ++k) {
      if (got[k] != want[k]) check(false, "controller differs from the restated recipe");
    }
  }
}

// =============================================================================
// Weight loop with noise
// =============================================================================

constexpr int64_t kLoopUpdates[3] = {2000000, 4000000, 4000000};  // 2, 3 and 4 in use
constexpr int64_t kLoopGain    = 64;    // rho LSB per log weight LSB, gain 2
constexpr int64_t kDriftLeast  = 512;   // mean move that the dropping rule must show
constexpr int     kNoiseBits   = 12;    // unit normal table of 4096 draws

// Steps 1 and 2 for a loop with every carrier in use
void loop_moves(const std::vector<int64_t>& rho, int64_t mu, std::vector<int64_t>& v) {
  const auto [low, high] = std::minmax_element(rho.begin(), rho.end());
  const int64_t c = (*high + *low) >> 1;
  for (size_t k = 0; k < rho.size(); ++k) {
    const int64_t e = std::clamp<int64_t>((rho[k] - c) >> 5, -131072, 131071);
    v[k] = -((mu * e + 32768) >> 16);
  }
}

// Steps 3 to 6 with the remainders of both divisions dropped, the rule that
// lets the mean walk
void dropping_update(std::vector<int16_t>& lw, const std::vector<int64_t>& v,
                     const kcf::LogLimits& limits) {
  const int64_t n = static_cast<int64_t>(lw.size());
  int64_t v_sum = 0;
  for (int64_t move : v) v_sum += move;
  std::array<int64_t, 8> t{};
  int64_t lost = 0;
  for (size_t k = 0; k < lw.size(); ++k) {
    t[k] = limits.clamp(lw[k] + v[k] - v_sum / n);
    lost += lw[k] - t[k];
  }
  for (size_t k = 0; k < lw.size(); ++k) {
    lw[k] = static_cast<int16_t>(limits.clamp(t[k] + lost / n));
  }
}

int64_t sum_of(const std::vector<int16_t>& lw) {
  int64_t sum = 0;
  for (int16_t value : lw) sum += value;
  return sum;
}

// rho_k follows the log weights of two updates earlier with gain 2, plus its
// own offset and Gaussian noise of 0.05 to 0.2 dB. The model's controller
// runs the loop, and the same loop with the remainders dropped runs beside
// it on the same noise.
void test_control_noise() {
  const kcf::LogLimits limits{-8192, 8192};  // FAIR_FLOOR and FAIR_CEILING at reset
  const uint16_t mu = 0x2000;
  const double lsb_per_db = std::log2(10.0) / 10.0 * 65536.0;
  for (int n = 2; n <= 4; ++n) {
    std::mt19937_64 random(kSeed + 10 + n);
    std::normal_distribution<double> unit(0.0, 1.0);
    std::vector<std::vector<int64_t>> table(n, std::vector<int64_t>(1 << kNoiseBits));
    std::vector<int64_t> offset(n);
    for (int k = 0; k < n; ++k) {
      const double sigma = (0.05 + 0.15 * k / (n - 1)) * lsb_per_db;
      for (int64_t& value : table[k]) value = std::llround(sigma * unit(random));
      offset[k] = (int64_t{32} << 16) + k * (int64_t{1} << 15);
    }

    const std::vector<bool> use(n, true);
    std::vector<int16_t> kept(n, 0);
    std::vector<int16_t> kept_earlier(n, 0);
    std::vector<int16_t> dropped(n, 0);
    std::vector<int16_t> dropped_earlier(n, 0);
    std::vector<int64_t> noise(n);
    std::vector<int64_t> rho(n);
    std::vector<int64_t> v(n);
    int64_t clamped = 0;
    int64_t moved = 0;
    int64_t remainders = 0;
    int64_t first_break = -1;
    const int64_t updates = kLoopUpdates[n - 2];
    for (int64_t update = 0; update < updates; ++update) {
      uint64_t draw = random();
      for (int k = 0; k < n; ++k) {
        noise[k] = table[k][draw & ((1u << kNoiseBits) - 1)];
        draw >>= kNoiseBits;
      }

      // Remainders kept, by the model
      for (int k = 0; k < n; ++k) rho[k] = offset[k] + kLoopGain * kept_earlier[k] + noise[k];
      loop_moves(rho, mu, v);
      int64_t v_sum = 0;
      for (int64_t move : v) v_sum += move;
      bool inside = true;
      for (int k = 0; k < n; ++k) {
        const int64_t trial = kept[k] + v[k] - v_sum / n;
        inside = inside && trial > limits.floor && trial < limits.ceiling;
      }
      if (!inside) ++clamped;
      if (v_sum % n != 0) ++remainders;
      const std::vector<int16_t> next = kcf::control(kept, rho, use, mu, limits);
      if (next != kept) ++moved;
      if (inside && sum_of(next) != sum_of(kept) && first_break < 0) first_break = update;
      kept_earlier = kept;
      kept = next;

      // Remainders dropped
      for (int k = 0; k < n; ++k) rho[k] = offset[k] + kLoopGain * dropped_earlier[k] + noise[k];
      loop_moves(rho, mu, v);
      dropped_earlier = dropped;
      dropping_update(dropped, v, limits);
    }

    const std::string carriers = std::to_string(n) + " carriers";
    check(clamped == 0, carriers + ": a clamp acted, so the loop does not test the sum alone");
    check(moved > updates / 2 && remainders > updates / 1000,
          carriers + ": too few moves with a remainder");
    check(first_break < 0, carriers + ": update " + std::to_string(first_break) +
                               " without a clamp changed the sum of the log weights");
    check(sum_of(kept) == 0, carriers + ": mean log weight moved");
    const int64_t drift = sum_of(dropped) / n;
    check(std::llabs(drift) >= kDriftLeast,
          carriers + ": dropping the remainders did not move the mean");
    std::printf("  %d carriers, %lld updates (seed %llu): %lld with a remainder, log weights",
                n, static_cast<long long>(updates),
                static_cast<unsigned long long>(kSeed + 10 + n),
                static_cast<long long>(remainders));
    for (int16_t value : kept) std::printf(" %d", value);
    std::printf(", mean %.4f, remainders dropped mean %.4f\n",
                static_cast<double>(sum_of(kept)) / n / 2048.0,
                static_cast<double>(sum_of(dropped)) / n / 2048.0);
  }
}

// Carriers 0 and 1 are in force with lw = 0, B = 2^12, E = 2^15, and the
// commit doubles the budget of carrier 1 and adds carrier 2 (B = 2^12,
// E = 2^14). P = 2^20, 2^18, 2^16. In units of 2^16: g0 = 29 on both sides,
// g1 = 27 in force and 29 committed, g2 = 26. x0 = 0, x1 = 2 2^16,
// r = -(29 + 27) 2^16 / 2, x2 = r + 26 2^16 = -2^17, z = 0, so
// lw = 0, 2048, -2048. Shares 2^16, 2^17, 2^15, T = 229376, R = 74898.
void test_placement_hand() {
  const kcf::LogLimits limits{-8192, 8192};
  kcf::PlacementTable before{{true, true, false}, {4096, 4096, 4096}, {32768, 32768, 16384}};
  kcf::PlacementTable after{{true, true, true}, {4096, 8192, 4096}, {32768, 32768, 16384}};
  const std::vector<uint32_t> power = {1u << 20, 1u << 18, 1u << 16};
  kcf::Placement placed = kcf::place({0, 0, 0}, before, after, power, limits);
  check(placed.log_weight == std::vector<int16_t>({0, 2048, -2048}), "placement 0, 2048, -2048");
  check(placed.placed == std::vector<bool>({true, true, true}), "all three placed");
  std::vector<int16_t> lw = placed.log_weight;
  check(kcf::normalize_placed(lw, {true, true, true}, placed.placed) ==
            std::vector<uint32_t>({37449, 74898, 18725}),
        "weights 37449, 74898, 18725");

  // From lw = 256 and -256 the shift keeps the mean: x = 16384, 114688 and
  // -131072, z = 0, lw = 256, 1792, -2048
  placed = kcf::place({256, -256, 0}, before, after, power, limits);
  check(placed.log_weight == std::vector<int16_t>({256, 1792, -2048}),
        "placement 256, 1792, -2048");

  // No power reported: P cancels for the retained carriers, x = 16384 and
  // 114688, z = 0 - 65536, so lw = -768 and 768. Carrier 2 is not seeded and
  // takes the mean of the placed ones, div(-768 + 768, 2) = 0.
  placed = kcf::place({256, -256, 0}, before, after, {0, 0, 0}, limits);
  check(placed.log_weight == std::vector<int16_t>({-768, 768, 0}) && !placed.placed[2],
        "unseeded carrier not placed");
  lw = {-768, 768, 999};
  kcf::normalize_placed(lw, {true, true, true}, placed.placed);
  check(lw[2] == 0, "unplaced carrier takes the mean of the placed ones");

  // A shift moves every placed carrier when the committed table drops one:
  // in force 0 and 1 at 100 and 300, committed 1 alone, z = 200 64 - 300 64
  kcf::PlacementTable only_one{{false, true, false}, {4096, 4096, 4096}, {32768, 32768, 16384}};
  placed = kcf::place({100, 300, 0}, before, only_one, power, limits);
  check(placed.log_weight[1] == 200 && placed.log_weight[0] == 100, "shift keeps the mean 200");
}

// =============================================================================
// Weight loop through the model
// =============================================================================

struct LoopCarrier {
  int slot;
  uint16_t budget;
  uint32_t energy;
  uint16_t width = 200;  // SLOT_WIDTH, one bin centre or two around 256 k
  int32_t shift = 0;     // added to the offset of 256 k units
};

std::vector<uint64_t> padded(std::vector<uint64_t> values, int count) {
  values.resize(static_cast<size_t>(count), 0);
  return values;
}

// Options of a loop run: DP_LEVEL of every iteration, and a report sent 100
// beats into window 2
struct LoopOptions {
  uint16_t level = 0;
  std::vector<uint32_t> early_report;
};

// Band path timing: F is known C_B cycles after the push of output beat
// 256 h + 255 + K_B, and the update cycle counts
constexpr int kBandPushes = 304;
constexpr int kBandCycles = 32;

uint64_t estimate_cycles_of(const kcf::Config& config) {
  return 62 + 61 * static_cast<uint64_t>(config.carriers);
}

uint64_t update_cycles_of(const kcf::Config& config) {
  return 180 + 99 * static_cast<uint64_t>(config.carriers);
}

// Commits the carriers, sends window 1 with isolated peaks and the first
// N + K_B + 10 beats of window 2, whose first beat is accepted in cycle c.
// Carrier k sits at 256 k units of Fs / 2^16.
class LoopRun {
 public:
  LoopRun(const kcf::Config& config, const std::vector<LoopCarrier>& carriers, int peaks,
          kcf::Sample peak = kcf::Sample{24000, 3000}, const LoopOptions& options = {})
      : driver(config), carriers_(carriers) {
    measure = config.latency;
    lead = measure + kBandPushes + 10;
    estimate_cycles = estimate_cycles_of(config);
    update_cycles = update_cycles_of(config);
    std::vector<Carrier> table;
    for (size_t k = 0; k < carriers.size(); ++k) {
      const LoopCarrier& carrier = carriers[k];
      driver.load_prototype(carrier.slot, lowpass_prototype(0.3 - 0.05 * static_cast<double>(k)));
      driver.write(kSlotEnergy + 4 * carrier.slot, carrier.energy);
      driver.write(kSlotWidth + 4 * carrier.slot, carrier.width);
      driver.write(0x108 + 16 * static_cast<uint32_t>(k), carrier.budget);
      table.push_back({static_cast<int32_t>(0x01000000 * k) + (carrier.shift << 16), carrier.slot});
    }
    if (options.level != 0) {
      for (int i = 0; i < config.iterations; ++i) driver.write(0x070 + 4 * i, options.level);
    }
    driver.commit(table, 0x6000, 8);
    driver.wait(3000);

    samples_.assign(static_cast<size_t>(8192 * config.lanes), kcf::Sample{0, 0});
    for (int k = 0; k < peaks; ++k) samples_[1000 + 400 * k] = peak;
    driver.stream(samples_, true);
    window_beat = driver.model().beats_pushed();
    window_accept = driver.cycle() + 1;
    driver.zeros(100, true);
    if (!options.early_report.empty()) early_last = report(options.early_report);
    driver.zeros(lead - 100, false);
  }

  // S of window 1 from the logged starts
  uint64_t sum() const {
    uint64_t total = 0;
    for (const kcf::StartEvent& start : driver.model().starts()) {
      if (start.window == 1) total += start.csq;
    }
    return total;
  }

  // Difference of window 1's output beat and lane, zero outside the window
  std::complex<int64_t> difference(int64_t beat, int lane) const {
    if (beat < 0 || beat >= 8192) return {0, 0};
    const kcf::OutputBeat& out = driver.outputs().at(static_cast<size_t>(beat));
    const kcf::Sample in = samples_[static_cast<size_t>(beat) * driver.config().lanes + lane];
    return {int64_t{in.i} - out.samples[lane].i, int64_t{in.q} - out.samples[lane].q};
  }

  // D of window 1 from the samples sent and the output beats
  uint64_t injected() const {
    uint64_t total = 0;
    for (int64_t beat = 0; beat < 8192; ++beat) {
      for (int lane = 0; lane < driver.config().lanes; ++lane) {
        total += static_cast<uint64_t>(std::norm(difference(beat, lane)));
      }
    }
    return total;
  }

  // F and F_k of window 1. Block h holds beats 256 (h - 1) to 256 h + 255 and
  // belongs to the window of beat 256 h, so window 1 (beats 0 to 8191) has
  // blocks 0 to 31 and block 0 starts from zeros.
  kcf::BandSums bands() const {
    const int lanes = driver.config().lanes;
    std::vector<kcf::BandEdges> edges;
    for (size_t k = 0; k < carriers_.size(); ++k) {
      const int32_t centre = 256 * static_cast<int32_t>(k) + carriers_[k].shift;
      const int32_t low = centre - carriers_[k].width / 2;
      edges.push_back(kcf::BandEdges{true, low, low + carriers_[k].width});
    }
    kcf::BandSums sums;
    sums.band.assign(edges.size(), 0);
    for (int64_t h = 0; h < 32; ++h) {
      std::vector<kcf::BandValue> block[2];
      for (int lane = 0; lane < lanes; ++lane) {
        kcf::BandFold fold(lanes, lane);
        for (int64_t beat = 256 * (h - 1); beat < 256 * h + 256; ++beat) {
          const std::complex<int64_t> d = difference(beat, lane);
          fold.push(static_cast<int32_t>(d.real()), static_cast<int32_t>(d.imag()), block[lane]);
        }
      }
      const std::vector<kcf::BandValue> spectrum =
          lanes == 2 ? kcf::band_join(kcf::band_fft(block[0]), kcf::band_fft(block[1]))
                     : kcf::band_fft(block[0]);
      kcf::add_block_power(spectrum, edges, lanes, sums);
    }
    return sums;
  }

  // D is known 7 cycles after the step of input beat 8192 + N, the first
  // beat of window 2 plus N, and F C_B cycles after the step of input beat
  // 8191 + K_B + N. With the sink open a beat's step is the cycle after its
  // acceptance.
  uint64_t known() const {
    const std::vector<uint64_t>& accepted = driver.accepted();
    return std::max(accepted.at(8192 + measure) + 1 + 7,
                    accepted.at(8191 + kBandPushes + measure) + 1 + kBandCycles);
  }

  // Sends a report and returns the cycle of its last beat
  uint64_t report(const std::vector<uint32_t>& power) {
    const int count = driver.config().carriers;
    for (int k = 0; k < count; ++k) {
      driver.set_cycle(driver.cycle() + 1);
      const uint32_t value = k < static_cast<int>(power.size()) ? power[k] : 0;
      driver.model().power_beat(k, value, k + 1 == count, driver.cycle());
    }
    return driver.cycle();
  }

  // Rest of window 2 and the first beats of window 3
  void finish() {
    driver.zeros(8192 - lead, false);
    driver.zeros(16, true);
  }

  // Expected estimate and log weights of the update of window 1
  void expect(const std::vector<uint32_t>& power, const std::vector<int64_t>& lw,
              std::vector<int16_t>& evm, std::vector<int64_t>& next_lw,
              std::vector<uint32_t>& next_weight, std::vector<bool>& use) const {
    const int count = driver.config().carriers;
    const int lambda = driver.config().lanes == 2 ? 1 : 0;
    const kcf::BandSums sums = bands();
    const int64_t x = doc_log2(injected()) - doc_log2(sums.total) - doc_log2(8192) -
                      (int64_t{lambda} << 16);
    std::vector<int64_t> rho(count, 0);
    use.assign(count, false);
    std::vector<bool> enabled(count, false);
    evm.assign(count, 0);
    for (size_t k = 0; k < carriers_.size(); ++k) {
      enabled[k] = true;
      if (power[k] == 0 || sums.band[k] == 0) continue;
      const int64_t v = x + doc_log2(sums.band[k]) - doc_log2(power[k]);
      rho[k] = v - 2 * doc_log2(carriers_[k].budget) + (int64_t{32} << 16);
      evm[k] = static_cast<int16_t>(std::clamp<int64_t>((v + 128) >> 8, -32768, 32767));
      use[k] = carriers_[k].budget != 0;
    }
    std::vector<int64_t> start_lw = lw;
    start_lw.resize(count, 0);
    next_lw = doc_control(start_lw, rho, use, 0x2000, -8192, 8192);
    next_weight = doc_normalize(next_lw, enabled);
  }

  Driver driver;
  int measure;
  int lead;
  uint64_t estimate_cycles;
  uint64_t update_cycles;
  uint64_t window_beat = 0;
  uint64_t window_accept = 0;
  uint64_t early_last = 0;

 private:
  std::vector<LoopCarrier> carriers_;
  std::vector<kcf::Sample> samples_;
};

// Two carriers: decision, estimate, weights, building, pass and the next
// window's pulse, each at its cycle
void test_loop_update(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6);
  kcf::Model& model = run.driver.model();
  const std::vector<uint32_t> power = {1u << 20, 1u << 17};
  const uint64_t last = run.report(power);
  const uint64_t decide = std::max(run.known(), last + 1);
  const uint64_t start = decide + 1;
  check(run.sum() > 0, "window 1 has pulses");

  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(power, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  check(lw[0] != lw[1], "the weights move apart");

  const uint32_t base = 0x9;  // BANK_VALID, ACTIVE_BANK 1
  check(model.apb_read(kStatus, start + 1).data == base, "BUILDING not yet seen at u + 1");
  check(model.apb_read(kStatus, start + 2).data == (base | 2), "BUILDING seen at u + 2");
  const uint64_t evm_cycle = start + run.estimate_cycles;
  check(model.apb_read(0x404, evm_cycle).data == 0, "CAR_EVM not yet seen at u + C_E");
  for (int k = 0; k < 2; ++k) {
    const kcf::ReadResult read = model.apb_read(0x404 + 16 * k, evm_cycle + 1 + k);
    check(read.exact && read.data == static_cast<uint16_t>(evm[k]),
          "CAR_EVM " + std::to_string(k) + " expected " + std::to_string(evm[k]) + " read " +
              std::to_string(static_cast<int16_t>(read.data)));
  }
  const uint64_t weight_cycle = start + run.update_cycles;
  check(model.apb_read(kCarWeight, weight_cycle).data == 65536, "weights not yet seen at u + C_U");
  for (int k = 0; k < 2; ++k) {
    const kcf::ReadResult read = model.apb_read(kCarWeight + 16 * k, weight_cycle + 1 + 2 * k);
    check(read.exact && read.data == weight[k], "CAR_WEIGHT " + std::to_string(k));
    const kcf::ReadResult logw = model.apb_read(0x40C + 16 * k, weight_cycle + 2 + 2 * k);
    check(logw.data == static_cast<uint16_t>(lw[k]), "CAR_LOGW " + std::to_string(k));
  }
  const uint64_t ready = weight_cycle + 10 + 2 * 510;
  check(model.apb_read(kStatus, ready).data == (base | 2), "still building at the entry");
  check(model.apb_read(kStatus, ready + 1).data == (base | 4), "PULSE_READY seen after the pass");
  check(model.apb_read(kFlags, ready + 3).data == 0, "no flag");

  run.driver.set_cycle(ready + 4);
  run.finish();
  const std::vector<kcf::BuildRecord>& builds = model.builds();
  check(builds.size() == 2 && !builds[1].commit && builds[1].weight == weight &&
            builds[1].bank == 0,
        "window 3 takes the update pulse in bank 0");
  check(model.windows().size() == 4 && model.windows()[3].bank == 0, "window 3 uses bank 0");
  const std::vector<kcf::UpdateRecord>& updates = model.updates();
  const kcf::UpdateRecord& update = updates.back();
  check(update.measured_window == 1 && update.moved && update.decide_cycle == decide &&
            update.start_cycle == start && update.csq_sum == run.sum() && update.length == 8192,
        "update record of window 1");
  const kcf::BandSums sums = run.bands();
  check(update.injected == run.injected() && update.band_total == sums.total &&
            update.band == padded(sums.band, config.carriers),
        "D, F and F_k of window 1 recomputed from the samples");
  check(sums.band[0] > 0 && sums.band[1] > 0 && sums.total > sums.band[0] + sums.band[1],
        "both bands hold part of F");
  check(model.hazards().empty(), "no hazard");
}

// Full-scale runs, constant and alternating, one of them at the end of window
// 1, and a marker inside window 2 that starts no window. D of every window must
// equal the sum of |x - y|^2 over its own output beats, saturated samples
// included.
void test_injected_saturation(const kcf::Config& config) {
  Driver driver(config);
  driver.load_prototype(0, lowpass_prototype(0.3));
  driver.write(kSlotEnergy, 30000);
  driver.commit({{0, 0}}, 0x6000, 8);

  const int lanes = config.lanes;
  const size_t window_samples = static_cast<size_t>(8192 * lanes);
  std::vector<kcf::Sample> input(3 * window_samples, kcf::Sample{0, 0});
  const kcf::Sample plus{32767, 32767};
  const kcf::Sample minus{-32768, -32768};
  for (size_t n = 500; n + 800 < input.size(); n += 1500) {
    for (size_t k = 0; k < 60; ++k) input[n + k] = plus;
    for (size_t k = 0; k < 40; ++k) input[n + 700 + k] = (k % 2 == 0) ? plus : minus;
  }
  for (size_t k = 1; k <= 40; ++k) input[window_samples - k] = (k % 2 == 0) ? plus : minus;
  // Window 2 carries a second marker 3000 beats in, which starts no window
  const size_t short_marker = window_samples + static_cast<size_t>(3000 * lanes);
  const std::vector<size_t> cuts = {0, window_samples, short_marker, 2 * window_samples,
                                    3 * window_samples};
  for (size_t part = 0; part + 1 < cuts.size(); ++part) {
    driver.stream(std::vector<kcf::Sample>(input.begin() + cuts[part], input.begin() + cuts[part + 1]),
                  true);
  }
  driver.zeros(16, true);
  driver.flush();

  std::vector<uint64_t> expected(4, 0);
  int saturated = 0;
  for (const kcf::OutputBeat& out : driver.outputs()) {
    if (out.index >= input.size() / lanes) break;
    for (int lane = 0; lane < lanes; ++lane) {
      const kcf::Sample in = input[out.index * lanes + lane];
      const int64_t d_i = int64_t{in.i} - out.samples[lane].i;
      const int64_t d_q = int64_t{in.q} - out.samples[lane].q;
      expected[1 + out.index / 8192] += static_cast<uint64_t>(d_i * d_i + d_q * d_q);
      const std::complex<double> ideal = out.ideal[lane];
      if (std::max(std::fabs(ideal.real()), std::fabs(ideal.imag())) > 32768.5) ++saturated;
    }
  }
  const std::vector<kcf::WindowRecord>& windows = driver.model().windows();
  check(windows.size() == 5, "five windows");
  check(saturated > 0, "outputs saturate");
  for (int w = 1; w <= 3; ++w) {
    check(windows[w].injected == expected[w] && expected[w] > 0,
          "D of window " + std::to_string(w) + " is " + std::to_string(windows[w].injected) +
              ", recomputed " + std::to_string(expected[w]));
  }
  std::printf("  %d saturated output samples\n", saturated);
}

// Carrier 0 reports zero power: ZERO_POWER, no estimate for it, and the two
// other carriers move while carrier 0 keeps its log weight
void test_loop_zero_power(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 4096, 20000}, {2, 8192, 25000}}, 6);
  kcf::Model& model = run.driver.model();
  const std::vector<uint32_t> power = {0, 1u << 20, 1u << 16};
  const uint64_t last = run.report(power);
  const uint64_t decide = std::max(run.known(), last + 1);
  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(power, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  check(!use[0] && use[1] && use[2], "carriers 1 and 2 in use");

  check(model.apb_read(kFlags, decide + 2).data == 0, "ZERO_POWER not yet seen at d + 2");
  check(model.apb_read(kFlags, decide + 3).data == 0x4, "ZERO_POWER seen at d + 3");
  const uint64_t done = decide + 1 + run.update_cycles + 1;
  check(model.apb_read(0x404, done).data == 0, "CAR_EVM of carrier 0 kept");
  check(model.apb_read(0x404 + 16, done + 1).data == static_cast<uint16_t>(evm[1]), "CAR_EVM 1");
  check(model.apb_read(0x40C, done + 2).data == 0, "CAR_LOGW of carrier 0 kept");
  for (int k = 0; k < 3; ++k) {
    const uint32_t read = model.apb_read(kCarWeight + 16 * k, done + 3 + k).data;
    check(read == weight[k], "CAR_WEIGHT " + std::to_string(k) + " expected " +
                                 std::to_string(weight[k]) + " read " + std::to_string(read));
  }
  check(model.hazards().empty(), "no hazard");
}

// A window without a pulse: QUIET_WINDOW and every weight and estimate held
void test_loop_quiet(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 0);
  kcf::Model& model = run.driver.model();
  const uint64_t last = run.report({1u << 20, 1u << 17});
  const uint64_t decide = std::max(run.known(), last + 1);
  check(model.apb_read(kFlags, decide + 2).data == 0, "QUIET_WINDOW not yet seen at d + 2");
  check(model.apb_read(kFlags, decide + 3).data == 0x40, "QUIET_WINDOW seen at d + 3");
  const uint64_t done = decide + 1 + run.update_cycles + 2000;
  check(model.apb_read(kStatus, done).data == 0x9, "no build");
  check(model.apb_read(0x404, done + 1).data == 0, "CAR_EVM held");
  check(model.apb_read(kCarWeight, done + 2).data == 65536, "weights held");
  const kcf::UpdateRecord& update = model.updates().back();
  check(update.held && !update.started && update.flags == 0x40, "update held");
  check(model.hazards().empty(), "no hazard");
}

// A lone peak just above the threshold with every level at 1.0 changes a few
// samples by one or two LSB, so D is above zero while the rounding of the
// fold and the FFT leaves no power in any bin: QUIET_WINDOW, everything held
void test_loop_band_quiet(const kcf::Config& config) {
  LoopOptions options;
  options.level = 0x8000;
  for (int16_t height = 12289; height < 12320; ++height) {
    LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 1, kcf::Sample{height, 0}, options);
    if (run.injected() == 0) continue;
    kcf::Model& model = run.driver.model();
    check(run.bands().total == 0, "F zero with D " + std::to_string(run.injected()));
    const uint64_t last = run.report({1u << 20, 1u << 17});
    const uint64_t decide = std::max(run.known(), last + 1);
    check(model.apb_read(kFlags, decide + 2).data == 0, "QUIET_WINDOW not yet seen at d + 2");
    check(model.apb_read(kFlags, decide + 3).data == 0x40, "QUIET_WINDOW seen at d + 3");
    const uint64_t done = decide + 1 + run.update_cycles + 2000;
    check(model.apb_read(kStatus, done).data == 0x9, "no build");
    check(model.apb_read(0x404, done + 1).data == 0, "CAR_EVM held");
    const kcf::UpdateRecord& update = model.updates().back();
    check(update.held && !update.started && update.flags == 0x40 && update.injected > 0 &&
              update.band_total == 0,
          "update held with D above zero and F zero");
    check(model.hazards().empty(), "no hazard");
    std::printf("  peak of %d LSB gives D %llu and F 0\n", height,
                static_cast<unsigned long long>(update.injected));
    return;
  }
  check(false, "no peak height gave D above zero");
}

// Carrier 1 has a band of 64 units around 320, between two bin centres, so
// EMPTY_BAND is set and only carrier 0 is measured
void test_loop_empty_band(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000, 64, 64}}, 6);
  kcf::Model& model = run.driver.model();
  const std::vector<uint32_t> power = {1u << 20, 1u << 17};
  const uint64_t last = run.report(power);
  const uint64_t decide = std::max(run.known(), last + 1);
  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(power, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  check(use[0] && !use[1], "carrier 0 alone in use");
  check(model.apb_read(kFlags, decide + 2).data == 0, "EMPTY_BAND not yet seen at d + 2");
  check(model.apb_read(kFlags, decide + 3).data == 0x80, "EMPTY_BAND seen at d + 3");
  const uint64_t shown = decide + 1 + run.estimate_cycles + 1;
  check(model.apb_read(0x404, shown).data == static_cast<uint16_t>(evm[0]), "CAR_EVM 0");
  check(model.apb_read(0x404 + 16, shown + 1).data == 0, "CAR_EVM 1 kept");
  check(model.apb_read(kCarWeight + 16, shown + run.update_cycles).data == 65536,
        "weights kept with one carrier in use");
  const kcf::WindowRecord& window = model.windows().at(1);
  check(window.empty_band.at(1) && !window.empty_band.at(0) && window.band.at(1) == 0,
        "band of carrier 1 empty and its sum zero");
  check(model.updates().back().started && !model.updates().back().moved, "estimate only");
  check(model.hazards().empty(), "no hazard");
}

// A report 100 beats into window 2 decides before D and F are known, so the
// update waits for F, which comes after D
void test_loop_band_timing(const kcf::Config& config) {
  LoopOptions options;
  options.early_report = {1u << 20, 1u << 17};
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6, kcf::Sample{24000, 3000}, options);
  kcf::Model& model = run.driver.model();
  const uint64_t decide = run.known();
  check(run.early_last + 1 < decide, "report decided before F is known");
  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(options.early_report, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  const uint64_t shown = decide + 1 + run.estimate_cycles;
  check(model.apb_read(0x404, shown).data == 0, "CAR_EVM not yet seen at u + C_E");
  check(model.apb_read(0x404, shown + 1).data == static_cast<uint16_t>(evm[0]),
        "CAR_EVM seen at u + C_E + 1");
  run.driver.set_cycle(shown + 2);
  run.finish();
  kcf::UpdateRecord update{};
  for (const kcf::UpdateRecord& record : model.updates()) {
    if (!record.commit && record.measured_window == 1) update = record;
  }
  check(update.measured_window == 1 && update.decide_cycle == decide &&
            update.start_cycle == decide + 1,
        "decided when F is known, at " + std::to_string(update.decide_cycle) + " against " +
            std::to_string(decide));
  check(model.hazards().empty(), "no hazard");
}

// No report: MISSING_REPORT decided at t + 1025
void test_loop_missing(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6);
  kcf::Model& model = run.driver.model();
  const uint64_t decide = std::max(run.known(), run.window_accept + 1 + 1025);
  run.driver.set_cycle(decide);
  check(model.apb_read(kFlags, decide + 2).data == 0, "MISSING_REPORT not yet seen at d + 2");
  check(model.apb_read(kFlags, decide + 3).data == 0x2, "MISSING_REPORT seen at d + 3");

  // A report after t + 1024 belongs to window 2 and changes CAR_POWER only
  run.driver.set_cycle(decide + 10);
  run.report({1u << 20, 1u << 17});
  run.driver.wait(3000);
  check(run.driver.read(0x400).data == (1u << 20), "CAR_POWER written");
  check(run.driver.read(kStatus).data == 0x9, "no build");
  check(run.driver.read(kCarWeight).data == 65536, "weights held");
  const kcf::UpdateRecord& update = model.updates().back();
  check(update.measured_window == 1 && update.held && update.flags == 0x2, "update held");
  check(model.hazards().empty(), "no hazard");
}

// A second report in the interval of a window changes CAR_POWER only, and
// the update reads the first
void test_loop_two_reports(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6);
  kcf::Model& model = run.driver.model();
  const std::vector<uint32_t> power = {1u << 20, 1u << 17};
  run.report(power);
  const uint64_t last = run.report({1u << 16, 1u << 22});
  const uint64_t start = std::max(run.known(), last + 1) + 1;
  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(power, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  check(model.apb_read(kCarPower, start).data == (1u << 16), "CAR_POWER from the second report");
  const uint64_t done = start + run.update_cycles + 1;
  for (int k = 0; k < 2; ++k) {
    check(model.apb_read(0x404 + 16 * k, done + 2 * k).data == static_cast<uint16_t>(evm[k]),
          "CAR_EVM " + std::to_string(k) + " from the first report");
    check(model.apb_read(kCarWeight + 16 * k, done + 2 * k + 1).data == weight[k],
          "CAR_WEIGHT " + std::to_string(k) + " from the first report");
  }
  check(model.hazards().empty(), "no hazard");
}

// One carrier in use writes its estimate and keeps a weight of exactly 1.0
void test_loop_one_carrier(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}}, 6);
  kcf::Model& model = run.driver.model();
  const std::vector<uint32_t> power = {1u << 20};
  const uint64_t last = run.report(power);
  const uint64_t start = std::max(run.known(), last + 1) + 1;
  std::vector<int16_t> evm;
  std::vector<int64_t> lw;
  std::vector<uint32_t> weight;
  std::vector<bool> use;
  run.expect(power, {0, 0, 0, 0, 0, 0, 0, 0}, evm, lw, weight, use);
  check(model.apb_read(kStatus, start + 2).data == 0x9, "no BUILDING");
  const kcf::ReadResult read = model.apb_read(0x404, start + run.estimate_cycles + 1);
  check(read.exact && read.data == static_cast<uint16_t>(evm[0]), "CAR_EVM written");
  check(model.apb_read(kCarWeight, start + run.update_cycles + 1).data == 131072, "weight 2^17");
  const kcf::UpdateRecord& update = model.updates().back();
  check(update.started && !update.moved, "estimate only");
  check(model.hazards().empty(), "no hazard");
}

// A commit adds carrier 2 and doubles the budget of carrier 1; the powers
// are those of the report of window 1, and the placement is the hand case
void test_loop_new_carrier(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 32768}, {1, 4096, 32768}}, 0);
  kcf::Model& model = run.driver.model();
  run.driver.load_prototype(2, lowpass_prototype(0.1));
  run.driver.write(kSlotEnergy + 8, 16384);
  run.report({1u << 20, 1u << 18, 1u << 16});
  run.driver.wait(1200);
  run.driver.write(0x108 + 16, 8192);
  run.driver.write(kCarConfig + 32, 1u | (2u << 8));
  run.driver.write(kCtrl, 1);
  const uint64_t request = run.driver.cycle() + 1;
  const uint64_t normalize = 155 + 136 * static_cast<uint64_t>(config.carriers);
  const uint32_t expected_log[3] = {0, 2048, 0xF800};
  const uint32_t expected_weight[3] = {37449, 74898, 18725};
  check(model.apb_read(kCarWeight, request + normalize).data == 65536, "old weights at r + C_N");
  for (int k = 0; k < 3; ++k) {
    check(model.apb_read(0x40C + 16 * k, request + normalize + 1 + 2 * k).data == expected_log[k],
          "CAR_LOGW " + std::to_string(k));
    check(model.apb_read(kCarWeight + 16 * k, request + normalize + 2 + 2 * k).data ==
              expected_weight[k],
          "CAR_WEIGHT " + std::to_string(k));
  }
  check(model.hazards().empty(), "no hazard");
}

// A commit request before u + C_E abandons the update: no estimate, no
// weight, and the commit builds from the old log weights
void test_loop_abandoned(const kcf::Config& config) {
  LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6);
  kcf::Model& model = run.driver.model();
  const uint64_t last = run.report({1u << 20, 1u << 17});
  const uint64_t start = std::max(run.known(), last + 1) + 1;
  run.driver.set_cycle(start + 10);
  run.driver.write(kCtrl, 1);
  const uint64_t request = run.driver.cycle() + 1;
  check(request < start + run.estimate_cycles, "request before u + C_E");
  run.driver.wait(run.update_cycles + 2000);
  check(run.driver.read(0x404).data == 0, "CAR_EVM unchanged");
  check(run.driver.read(0x40C).data == 0 && run.driver.read(0x40C + 16).data == 0,
        "log weights unchanged");
  check(run.driver.read(kCarWeight).data == 65536, "commit weights from the old log weights");
  const std::vector<kcf::UpdateRecord>& updates = model.updates();
  check(updates.size() >= 2 && updates[updates.size() - 2].abandoned, "update abandoned");
  check(model.hazards().empty(), "no hazard");
}

// An update that only writes its estimates runs until they show, so a commit
// request abandons it before u + C_E and leaves it alone after
void test_loop_estimate_only(const kcf::Config& config) {
  for (int offset = -1; offset <= 1; ++offset) {
    LoopRun run(config, {{0, 4096, 30000}}, 6);
    kcf::Model& model = run.driver.model();
    const uint64_t last = run.report({1u << 20});
    const uint64_t start = std::max(run.known(), last + 1) + 1;
    const uint64_t shown = start + run.estimate_cycles;
    const uint64_t request = static_cast<uint64_t>(static_cast<int64_t>(shown) + offset);
    run.driver.set_cycle(request - 3);
    run.driver.write(kCtrl, 1);
    run.driver.wait(run.update_cycles + 2000);

    const std::string when = "request at u + C_E + (" + std::to_string(offset) + ")";
    const kcf::UpdateRecord& update = model.updates()[model.updates().size() - 2];
    check(update.started && !update.moved, when + ": estimate only");
    check((run.driver.read(0x404).data != 0) == (offset >= 0), when + ": CAR_EVM");
    if (offset != 0) check(update.abandoned == (offset < 0), when + ": abandoned");
    check(model.hazards().empty(), "no hazard");
  }
}

// A commit request in the cycle of a window start that takes the pulse of an
// update is flagged; a cycle earlier the window sees the commit instead
void test_loop_commit_at_start(const kcf::Config& config) {
  for (int offset = -2; offset <= 0; ++offset) {
    LoopRun run(config, {{0, 4096, 30000}, {1, 8192, 20000}}, 6);
    kcf::Model& model = run.driver.model();
    run.report({1u << 20, 1u << 17});
    run.driver.zeros(8192 - run.lead, false);
    check(model.apb_read(kStatus, run.driver.cycle() + 1).data == 0xD, "update pulse ready");

    // Window 3 starts in cycle t, with the CTRL write in access cycle t + offset
    const uint64_t start = run.driver.cycle() + 3;
    const uint64_t access = static_cast<uint64_t>(static_cast<int64_t>(start) + offset);
    run.driver.set_cycle(start - 2);
    if (offset < 0) model.apb_write(kCtrl, 1, 0xF, access);
    run.driver.zeros(1, true);
    if (offset == 0) model.apb_write(kCtrl, 1, 0xF, access);
    run.driver.set_cycle(start);
    run.driver.zeros(15, false);

    const std::string when = "commit at t + (" + std::to_string(offset) + ")";
    const std::vector<kcf::WindowRecord>& windows = model.windows();
    check(windows.size() == 4, when + ": four windows");
    if (windows.size() != 4) return;
    if (offset == -1) {
      check(!model.hazards().empty(), when + ": flagged");
      continue;
    }
    check(windows[3].overrun == (offset < 0), when + ": overrun");
    check(windows[3].bank == (offset < 0 ? 1 : 0), when + ": bank");
    check(run.driver.read(kCtrl).data == 1, when + ": commit pending");
    check(model.hazards().empty(), "no hazard");
  }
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
  for (int i = 0; i < 3; ++i) {
    const uint32_t reset = i < 2 ? 0x799A : 0x8000;
    const kcf::ReadResult level = driver.read(0x070 + 4 * i);
    const kcf::ReadResult active = driver.read(0x080 + 4 * i);
    if (i < config.iterations) {
      check(level.data == reset && active.data == reset, "DP_LEVEL and ACT_LEVEL reset");
    } else {
      check(level.error && active.error, "level beyond the build is unmapped");
    }
  }
  check(!driver.write(0x074, 0x7000) && driver.read(0x074).data == 0x7000, "DP_LEVEL written");
  check(driver.write(0x074, 0x8001) && driver.read(0x074).data == 0x7000,
        "DP_LEVEL above 1.0 refused");
  check(!driver.write(0x074, 0xFFFF8000) && driver.read(0x074).data == 0x8000,
        "reserved bits of DP_LEVEL ignored");
  check(driver.write(0x084, 0x7000) && driver.read(0x084).data == 0x799A,
        "ACT_LEVEL is read-only");
  const uint32_t beyond_carrier = 0x100 + 16 * config.carriers;
  check(driver.write(beyond_carrier, 0) && driver.read(beyond_carrier).error,
        "carrier beyond the build is unmapped");
  const uint32_t beyond_iteration = 0x500 + 32 * config.iterations;
  check(driver.read(beyond_iteration).error, "iteration beyond the build is unmapped");

  // SLOT_WIDTH resets to zero and keeps bits 15 to 0
  check(driver.read(kSlotWidth + 4).data == 0, "SLOT_WIDTH reset");
  check(!driver.write(kSlotWidth + 4, 0xABCD1234) && driver.read(kSlotWidth + 4).data == 0x1234,
        "SLOT_WIDTH bits 15 to 0");
  const uint32_t beyond_slot = kSlotWidth + 4 * static_cast<uint32_t>(config.slots);
  check(driver.write(beyond_slot, 1) && driver.read(beyond_slot).error,
        "width beyond the build's slots is unmapped");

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
  check(driver.write(kSlotWidth + 8, 5) && driver.read(kSlotWidth + 8).data == 0,
        "width write to a slot in use is refused");
  driver.wait(3);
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
  run_case("guarded", test_guarded);
  run_case("target", test_target);
  run_case("log2", test_log2);
  run_case("estimate_hand", test_estimate_hand);
  run_case("control_hand", test_control_hand);
  run_case("control_noise", test_control_noise);
  run_case("placement_hand", test_placement_hand);
  run_case("band_fft", test_band_fft);
  run_case("band_join", test_band_join);
  run_case("band_fold", test_band_fold);
  run_case("band_edges", test_band_edges);
  for (const kcf::Config& config : builds) {
    const std::string suffix = std::string("_") + build_name(config);
    run_case("registers" + suffix, [&] { test_registers(config); });
    run_case("injected_saturation" + suffix, [&] { test_injected_saturation(config); });
    run_case("pulse_center" + suffix, [&] { test_pulse_center(config); });
    run_case("normalize_model" + suffix, [&] { test_normalize_model(config); });
    run_case("positions" + suffix, [&] { test_positions(config); });
    run_case("merge" + suffix, [&] { test_merge(config); });
    run_case("secondary" + suffix, [&] { test_secondary(config); });
    run_case("reserve" + suffix, [&] { test_reserve(config); });
    run_case("allocation_random" + suffix, [&] { test_allocation_random(config); });
    run_case("exhaustion" + suffix, [&] { test_exhaustion(config); });
    run_case("early_peak" + suffix, [&] { test_early_peak(config); });
    run_case("saturation" + suffix, [&] { test_saturation(config); });
    run_case("statistics" + suffix, [&] { test_statistics(config); });
    run_case("short_window" + suffix, [&] { test_short_window(config); });
    run_case("empty_commit" + suffix, [&] { test_empty_commit(config); });
    run_case("build_timing" + suffix, [&] { test_build_timing(config); });
    run_case("overrun" + suffix, [&] { test_overrun(config); });
    run_case("stall_hazard" + suffix, [&] { test_stall_hazard(config); });
    run_case("bank_wait" + suffix, [&] { test_bank_wait(config); });
    run_case("start_at_ready" + suffix, [&] { test_start_at_ready(config); });
    run_case("swap_in_flight" + suffix, [&] { test_swap_in_flight(config); });
    run_case("recommit" + suffix, [&] { test_recommit(config); });
    run_case("commit_visibility" + suffix, [&] { test_commit_visibility(config); });
    run_case("register_timing" + suffix, [&] { test_register_timing(config); });
    run_case("write_at_window_start" + suffix, [&] { test_write_at_window_start(config); });
    run_case("clear_publication" + suffix, [&] { test_clear_publication(config); });
    run_case("residual_without_bank" + suffix, [&] { test_residual_without_bank(config); });
    run_case("loop_update" + suffix, [&] { test_loop_update(config); });
    run_case("loop_zero_power" + suffix, [&] { test_loop_zero_power(config); });
    run_case("loop_quiet" + suffix, [&] { test_loop_quiet(config); });
    run_case("loop_band_quiet" + suffix, [&] { test_loop_band_quiet(config); });
    run_case("loop_empty_band" + suffix, [&] { test_loop_empty_band(config); });
    run_case("loop_band_timing" + suffix, [&] { test_loop_band_timing(config); });
    run_case("loop_missing" + suffix, [&] { test_loop_missing(config); });
    run_case("loop_one_carrier" + suffix, [&] { test_loop_one_carrier(config); });
    run_case("loop_two_reports" + suffix, [&] { test_loop_two_reports(config); });
    run_case("loop_new_carrier" + suffix, [&] { test_loop_new_carrier(config); });
    run_case("loop_abandoned" + suffix, [&] { test_loop_abandoned(config); });
    run_case("loop_estimate_only" + suffix, [&] { test_loop_estimate_only(config); });
    run_case("loop_commit_at_start" + suffix, [&] { test_loop_commit_at_start(config); });
  }

  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
