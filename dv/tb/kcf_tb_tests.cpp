// =============================================================================
// kcf_tb_tests.cpp
// Top-level tests of kcf_top
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <functional>
#include <map>

#include "kcf_tb_tests.h"

namespace kcf_tb {

// =============================================================================
// Shared helpers
// =============================================================================

namespace {

constexpr double kPi = 3.14159265358979323846;
const int kBandwidths[] = {20, 40, 50, 60, 80, 100};

}  // namespace

// Non-overlapping carriers inside plus and minus 0.45 Fs
std::vector<CarrierSpec> random_carriers(Bench& bench, int count) {
  std::mt19937_64& rng = bench.rng();
  const double band = 0.9 * bench.sample_rate() - 4e6;
  std::uniform_int_distribution<int> pick(0, 5);
  std::uniform_real_distribution<double> unit(0.0, 1.0);

  std::vector<int> widths;
  double occupied = 0.0;
  do {
    widths.clear();
    occupied = 0.0;
    for (int k = 0; k < count; ++k) {
      widths.push_back(kBandwidths[pick(rng)]);
      occupied += widths.back() * 1e6;
    }
  } while (occupied > band);

  std::vector<double> gaps(count + 1);
  double gap_sum = 0.0;
  for (double& gap : gaps) gap_sum += (gap = unit(rng));
  double edge = -0.5 * band;
  std::vector<CarrierSpec> carriers;
  for (int k = 0; k < count; ++k) {
    edge += gaps[k] / gap_sum * (band - occupied);
    CarrierSpec carrier;
    carrier.bandwidth_mhz = widths[k];
    carrier.offset_hz = edge + 0.5 * widths[k] * 1e6;
    carrier.power_db = -10.0 * unit(rng);
    carrier.budget = 0.02 + 0.06 * unit(rng);
    carriers.push_back(carrier);
    edge += widths[k] * 1e6;
  }
  std::shuffle(carriers.begin(), carriers.end(), rng);
  return carriers;
}

// Offsets are given for the large build and halved in the small one
CarrierSpec one_carrier(Bench& bench, int bandwidth_mhz, double offset_hz) {
  CarrierSpec carrier;
  carrier.bandwidth_mhz = bandwidth_mhz;
  carrier.offset_hz = offset_hz * (bench.config().lanes == 2 ? 1.0 : 0.5);
  carrier.budget = 0.05;
  return carrier;
}

int count_outcome(Bench& bench, int iteration, kcf::PeakOutcome outcome) {
  int count = 0;
  for (const kcf::PeakEvent& peak : bench.model().peaks()) {
    if (peak.iteration == iteration && peak.outcome == outcome) ++count;
  }
  return count;
}

void require(Bench& bench, bool condition, const std::string& what) {
  if (!condition) bench.fail("stimulus did not reach its case: " + what);
}

// Run until the input has taken this many beats
void run_until_accepted(Scenario& scenario, uint64_t beats) {
  Bench& bench = scenario.bench();
  while (bench.accepted() < beats && bench.input_pending() > 0) bench.step();
}

// Output beat j is valid two cycles after input beat j + N is taken, which
// is N + 2 cycles after input beat j where the flow has no gap
void check_exact_latency(Bench& bench, uint64_t first, uint64_t last) {
  const std::vector<uint64_t>& accepted = bench.accept_cycles();
  const std::vector<uint64_t>& valid = bench.first_valid_cycles();
  const uint64_t latency = bench.latency();
  if (last > valid.size() || last + latency > accepted.size()) {
    bench.fail("latency span beyond the beats seen");
  }
  for (uint64_t j = first; j < last; ++j) {
    if (valid[j] != accepted[j + latency] + 2) {
      bench.fail("output beat " + std::to_string(j) + " valid " +
                 std::to_string(valid[j] - accepted[j + latency]) +
                 " cycles after input beat " + std::to_string(j + latency) +
                 ", expected 2");
    }
  }
  bench.note("latency exact over " + std::to_string(last - first) + " beats");
}

CarrierSpec carrier_at(int bandwidth_mhz, double offset_hz) {
  CarrierSpec carrier;
  carrier.bandwidth_mhz = bandwidth_mhz;
  carrier.offset_hz = offset_hz;
  return carrier;
}

namespace {

// =============================================================================
// smoke
// =============================================================================

void test_smoke(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 150e6)};
  Scenario scenario(context, setup);
  scenario.configure();

  for (int w = 0; w < 3; ++w) scenario.queue_window(kWindowBeats);
  scenario.run_windows();
  scenario.finish();
  require(bench, count_outcome(bench, 0, kcf::PeakOutcome::Started) > 0,
          "no peak started");
}

// =============================================================================
// random
// =============================================================================

void test_random(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  std::mt19937_64& rng = bench.rng();
  std::uniform_int_distribution<int> carriers(2, std::min(4, bench.config().carriers));
  std::uniform_int_distribution<int> guard(4, 64);
  std::uniform_real_distribution<double> threshold(6.0, 8.0);
  std::uniform_int_distribution<uint64_t> length(kWindowBeats, kWindowBeats + 3000);

  Setup setup;
  setup.carriers = random_carriers(bench, carriers(rng));
  setup.guard = guard(rng);
  setup.threshold_db = threshold(rng);
  Scenario scenario(context, setup);
  char text[96];
  for (const CarrierSpec& carrier : setup.carriers) {
    std::snprintf(text, sizeof text, "carrier %d MHz at %.1f MHz, %.1f dB",
                  carrier.bandwidth_mhz, carrier.offset_hz / 1e6, carrier.power_db);
    bench.note(text);
  }
  std::snprintf(text, sizeof text, "guard %d, threshold %.2f dB above RMS", setup.guard,
                setup.threshold_db);
  bench.note(text);
  scenario.configure();

  Traffic traffic;
  traffic.gap = 0.2;
  traffic.stall = 0.01;
  traffic.stall_max = 60;
  bench.set_traffic(traffic);

  // The third report gives zero power for an enabled carrier
  for (int w = 0; w < 5; ++w) {
    if (w == 3) scenario.silence_next_report(0);
    scenario.queue_window(length(rng));
  }

  // New guard and threshold committed while the stream runs
  run_until_accepted(scenario, scenario.marker_beats()[2] + 500);
  Setup changed = setup;
  changed.guard = guard(rng);
  changed.threshold_db = threshold(rng);
  scenario.program(changed);
  scenario.commit();
  std::snprintf(text, sizeof text, "second guard %d, threshold %.2f dB above RMS",
                changed.guard, changed.threshold_db);
  bench.note(text);

  scenario.run_windows();
  scenario.finish();
  require(bench, count_outcome(bench, 0, kcf::PeakOutcome::Merged) > 0,
          "no merged peak");
}

