// =============================================================================
// kcf_tb_stress.cpp
// Directed peak patterns, statistics and empty commits
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>

#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr int kSpikeThreshold = 16384;  // 0.25 of full scale
constexpr double kSpikeHeight = 0.6;
constexpr uint64_t kPublishMargin = 8;
constexpr int kBurstExtraWindows = 4;

// The odd detection sample between two equal samples, from h_0
constexpr double kOddGain = 2.0 * 83263.0 / 131072.0;

// =============================================================================
// Spike stimulus
// =============================================================================

// Quiet OFDM under a threshold of 0.25, so that only placed spikes qualify
Setup spike_setup(Bench& bench, int guard) {
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 0.0)};
  setup.rms_dbfs = -60.0;
  setup.guard = guard;
  setup.threshold = kSpikeThreshold;
  return setup;
}

int16_t to_code(double value) {
  return static_cast<int16_t>(std::clamp(std::lround(value * 32768.0), -32768L, 32767L));
}

void place_sample(OfdmSource& source, size_t n, Complex value) {
  source.overwrite(n, to_code(value.real()), to_code(value.imag()));
}

// A peak of the given detection height at detection index m: one sample for
// an even index, two equal samples for an odd one
void place_peak(OfdmSource& source, int64_t m, Complex height) {
  if (m % 2 == 0) {
    place_sample(source, static_cast<size_t>(m / 2), height);
  } else {
    place_sample(source, static_cast<size_t>(m / 2), height / kOddGain);
    place_sample(source, static_cast<size_t>(m / 2 + 1), height / kOddGain);
  }
}

// Spikes of random phase every spacing samples from sample first
void place_burst(Scenario& scenario, size_t first, int count, int spacing) {
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  for (int k = 0; k < count; ++k) {
    place_sample(scenario.source(), first + static_cast<size_t>(k) * spacing,
                 std::polar(kSpikeHeight, phase(scenario.bench().rng())));
  }
}

// Samples between two spikes, more than G / 2 for guard 8
int spike_spacing(const kcf::Config& config) { return config.lanes == 2 ? 6 : 5; }

// =============================================================================
// Statistics against the decision log
// =============================================================================

struct WindowCounts {
  std::vector<uint32_t> accepted;
  std::vector<uint32_t> merged;
  std::vector<uint32_t> dropped;
  uint32_t residual = 0;
};

const kcf::WindowRecord& window_record(Bench& bench, uint64_t window) {
  const std::vector<kcf::WindowRecord>& windows = bench.model().windows();
  if (window >= windows.size()) bench.fail("window " + std::to_string(window) + " not seen");
  return windows[window];
}

// Peak counts from the model's decisions, and residual overs from the block's
// own output, counted with the rule of the specification
WindowCounts count_window(Bench& bench, uint64_t window) {
  const kcf::Config& config = bench.config();
  WindowCounts counts;
  counts.accepted.assign(config.iterations, 0);
  counts.merged.assign(config.iterations, 0);
  counts.dropped.assign(config.iterations, 0);
  for (const kcf::PeakEvent& peak : bench.model().peaks()) {
    if (peak.window != window) continue;
    switch (peak.outcome) {
      case kcf::PeakOutcome::Merged:
        ++counts.merged[peak.iteration];
        break;
      case kcf::PeakOutcome::Started:
        ++counts.accepted[peak.iteration];
        break;
      case kcf::PeakOutcome::Dropped:
        ++counts.accepted[peak.iteration];
        ++counts.dropped[peak.iteration];
        break;
      case kcf::PeakOutcome::Ignored:
        break;
    }
  }

  const kcf::WindowRecord& record = window_record(bench, window);
  if (!record.enable) return counts;
  const std::vector<kcf::WindowRecord>& windows = bench.model().windows();
  const std::vector<uint64_t>& words = bench.output_words();
  const uint64_t begin = record.first_beat < 0 ? 0 : static_cast<uint64_t>(record.first_beat);
  const uint64_t end = window + 1 < windows.size()
                           ? static_cast<uint64_t>(windows[window + 1].first_beat)
                           : words.size();
  if (end > words.size()) bench.fail("window " + std::to_string(window) + " not yet output");
  const int64_t limit = int64_t{record.threshold} * record.threshold;
  for (uint64_t beat = begin; beat < end; ++beat) {
    for (int lane = 0; lane < config.lanes; ++lane) {
      const kcf::Sample y = kcf::unpack_sample(static_cast<uint32_t>(words[beat] >> (32 * lane)));
      const int64_t power = int64_t{y.i} * y.i + int64_t{y.q} * y.q;
      if (4 * power > limit) ++counts.residual;
    }
  }
  return counts;
}

uint32_t saturate32(uint64_t value) {
  return static_cast<uint32_t>(std::min<uint64_t>(value, 0xFFFFFFFFull));
}

class StatsChecker {
 public:
  explicit StatsChecker(Bench& bench)
      : bench_(bench),
        accepted_(bench.config().iterations, 0),
        merged_(bench.config().iterations, 0),
        dropped_(bench.config().iterations, 0) {}

  // After the publication of the window
  void check(uint64_t window) {
    const WindowCounts counts = count_window(bench_, window);
    for (size_t i = 0; i < accepted_.size(); ++i) {
      accepted_[i] += counts.accepted[i];
      merged_[i] += counts.merged[i];
      dropped_[i] += counts.dropped[i];
    }
    residual_ += counts.residual;
    ++window_count_;
    last_ = counts;
    check_registers("window " + std::to_string(window));
    ++checked_;
  }

  // A clear written well away from any publication, or one that the caller
  // writes before a publication, after which only zero() is needed
  void clear() {
    if (bench_.write(reg::kCtrl, reg::kStatsClear)) bench_.fail("STATS_CLEAR refused");
    zero();
    check_registers("clear");
  }

