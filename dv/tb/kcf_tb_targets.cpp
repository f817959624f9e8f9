// =============================================================================
// kcf_tb_targets.cpp
// PAPR and accuracy targets on band-filling carriers
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "kcf_tb_study.h"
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

enum class PaprSet { Full, Mixed, Edges };

// The outer channels end within 2.4 MHz of 0.45 Fs in every set. Every set
// uses guard 40 in the large build and 64 in the small one, the guards that
// the generators of the full set need, and the expected drops are the mean of
// the model alone over sixteen OFDM seeds (+estimate=16 +seed=9000).
PaprPlan papr_plan(Bench& bench, PaprSet set = PaprSet::Full) {
  PaprPlan plan;
  const bool large = bench.config().lanes == 2;
  plan.guard = large ? 40 : 64;
  plan.measured_windows = large ? 8 : 16;
  switch (set) {
    case PaprSet::Full:
      if (large) {
        for (double center : {-392e6, -280e6, -168e6, -56e6, 56e6, 168e6, 280e6, 392e6}) {
          plan.carriers.push_back(carrier_at(100, center));
        }
        plan.expected_drops = 0.0;
        plan.description = "eight 100 MHz carriers 112 MHz apart, -441 to 441 MHz";
      } else {
        for (double center : {-172e6, -57.3e6, 57.3e6, 172e6}) {
          plan.carriers.push_back(carrier_at(100, center));
        }
        plan.expected_drops = 0.19;
        plan.description = "four 100 MHz carriers 114.7 MHz apart, -221 to 221 MHz";
      }
      break;
    case PaprSet::Mixed:
      if (large) {
        const int widths[8] = {100, 40, 100, 20, 60, 100, 80, 100};
        const double centers[8] = {-390e6, -280e6, -170e6, -70e6, 10e6, 130e6, 260e6, 390e6};
        for (int k = 0; k < 8; ++k) plan.carriers.push_back(carrier_at(widths[k], centers[k]));
        plan.expected_drops = 0.0;
        plan.description =
            "eight channels of 20 to 100 MHz 40 MHz apart, edges at -440 and 440 MHz";
      } else {
        const int widths[4] = {20, 100, 60, 100};
        const double centers[4] = {-209e6, -96.3e6, 36.3e6, 169e6};
        for (int k = 0; k < 4; ++k) plan.carriers.push_back(carrier_at(widths[k], centers[k]));
        plan.expected_drops = 0.19;
        plan.description =
            "four channels of 20 to 100 MHz 52.7 MHz apart, edges at -219 and 219 MHz";
      }
      break;
    case PaprSet::Edges:
      if (large) {
        plan.carriers = {carrier_at(100, -390e6), carrier_at(100, 390e6)};
        plan.expected_drops = 0.0;
        plan.description = "two 100 MHz channels with edges at -440 and 440 MHz";
      } else {
        plan.carriers = {carrier_at(100, -169e6), carrier_at(100, 169e6)};
        plan.expected_drops = 0.06;
        plan.description = "two 100 MHz channels with edges at -219 and 219 MHz";
      }
      break;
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

// Secondary starts, secondary merges and primary merges, for the cover points
std::string secondary_counts(const std::vector<kcf::PeakEvent>& peaks) {
  int started = 0;
  int merged = 0;
  int primary_merged = 0;
  for (const kcf::PeakEvent& peak : peaks) {
    const bool merge = peak.outcome == kcf::PeakOutcome::Merged;
    started += peak.secondary && peak.outcome == kcf::PeakOutcome::Started;
    merged += peak.secondary && merge && peak.iteration > 0;
    primary_merged += !peak.secondary && merge;
  }
  return std::to_string(started) + " secondary started, " + std::to_string(merged) +
         " merged in later iterations, " + std::to_string(primary_merged) + " primary merged";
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
// Residual study
// =============================================================================

StudyRecord study_record(Scenario& scenario, Replay& replay, size_t first, size_t end) {
  StudyRecord record;
  const OfdmSource& source = scenario.source();
  for (size_t n = 0; n < source.length(); ++n) {
    record.input.emplace_back(source.i()[n] / 32768.0, source.q()[n] / 32768.0);
  }
  record.first = first;
  record.end = end;
  for (const kcf::BuildRecord& build : replay.model().builds()) {
    if (build.abandoned) continue;
    for (int u = -255; u <= 254; ++u) {
      const int phase = u & 1;
      const kcf::Sample tap = build.pulse.taps[phase][(u + 254 + phase) / 2];
      record.pulse.emplace_back(tap.i / 16384.0, tap.q / 16384.0);
    }
    break;
  }
  return record;
}

void report_study(Bench& bench, StudyInput& study) {
  char text[240];
  std::vector<double>& error = study.height_error_db;
  std::sort(error.begin(), error.end());
  if (!error.empty()) {
    auto at = [&](double q) { return error[static_cast<size_t>(q * (error.size() - 1))]; };
    double mean = 0.0;
    for (double value : error) mean += value;
    mean /= error.size();
    std::snprintf(text, sizeof text,
                  "height estimate over the 4x peak, %zu started peaks: mean %.3f dB, "
                  "1%% %.3f, 10%% %.3f, 50%% %.3f, 90%% %.3f, 99%% %.3f dB",
                  error.size(), mean, at(0.01), at(0.1), at(0.5), at(0.9), at(0.99));
    bench.note(text);
  }
  for (const StudyResult& result : study.results) {
    std::snprintf(text, sizeof text,
                  "%-44s PAPR mean %.2f dB, worst %.2f dB, over T+0.3 dB %.2e",
                  result.name.c_str(), result.papr_mean, result.papr_worst,
                  result.over_fraction);
    bench.note(text);
    std::string counts = "    per run by iteration: started/merged/dropped/underrated";
    for (int i = 0; i < study.config.iterations + 1; ++i) {
      std::snprintf(text, sizeof text, " %.0f/%.0f/%.2f/%.0f", result.started[i],
                    result.merged[i], result.dropped[i], result.underrated[i]);
      counts += text;
    }
    bench.note(counts);
    for (const auto& entry : result.split) {
      std::snprintf(text, sizeof text, "    %-36s %.2e of 4x samples", entry.first.c_str(),
                    entry.second / result.measured);
      bench.note(text);
    }
  }
}

}  // namespace

// Model alone over several OFDM seeds, for choosing the plan
void estimate_papr(TestContext& context, const Setup& setup, int measured_windows) {
  Bench& bench = context.bench;
  const int lanes = bench.config().lanes;
  double drop_sum = 0.0;
  double papr_sum = 0.0;
  double worst = 0.0;
  int clean_runs = 0;
  double clean_sum = 0.0;
  double clean_worst = 0.0;
  char text[240];
  StudyInput study;
  study.config = bench.config();
  study.which = context.study;
  study.threshold_db = setup.threshold_db;
  study.guard = setup.guard;
  for (int s = 0; s < context.estimate_seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    Scenario scenario(seeded, setup);
    Replay replay(scenario, true);
    const uint64_t symbol_beats = scenario.source().symbol_length() / lanes;
    std::vector<uint64_t> markers;
    for (int w = 0; w <= measured_windows; ++w) markers.push_back(w * symbol_beats);
    replay.push_until((measured_windows + 1) * symbol_beats, markers);
    replay.flush();

    const std::vector<Complex>& output = replay.output();
    const std::vector<Complex> measured(
        output.begin() + symbol_beats * lanes,
        output.begin() + (measured_windows + 1) * symbol_beats * lanes);
    const double papr = measure_papr_db(measured, kPaprProbability);
    const std::vector<kcf::PeakEvent>& peaks = replay.model().peaks();
    if (!context.study.empty()) {
      study.records.push_back(study_record(scenario, replay, symbol_beats * lanes,
                                           (measured_windows + 1) * symbol_beats * lanes));
    }
    const int drops = total_drops(peaks);
    drop_sum += drops;
    papr_sum += papr;
    worst = std::max(worst, std::fabs(papr - setup.threshold_db));
    if (drops == 0) {
      ++clean_runs;
      clean_sum += papr;
      clean_worst = std::max(clean_worst, papr);
    }
    std::snprintf(text, sizeof text,
                  "seed %llu: PAPR %.2f dB, %.2f dB at the samples, drops %s by iteration, %s",
                  static_cast<unsigned long long>(seeded.seed), papr,
                  measure_sample_papr_db(measured, kPaprProbability),
                  drops_by_iteration(peaks, bench.config().iterations).c_str(),
                  secondary_counts(peaks).c_str());
    bench.note(text);
  }
  std::snprintf(text, sizeof text,
                "mean %.2f drops and %.2f dB PAPR per run, largest distance %.2f dB",
                drop_sum / context.estimate_seeds, papr_sum / context.estimate_seeds, worst);
  bench.note(text);
  std::snprintf(text, sizeof text,
                "%d of %d runs without a drop: PAPR mean %.2f dB, largest %.2f dB", clean_runs,
                context.estimate_seeds, clean_runs ? clean_sum / clean_runs : 0.0, clean_worst);
  bench.note(text);
  if (context.study.empty()) return;

  TestContext first{bench, context.prototype_file, context.seed};
  Scenario scenario(first, setup);
  study.threshold = scenario.threshold_code(setup.threshold_db) / 65536.0;
  study_papr(study);
  report_study(bench, study);
}

// =============================================================================
// papr_full, papr_mixed and papr_edges
// =============================================================================

namespace {

void run_papr_set(TestContext& context, PaprSet set) {
  Bench& bench = context.bench;
  const PaprPlan plan = papr_plan(bench, set);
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
    estimate_papr(context, setup, plan.measured_windows);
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
  if (drops > 0) {
    bench.miss(target::kDrops,
               std::to_string(drops) + (drops == 1 ? " peak" : " peaks") + " dropped");
  }
  if (std::fabs(papr - setup.threshold_db) > kPaprTolerance) {
    std::snprintf(text, sizeof text, "PAPR %.2f dB, not within %.1f dB of the threshold", papr,
                  kPaprTolerance);
    bench.miss(target::kPaprBound, text);
  }
}

}  // namespace

void test_papr_full(TestContext& context) { run_papr_set(context, PaprSet::Full); }

void test_papr_mixed(TestContext& context) { run_papr_set(context, PaprSet::Mixed); }

void test_papr_edges(TestContext& context) { run_papr_set(context, PaprSet::Edges); }

// =============================================================================
// accuracy
// =============================================================================

namespace {

// Model alone: fixed-point output against the double model over N seeds
void estimate_accuracy(TestContext& context, const Setup& setup, int windows) {
  Bench& bench = context.bench;
  const int lanes = bench.config().lanes;
  double worst = 1e9;
  for (int s = 0; s < context.estimate_seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    Scenario scenario(seeded, setup);
    Replay replay(scenario, true, true);
    const uint64_t symbol_beats = scenario.source().symbol_length() / lanes;
    std::vector<uint64_t> markers;
    for (int w = 0; w < windows; ++w) markers.push_back(w * symbol_beats);
    replay.push_until(windows * symbol_beats, markers);
    replay.flush();
    double error = 0.0;
    double power = 0.0;
    for (size_t n = 0; n < replay.output().size(); ++n) {
      error += std::norm(replay.output()[n] - replay.ideal()[n]);
      power += std::norm(replay.ideal()[n]);
    }
    const double below = to_db(power / error);
    worst = std::min(worst, below);
    char text[120];
    std::snprintf(text, sizeof text, "seed %llu: error %.1f dB below signal power",
                  static_cast<unsigned long long>(seeded.seed), below);
    bench.note(text);
  }
  char text[80];
  std::snprintf(text, sizeof text, "smallest margin %.1f dB", worst);
  bench.note(text);
}

}  // namespace

void test_accuracy(TestContext& context) {
  Bench& bench = context.bench;
  const PaprPlan plan = papr_plan(bench);
  Setup setup;
  setup.carriers = plan.carriers;
  setup.rms_dbfs = -14.0;
  setup.threshold_db = 6.0;
  setup.guard = plan.guard;
  if (context.estimate_seeds > 0) {
    estimate_accuracy(context, setup, 4);
    return;
  }
  bench.reset();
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
    std::snprintf(text, sizeof text,
                  "error against the double model %.1f dB below signal power, less than 70 dB",
                  bench.double_error_db());
    bench.miss(target::kDoubleError, text);
  }
}

}  // namespace kcf_tb