// =============================================================================
// full_scale
// =============================================================================

void test_full_scale(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, -120e6), one_carrier(bench, 60, 200e6)};
  setup.rms_dbfs = -14.0;
  setup.threshold_db = 6.0;
  Scenario scenario(context, setup);
  scenario.configure();

  // Full-scale patterns on both components and every sign combination
  const int16_t plus = 32767;
  const int16_t minus = -32768;
  const int16_t signs[4][2] = {{plus, plus}, {minus, minus}, {plus, minus}, {minus, plus}};
  const int lanes = bench.config().lanes;
  scenario.ensure_samples(4 * kWindowBeats * lanes);
  OfdmSource& source = scenario.source();
  size_t n = 600 * lanes;
  for (int pattern = 0; pattern < 4; ++pattern) {
    const int16_t i = signs[pattern][0];
    const int16_t q = signs[pattern][1];

    // Constant run
    for (int k = 0; k < 100; ++k) source.overwrite(n++, i, q);
    n += 700;

    // Lone sample
    source.overwrite(n, i, q);
    n += 700;

    // Alternating at half the sample rate, beyond the band
    for (int k = 0; k < 40; ++k) {
      if (k % 2 == 0) {
        source.overwrite(n++, i, q);
      } else {
        source.overwrite(n++, i == plus ? minus : plus, q == plus ? minus : plus);
      }
    }
    n += 700;

    // Rotation at a quarter of the sample rate
    for (int k = 0; k < 40; ++k) {
      const int16_t rotated[4][2] = {{i, q}, {q, i == plus ? minus : plus},
                                     {i == plus ? minus : plus, q == plus ? minus : plus},
                                     {q == plus ? minus : plus, i}};
      source.overwrite(n, rotated[k % 4][0], rotated[k % 4][1]);
      ++n;
    }
    n += 900;
  }

  for (int w = 0; w < 2; ++w) scenario.queue_window(kWindowBeats);
  scenario.run_windows();
  scenario.finish(false);
  bench.note(std::to_string(bench.saturated()) + " output samples saturated");
  require(bench, bench.saturated() > 0, "no saturated output sample");
}

// =============================================================================
// burst
// =============================================================================

void test_burst(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 0.0)};
  setup.rms_dbfs = -60.0;
  setup.guard = 8;
  setup.threshold = 16384;
  Scenario scenario(context, setup);
  scenario.configure();

  // Spikes spaced just over G, with one landing exactly B beats after the first
  const int lanes = config.lanes;
  const int spacing = lanes == 2 ? 6 : 5;  // samples, twice this exceeds G
  const int per_busy = config.busy_beats * lanes / spacing;
  scenario.ensure_samples(3 * kWindowBeats * lanes);
  OfdmSource& source = scenario.source();
  std::uniform_real_distribution<double> phase(0.0, 2.0 * kPi);
  const double amplitude = 0.6 * 32768.0;
  for (int burst = 0; burst < 6; ++burst) {
    const size_t first = (700 + 2400 * burst) * lanes;
    const int spikes = per_busy + 8 + 7 * burst;
    for (int k = 0; k < spikes; ++k) {
      const double angle = phase(bench.rng());
      source.overwrite(first + static_cast<size_t>(k) * spacing,
                       static_cast<int16_t>(std::lround(amplitude * std::cos(angle))),
                       static_cast<int16_t>(std::lround(amplitude * std::sin(angle))));
    }
  }

  for (int w = 0; w < 2; ++w) scenario.queue_window(kWindowBeats);
  scenario.run_windows();
  scenario.finish();

  // Generator reuse on the first free beat, from the model's start log
  int exact_reuse = 0;
  std::map<std::pair<int, int>, int64_t> last_start;
  for (const kcf::StartEvent& start : bench.model().starts()) {
    const auto key = std::make_pair(start.iteration, start.generator);
    auto found = last_start.find(key);
    if (found != last_start.end() && start.beat - found->second == config.busy_beats) {
      ++exact_reuse;
    }
    last_start[key] = start.beat;
  }
  const int drops = count_outcome(bench, 0, kcf::PeakOutcome::Dropped);
  bench.note(std::to_string(drops) + " drops in the first iteration, " +
             std::to_string(exact_reuse) + " generator reuses at exactly B");
  require(bench, drops > 0, "no dropped peak");
  require(bench, exact_reuse > 0, "no generator reused on its first free beat");
}

// =============================================================================
// reset_mid
// =============================================================================

// Longest wait for a pulse in flight, well inside the build of three carriers
constexpr uint64_t kResetWaitLimit = 1500;

