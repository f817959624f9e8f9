// =============================================================================
// kcf_tb_targets.cpp
// PAPR and accuracy targets on band-filling carriers
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr double kPaprProbability = 1e-4;
constexpr double kPaprTolerance = 0.3;
constexpr double kAccuracyLimitDb = 70.0;

// =============================================================================
// Band-filling carrier sets
// =============================================================================

struct PaprPlan {
  std::vector<CarrierSpec> carriers;
  int guard;
  int measured_windows;   // one OFDM symbol each, after one settling window
  double expected_drops;  // model alone, mean over the estimate seeds
  const char* description;
};

// The outer carriers end within 1.3 MHz of 0.45 Fs. The guards were chosen
// with +estimate=16, which runs the model alone on sixteen OFDM seeds of the
// measured length: guard 40 in the large build dropped one peak in sixteen
// runs, and guard 64 in the small build two, so 0.06 and 0.13 drops are
// expected in a run. Smaller guards drop more (guard 32 gives 0.25 and 20
// drops a run), and five or four carriers spread over the band gave no better
// PAPR. The model itself puts the 1e-4 point 0.51 to 0.55 dB (large) and 0.63
// to 0.70 dB (small) above the threshold with these sets, mostly between the
// samples, so this test is a known failure of the target.
PaprPlan papr_plan(Bench& bench) {
  PaprPlan plan;
  if (bench.config().lanes == 2) {
    for (double center : {-392e6, -280e6, -168e6, -56e6, 56e6, 168e6, 280e6, 392e6}) {
      plan.carriers.push_back(carrier_at(100, center));
    }
    plan.guard = 40;
    plan.measured_windows = 8;
    plan.expected_drops = 0.06;
    plan.description = "eight 100 MHz carriers 112 MHz apart, -441 to 441 MHz";
  } else {
    for (double center : {-172e6, -57.3e6, 57.3e6, 172e6}) {
      plan.carriers.push_back(carrier_at(100, center));
    }
    plan.guard = 64;
    plan.measured_windows = 16;
    plan.expected_drops = 0.13;
    plan.description = "four 100 MHz carriers 114.7 MHz apart, -221 to 221 MHz";
  }
  return plan;
}

int total_drops(const std::vector<kcf::PeakEvent>& peaks) {
  int drops = 0;
  for (const kcf::PeakEvent& peak : peaks) {
    if (peak.outcome == kcf::PeakOutcome::Dropped) ++drops;
  }
  return drops;
}

std::string drops_by_iteration(const std::vector<kcf::PeakEvent>& peaks, int iterations) {
  std::vector<int> drops(iterations, 0);
  for (const kcf::PeakEvent& peak : peaks) {
    if (peak.outcome == kcf::PeakOutcome::Dropped) ++drops[peak.iteration];
  }
  std::string text;
  for (int i = 0; i < iterations; ++i) text += (i ? "/" : "") + std::to_string(drops[i]);
  return text;
}

// =============================================================================
// papr_full
// =============================================================================

// Model alone over several OFDM seeds, for choosing the plan
void estimate_papr(TestContext& context, const Setup& setup, const PaprPlan& plan) {
  Bench& bench = context.bench;
  const int lanes = bench.config().lanes;
  double drop_sum = 0.0;
  double papr_sum = 0.0;
  double worst = 0.0;
  for (int s = 0; s < context.estimate_seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    Scenario scenario(seeded, setup);
    Replay replay(scenario, true);
    const uint64_t symbol_beats = scenario.source().symbol_length() / lanes;
    std::vector<uint64_t> markers;
    for (int w = 0; w <= plan.measured_windows; ++w) markers.push_back(w * symbol_beats);
    replay.push_until((plan.measured_windows + 1) * symbol_beats, markers);
    replay.flush();

    const std::vector<Complex>& output = replay.output();
    const std::vector<Complex> measured(
        output.begin() + symbol_beats * lanes,
        output.begin() + (plan.measured_windows + 1) * symbol_beats * lanes);
    const double papr = measure_papr_db(measured, kPaprProbability);
    const std::vector<kcf::PeakEvent>& peaks = replay.model().peaks();
    drop_sum += total_drops(peaks);
    papr_sum += papr;
    worst = std::max(worst, std::fabs(papr - setup.threshold_db));
    char text[160];
    std::snprintf(text, sizeof text,
                  "seed %llu: PAPR %.2f dB, %.2f dB at the samples, drops %s by iteration",
                  static_cast<unsigned long long>(seeded.seed), papr,
                  measure_sample_papr_db(measured, kPaprProbability),
                  drops_by_iteration(peaks, bench.config().iterations).c_str());
    bench.note(text);
  }
  char text[160];
  std::snprintf(text, sizeof text,
                "mean %.2f drops and %.2f dB PAPR per run, largest distance %.2f dB",
                drop_sum / context.estimate_seeds, papr_sum / context.estimate_seeds, worst);
  bench.note(text);
}

}  // namespace

