// =============================================================================
// kcf_tb_estimate.cpp
// EVM estimate against the measured EVM
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <deque>
#include <string>

#include "kcf_tb_study.h"
#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr double   kEstimateLimitDb = 0.5;
constexpr double   kSpreadLimit     = 1.15;
constexpr uint64_t kReadBeats       = 4000;  // after the latency, once the update has shown
constexpr int      kFirstChecked    = 2;     // windows before this one are not checked

// =============================================================================
// Plans
// =============================================================================

struct EstimatePlan {
  const char* name;
  Setup setup;
  int windows = 8;       // one OFDM symbol each
  int swap_window = -1;  // window in which the swapped table is committed
  Setup swapped;
};

EstimatePlan filling_plan(Bench& bench) {
  EstimatePlan plan;
  plan.name = "band-filling";
  if (bench.config().lanes == 2) {
    for (double center : {-392e6, -280e6, -168e6, -56e6, 56e6, 168e6, 280e6, 392e6}) {
      plan.setup.carriers.push_back(carrier_at(100, center));
    }
    plan.setup.guard = 40;
  } else {
    for (double center : {-172e6, -57.3e6, 57.3e6, 172e6}) {
      plan.setup.carriers.push_back(carrier_at(100, center));
    }
    plan.setup.guard = 64;
  }
  plan.setup.rms_dbfs = -13.0;
  plan.setup.threshold_db = 7.0;
  plan.windows = 8;
  return plan;
}

EstimatePlan single_plan(Bench& bench, int bandwidth_mhz) {
  EstimatePlan plan;
  plan.name = bandwidth_mhz == 20 ? "single 20 MHz carrier" : "single 60 MHz carrier";
  plan.setup.carriers.push_back(one_carrier(bench, bandwidth_mhz, 100e6));
  plan.setup.rms_dbfs = -13.0;
  plan.setup.threshold_db = 6.0;
  plan.windows = 6;
  return plan;
}

// Three carriers of one width, power and budget; carrier 2 moves at the swap
EstimatePlan moved_plan(Bench& bench) {
  EstimatePlan plan;
  plan.name = "carrier moved at a swap";
  plan.setup.carriers = {one_carrier(bench, 60, -300e6), one_carrier(bench, 60, 0.0),
                         one_carrier(bench, 60, 200e6)};
  plan.setup.rms_dbfs = -13.0;
  plan.setup.threshold_db = 6.0;
  plan.windows = 10;
  plan.swap_window = 4;
  plan.swapped = plan.setup;
  plan.swapped.carriers[2].offset_hz = one_carrier(bench, 60, 360e6).offset_hz;
  return plan;
}

// Four carriers over 10 dB of power and 2:1 of budget, swapped to the same
// table after 20 windows
EstimatePlan fairness_plan(Bench& bench) {
  EstimatePlan plan;
  plan.name = "fairness";
  const double offsets[] = {-300e6, -120e6, 60e6, 260e6};
  const double powers[] = {0.0, -3.0, -6.5, -10.0};
  const double budgets[] = {0.06, 0.04, 0.08, 0.05};
  const int widths[] = {100, 60, 80, 40};
  for (int k = 0; k < 4; ++k) {
    CarrierSpec carrier = one_carrier(bench, widths[k], offsets[k]);
    carrier.power_db = powers[k];
    carrier.budget = budgets[k];
    plan.setup.carriers.push_back(carrier);
  }
  plan.setup.rms_dbfs = -13.0;
  plan.setup.threshold_db = 6.0;
  plan.windows = 24;
  plan.swap_window = 19;
  plan.swapped = plan.setup;
  return plan;
}

const Setup& setup_at(const EstimatePlan& plan, int window) {
  return (plan.swap_window >= 0 && window > plan.swap_window) ? plan.swapped : plan.setup;
}