void test_reset_mid(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  std::mt19937_64& rng = bench.rng();
  Setup setup;
  setup.carriers = random_carriers(bench, 2);
  Scenario first(context, setup);
  first.configure();

  Traffic traffic;
  traffic.gap = 0.1;
  traffic.stall = 0.01;
  traffic.stall_max = 20;
  bench.set_traffic(traffic);
  first.queue_window(kWindowBeats);
  first.queue_window(kWindowBeats);

  // Into the second window, with a build running and pulses in flight
  run_until_accepted(first, kWindowBeats + 3000);
  Setup swapped = setup;
  swapped.carriers = random_carriers(bench, 3);
  first.program(swapped);
  first.commit();
  bench.run(300);
  require(bench, (bench.read(reg::kStatus) & reg::kBuilding) != 0,
          "no build in progress");
  auto pulses_running = [&bench]() {
    int running = 0;
    for (const kcf::StartEvent& start : bench.model().starts()) {
      if (start.beat + bench.latency() > static_cast<int64_t>(bench.accepted())) {
        ++running;
      }
    }
    return running;
  };

  // Traffic runs on until a pulse is in flight, while the build lasts
  int running = pulses_running();
  uint64_t waited = 0;
  while (running == 0 && waited < kResetWaitLimit && bench.input_pending() > 0) {
    bench.step();
    ++waited;
    running = pulses_running();
  }
  if (waited > 0) {
    bench.note("waited " + std::to_string(waited) + " cycles for a pulse in flight");
    require(bench, (bench.read(reg::kStatus) & reg::kBuilding) != 0,
            "no build in progress after the wait for a pulse");
    running = pulses_running();
  }
  bench.note(std::to_string(running) + " pulses started within a latency of the reset");
  require(bench, running > 0, "no pulse in flight at the reset");

  // Asynchronous reset in mid-cycle, held a random number of cycles
  std::uniform_int_distribution<int> hold(1, 6);
  bench.assert_reset_now();
  bench.run(hold(rng));
  bench.release_reset_now();
  const uint64_t release = bench.cycle();
  bench.run(2);

  // First cycle after reset ends: APB, stream and power at once
  bench.set_traffic(Traffic{});
  Scenario second(context, setup);
  second.queue_window(kWindowBeats);
  bench.send_power(0, 0x01000000, true);
  bench.start_read(reg::kId);
  bench.step();
  if (bench.accepted() != 1 || bench.accept_cycles()[0] != release + 3) {
    bench.fail("stream beat offered in the first cycle after reset not taken");
  }
  if (bench.power_pending() != 0) {
    bench.fail("power beat offered in the first cycle after reset not taken");
  }
  bench.set_traffic(traffic);
  bench.finish_apb();
  if (bench.read(reg::kId) != reg::kIdValue) bench.fail("ID wrong after reset");

  // The rest of that window runs with the reset context, then a new setup
  second.run_windows();
  second.configure();
  second.queue_window(kWindowBeats);
  second.queue_window(kWindowBeats);
  second.run_windows();
  second.finish();
  require(bench, count_outcome(bench, 0, kcf::PeakOutcome::Started) > 0,
          "no peak started after reset");

  // Reset after D of a window is known and while the output beats that
  // complete its F still drain, so that its update is never decided
  second.queue_window(kWindowBeats);
  second.queue_window(kWindowBeats);
  const uint64_t drain = second.marker_beats().back() + bench.latency() + kBandPushes / 2;
  run_until_accepted(second, drain);
  const int64_t ended = static_cast<int64_t>(second.marker_beats().back());
  size_t index = 0;
  for (const kcf::WindowRecord& record : bench.model().windows()) {
    if (record.first_beat >= 0 && record.first_beat < ended) index = record.window;
  }
  bool decided = false;
  for (const kcf::UpdateRecord& update : bench.model().updates()) {
    decided = decided || (!update.commit && update.measured_window == index);
  }
  require(bench, index > 0 && !decided && bench.accepted() == drain,
          "reset with the band sums of window " + std::to_string(index) + " draining");
  bench.note("reset while window " + std::to_string(index) + " drains");
  bench.assert_reset_now();
  bench.run(hold(rng));
  bench.release_reset_now();
  bench.run(2);

  // A new run after that reset, with its own table and updates
  Scenario third(context, setup);
  third.configure();
  for (int w = 0; w < 3; ++w) third.queue_window(kWindowBeats);
  third.run_windows();
  third.finish();
  bool updated = false;
  for (const kcf::UpdateRecord& update : bench.model().updates()) {
    updated = updated || (!update.commit && update.started);
  }
  require(bench, updated, "update after the reset in the drain");
}

// =============================================================================
// latency
// =============================================================================

void test_latency(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  if (bench.read(reg::kLatency) != static_cast<uint32_t>(bench.latency())) {
    bench.fail("LATENCY register differs from the builds table");
  }
  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 100e6), one_carrier(bench, 40, -150e6)};
  Scenario scenario(context, setup);
  scenario.configure();

  // Clean flow from reset
  scenario.queue_window(kWindowBeats);
  run_until_accepted(scenario, 3 * bench.latency() + 16);
  check_exact_latency(bench, 0, 2 * bench.latency());

  // Stalls and gaps, then guard and threshold changes under traffic
  Traffic rough;
  rough.gap = 0.3;
  rough.stall = 0.002;
  rough.stall_max = 300;
  bench.set_traffic(rough);
  run_until_accepted(scenario, kWindowBeats - 5000);
  Setup changed = setup;
  changed.guard = 40;
  changed.threshold_db = 6.5;
  scenario.program(changed);
  scenario.commit();
  scenario.queue_window(kWindowBeats);
  Setup swapped = changed;
  swapped.carriers[1].offset_hz = -swapped.carriers[1].offset_hz;
  run_until_accepted(scenario, kWindowBeats + 2000);
  scenario.program(swapped);
  scenario.commit();
  scenario.queue_window(kWindowBeats);
  scenario.run_windows();

  // Flow restarts cleanly after the input runs dry. A random stall can still
  // be running, and exact latency holds only with the sink ready, so it ends.
  bench.set_traffic(Traffic{});
  bench.end_stall();
  bench.run(50);
  const uint64_t restart = bench.accepted();
  scenario.queue_beats(3 * bench.latency());
  scenario.run_windows();
  check_exact_latency(bench, restart - bench.latency(), restart);
  scenario.finish();

  // And after a reset in the middle of traffic
  scenario.queue_beats(2000);
  run_until_accepted(scenario, bench.accepted() + 1000);
  bench.reset(3);
  Scenario after(context, setup);
  after.queue_window(kWindowBeats);
  run_until_accepted(after, 3 * bench.latency() + 16);
  check_exact_latency(bench, 0, 2 * bench.latency());
  after.finish();
}

// =============================================================================
// window_enable
// =============================================================================

constexpr uint64_t kCommitHoldStep = 128;
constexpr uint64_t kCommitHoldLimit = 4096;