  void zero() {
    std::fill(accepted_.begin(), accepted_.end(), 0);
    std::fill(merged_.begin(), merged_.end(), 0);
    std::fill(dropped_.begin(), dropped_.end(), 0);
    residual_ = 0;
    window_count_ = 0;
  }

  int checked() const { return checked_; }

 private:
  void expect(uint32_t addr, uint32_t value, const std::string& what) {
    const uint32_t seen = bench_.read(addr);
    if (seen != value) {
      bench_.fail(what + ": register " + hex(addr, 3) + " reads " + std::to_string(seen) +
                  ", counted " + std::to_string(value));
    }
  }

  void check_registers(const std::string& what) {
    for (size_t i = 0; i < accepted_.size(); ++i) {
      const int n = static_cast<int>(i);
      if (!last_.accepted.empty()) {
        expect(reg::accepted_last(n), last_.accepted[i], what);
        expect(reg::merged_last(n), last_.merged[i], what);
        expect(reg::dropped_last(n), last_.dropped[i], what);
      }
      expect(reg::accepted_total(n), saturate32(accepted_[i]), what);
      expect(reg::merged_total(n), saturate32(merged_[i]), what);
      expect(reg::dropped_total(n), saturate32(dropped_[i]), what);
    }
    if (!last_.accepted.empty()) expect(reg::kResidualLast, last_.residual, what);
    expect(reg::kResidualTotal, saturate32(residual_), what);
    expect(reg::kWindowCount, window_count_, what);
  }

  Bench& bench_;
  std::vector<uint64_t> accepted_;
  std::vector<uint64_t> merged_;
  std::vector<uint64_t> dropped_;
  uint64_t residual_ = 0;
  uint32_t window_count_ = 0;
  WindowCounts last_;
  int checked_ = 0;
};

// Runs until the queued input is taken. Window k ends at marker k, so it is
// published once the first beat of the window after it has left the block.
void run_checked(Scenario& scenario, StatsChecker& checker, size_t& next_marker,
                 const std::function<void()>& each_step = nullptr) {
  Bench& bench = scenario.bench();
  const std::vector<uint64_t>& markers = scenario.marker_beats();
  while (bench.input_pending() > 0) {
    if (each_step) each_step();
    bench.step();
    while (next_marker < markers.size() &&
           bench.delivered() > markers[next_marker] + kPublishMargin) {
      checker.check(next_marker);
      ++next_marker;
    }
  }
}

// The error target against the double model applies to OFDM, not to spikes
// on a quiet background
void finish_checked(Scenario& scenario, StatsChecker& checker, size_t& next_marker,
                    bool check_double = true) {
  scenario.queue_flush();
  run_checked(scenario, checker, next_marker);
  scenario.finish(check_double);
}

std::string counts_text(const std::vector<uint32_t>& counts) {
  std::string text;
  for (size_t i = 0; i < counts.size(); ++i) {
    text += (i ? "/" : "") + std::to_string(counts[i]);
  }
  return text;
}

// Starts of each iteration whose generator was reused on its first free beat
std::vector<int> exact_reuses(Bench& bench) {
  std::vector<int> reuses(bench.config().iterations, 0);
  std::map<std::pair<int, int>, int64_t> last_start;
  for (const kcf::StartEvent& start : bench.model().starts()) {
    const auto key = std::make_pair(start.iteration, start.generator);
    auto found = last_start.find(key);
    if (found != last_start.end() && start.beat - found->second == bench.config().busy_beats) {
      ++reuses[start.iteration];
    }
    last_start[key] = start.beat;
  }
  return reuses;
}

}  // namespace

// =============================================================================
// burst_all
// =============================================================================

// Bursts of spikes just over G apart hold more peaks than all iterations'
// generators together, so every iteration runs out and drops. One burst in
// each window straddles the next marker.
void test_burst_all(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const Setup setup = spike_setup(bench, 8);
  Scenario scenario(context, setup);
  scenario.configure();

  const int lanes = config.lanes;
  const int spacing = spike_spacing(config);
  const int per_busy = config.busy_beats * lanes / spacing;
  std::vector<uint64_t> lengths = {9000, 9400, 8800};
  uint64_t total = 0;
  for (uint64_t length : lengths) total += length;
  scenario.ensure_samples((total + 2 * kWindowBeats) * lanes);

  uint64_t start = 0;
  int burst = 0;
  for (size_t w = 0; w < lengths.size(); ++w) {
    for (int k = 0; k < 3; ++k) {
      place_burst(scenario, (start + 700 + 2400 * k) * lanes, per_busy + 8 + 5 * burst, spacing);
      ++burst;
    }
    start += lengths[w];
    if (w + 1 < lengths.size()) {
      const int count = per_busy + 12;
      const size_t first = (start + 30) * lanes - static_cast<size_t>(count) * spacing;
      place_burst(scenario, first, count, spacing);
    }
  }

  Traffic traffic;
  traffic.gap = 0.1;
  traffic.stall = 0.005;
  traffic.stall_max = 60;
  bench.set_traffic(traffic);
  for (uint64_t length : lengths) scenario.queue_window(length);
  StatsChecker checker(bench);
  size_t next_marker = 0;
  run_checked(scenario, checker, next_marker);

  // Further windows of bursts until every iteration has reused a generator on
  // its first free beat, because on some seeds a later iteration has no such
  // reuse in the first three windows
  auto all_reused = [&bench]() {
    const std::vector<int> reuses = exact_reuses(bench);
    return std::all_of(reuses.begin(), reuses.end(), [](int count) { return count > 0; });
  };
  int extra = 0;
  while (!all_reused() && extra < kBurstExtraWindows) {
    const uint64_t length = lengths[extra % 3];
    scenario.ensure_samples((start + length + 2 * kWindowBeats) * lanes);
    for (int k = 0; k < 3; ++k) {
      place_burst(scenario, (start + 700 + 2400 * k) * lanes, per_busy + 8 + 5 * burst, spacing);
      ++burst;
    }
    start += length;
    lengths.push_back(length);
    scenario.queue_window(length);
    run_checked(scenario, checker, next_marker);
    ++extra;
  }
  if (extra > 0) bench.note(std::to_string(extra) + " further windows of bursts");
  finish_checked(scenario, checker, next_marker, false);

  // Every iteration dropped peaks in every window, and the dropped counts of
  // the published windows matched the log
  for (uint64_t window = 1; window <= lengths.size(); ++window) {
    const WindowCounts counts = count_window(bench, window);
    bench.note("window " + std::to_string(window) + ": accepted " +
               counts_text(counts.accepted) + ", dropped " + counts_text(counts.dropped) +
               " by iteration");
    for (int i = 0; i < config.iterations; ++i) {
      require(bench, counts.dropped[i] > 0,
              "drops in iteration " + std::to_string(i) + " of window " + std::to_string(window));
    }
  }
  const std::vector<int> reuses = exact_reuses(bench);
  bench.note("generator reuses at exactly B by iteration: " +
             counts_text(std::vector<uint32_t>(reuses.begin(), reuses.end())));
  for (int i = 0; i < config.iterations; ++i) {
    require(bench, reuses[i] > 0, "reuse on the first free beat in iteration " + std::to_string(i));
  }
  require(bench, checker.checked() >= static_cast<int>(lengths.size()), "windows published");
}