void schedule_moves(Scenario& scenario, const EstimatePlan& plan) {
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

// =============================================================================
// Runs
// =============================================================================

struct EstimateRun {
  std::vector<Complex> output;
  std::vector<std::vector<int16_t>> estimates;  // CAR_EVM after the update of each window
  std::vector<uint32_t> centers;                // PULSE_CENTER of every pulse taken
};

// The block, with CAR_EVM and PULSE_CENTER read in every window
EstimateRun run_block(Scenario& scenario, const EstimatePlan& plan) {
  Bench& bench = scenario.bench();
  bench.reset();
  scenario.configure();
  const int carriers = static_cast<int>(plan.setup.carriers.size());
  const uint64_t symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
  for (int w = 0; w < plan.windows; ++w) scenario.queue_window(symbol_beats);

  EstimateRun run;
  run.estimates.assign(plan.windows, {});
  for (int w = 1; w < plan.windows; ++w) {
    run_until_accepted(scenario, scenario.marker_beats()[w] + bench.latency() + kReadBeats);
    for (int k = 0; k < carriers; ++k) {
      run.estimates[w - 1].push_back(static_cast<int16_t>(bench.read(reg::car_evm(k))));
    }
    run.centers.push_back(bench.read(reg::kPulseCenter));
    if (w == plan.swap_window) {
      scenario.program(plan.swapped);
      scenario.commit();
    }
  }
  scenario.run_windows();
  scenario.finish();
  run.output = bench.output_signal();
  return run;
}

// The reference model alone, with the same programming and reports
EstimateRun run_model(Scenario& scenario, const EstimatePlan& plan, LoopGain* band) {
  Bench& bench = scenario.bench();
  Replay replay(scenario, true);
  if (band != nullptr) use_band_estimate(scenario, replay, band);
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

  EstimateRun run;
  run.output = replay.output();
  run.estimates.assign(plan.windows, {});
  const kcf::Model& model = replay.model();
  for (const kcf::UpdateRecord& update : model.updates()) {
    if (update.commit || !update.started) continue;
    const kcf::WindowRecord& window = model.windows()[update.measured_window];
    const int64_t symbol = window.first_beat / static_cast<int64_t>(symbol_beats);
    if (window.first_beat < 0 || symbol >= plan.windows) continue;
    run.estimates[symbol].assign(update.evm.begin(),
                                 update.evm.begin() + plan.setup.carriers.size());
  }
  for (const kcf::BuildRecord& build : model.builds()) {
    run.centers.push_back(kcf::pack_sample(build.center));
  }
  return run;
}

// =============================================================================
// Figures
// =============================================================================

struct EstimateFigures {
  std::vector<double> mean;   // estimate minus measured EVM, dB, per carrier
  std::vector<double> worst;  // largest distance per carrier
  double largest = 0.0;
  int missing = 0;            // checked windows without an estimate
  int checked = 0;
};

void compare(const EstimatePlan& plan, const OfdmSource& source, const EstimateRun& run,
             int first, int last, EstimateFigures& figures) {
  const size_t carriers = plan.setup.carriers.size();
  figures.mean.resize(carriers, 0.0);
  figures.worst.resize(carriers, 0.0);
  for (int w = first; w < last; ++w) {
    if (run.estimates[w].size() != carriers) {
      ++figures.missing;
      continue;
    }
    for (size_t k = 0; k < carriers; ++k) {
      const double estimate_db = 10.0 * std::log10(2.0) * run.estimates[w][k] / 256.0;
      const double measured_db =
          to_db(measure_evm2(source, static_cast<int>(k), run.output, w, w + 1));
      const double error = estimate_db - measured_db;
      figures.mean[k] += error;
      figures.worst[k] = std::max(figures.worst[k], std::fabs(error));
      figures.largest = std::max(figures.largest, std::fabs(error));
    }
    ++figures.checked;
  }
}

std::string describe(const EstimateFigures& figures) {
  std::string text;
  for (size_t k = 0; k < figures.mean.size(); ++k) {
    char part[40];
    const double mean = figures.checked ? figures.mean[k] / figures.checked : 0.0;
    std::snprintf(part, sizeof part, "%s%+.2f/%.2f", k ? " " : "", mean, figures.worst[k]);
    text += part;
  }
  return text;
}

// Largest over smallest EVM / budget over windows [first, last)
double spread(const EstimatePlan& plan, const OfdmSource& source, const EstimateRun& run,
              int first, int last) {
  const Setup& setup = setup_at(plan, first);
  double low = 1e30;
  double high = 0.0;
  for (size_t k = 0; k < setup.carriers.size(); ++k) {
    const double evm = std::sqrt(measure_evm2(source, static_cast<int>(k), run.output, first, last));
    low = std::min(low, evm / setup.carriers[k].budget);
    high = std::max(high, evm / setup.carriers[k].budget);
  }
  return high / low;
}

bool centers_exact(const EstimateRun& run) {
  for (uint32_t center : run.centers) {
    const kcf::Sample sample = kcf::unpack_sample(center);
    if (std::abs(sample.i - 16384) > 1 || std::abs(sample.q) > 1) return false;
  }
  return true;
}

// Runs a plan on the block, or on the model alone over the estimate seeds,
// and reports the estimate error per carrier
EstimateFigures run_plan(TestContext& context, const EstimatePlan& plan,
                         std::vector<EstimateRun>* runs = nullptr,
                         std::vector<std::unique_ptr<Scenario>>* scenarios = nullptr) {
  Bench& bench = context.bench;
  EstimateFigures figures;
  const int seeds = std::max(1, context.estimate_seeds);
  LoopGain gain;
  LoopGain* band = context.study == "band" ? &gain : nullptr;
  for (int s = 0; s < seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    auto scenario = std::make_unique<Scenario>(seeded, plan.setup);
    schedule_moves(*scenario, plan);
    EstimateRun run = context.estimate_seeds > 0 ? run_model(*scenario, plan, band)
                                                 : run_block(*scenario, plan);
    compare(plan, scenario->source(), run, kFirstChecked, plan.windows - 1, figures);
    if (!centers_exact(run)) bench.fail(std::string(plan.name) + ": pulse center not 1.0");
    if (runs != nullptr) runs->push_back(std::move(run));
    if (scenarios != nullptr) scenarios->push_back(std::move(scenario));
  }
  char text[240];
  std::snprintf(text, sizeof text,
                "%s%s: estimate minus measured EVM, mean/worst dB per carrier: %s",
                plan.name, context.estimate_seeds > 0 ? " (model alone)" : "",
                describe(figures).c_str());
  bench.note(text);
  if (band != nullptr) print_loop_gain(bench, gain);
  if (figures.missing > 0) bench.fail(std::string(plan.name) + ": a window has no estimate");
  return figures;
}

std::vector<EvmStudyPlan> study_plans(const std::vector<EstimatePlan>& plans) {
  std::vector<EvmStudyPlan> result;
  for (const EstimatePlan& plan : plans) {
    result.push_back(
        EvmStudyPlan{plan.name, plan.setup, plan.windows, plan.swap_window, plan.swapped});
  }
  return result;
}

// Sets outside the tests for the band estimate in the loop: single carriers
// at every eighth of a bin of the 1.92 MHz spectrum, and a 100 and a 20 MHz
// channel 10 dB apart, touching and at the band edges, run to a settled spread
void band_sets(TestContext& context) {
  Bench& bench = context.bench;
  const bool large = bench.config().lanes == 2;
  static std::deque<std::string> names;
  std::vector<EstimatePlan> plans;
  double worst_single = 0.0;
  for (int width : {20, 60}) {
    for (int eighth = 0; eighth < 8; ++eighth) {
      EstimatePlan plan = single_plan(bench, width);
      plan.setup.carriers[0].offset_hz += eighth * 240e3;
      names.push_back(std::to_string(width) + " MHz carrier, " + std::to_string(eighth) +
                      "/8 bin higher");
      plan.name = names.back().c_str();
      worst_single = std::max(worst_single, run_plan(context, plan).largest);
    }
  }
  char text[160];
  std::snprintf(text, sizeof text, "single carriers over eighths of a bin: largest error %.2f dB",
                worst_single);
  bench.note(text);

  EstimatePlan touching;
  touching.name = "100 and 20 MHz channels touching, 10 dB apart";
  touching.setup.carriers = {carrier_at(100, 0.0), carrier_at(20, 60e6)};
  touching.setup.carriers[1].power_db = -10.0;
  touching.setup.rms_dbfs = -13.0;
  touching.setup.threshold_db = 6.0;
  touching.windows = 24;
  EstimatePlan edges = touching;
  edges.name = "100 and 20 MHz channels at the band edges, 10 dB apart";
  edges.setup.carriers = {carrier_at(100, large ? 392e6 : 171e6),
                          carrier_at(20, large ? -432e6 : -211e6)};
  edges.setup.carriers[1].power_db = -10.0;
  for (const EstimatePlan& plan : {touching, edges}) {
    std::vector<EstimateRun> runs;
    std::vector<std::unique_ptr<Scenario>> scenarios;
    run_plan(context, plan, &runs, &scenarios);
    double settled = 0.0;
    for (size_t s = 0; s < runs.size(); ++s) {
      settled = std::max(settled, spread(plan, scenarios[s]->source(), runs[s], 16, plan.windows));
    }
    std::snprintf(text, sizeof text, "%s: EVM/budget spread %.3f from window 16", plan.name,
                  settled);
    bench.note(text);
  }
}

}  // namespace