void test_window_enable(TestContext& context) {
  Bench& bench = context.bench;
  bench.record_ports();
  bench.reset();
  Setup setup;
  setup.carriers = random_carriers(bench, 2);
  setup.threshold_db = 6.0;
  Scenario scenario(context, setup);
  scenario.configure();

  Traffic traffic;
  traffic.gap = 0.1;
  traffic.stall = 0.01;
  traffic.stall_max = 30;
  bench.set_traffic(traffic);

  // Windows alternate on, off, on, off, on
  const int windows = 5;
  for (int w = 0; w < windows; ++w) scenario.queue_window(kWindowBeats + 512 * w);
  for (int w = 1; w < windows; ++w) {
    run_until_accepted(scenario, scenario.marker_beats()[w - 1] + 1200);
    Setup next = setup;
    next.enable = (w % 2) == 0;
    scenario.program(next);

    // A commit that would meet a weight update whose start is left open waits
    // until a trial commit on the model meets no such case
    uint64_t held = 0;
    while (bench.commit_meets_open_case()) {
      if (held >= kCommitHoldLimit) {
        bench.fail("commit of window " + std::to_string(w) + " still meets an open case after " +
                   std::to_string(held) + " cycles");
      }
      bench.run(kCommitHoldStep);
      held += kCommitHoldStep;
    }
    if (held > 0) {
      bench.note("commit " + std::to_string(w) + " held " + std::to_string(held) + " cycles");
    }
    scenario.commit();
  }
  scenario.run_windows();
  scenario.finish();

  // A disabled window is the input except where neighbouring pulses reach in
  const int lanes = bench.config().lanes;
  const std::vector<uint64_t>& words = bench.output_words();
  int compared = 0;
  for (int w = 1; w < windows; w += 2) {
    const uint64_t begin = scenario.marker_beats()[w] * lanes + 127;
    const uint64_t end = scenario.marker_beats()[w + 1] * lanes - 127;
    for (uint64_t n = begin; n < end; ++n) {
      const uint32_t out = static_cast<uint32_t>(words[n / lanes] >> (32 * (n % lanes)));
      const kcf::Sample in{scenario.source().i()[n], scenario.source().q()[n]};
      if (out != kcf::pack_sample(in)) {
        bench.fail("disabled window " + std::to_string(w) + " changed sample " +
                   std::to_string(n));
      }
      ++compared;
    }
  }
  bench.note(std::to_string(compared) + " samples of disabled windows passed unchanged");
  for (const kcf::WindowRecord& record : bench.model().windows()) {
    if (!record.enable &&
        (record.accepted.empty() ? 0u : record.accepted[0]) != 0) {
      bench.fail("model counted peaks in a disabled window");
    }
  }
}

// =============================================================================
// swap_in_flight
// =============================================================================

// Replays the test's programming into a bare model to place the strobe
std::vector<kcf::StartEvent> replay_swap(Scenario& scenario, const Setup& swapped,
                                         uint64_t swap_beat, uint64_t strobe) {
  const kcf::Config& config = scenario.bench().config();
  kcf::Model model(config);
  uint64_t cycle = 10;
  model.reset(cycle);
  cycle += 3;
  auto apply = [&](const std::vector<RegisterWrite>& writes) {
    for (const RegisterWrite& write : writes) {
      model.apb_write(write.first, write.second, 0xF, cycle);
      cycle += 2;
    }
  };
  apply(scenario.prototype_writes());
  apply(scenario.table_writes(scenario.setup()));
  model.apb_write(reg::kCtrl, reg::kCommit, 0xF, cycle);
  cycle += 20000;
  model.advance(cycle);

  const uint64_t end = strobe + kWindowBeats + config.latency;
  kcf::OutputBeat discard;
  for (uint64_t beat = 0; beat < end; ++beat) {
    if (beat == swap_beat) {
      apply(scenario.table_writes(swapped));
      model.apb_write(reg::kCtrl, reg::kCommit, 0xF, cycle);
    }
    model.push_beat(scenario.beat_word(beat), beat == 0 || beat == strobe, cycle);
    ++cycle;
    while (model.pop_output(discard)) {
    }
  }
  return model.starts();
}

bool last_iteration_start(const std::vector<kcf::StartEvent>& starts, int iteration,
                          int64_t first_beat, int64_t last_beat, int64_t* beat) {
  for (const kcf::StartEvent& start : starts) {
    if (start.iteration == iteration && start.beat >= first_beat &&
        start.beat <= last_beat) {
      *beat = start.beat;
      return true;
    }
  }
  return false;
}

// Spans of the stream searched for a strobe placement, in beats, and carrier
// sets drawn before the search gives up
constexpr int64_t kSwapSearchBeats = 4000;
constexpr int kSwapSearchSpans = 4;
constexpr int kSwapSetups = 4;

// Strobe placed just after a last-iteration peak of a reference run, and kept
// where the peak survives the move of the strobe. The search moves on to later
// spans of the stream when a span gives no placement. Returns zero when no
// span gives one.
uint64_t place_strobe(Scenario& scenario, const Setup& swapped, uint64_t swap_beat,
                      int64_t* peak_beat, int* tries) {
  const int last = scenario.bench().config().iterations - 1;
  for (int span = 0; span < kSwapSearchSpans; ++span) {
    const int64_t search_first = kWindowBeats + kSwapSearchBeats * span + 40;
    const int64_t search_last = kWindowBeats + kSwapSearchBeats * (span + 1);
    const std::vector<kcf::StartEvent> reference =
        replay_swap(scenario, swapped, swap_beat, search_last + 2000);
    int span_tries = 0;
    for (const kcf::StartEvent& start : reference) {
      if (start.iteration != last || start.beat < search_first ||
          start.beat > search_last || span_tries >= 30) {
        continue;
      }
      ++span_tries;
      ++*tries;
      const uint64_t candidate = static_cast<uint64_t>(start.beat) + 1;
      const std::vector<kcf::StartEvent> moved =
          replay_swap(scenario, swapped, swap_beat, candidate);
      if (last_iteration_start(moved, last, start.beat - 1, start.beat, peak_beat)) {
        if (span > 0) {
          scenario.bench().note("strobe found in search span " + std::to_string(span + 1));
        }
        return candidate;
      }
    }
  }
  return 0;
}