// =============================================================================
// straddle
// =============================================================================

namespace {

struct StraddleCase {
  std::string name;
  int first_position;  // detection position of the earlier peak in its beat
  int distance;        // detection samples to the later peak
  bool higher_first;
  int64_t m1 = 0;
  int64_t m2 = 0;
  int variant = 0;
};

struct StraddleVariant {
  double low;        // height of the lower peak, the higher one is kSpikeHeight
  double rotation;   // phase of the later peak against the earlier one
};

// Neighbouring samples of the two peaks add, cancel or stay apart, depending
// on the phase between them, so each case takes the first variant that
// gives the intended decisions
// Positions of the short guard test, beyond which a lower peak is guarded
constexpr int kSecondaryGuard = 4;

const StraddleVariant kStraddleVariants[] = {
    {0.45, kPi}, {0.45, 0.5 * kPi}, {0.55, kPi},      {0.40, kPi},
    {0.55, 0.5 * kPi}, {0.45, 0.0}, {0.35, 0.5 * kPi}, {0.40, 0.0},
};

std::vector<StraddleCase> straddle_cases(const kcf::Config& config, int guard) {
  struct Shape {
    const char* name;
    int first_position;
    int distance;
  };
  std::vector<Shape> shapes;
  if (config.lanes == 2) {
    shapes = {{"lane 0 to lane 1", 0, 2}, {"lane 0 to between lane 1 and the next beat", 0, 3},
              {"lane 1 to the next lane 0", 2, 2}, {"lane 1 to between the next lanes", 2, 3},
              {"between beats to the next lane 1", 3, 3}, {"between beats to between beats", 3, 4},
              {"lane 1 to the guard limit", 2, guard}};
  } else {
    shapes = {{"sample to the next sample", 0, 2}, {"sample to after the next sample", 0, 3},
              {"between samples to the sample after next", 1, 3},
              {"between samples to between samples", 1, 4},
              {"sample to the guard limit", 0, guard}};
  }
  shapes.push_back({"just beyond the guard", config.lanes == 2 ? 2 : 0, guard + 1});

  std::vector<StraddleCase> cases;
  for (const Shape& shape : shapes) {
    for (bool higher_first : {true, false}) {
      StraddleCase item;
      item.name = std::string(shape.name) + (higher_first ? ", higher first" : ", lower first");
      item.first_position = shape.first_position;
      item.distance = shape.distance;
      item.higher_first = higher_first;
      cases.push_back(item);
    }
  }
  return cases;
}

// Qualified peaks of the first iteration around a case, as (m, outcome)
std::vector<std::pair<int64_t, kcf::PeakOutcome>> case_peaks(
    const std::vector<kcf::PeakEvent>& peaks, const StraddleCase& item) {
  std::vector<std::pair<int64_t, kcf::PeakOutcome>> found;
  for (const kcf::PeakEvent& peak : peaks) {
    if (peak.iteration == 0 && peak.m >= item.m1 - 16 && peak.m <= item.m2 + 16) {
      found.emplace_back(peak.m, peak.outcome);
    }
  }
  return found;
}

// Closer than the guard, the higher earlier peak qualifies and the later one
// merges. A lower earlier peak within four positions fails the guard test,
// and one further away is guarded, which the first iteration merges. Beyond
// the guard both peaks start.
bool case_holds(const std::vector<kcf::PeakEvent>& peaks, const StraddleCase& item, int guard) {
  using Outcome = kcf::PeakOutcome;
  std::vector<std::pair<int64_t, Outcome>> want;
  if (item.distance > guard) {
    want = {{item.m1, Outcome::Started}, {item.m2, Outcome::Started}};
  } else if (item.higher_first) {
    want = {{item.m1, Outcome::Started}, {item.m2, Outcome::Merged}};
  } else if (item.distance > kSecondaryGuard) {
    want = {{item.m1, Outcome::Merged}, {item.m2, Outcome::Started}};
  } else {
    want = {{item.m2, Outcome::Started}};
  }
  return case_peaks(peaks, item) == want;
}

void place_case(OfdmSource& source, const StraddleCase& item, double angle) {
  const StraddleVariant& variant = kStraddleVariants[item.variant];
  const double first = item.higher_first ? kSpikeHeight : variant.low;
  const double second = item.higher_first ? variant.low : kSpikeHeight;
  place_peak(source, item.m1, std::polar(first, angle));
  place_peak(source, item.m2, std::polar(second, angle + variant.rotation));
}

}  // namespace