// =============================================================================
// fair_estimate
// =============================================================================

// Band-filling carriers, single carriers of two widths, and a carrier moved at
// a swap
void test_fair_estimate(TestContext& context) {
  Bench& bench = context.bench;
  if (context.estimate_seeds > 0 && context.study == "evm") {
    study_evm(context, study_plans({filling_plan(bench), single_plan(bench, 60),
                                    single_plan(bench, 20), moved_plan(bench)}));
    return;
  }
  double largest = 0.0;
  for (const EstimatePlan& plan : {filling_plan(bench), single_plan(bench, 60),
                                   single_plan(bench, 20), moved_plan(bench)}) {
    largest = std::max(largest, run_plan(context, plan).largest);
  }
  if (context.estimate_seeds > 0 && context.study == "band") band_sets(context);
  char text[80];
  std::snprintf(text, sizeof text, "largest EVM estimate error %.2f dB", largest);
  bench.note(text);
  if (largest > kEstimateLimitDb) {
    std::snprintf(text, sizeof text,
                  "EVM estimate %.2f dB from the measurement, more than 0.5 dB", largest);
    bench.miss(target::kEvmEstimate, text);
  }
}

// =============================================================================
// fairness, on the model alone
// =============================================================================

void estimate_fairness(TestContext& context) {
  Bench& bench = context.bench;
  const EstimatePlan plan = fairness_plan(bench);
  if (context.study == "evm") {
    study_evm(context, study_plans({plan}));
    return;
  }
  std::vector<EstimateRun> runs;
  std::vector<std::unique_ptr<Scenario>> scenarios;
  const EstimateFigures figures = run_plan(context, plan, &runs, &scenarios);

  double settled = 0.0;
  double swapped = 0.0;
  for (size_t s = 0; s < runs.size(); ++s) {
    const OfdmSource& source = scenarios[s]->source();
    settled = std::max(settled, spread(plan, source, runs[s], 16, plan.swap_window + 1));
    swapped = std::max(swapped, spread(plan, source, runs[s], plan.swap_window + 1, plan.windows));
  }
  char text[160];
  std::snprintf(text, sizeof text,
                "EVM/budget spread %.3f settled, %.3f after the swap, largest estimate error "
                "%.2f dB",
                settled, swapped, figures.largest);
  bench.note(text);
  if (settled > kSpreadLimit) {
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f after 16 windows, above 1.15",
                  settled);
    bench.miss(target::kEvmSpread, text);
  }
  if (swapped > kSpreadLimit) {
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f after the swap, above 1.15",
                  swapped);
    bench.miss(target::kEvmSpread, text);
  }
  if (figures.largest > kEstimateLimitDb) {
    std::snprintf(text, sizeof text,
                  "EVM estimate %.2f dB from the measurement, more than 0.5 dB", figures.largest);
    bench.miss(target::kEvmEstimate, text);
  }
}

}  // namespace kcf_tb