void test_swap_in_flight(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int last = config.iterations - 1;
  const uint64_t swap_beat = 1500;

  // Carriers are drawn again when their peaks give no strobe placement,
  // because some sets leave too few peaks to the last iteration
  std::unique_ptr<Scenario> drawn;
  Setup swapped;
  uint64_t strobe = 0;
  int64_t peak_beat = -1;
  int tries = 0;
  int setups = 0;
  while (strobe == 0 && setups < kSwapSetups) {
    Setup setup;
    setup.carriers = random_carriers(bench, std::min(3, config.carriers));
    setup.threshold_db = 5.5;
    setup.guard = 6;
    drawn = std::make_unique<Scenario>(context, setup);
    swapped = setup;
    swapped.carriers[0].offset_hz = -swapped.carriers[0].offset_hz * 0.5;
    swapped.carriers[0].budget *= 1.5;
    strobe = place_strobe(*drawn, swapped, swap_beat, &peak_beat, &tries);
    ++setups;
  }
  require(bench, strobe != 0, "no strobe placement after " + std::to_string(tries) +
                                  " tries on " + std::to_string(setups) + " carrier sets");
  if (setups > 1) bench.note("carrier set " + std::to_string(setups) + " placed the strobe");
  bench.note("strobe at beat " + std::to_string(strobe) +
             ", last-iteration peak at beat " + std::to_string(peak_beat));
  Scenario& scenario = *drawn;

  // The run itself, under gaps and with a long stall after the strobe
  scenario.configure();
  Traffic traffic;
  traffic.gap = 0.15;
  traffic.stall = 0.01;
  traffic.stall_max = 40;
  bench.set_traffic(traffic);
  scenario.queue_window(strobe);
  scenario.queue_window(kWindowBeats);
  scenario.queue_window(kWindowBeats);
  run_until_accepted(scenario, swap_beat);
  scenario.program(swapped);
  scenario.commit();
  run_until_accepted(scenario, strobe + 40);
  bench.hold_output(3 * config.pulse_beats + 300);
  scenario.run_windows();
  scenario.finish();
  bench.check_pulse_center();

  int64_t seen = -1;
  require(bench, last_iteration_start(bench.model().starts(), last, peak_beat, peak_beat, &seen),
          "last-iteration peak before the strobe");
  const std::vector<kcf::WindowRecord>& windows = bench.model().windows();
  require(bench, windows.size() >= 3 && windows[1].bank_valid && windows[2].bank_valid &&
                     windows[1].bank != windows[2].bank,
          "swap between the two windows");

  // Both windows around the swap are measured with the bands of their own
  // tables, and CAR_EVM after each update is checked by the reads of the run
  for (uint64_t w : {1u, 2u}) {
    bool started = false;
    for (const kcf::UpdateRecord& update : bench.model().updates()) {
      if (update.commit || update.measured_window != w || !update.started) continue;
      started = true;
      for (int k = 0; k < static_cast<int>(swapped.carriers.size()); ++k) {
        require(bench, update.measured[k], "carrier " + std::to_string(k) +
                                               " measured in window " + std::to_string(w));
      }
    }
    require(bench, started, "update of window " + std::to_string(w));
  }
}

// =============================================================================
// regs
// =============================================================================

struct ResetValue {
  uint32_t addr;
  uint32_t value;
};

void check_reset_values(Bench& bench) {
  const kcf::Config& config = bench.config();
  const uint32_t build = config.lanes | (config.iterations << reg::kBuildIterationsShift) |
                         (config.generators << reg::kBuildGeneratorsShift) |
                         (config.carriers << reg::kBuildCarriersShift) |
                         (config.slots << reg::kBuildSlotsShift);
  std::vector<ResetValue> values = {
      {reg::kId, reg::kIdValue},                   {reg::kBuild, build},
      {reg::kLatency, static_cast<uint32_t>(config.latency)},
      {reg::kCtrl, 0},                             {reg::kStatus, 0},
      {reg::kFlags, 0},                            {reg::kDpEnable, 0},
      {reg::kDpThreshold, reg::kThresholdReset},   {reg::kDpGuard, reg::kGuardReset},
      {reg::kActEnable, 0},                        {reg::kActThreshold, reg::kThresholdReset},
      {reg::kActGuard, reg::kGuardReset},          {reg::kFairStep, reg::kFairStepReset},
      {reg::kFairFloor, reg::kFairFloorReset},     {reg::kFairCeiling, reg::kFairCeilingReset},
      {reg::kProtoAddr, 0},                        {reg::kPulseCenter, 0},
      {reg::kWindowCount, 0},                      {reg::kResidualLast, 0},
      {reg::kResidualTotal, 0}};
  for (int k = 0; k < config.carriers; ++k) {
    values.push_back({reg::car_offset(k), 0});
    values.push_back({reg::car_config(k), 0});
    values.push_back({reg::car_budget(k), reg::kBudgetReset});
    values.push_back({reg::act_offset(k), 0});
    values.push_back({reg::act_config(k), 0});
    values.push_back({reg::act_budget(k), reg::kBudgetReset});
    values.push_back({reg::car_power(k), 0});
    values.push_back({reg::car_evm(k), 0});
    values.push_back({reg::car_weight(k), 0});
    values.push_back({reg::car_logw(k), 0});
  }
  for (int s = 0; s < config.slots; ++s) {
    values.push_back({reg::slot_energy(s), 0});
    values.push_back({reg::slot_width(s), 0});
  }
  for (int i = 0; i < config.iterations; ++i) {
    for (uint32_t addr : {reg::accepted_last(i), reg::merged_last(i), reg::dropped_last(i),
                          reg::accepted_total(i), reg::merged_total(i),
                          reg::dropped_total(i)}) {
      values.push_back({addr, 0});
    }
  }
  for (const ResetValue& value : values) {
    bool error = false;
    const uint32_t data = bench.read(value.addr, &error);
    if (error || data != value.value) {
      bench.fail("reset value of " + hex(value.addr, 3) + " is " + hex(data) +
                 ", expected " + hex(value.value));
    }
  }
  bench.note(std::to_string(values.size()) + " reset values checked");
}

void expect_error(Bench& bench, bool error, const std::string& what) {
  if (!error) bench.fail(what + " did not return pslverr");
}