void test_straddle(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int guard = 16;
  const Setup setup = spike_setup(bench, guard);
  Scenario scenario(context, setup);
  const int lanes = config.lanes;
  const int positions = 2 * lanes;
  const uint64_t window_beats = kWindowBeats + 500;
  scenario.ensure_samples(2 * window_beats * lanes);
  OfdmSource& source = scenario.source();

  std::vector<StraddleCase> cases = straddle_cases(config, guard);
  std::vector<double> angles;
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  for (size_t c = 0; c < cases.size(); ++c) {
    const int64_t beat = 600 + 450 * static_cast<int64_t>(c);
    cases[c].m1 = positions * beat + cases[c].first_position;
    cases[c].m2 = cases[c].m1 + cases[c].distance;
    angles.push_back(phase(bench.rng()));
  }

  // Background to restore before each placement
  std::map<size_t, std::pair<int16_t, int16_t>> background;
  for (const StraddleCase& item : cases) {
    for (int64_t n = item.m1 / 2 - 1; n <= item.m2 / 2 + 2; ++n) {
      background[n] = {source.i()[n], source.q()[n]};
    }
  }

  // Placement checked on the bare model, moving a failing case to its next variant
  const int variants = sizeof kStraddleVariants / sizeof kStraddleVariants[0];
  std::vector<kcf::PeakEvent> placement;
  bool placed = false;
  for (int attempt = 0; attempt < variants && !placed; ++attempt) {
    for (const auto& [n, value] : background) source.overwrite(n, value.first, value.second);
    for (size_t c = 0; c < cases.size(); ++c) place_case(source, cases[c], angles[c]);
    Replay replay(scenario);
    replay.push_until(window_beats, {0});
    replay.flush();
    placement = replay.model().peaks();
    placed = true;
    for (StraddleCase& item : cases) {
      if (case_holds(placement, item, guard)) continue;
      placed = false;
      if (item.variant + 1 < variants) ++item.variant;
    }
  }
  for (const StraddleCase& item : cases) {
    require(bench, case_holds(placement, item, guard), "placement of " + item.name);
  }

  // The run, under gaps and stalls
  scenario.configure();
  Traffic traffic;
  traffic.gap = 0.2;
  traffic.stall = 0.01;
  traffic.stall_max = 40;
  bench.set_traffic(traffic);
  scenario.queue_window(window_beats);
  scenario.queue_window(kWindowBeats);
  StatsChecker checker(bench);
  size_t next_marker = 0;
  run_checked(scenario, checker, next_marker);
  finish_checked(scenario, checker, next_marker, false);

  int merged = 0;
  for (const StraddleCase& item : cases) {
    if (!case_holds(bench.model().peaks(), item, guard)) {
      bench.fail("decisions of case " + item.name + " differ from the placement run");
    }
    if (item.distance <= guard && (item.higher_first || item.distance > kSecondaryGuard)) {
      ++merged;
    }
    char text[160];
    std::snprintf(text, sizeof text, "m %lld and %lld (positions %d and %d): %s, variant %d",
                  static_cast<long long>(item.m1), static_cast<long long>(item.m2),
                  static_cast<int>(item.m1 % positions), static_cast<int>(item.m2 % positions),
                  item.name.c_str(), item.variant);
    bench.note(text);
  }
  const WindowCounts counts = count_window(bench, 1);
  bench.note("first iteration: " + std::to_string(counts.accepted[0]) + " accepted, " +
             std::to_string(counts.merged[0]) + " merged");
  require(bench, counts.merged[0] == static_cast<uint32_t>(merged),
          "one merge for each case with the higher peak first or a guarded lower peak");
}

// =============================================================================
// reuse_stall
// =============================================================================

namespace {

struct ReusePlan {
  int spikes = 0;       // in the burst before the marker
  int64_t peak = -1;    // beat of the last iteration's peak on generator 0
  uint64_t marker = 0;  // first beat of the window with the other bank
};

// Beats from a beat's entry to its allocation in the last iteration, and from
// an allocation to the end of its reservation, from the unit latencies
int64_t last_allocation_offset(const kcf::Config& config) {
  const int64_t detect = config.lanes == 2 ? 41 : 57;
  return int64_t{config.iterations - 1} * (config.latency / config.iterations) + detect + 4;
}

int64_t reservation_beats(const kcf::Config& config) {
  return 40 + 8 + config.busy_beats + 2;
}

bool generator_zero_start(const std::vector<kcf::StartEvent>& starts, int iteration, int64_t beat,
                          uint64_t window, int* bank) {
  for (const kcf::StartEvent& start : starts) {
    if (start.iteration == iteration && start.generator == 0 && start.beat == beat &&
        start.window == window) {
      *bank = start.bank;
      return true;
    }
  }
  return false;
}

bool generator_zero_between(const std::vector<kcf::StartEvent>& starts, int iteration,
                            int64_t first, int64_t last) {
  for (const kcf::StartEvent& start : starts) {
    if (start.iteration == iteration && start.generator == 0 && start.beat > first &&
        start.beat < last) {
      return true;
    }
  }
  return false;
}

}  // namespace