void test_papr_full(TestContext& context) {
  Bench& bench = context.bench;
  const PaprPlan plan = papr_plan(bench);
  Setup setup;
  setup.carriers = plan.carriers;
  setup.rms_dbfs = -13.0;
  setup.threshold_db = 7.0;
  setup.guard = plan.guard;

  char text[200];
  std::snprintf(text, sizeof text, "%s, guard %d, %.2f drops expected in the run",
                plan.description, plan.guard, plan.expected_drops);
  bench.note(text);
  if (context.estimate_seeds > 0) {
    estimate_papr(context, setup, plan);
    return;
  }

  bench.reset();
  Scenario scenario(context, setup);
  scenario.configure();
  const int lanes = bench.config().lanes;
  const uint64_t symbol_beats = scenario.source().symbol_length() / lanes;
  for (int w = 0; w <= plan.measured_windows; ++w) scenario.queue_window(symbol_beats);
  scenario.run_windows();
  scenario.finish();

  const std::vector<Complex> output = bench.output_signal();
  const std::vector<Complex> measured(
      output.begin() + symbol_beats * lanes,
      output.begin() + (plan.measured_windows + 1) * symbol_beats * lanes);
  const double papr = measure_papr_db(measured, kPaprProbability);
  const int drops = total_drops(bench.model().peaks());
  std::snprintf(text, sizeof text,
                "PAPR %.2f dB at 1e-4 over %zu samples (%.2f dB at the samples), threshold "
                "%.1f dB, %d drops",
                papr, measured.size(), measure_sample_papr_db(measured, kPaprProbability),
                setup.threshold_db, drops);
  bench.note(text);
  if (drops > 0) bench.fail("a peak was dropped");
  if (std::fabs(papr - setup.threshold_db) > kPaprTolerance) {
    bench.fail("output PAPR not within 0.3 dB of the threshold");
  }
}

// =============================================================================
// accuracy
// =============================================================================

void test_accuracy(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const PaprPlan plan = papr_plan(bench);
  Setup setup;
  setup.carriers = plan.carriers;
  setup.rms_dbfs = -14.0;
  setup.threshold_db = 6.0;
  setup.guard = plan.guard;
  Scenario scenario(context, setup);
  scenario.configure();

  Traffic traffic;
  traffic.gap = 0.1;
  traffic.stall = 0.005;
  traffic.stall_max = 50;
  bench.set_traffic(traffic);
  const uint64_t symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
  for (int w = 0; w < 4; ++w) scenario.queue_window(symbol_beats);
  scenario.run_windows();
  scenario.finish(false);

  char text[160];
  std::snprintf(text, sizeof text,
                "%s: error %.1f dB below signal power over %llu beats, %llu saturated",
                plan.description, bench.double_error_db(),
                static_cast<unsigned long long>(bench.checked()),
                static_cast<unsigned long long>(bench.saturated()));
  bench.note(text);
  require(bench, bench.saturated() == 0, "no saturation");
  require(bench, count_outcome(bench, bench.config().iterations - 1,
                               kcf::PeakOutcome::Started) > 0,
          "peaks in the last iteration");
  if (bench.double_error_db() < kAccuracyLimitDb) {
    bench.fail("error against the double model less than 70 dB below signal power");
  }
}

}  // namespace kcf_tb