void test_regs(TestContext& context) {
  Bench& bench = context.bench;
  const kcf::Config& config = bench.config();
  std::mt19937_64& rng = bench.rng();

  // Access in the first cycle after reset ends
  bench.reset();
  bench.start_read(reg::kId);
  bench.finish_apb();
  check_reset_values(bench);

  // Unmapped addresses, read as zero with an error and written with no effect
  std::vector<uint32_t> unmapped = {0x00C, 0x01C, 0x02C, 0x03C, 0x04C, 0x058,
                                    0x05C, 0x068, 0x0FC, 0x10C, 0x20C, 0x344 + 4 * 15,
                                    0x410 + 16 * 7, 0x50C, 0x51C, 0x588, 0x600,
                                    0x7F0, 0xFFC, 0x002, 0x101};
  unmapped.push_back(reg::car_offset(config.carriers));
  unmapped.push_back(reg::act_config(config.carriers));
  unmapped.push_back(reg::car_logw(config.carriers));
  unmapped.push_back(reg::accepted_last(config.iterations));
  unmapped.push_back(reg::dropped_total(config.iterations));
  if (config.slots < 16) {
    unmapped.push_back(reg::slot_energy(config.slots));
    unmapped.push_back(reg::slot_width(config.slots));
  }
  for (uint32_t addr : unmapped) {
    bool error = false;
    const uint32_t data = bench.read(addr, &error);
    expect_error(bench, error, "read of unmapped " + hex(addr, 3));
    if (data != 0) bench.fail("read of unmapped " + hex(addr, 3) + " not zero");
    expect_error(bench, bench.write(addr, 0xFFFFFFFF), "write to unmapped " + hex(addr, 3));
  }

  // Read-only registers
  const uint32_t read_only[] = {reg::kId, reg::kBuild, reg::kLatency, reg::kStatus,
                                reg::kActEnable, reg::kActThreshold, reg::kActGuard,
                                reg::kPulseCenter, reg::kWindowCount, reg::act_offset(0),
                                reg::act_config(0), reg::act_budget(0), reg::car_power(0),
                                reg::car_evm(0), reg::car_weight(0), reg::car_logw(0),
                                reg::accepted_last(0), reg::dropped_total(0),
                                reg::kResidualLast, reg::kResidualTotal};
  for (uint32_t addr : read_only) {
    expect_error(bench, bench.write(addr, 0x5A5A5A5A), "write to read-only " + hex(addr, 3));
  }

  // Partial strobes
  for (uint32_t strobe : {0x0u, 0x1u, 0x7u, 0xEu, 0x8u}) {
    expect_error(bench, bench.write(reg::kFairStep, 0x1234, strobe), "partial strobe write");
    expect_error(bench, bench.write(reg::kDpThreshold, 0x1234, strobe), "partial strobe write");
  }
  check_reset_values(bench);

  // Read and write registers, reserved bits zero
  std::uniform_int_distribution<uint32_t> any;
  for (uint32_t addr : {reg::kFairStep, reg::kFairFloor, reg::kFairCeiling, reg::kProtoAddr}) {
    for (int n = 0; n < 4; ++n) {
      bench.write(addr, n == 0 ? 0xFFFFFFFF : any(rng));
      bench.read(addr);
    }
  }
  for (int s = 0; s < config.slots; ++s) {
    bench.write(reg::slot_energy(s), any(rng));
    bench.read(reg::slot_energy(s));
    bench.write(reg::slot_width(s), s == 0 ? 0xFFFFFFFF : any(rng));
    bench.read(reg::slot_width(s));
  }

  // Cancellation levels, refused above 1.0, and their active copies read-only
  for (int i = 0; i <= config.iterations && i < 4; ++i) {
    for (uint32_t value : {0x8001u, 0xFFFFu, 0x0u, 0x8000u, any(rng) & 0x7FFFu}) {
      bench.write(reg::dp_level(i), value);
      bench.read(reg::dp_level(i));
    }
    bench.read(reg::act_level(i));
    bench.write(reg::act_level(i), 0x4000);
  }

  // Guard range
  for (uint32_t guard : {0u, 3u, 65u, 100u, 127u}) {
    expect_error(bench, bench.write(reg::kDpGuard, guard), "guard " + std::to_string(guard));
  }
  for (uint32_t guard : {0x183u, 0xFF00u}) {
    expect_error(bench, bench.write(reg::kDpGuard, guard), "guard " + hex(guard));
  }
  for (uint32_t guard : {4u, 64u, 33u, 0xFFFFFF84u}) {
    bench.write(reg::kDpGuard, guard);
    bench.read(reg::kDpGuard);
  }

  // Carrier slot range
  if (config.slots < 16) {
    const uint32_t beyond =
        reg::kConfigEnable | (static_cast<uint32_t>(config.slots) << reg::kSlotShift);
    expect_error(bench, bench.write(reg::car_config(1), beyond), "slot beyond the build");
    bench.read(reg::car_config(1));
  }
  bench.write(reg::car_config(1), 0xFFFFF0FEu);
  bench.read(reg::car_config(1));
  bench.write(reg::car_config(1), 0);

  // Prototype memory increment, wrap and read back
  Setup setup;
  setup.carriers = {one_carrier(bench, 40, 60e6)};
  Scenario scenario(context, setup);
  bench.write(reg::kProtoAddr, (1u << reg::kSlotShift) | 120);
  for (int n = 0; n < 10; ++n) bench.write(reg::kProtoData, any(rng));
  bench.read(reg::kProtoAddr);
  bench.write(reg::kProtoAddr, (1u << reg::kSlotShift) | 120);
  for (int n = 0; n < 10; ++n) bench.read(reg::kProtoData);
  bench.read(reg::kProtoAddr);
  if (config.slots < 16) {
    bench.write(reg::kProtoAddr, static_cast<uint32_t>(config.slots) << reg::kSlotShift);
    bool error = false;
    bench.read(reg::kProtoData, &error);
    expect_error(bench, error, "read of a slot beyond the build");
    expect_error(bench, bench.write(reg::kProtoData, 1), "write to a slot beyond the build");
    bench.read(reg::kProtoAddr);
    bench.read(reg::kFlags);
    bench.write(reg::kFlags, reg::kFlagRefused);
  }

  // Slot in use by the shadow table
  scenario.load_prototypes();
  scenario.program(setup);
  const int slot = scenario.slot_of(40);
  bench.write(reg::kProtoAddr, static_cast<uint32_t>(slot) << reg::kSlotShift);
  expect_error(bench, bench.write(reg::kProtoData, 0x11112222), "write to a slot in use");
  expect_error(bench, bench.write(reg::slot_energy(slot), 77), "energy write to a slot in use");
  expect_error(bench, bench.write(reg::slot_width(slot), 77), "width write to a slot in use");
  bench.read(reg::slot_width(slot));
  bench.read(reg::kProtoData);
  bench.read(reg::kFlags);
  bench.write(reg::kFlags, 0);
  bench.read(reg::kFlags);
  bench.write(reg::kFlags, reg::kFlagRefused);
  bench.read(reg::kFlags);

  // Commit, shadow writes while pending, and the flags it leaves
  bench.write(reg::kCtrl, 0);
  bench.read(reg::kCtrl);
  scenario.commit();
  bench.read(reg::kCtrl);
  bench.read(reg::kStatus);
  expect_error(bench, bench.write(reg::kDpThreshold, 0x4000), "shadow write while pending");
  expect_error(bench, bench.write(reg::car_budget(0), 0x2000), "shadow write while pending");
  bench.write(reg::kFairStep, 0x1000);

  // Build timing, cycle by cycle from the commit
  for (int n = 0; n < 500; ++n) {
    bench.read(reg::kStatus);
    bench.read(reg::car_weight(0));
  }
  bench.run(1);
  int polls = 0;
  while ((bench.read(reg::kStatus) & reg::kPulseReady) == 0) {
    if (++polls > 2000) bench.fail("pulse not ready");
  }
  bench.read(reg::kPulseCenter);
  bench.check_pulse_center();

  // Commit taken at the first window start, slot protected by the table in force
  scenario.queue_window(kWindowBeats);
  bench.run(200);
  for (int k = 0; k < config.carriers; ++k) bench.read(reg::act_config(k));
  bench.read(reg::kActThreshold);
  bench.read(reg::kCtrl);
  bench.read(reg::kStatus);
  Setup empty = setup;
  empty.carriers.clear();
  scenario.program(empty);
  bench.write(reg::kProtoAddr, static_cast<uint32_t>(slot) << reg::kSlotShift);
  expect_error(bench, bench.write(reg::kProtoData, 0x3333), "write to a slot in force");
  bench.read(reg::kFlags);

  // Commit with no enabled carrier, taking effect at a window start
  scenario.commit();
  bench.read(reg::kCtrl);
  bench.read(reg::kStatus);
  bench.run(100);
  bench.read(reg::kStatus);

  // Marker inside the minimum window
  scenario.queue_beats(3000);
  scenario.queue_window(100);
  scenario.queue_window(100);
  scenario.queue_beats(kWindowBeats);
  scenario.queue_window(kWindowBeats);
  scenario.run_windows();
  bench.read(reg::kFlags);
  bench.read(reg::kCtrl);
  bench.read(reg::kStatus);
  for (int k = 0; k < config.carriers; ++k) bench.read(reg::act_config(k));
  bench.write(reg::kFlags, reg::kFlagShort);
  bench.read(reg::kFlags);

  // Power beat beyond the build's carriers
  if (config.carriers < 8) {
    bench.send_power(config.carriers, 1234, true);
    bench.run(10);
    bench.read(reg::kFlags);
  }
  bench.send_power(0, 0xDEADBEEF, true);
  bench.run(10);
  bench.read(reg::car_power(0));

  // Statistics clear
  scenario.finish();
  bench.read(reg::kWindowCount);
  bench.write(reg::kCtrl, reg::kStatsClear);
  scenario.read_statistics();

  // Reset in the middle, then a write in the first cycle after
  scenario.queue_window(kWindowBeats);
  run_until_accepted(scenario, bench.accepted() + 3000);
  bench.reset(2);
  bench.start_write(reg::kFairStep, 0x0777);
  bench.finish_apb();
  if (bench.read(reg::kFairStep) != 0x0777) bench.fail("first write after reset lost");
  bench.write(reg::kFairStep, 0x2000);
  check_reset_values(bench);
}