// The last iteration's generator 0 takes a peak with the old bank just before
// a window start that swaps the bank, and a peak B beats later, in the new
// window, on its first free beat. A third pulse is then built into the old
// bank while the output is held and generator 0 still plays its second pulse,
// so a generator that read the wrong bank would show in the output.
void test_reuse_stall(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int last = config.iterations - 1;
  const int lanes = config.lanes;
  const int spacing = spike_spacing(config);
  const int spacing_beats = spacing / lanes;
  const Setup setup = spike_setup(bench, 8);
  Scenario scenario(context, setup);
  Setup second = setup;
  second.carriers = {one_carrier(bench, 100, 60e6)};
  Setup third = setup;
  third.carriers = {one_carrier(bench, 80, -90e6), one_carrier(bench, 60, 150e6)};

  const int64_t burst_end = 8400;
  const uint64_t commit_beat = 1000;
  const uint64_t final_marker = burst_end + 2 + kWindowBeats + 600;
  scenario.ensure_samples((final_marker + 2 * kWindowBeats) * lanes);
  OfdmSource& source = scenario.source();
  const std::vector<int16_t> background_i = source.i();
  const std::vector<int16_t> background_q = source.q();
  std::vector<double> angles;
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  for (int k = 0; k < 64; ++k) angles.push_back(phase(bench.rng()));

  // A burst ending at burst_end, then nothing, the same burst B beats later,
  // or one spike B beats after the given beat
  enum class Follow { kNothing, kBurst, kSpike };
  auto place = [&](int spikes, Follow follow, int64_t peak) {
    for (size_t n = 0; n < background_i.size(); ++n) {
      source.overwrite(n, background_i[n], background_q[n]);
    }
    for (int copy = 0; copy < (follow == Follow::kBurst ? 2 : 1); ++copy) {
      const int64_t end = burst_end + copy * config.busy_beats;
      for (int k = 0; k < spikes; ++k) {
        const int64_t beat = end - int64_t{spikes - 1 - k} * spacing_beats;
        place_sample(source, static_cast<size_t>(beat * lanes),
                     std::polar(kSpikeHeight, angles[k]));
      }
    }
    if (follow == Follow::kSpike) {
      place_sample(source, static_cast<size_t>((peak + config.busy_beats) * lanes),
                   std::polar(kSpikeHeight, angles[spikes]));
    }
  };

  // Placement on the bare model. The marker goes just after the spike that
  // reaches the last iteration's generator 0, and a spike B beats later must
  // reach generator 0 again in the new window.
  ReusePlan plan;
  Follow follow = Follow::kNothing;
  auto replay_with = [&](uint64_t marker) {
    auto replay = std::make_unique<Replay>(scenario);
    replay->push_until(commit_beat, {0});
    replay->apply(scenario.table_writes(second));
    replay->commit();
    replay->push_until(marker + 2 * config.busy_beats + config.latency, {0, marker});
    return replay;
  };
  // The peak found with the marker after the burst can move once the marker
  // moves, so the search follows it a few times
  for (int spikes = 2 * config.generators; spikes > 0 && plan.peak < 0; --spikes) {
    const int64_t burst_first = burst_end - int64_t{spikes} * spacing_beats;
    uint64_t probe_marker = burst_end + 2;
    for (int round = 0; round < 3 && plan.peak < 0; ++round) {
      place(spikes, Follow::kNothing, 0);
      int64_t peak = -1;
      const auto probe = replay_with(probe_marker);
      for (const kcf::StartEvent& start : probe->model().starts()) {
        if (start.iteration == last && start.generator == 0 && start.window == 1 &&
            start.beat > burst_first) {
          peak = start.beat;
          break;
        }
      }
      if (peak < 0) break;
      for (Follow shape : {Follow::kBurst, Follow::kSpike}) {
        place(spikes, shape, peak);
        for (int64_t after = 1; after <= 3 && plan.peak < 0; ++after) {
          const uint64_t marker = static_cast<uint64_t>(peak + after);
          const auto replay = replay_with(marker);
          int first_bank = -1;
          int second_bank = -1;
          const std::vector<kcf::StartEvent>& starts = replay->model().starts();
          if (generator_zero_start(starts, last, peak, 1, &first_bank) &&
              generator_zero_start(starts, last, peak + config.busy_beats, 2, &second_bank) &&
              first_bank != second_bank &&
              !generator_zero_between(starts, last, peak, peak + config.busy_beats)) {
            plan.spikes = spikes;
            plan.peak = peak;
            plan.marker = marker;
            follow = shape;
          }
        }
        if (plan.peak >= 0) break;
      }
      probe_marker = static_cast<uint64_t>(peak + 1);
    }
  }
  require(bench, plan.peak >= 0, "no burst brings two spikes to generator 0");
  place(plan.spikes, follow, plan.peak);

  // The third commit comes once the old bank is free, and the output is held
  // at once while generator 0 still plays its second pulse, so that the
  // normalization and the pass into the old bank run during the hold
  const int64_t allocation = plan.peak + last_allocation_offset(config);
  const int64_t bank_free = allocation + reservation_beats(config);
  const uint64_t third_commit = static_cast<uint64_t>(bank_free + 10);
  const uint64_t hold_beat = third_commit + 10;
  const int64_t play_first = allocation + config.busy_beats + 48;
  const int64_t play_last = play_first + config.busy_beats;
  require(bench, static_cast<int64_t>(hold_beat) > play_first + 4 &&
                     static_cast<int64_t>(hold_beat) + 4 < play_last,
          "hold while generator 0 plays");
  const uint64_t hold_cycles = 4000;
  require(bench, hold_cycles > normalize_cycles(config) + 510 * third.carriers.size() + 100,
          "hold longer than the build");
  char text[200];
  std::snprintf(text, sizeof text,
                "burst of %d spikes %s, generator 0 peaks at beats %lld and %lld, marker at %llu, "
                "third commit at beat %llu, hold at beat %llu",
                plan.spikes, follow == Follow::kBurst ? "repeated" : "and one spike",
                static_cast<long long>(plan.peak),
                static_cast<long long>(plan.peak + config.busy_beats),
                static_cast<unsigned long long>(plan.marker),
                static_cast<unsigned long long>(third_commit),
                static_cast<unsigned long long>(hold_beat));
  bench.note(text);

  // The run
  scenario.configure();
  scenario.queue_window(plan.marker);
  scenario.queue_window(final_marker - plan.marker);
  scenario.queue_window(kWindowBeats);
  run_until_accepted(scenario, commit_beat);
  scenario.program(second);
  scenario.commit();
  run_until_accepted(scenario, plan.marker + 20);
  if (bench.read(reg::kCtrl) != 0) bench.fail("second commit not taken at the marker");
  scenario.program(third);
  run_until_accepted(scenario, third_commit);
  scenario.commit();
  run_until_accepted(scenario, hold_beat);
  const uint64_t hold_start = bench.cycle();
  bench.hold_output(hold_cycles);
  bench.run(hold_cycles / 2);
  bench.read(reg::kStatus);
  scenario.run_windows();
  scenario.finish(false);
  bench.check_pulse_center();

  // The model's record of the run: both starts on generator 0 and the pass
  // inside the hold
  int first_bank = -1;
  int second_bank = -1;
  const std::vector<kcf::StartEvent>& starts = bench.model().starts();
  require(bench, generator_zero_start(starts, last, plan.peak, 1, &first_bank) &&
                     generator_zero_start(starts, last, plan.peak + config.busy_beats, 2,
                                          &second_bank) &&
                     first_bank != second_bank,
          "generator 0 reused across the swap");
  const std::vector<kcf::BuildRecord>& builds = bench.model().builds();
  require(bench, builds.size() >= 3 && !builds.back().abandoned, "third build taken");
  const kcf::BuildRecord& build = builds.back();
  int enabled = 0;
  for (const kcf::CarrierEntry& entry : build.table) enabled += entry.enable ? 1 : 0;
  require(bench, enabled == static_cast<int>(third.carriers.size()),
          "third table in the last build");
  std::snprintf(text, sizeof text,
                "pass of the third pulse in cycles %llu to %llu, hold %llu to %llu",
                static_cast<unsigned long long>(build.start_cycle),
                static_cast<unsigned long long>(build.complete_cycle),
                static_cast<unsigned long long>(hold_start),
                static_cast<unsigned long long>(hold_start + hold_cycles));
  bench.note(text);
  require(bench, build.bank == first_bank && build.start_cycle >= hold_start - 40 &&
                     build.complete_cycle < hold_start + hold_cycles,
          "third pass into the old bank during the hold");
}