// =============================================================================
// recommit
// =============================================================================

// A second commit while the first one's pulse waits for a window start
void test_recommit(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  Setup setup;
  setup.carriers = {one_carrier(bench, 80, -100e6), one_carrier(bench, 40, 150e6)};
  Scenario scenario(context, setup);
  scenario.configure();
  scenario.queue_window(kWindowBeats);
  run_until_accepted(scenario, 1000);

  // New threshold, committed and complete, then committed again
  Setup changed = setup;
  changed.threshold_db = setup.threshold_db - 1.0;
  scenario.program(changed);
  scenario.commit();
  scenario.wait_pulse_ready();
  scenario.commit();
  bench.run(300);
  bench.read(reg::kStatus);
  bench.read(reg::kCtrl);

  // Later windows take the rebuilt pulse
  scenario.queue_window(kWindowBeats);
  scenario.queue_window(kWindowBeats);
  scenario.run_windows();
  scenario.finish();
  bench.read(reg::kFlags);
}

// =============================================================================
// papr
// =============================================================================

// Three carriers spread over 530 MHz with guard 32 in the large build, and one
// 100 MHz carrier with guard 24 in the small one, keep the generators ahead of
// the peaks. Over eight OFDM seeds the model dropped no peak in either build,
// so fewer than 0.2 drops are expected in a run, and the test requires none.
void test_papr(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const bool large = bench.config().lanes == 2;
  Setup setup;
  if (large) {
    setup.carriers = {carrier_at(100, -200e6), carrier_at(100, 0.0), carrier_at(60, 250e6)};
  } else {
    setup.carriers = {carrier_at(100, 0.0)};
  }
  setup.rms_dbfs = -13.0;
  setup.threshold_db = 7.0;
  setup.guard = large ? 32 : 24;
  const int windows = large ? 9 : 17;
  if (context.estimate_seeds > 0) {
    estimate_papr(context, setup, windows - 1);
    return;
  }
  Scenario scenario(context, setup);
  scenario.configure();

  // At least 2.5e5 samples measured after the first window
  const int symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
  for (int w = 0; w < windows; ++w) scenario.queue_window(symbol_beats);
  scenario.run_windows();
  scenario.finish();

  int dropped = 0;
  for (int i = 0; i < bench.config().iterations; ++i) {
    dropped += count_outcome(bench, i, kcf::PeakOutcome::Dropped);
  }
  const std::vector<Complex> output = bench.output_signal();
  const size_t first = static_cast<size_t>(symbol_beats) * bench.config().lanes;
  const size_t last = static_cast<size_t>(windows) * symbol_beats * bench.config().lanes;
  const std::vector<Complex> measured(output.begin() + first, output.begin() + last);
  const double papr = measure_papr_db(measured, 1e-4);
  char text[120];
  std::snprintf(text, sizeof text,
                "PAPR %.2f dB at 1e-4 over %zu samples, threshold %.1f dB, %d drops",
                papr, measured.size(), setup.threshold_db, dropped);
  bench.note(text);
  if (dropped > 0) {
    bench.miss(target::kDrops,
               std::to_string(dropped) + (dropped == 1 ? " peak" : " peaks") + " dropped");
  }
  if (std::fabs(papr - setup.threshold_db) > 0.3) {
    std::snprintf(text, sizeof text, "PAPR %.2f dB, not within 0.3 dB of the threshold", papr);
    bench.miss(target::kPaprBound, text);
  }
}

// =============================================================================
// fairness
// =============================================================================

struct EvmSet {
  std::vector<double> measured;  // EVM^2 per carrier
  double ratio;                  // largest over smallest EVM / budget
};

EvmSet measure_windows(Scenario& scenario, int first, int last) {
  Bench& bench = scenario.bench();
  const std::vector<Complex> output = bench.output_signal();
  EvmSet set;
  double low = 1e30;
  double high = 0.0;
  for (int k = 0; k < scenario.source().carriers(); ++k) {
    const double evm2 = measure_evm2(scenario.source(), k, output, first, last);
    const double scaled = std::sqrt(evm2) / scenario.setup().carriers[k].budget;
    set.measured.push_back(evm2);
    low = std::min(low, scaled);
    high = std::max(high, scaled);
  }
  set.ratio = high / low;
  return set;
}

// Four carriers over 10 dB of power and 2:1 of budget, one window per symbol
void test_fairness(TestContext& context) {
  if (context.estimate_seeds > 0) {
    estimate_fairness(context);
    return;
  }
  Bench& bench = context.bench;
  const int carriers = std::min(4, bench.config().carriers);
  Setup setup;
  const double offsets[] = {-300e6, -120e6, 60e6, 260e6};
  const double powers[] = {0.0, -3.0, -6.5, -10.0};
  const double budgets[] = {0.06, 0.04, 0.08, 0.05};
  const int widths[] = {100, 60, 80, 40};
  for (int k = 0; k < carriers; ++k) {
    CarrierSpec carrier = one_carrier(bench, widths[k], offsets[k]);
    carrier.power_db = powers[k];
    carrier.budget = budgets[k];
    setup.carriers.push_back(carrier);
  }
  setup.rms_dbfs = -13.0;
  setup.threshold_db = 6.0;
  const int settle = 16;
  const int before_swap = settle + 4;
  const int after_swap = 4;
  bench.reset();
  Scenario scenario(context, setup);
  scenario.configure();

  const int symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
  for (int w = 0; w < before_swap + after_swap; ++w) scenario.queue_window(symbol_beats);

  // Estimates per window, read once each window's update is published
  std::vector<std::vector<int16_t>> estimates;
  for (int w = 1; w < before_swap + after_swap; ++w) {
    run_until_accepted(scenario, scenario.marker_beats()[w] + bench.latency() + 4000);
    if (w == before_swap - 1) {
      scenario.program(setup);
      scenario.commit();
    }
    std::vector<int16_t> row;
    for (int k = 0; k < carriers; ++k) {
      row.push_back(static_cast<int16_t>(bench.read(reg::car_evm(k))));
    }
    estimates.push_back(row);
    bench.check_pulse_center();
  }
  scenario.run_windows();
  scenario.finish();

  // Ratio after settling, and in the windows after the swap
  const EvmSet settled = measure_windows(scenario, settle, before_swap);
  const EvmSet swapped = measure_windows(scenario, before_swap, before_swap + after_swap);
  char text[160];
  for (int k = 0; k < carriers; ++k) {
    std::snprintf(text, sizeof text, "carrier %d: EVM %.2f %% (budget %.1f %%)", k,
                  100.0 * std::sqrt(settled.measured[k]), 100.0 * budgets[k]);
    bench.note(text);
  }
  std::snprintf(text, sizeof text, "EVM/budget spread %.3f settled, %.3f after the swap",
                settled.ratio, swapped.ratio);
  bench.note(text);

  // Hardware estimate of window w against the harness measurement
  double worst = 0.0;
  for (int w = 2; w + 1 < before_swap + after_swap; ++w) {
    const EvmSet window = measure_windows(scenario, w, w + 1);
    for (int k = 0; k < carriers; ++k) {
      const double estimate_db = 10.0 * std::log10(2.0) * estimates[w][k] / 256.0;
      worst = std::max(worst, std::fabs(estimate_db - to_db(window.measured[k])));
    }
  }
  std::snprintf(text, sizeof text, "largest EVM estimate error %.2f dB", worst);
  bench.note(text);

  if (settled.ratio > 1.15) {
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f after 16 windows, above 1.15",
                  settled.ratio);
    bench.miss(target::kEvmSpread, text);
  }
  if (swapped.ratio > 1.15) {
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f after the swap, above 1.15",
                  swapped.ratio);
    bench.miss(target::kEvmSpread, text);
  }
  if (worst > 0.5) {
    std::snprintf(text, sizeof text,
                  "EVM estimate %.2f dB from the measurement, more than 0.5 dB", worst);
    bench.miss(target::kEvmEstimate, text);
  }
}

// =============================================================================
// Test list
// =============================================================================

}  // namespace

const std::vector<TestCase>& test_list() {
  static const std::vector<TestCase> tests = {
      {"smoke", 101, test_smoke},
      {"random", 202, test_random},
      {"full_scale", 303, test_full_scale},
      {"burst", 404, test_burst},
      {"reset_mid", 505, test_reset_mid},
      {"latency", 606, test_latency},
      {"window_enable", 707, test_window_enable},
      {"swap_in_flight", 808, test_swap_in_flight},
      {"regs", 909, test_regs},
      {"recommit", 919, test_recommit},
      {"papr", 1010, test_papr},
      {"fairness", 1111, test_fairness},
      {"papr_full", 1212, test_papr_full},
      {"accuracy", 1313, test_accuracy},
      {"burst_all", 1414, test_burst_all},
      {"straddle", 1515, test_straddle},
      {"reuse_stall", 1616, test_reuse_stall},
      {"proto_reads", 1717, test_proto_reads},
      {"latency_all", 1818, test_latency_all},
      {"empty_commit", 1919, test_empty_commit},
      {"stats_windows", 2020, test_stats_windows},
      {"edge_cycles", 2121, test_edge_cycles},
      {"fair_backpressure", 2222, test_fair_backpressure},
      {"fair_swap", 2323, test_fair_swap},
      {"fair_corners", 2424, test_fair_corners},
      {"fair_drift", 2525, test_fair_drift},
      {"fair_mean", 2535, test_fair_mean},
      {"proto_release", 2626, test_proto_release},
      {"fair_estimate", 2727, test_fair_estimate},
      {"papr_mixed", 2727, test_papr_mixed},
      {"papr_edges", 2828, test_papr_edges},
      {"swap_near_pass", 2929, test_swap_near_pass},
  };
  return tests;
}

}  // namespace kcf_tb