// =============================================================================
// stats_windows
// =============================================================================

// Each window ends with a burst whose later spikes reach every iteration, and
// the next window begins with spikes inside the guard of the last ones. The
// guard changes at one window start.
void test_stats_windows(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int lanes = config.lanes;
  const Setup setup = spike_setup(bench, 8);
  Scenario scenario(context, setup);
  scenario.configure();

  const int spacing = spike_spacing(config);
  const std::vector<uint64_t> lengths = {8192, 8600, 8192, 8400, 8192, 8192, 8300, 8192};
  uint64_t total = 0;
  std::vector<uint64_t> markers;
  for (uint64_t length : lengths) {
    markers.push_back(total);
    total += length;
  }
  scenario.ensure_samples((total + 2 * kWindowBeats) * lanes);
  const int spikes = config.generators * config.iterations + 4;
  for (size_t w = 1; w < markers.size(); ++w) {
    const size_t end = markers[w] * lanes;
    place_burst(scenario, end - 1 - static_cast<size_t>(spikes - 1) * spacing, spikes, spacing);
    place_burst(scenario, end + 2 + static_cast<size_t>(w % 3), 3, spacing);
  }

  // The first windows under gaps, the rest in clean flow for the clears
  Traffic gaps;
  gaps.gap = 0.15;
  bench.set_traffic(gaps);
  for (uint64_t length : lengths) scenario.queue_window(length);

  // A last marker just before the flush, whose window's band sums complete
  // only within the flush of N + 576 beats
  scenario.queue_window(1);
  StatsChecker checker(bench);
  size_t next_marker = 0;

  // One clear between publications, and one ten cycles before the
  // publication of window 5, so that only window 5 reaches the totals
  bool guard_changed = false;
  bool plain_clear = false;
  bool early_clear = false;
  const uint64_t latency = bench.latency();
  run_checked(scenario, checker, next_marker, [&]() {
    const uint64_t accepted = bench.accepted();
    if (accepted >= markers[2] + 2000) bench.set_traffic(Traffic{});
    if (!guard_changed && accepted >= markers[3] + 3000) {
      Setup changed = setup;
      changed.guard = 12;
      scenario.program(changed);
      scenario.commit();
      guard_changed = true;
    }
    if (!plain_clear && next_marker == 3) {
      checker.clear();
      plain_clear = true;
    }
    if (!early_clear && accepted + 12 >= markers[5] + latency + 4) {
      bench.write(reg::kCtrl, reg::kStatsClear);
      checker.zero();
      early_clear = true;
    }
  });
  finish_checked(scenario, checker, next_marker, false);

  // Peaks near the end of every window in every iteration
  for (size_t w = 1; w < markers.size(); ++w) {
    std::vector<uint32_t> near(config.iterations, 0);
    for (const kcf::PeakEvent& peak : bench.model().peaks()) {
      const bool accepted = peak.outcome == kcf::PeakOutcome::Started ||
                            peak.outcome == kcf::PeakOutcome::Dropped;
      if (peak.window == w && accepted &&
          peak.beat + 2 * config.busy_beats >= static_cast<int64_t>(markers[w])) {
        ++near[peak.iteration];
      }
    }
    const WindowCounts counts = count_window(bench, w);
    bench.note("window " + std::to_string(w) + ": accepted " + counts_text(counts.accepted) +
               ", merged " + counts_text(counts.merged) + ", dropped " +
               counts_text(counts.dropped) + ", residual " + std::to_string(counts.residual) +
               ", accepted near the end " + counts_text(near));
    for (int i = 0; i < config.iterations; ++i) {
      require(bench, near[i] > 0,
              "peak near the end of window " + std::to_string(w) + " in iteration " +
                  std::to_string(i));
    }
  }
  require(bench, window_record(bench, 5).guard == 12, "guard change at the fifth marker");
  require(bench, checker.checked() == static_cast<int>(scenario.marker_beats().size()),
          "every window published");

  // The window ended by the last marker is decided inside the flush
  const uint64_t last = markers.size();
  bool decided = false;
  for (const kcf::UpdateRecord& update : bench.model().updates()) {
    if (update.commit || update.measured_window != last) continue;
    decided = update.decide_cycle <= bench.cycle();
  }
  require(bench, decided, "update of window " + std::to_string(last) + " within the flush");
}

// =============================================================================
// edge_cycles
// =============================================================================

// The register effects of a window start show to reads whose setup cycle is
// the cycle after the step of its first beat, and those of a publication from
// the cycle after the step of input beat markers[k] + N + 4. In clean flow the
// step of a beat is the cycle after its acceptance, so both are known in
// advance. Each probe reads in the last cycle before or the first cycle that
// shows the change, or writes STATS_CLEAR in the cycle before, of or after
// the publishing step.
void test_edge_cycles(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const Setup setup = spike_setup(bench, 8);
  Scenario scenario(context, setup);
  scenario.configure();
  const int lanes = bench.config().lanes;
  const int windows = 9;
  scenario.ensure_samples((windows + 2) * kWindowBeats * lanes);
  for (int w = 1; w < windows; ++w) {
    place_burst(scenario, (w * kWindowBeats - 40) * lanes, 6, spike_spacing(bench.config()));
  }
  for (int w = 0; w < windows; ++w) scenario.queue_window(kWindowBeats);

  enum class Kind { kStart, kPublication, kClear };
  struct Probe {
    size_t marker;
    Kind kind;
    int64_t offset;  // setup cycle of a read, or access cycle of a write, from the step
    bool placed;
  };
  std::vector<Probe> probes = {
      {1, Kind::kStart, 0, false},        {2, Kind::kStart, 1, false},
      {3, Kind::kPublication, 0, false},  {4, Kind::kPublication, 1, false},
      {5, Kind::kClear, -1, false},       {6, Kind::kClear, 0, false},
      {7, Kind::kClear, 1, false}};
  size_t next_probe = 0;
  size_t next_result = 0;
  bool committed = false;
  const std::vector<uint64_t>& markers = scenario.marker_beats();
  const uint64_t latency = bench.latency();
  std::vector<std::string> mismatches;
  auto expect = [&](uint32_t addr, uint32_t want, const std::string& what) {
    const uint32_t seen = bench.read(addr);
    bench.note(what + ": " + hex(addr, 3) + " reads " + std::to_string(seen) + ", expected " +
               std::to_string(want));
    if (seen != want) mismatches.push_back(what);
  };

  while (bench.input_pending() > 0) {
    if (next_probe < probes.size()) {
      Probe& probe = probes[next_probe];
      const uint64_t marker = markers[probe.marker];
      const uint64_t step_beat = probe.kind == Kind::kStart ? marker : marker + latency + 4;
      const uint16_t threshold = static_cast<uint16_t>(kSpikeThreshold + probe.marker);

      // A new threshold for the window start to show
      if (probe.kind == Kind::kStart && !committed && bench.accepted() + 3000 >= marker) {
        Setup next = setup;
        next.threshold = threshold;
        scenario.program(next);
        scenario.commit();
        committed = true;
      }

      if (bench.accepted() + 40 >= step_beat) {
        ++next_probe;
        committed = false;
        probe.placed = true;

        // Acceptance of beat j in cycle C + 1 + j - a in clean flow, and its
        // step in the cycle after
        const uint64_t step_cycle = bench.cycle() + 2 + step_beat - bench.accepted();
        const std::string offset = (probe.offset < 0 ? "" : "+") + std::to_string(probe.offset);
        switch (probe.kind) {
          case Kind::kStart:
            bench.run(step_cycle + probe.offset - 1 - bench.cycle());
            expect(reg::kActThreshold, probe.offset >= 1 ? threshold : threshold - 1,
                   "ACT_THRESHOLD with setup cycle t" + offset + " of a window start");
            break;
          case Kind::kPublication:
            bench.run(step_cycle + probe.offset - 1 - bench.cycle());
            expect(reg::kWindowCount,
                   static_cast<uint32_t>(probe.marker) + (probe.offset >= 1 ? 1 : 0),
                   "WINDOW_COUNT with setup cycle P" + offset + " of a publication");
            break;
          case Kind::kClear:
            bench.run(step_cycle + probe.offset - 2 - bench.cycle());
            bench.write(reg::kCtrl, reg::kStatsClear);
            break;
        }
      }
    }
    bench.step();

    // After a publication the totals hold the window only where the clear
    // came before its step
    while (next_result < next_probe &&
           bench.delivered() > markers[probes[next_result].marker] + kPublishMargin) {
      const Probe& probe = probes[next_result++];
      if (probe.kind != Kind::kClear) continue;
      const WindowCounts counts = count_window(bench, probe.marker);
      const bool before = probe.offset < 0;
      const std::string what = "after STATS_CLEAR with access cycle P" +
                               std::string(probe.offset < 0 ? "" : "+") +
                               std::to_string(probe.offset);
      expect(reg::accepted_last(0), counts.accepted[0], what);
      expect(reg::accepted_total(0), before ? counts.accepted[0] : 0, what);
      expect(reg::kWindowCount, before ? 1 : 0, what);
    }
  }
  scenario.finish(false);
  for (const Probe& probe : probes) require(bench, probe.placed, "every probe placed");
  if (!mismatches.empty()) {
    bench.fail(std::to_string(mismatches.size()) + " probes differ, the first " +
               mismatches.front());
  }
}

// =============================================================================
// empty_commit
// =============================================================================

namespace {

bool window_has_decisions(Bench& bench, uint64_t window) {
  for (const kcf::PeakEvent& peak : bench.model().peaks()) {
    if (peak.window == window && peak.outcome != kcf::PeakOutcome::Ignored) return true;
  }
  return false;
}

int window_ignored(Bench& bench, uint64_t window) {
  int ignored = 0;
  for (const kcf::PeakEvent& peak : bench.model().peaks()) {
    if (peak.window == window && peak.outcome == kcf::PeakOutcome::Ignored) ++ignored;
  }
  return ignored;
}

// Outside the reach of the neighbouring windows' pulses, the output of a
// window without a bank is its input
void check_passed_through(Scenario& scenario, uint64_t first_beat, uint64_t end_beat) {
  Bench& bench = scenario.bench();
  const int lanes = bench.config().lanes;
  const std::vector<uint64_t>& words = bench.output_words();
  int compared = 0;
  for (uint64_t n = first_beat * lanes + 127; n < end_beat * lanes - 127; ++n) {
    const uint32_t out = static_cast<uint32_t>(words[n / lanes] >> (32 * (n % lanes)));
    const kcf::Sample in{scenario.source().i()[n], scenario.source().q()[n]};
    if (out != kcf::pack_sample(in)) {
      bench.fail("window without a bank changed sample " + std::to_string(n));
    }
    ++compared;
  }
  bench.note(std::to_string(compared) + " samples of the window without a bank passed unchanged");
}

}  // namespace

// Window 2 takes an empty commit well after its normalization, window 4 one
// written 40 beats before its marker, and windows 3 and 5 take commits with
// carriers again
void test_empty_commit(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 120e6), one_carrier(bench, 40, -160e6)};
  setup.threshold_db = 6.0;
  Scenario scenario(context, setup);
  scenario.configure();
  Setup empty = setup;
  empty.carriers.clear();

  const uint64_t length = 9000;
  std::vector<uint64_t> markers;
  for (int w = 0; w < 5; ++w) {
    markers.push_back(w * length);
    scenario.queue_window(length);
  }

  uint32_t bank_before = 0;
  std::vector<uint32_t> logw_before;
  auto expect_status = [&](uint32_t mask, uint32_t value, const char* what) {
    if ((bench.read(reg::kStatus) & mask) != value) bench.fail(what);
  };
  auto empty_commit = [&]() {
    bank_before = bench.read(reg::kStatus) & reg::kActiveBank;
    logw_before.clear();
    for (int k = 0; k < config.carriers; ++k) logw_before.push_back(bench.read(reg::car_logw(k)));
    scenario.commit();
    if (bench.read(reg::kCtrl) != reg::kCommit) bench.fail("CTRL.COMMIT not set by the commit");
  };
  auto taken_empty = [&]() {
    if (bench.read(reg::kCtrl) != 0) bench.fail("CTRL.COMMIT not cleared at the window start");
    expect_status(reg::kBankValid, 0, "window after an empty commit has a bank");
    expect_status(reg::kActiveBank, bank_before, "empty commit changed STATUS.ACTIVE_BANK");
    for (int k = 0; k < config.carriers; ++k) {
      if (bench.read(reg::act_config(k)) & 1) bench.fail("carrier enabled after an empty commit");
    }
  };
  auto weights_after_empty = [&]() {
    for (int k = 0; k < config.carriers; ++k) {
      if (bench.read(reg::car_weight(k)) != 0) bench.fail("weight left by an empty commit");
      if (bench.read(reg::car_logw(k)) != logw_before[k]) {
        bench.fail("log weight changed by an empty commit");
      }
    }
  };
  auto commit_carriers = [&]() {
    scenario.program(setup);
    scenario.commit();
    bench.run(4);
    expect_status(reg::kBuilding, reg::kBuilding, "commit with carriers did not start a build");
  };
  auto taken_carriers = [&]() {
    if (bench.read(reg::kCtrl) != 0) bench.fail("CTRL.COMMIT not cleared at the window start");
    expect_status(reg::kBankValid | reg::kActiveBank,
                  reg::kBankValid | (bank_before ^ reg::kActiveBank),
                  "commit after an empty one did not take the other bank");
  };

  // Actions at input beats, in order
  struct Action {
    uint64_t beat;
    std::function<void()> run;
  };
  const std::vector<Action> actions = {
      {markers[1] - 4000,
       [&]() {
         scenario.program(empty);
         empty_commit();
         const uint64_t polls = normalize_cycles(config) / 2 + 10;
         for (uint64_t n = 0; n < polls; ++n) {
           expect_status(reg::kBuilding, 0, "empty commit set STATUS.BUILDING");
         }
         weights_after_empty();
       }},
      {markers[1] + 100, taken_empty},
      {markers[1] + 3000, commit_carriers},
      {markers[2] + 100, taken_carriers},
      {markers[3] - 600, [&]() { scenario.program(empty); }},
      {markers[3] - 40, empty_commit},
      {markers[3] + 30, taken_empty},
      {markers[3] + normalize_cycles(config) + 200, weights_after_empty},
      {markers[3] + 3000, commit_carriers},
      {markers[4] + 100, taken_carriers},
  };
  size_t next_action = 0;
  StatsChecker checker(bench);
  size_t next_marker = 0;
  run_checked(scenario, checker, next_marker, [&]() {
    if (next_action < actions.size() && bench.accepted() >= actions[next_action].beat) {
      actions[next_action++].run();
    }
  });
  finish_checked(scenario, checker, next_marker);
  require(bench, next_action == actions.size(), "every action reached");

  // Windows 2 and 4 ignore their peaks and pass the input through, the others
  // accept peaks
  for (uint64_t window = 1; window <= 5; ++window) {
    const kcf::WindowRecord& record = window_record(bench, window);
    const bool has_bank = window % 2 == 1;
    if (record.bank_valid != has_bank) {
      bench.fail("window " + std::to_string(window) + " bank validity differs from the commits");
    }
    if (has_bank) {
      require(bench, window_has_decisions(bench, window),
              "peaks accepted in window " + std::to_string(window));
      continue;
    }
    if (window_has_decisions(bench, window)) {
      bench.fail("peak accepted, merged or dropped in window " + std::to_string(window));
    }
    require(bench, window_ignored(bench, window) > 0,
            "qualified peaks in window " + std::to_string(window));
    const WindowCounts counts = count_window(bench, window);
    bench.note("window " + std::to_string(window) + ": " +
               std::to_string(window_ignored(bench, window)) + " peaks ignored, " +
               std::to_string(counts.residual) + " residual overs");
    check_passed_through(scenario, markers[window - 1], markers[window]);
  }
  require(bench, checker.checked() == 5, "windows 0 to 4 published");
}

}  // namespace kcf_tb
