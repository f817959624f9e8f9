// =============================================================================
// kcf_dpd_tb_obs_align.cpp
// Alignment tests: composition, long delays, edges, run time, accuracy
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <string>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kPi = 3.14159265358979323846;
constexpr double kRmsDbfs = -20.0;
constexpr double kClockHz = 491.52e6;

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

// Delay, gain and phase left over after the capture settings, against the
// path: the settings match when D + f/64 = P and C g = 1
struct Residual {
  double delay;     // samples
  double gain_db;
  double phase_deg;
};

Residual residual(const AlignRun& run, const PathSettings& path) {
  const Complex path_gain =
      std::polar(std::pow(10.0, path.gain_db / 20.0), path.phase_deg * kPi / 180.0);
  const Complex total = gain_value(run.cap_gain_i, run.cap_gain_q) * path_gain;
  Residual result;
  result.delay = run.idelay + run.fdelay / 64.0 - path.delay;
  result.gain_db = 20.0 * std::log10(std::abs(total));
  result.phase_deg = std::arg(total) * 180.0 / kPi;
  return result;
}

std::string describe(const AlignRun& run) {
  return "lag " + std::to_string(run.lag) + " frac " + std::to_string(run.frac) +
         " gain " + std::to_string(run.gain_i) + " " + std::to_string(run.gain_q) +
         " metric " + std::to_string(run.metric) +
         (run.not_found ? " not found" : " found") + ", CAP_DELAY " +
         std::to_string(run.idelay) + " + " + std::to_string(run.fdelay) + "/64";
}

void reset_settings(Bench& bench) {
  if (bench.write(reg::kCapDelay, 0) || bench.write(reg::kCapGainI, 0x10000) ||
      bench.write(reg::kCapGainQ, 0)) {
    bench.fail("capture setting write refused");
  }
}

// The aligned capture: NMSE between the observation and the transmit words
double capture_nmse(Bench& bench, const Pump& pump, const CaptureSetup& setup) {
  if (!capture_now(bench, pump, setup)) bench.fail("aligned capture aborted");
  const std::vector<Sample> tx = read_capture(bench, false);
  const std::vector<Sample> obs = read_capture(bench, true);
  return aligned_nmse_db(tx, obs);
}

}  // namespace

// =============================================================================
// Two runs compose
// =============================================================================

// Path 300.5 samples, -6 dB, 90 degrees. A write-back that set absolute
// values would put the fraction back to 0 and the gain to 1 on the second run.
KCF_DPD_TEST(align_d1, 6201) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  PathSettings path;
  path.delay = 300.5;
  path.gain_db = -6.0;
  path.phase_deg = 90.0;
  scene.observe_linear(path);
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqMaskAll);
  const CaptureSetup setup;

  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture 1");
  write_align_setup(bench, -8, 512, true);
  const AlignRun first = align_now(bench, scene.pump());
  bench.note("run 1: " + describe(first));
  if (first.not_found) bench.fail("run 1 not found");
  if (!bench.write(reg::kCmd, reg::kCmdAlign)) {
    bench.fail("the written-back capture was aligned again");
  }

  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture 2");
  write_align_setup(bench, -4, 16, true);
  const AlignRun second = align_now(bench, scene.pump());
  bench.note("run 2: " + describe(second));
  if (second.not_found) bench.fail("run 2 not found");

  const Residual after_first = residual(first, path);
  const Residual after_second = residual(second, path);
  bench.note("residual after run 1: " + format("%+.4f samples", after_first.delay) +
             format(", %+.4f dB", after_first.gain_db) +
             format(", %+.3f degrees", after_first.phase_deg));
  bench.note("residual after run 2: " + format("%+.4f samples", after_second.delay) +
             format(", %+.4f dB", after_second.gain_db) +
             format(", %+.3f degrees", after_second.phase_deg));
  if (std::abs(after_second.delay) > 1.0 / 32.0 || std::abs(after_second.gain_db) > 0.05 ||
      std::abs(after_second.phase_deg) > 0.5) {
    bench.fail("the second run undid the first");
  }

  const double nmse = capture_nmse(bench, scene.pump(), setup);
  bench.note("capture 3 NMSE " + format("%.2f dB", nmse));
  if (nmse > -40.0) bench.miss(target::kAlignNmse, format("capture 3 NMSE %.2f dB", nmse));
}

// =============================================================================
// Path of 1000 samples, input tap, stepped range
// =============================================================================

KCF_DPD_TEST(align_long_delay, 6202) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  PathSettings path;
  path.delay = 1000.0 + std::uniform_int_distribution<int>(0, 63)(scene.rng()) / 64.0;
  path.gain_db = 3.0;
  path.phase_deg = -130.0;
  scene.observe_linear(path);
  scene.reset();
  CaptureSetup setup;
  setup.tx_tap = false;

  const AlignSearch search = align_search(bench, scene.pump(), setup);
  for (const AlignRun& run : search.runs) bench.note(describe(run));
  if (search.ranges != 2 || search.runs.size() != 3) {
    bench.fail("expected two search ranges and a refinement");
  }
  const Residual result = residual(search.runs.back(), path);
  bench.note("path " + format("%.4f samples", path.delay) + ", residual " +
             format("%+.4f samples", result.delay) + format(", %+.4f dB", result.gain_db) +
             format(", %+.3f degrees", result.phase_deg));
  if (std::abs(result.delay) > 1.0 / 32.0) {
    bench.miss(target::kAlignFrac, format("residual delay %.4f samples", result.delay));
  }
  const double nmse = capture_nmse(bench, scene.pump(), setup);
  bench.note("aligned capture NMSE " + format("%.2f dB", nmse));
  if (nmse > -40.0) bench.miss(target::kAlignNmse, format("NMSE %.2f dB", nmse));
}

// =============================================================================
// Peak at the edge, write-back out of range
// =============================================================================

KCF_DPD_TEST(align_edges, 6203) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const size_t length = scene.feeder().record().size();
  PathSettings path;
  path.delay = 50.0;
  path.noise = false;
  scene.observe_linear(path);
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqError);
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const CaptureSetup setup;

  // Peak on the first and on the last lag of the range
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture");
  for (int first : {50, 35}) {
    write_align_setup(bench, first, 16, true);
    const AlignRun run = align_now(bench, scene.pump());
    bench.note("range " + std::to_string(first) + " to " + std::to_string(first + 15) +
               ": " + describe(run));
    if (!run.not_found || run.lag != 50 || run.frac != 0 || run.gain_i != 0 ||
        run.gain_q != 0 || run.metric != 0) {
      bench.fail("peak at the edge of the range not reported as not found");
    }
    if ((bench.read(reg::kIrqStatus) & reg::kIrqError) == 0) bench.fail("ERROR not set");
    bench.write(reg::kIrqClear, reg::kIrqMaskAll);
    if ((bench.read(reg::kStatus) & reg::kStatusCaptureValid) == 0) {
      bench.fail("a not-found result cleared the capture");
    }
  }

  // Composed delay above 1023 63/64: path 1026, D 1020
  path.delay = 1026.0;
  scene.observe_linear(path);
  bench.write(reg::kCapDelay, 1020);
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture at D 1020");
  write_align_setup(bench, -8, 32, true);
  AlignRun run = align_now(bench, scene.pump());
  bench.note("D 1020, path 1026: " + describe(run));
  if (!run.not_found || run.lag != 6 || run.idelay != 1020 || run.written_back) {
    bench.fail("write-back above the range not refused");
  }

  // Composed delay below zero: the path leads the tap by 3 samples
  path.delay = static_cast<double>(length) - 3.0;
  scene.observe_linear(path);
  reset_settings(bench);
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture at D 0");
  write_align_setup(bench, -8, 32, true);
  run = align_now(bench, scene.pump());
  bench.note("D 0, path -3: " + describe(run));
  if (!run.not_found || run.lag != -3 || run.idelay != 0 || run.written_back) {
    bench.fail("write-back below the range not refused");
  }

  // Without write-back the same result is found
  write_align_setup(bench, -8, 32, false);
  run = align_now(bench, scene.pump());
  if (run.not_found || run.lag != -3) bench.fail("result without write-back");
  if (unit.alignments() != 5) bench.fail("five alignments expected");
}

// =============================================================================
// Run time
// =============================================================================

KCF_DPD_TEST(align_run_time, 6204) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  PathSettings path;
  path.delay = 123.25;
  scene.observe_linear(path);
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqAlignDone);
  const CaptureSetup setup;

  // Search pass and full-length pass lengths of the alignment specification
  const bool large = bench.lanes() == 2;
  const uint64_t lags_per_pass = large ? 4 : 8;
  const uint64_t search_pass = large ? 1028 : 2062;
  const uint64_t full_pass = large ? 4100 : 8206;

  struct Case {
    int first;
    int count;
    bool edge;
  };
  const Case cases[] = {{-8, 512, false}, {120, 3, true}, {100, 61, false}};
  for (const Case& test : cases) {
    if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture");
    write_align_setup(bench, test.first, test.count, false);
    const AlignRun run = align_now(bench, scene.pump());
    const uint64_t passes = (test.count + lags_per_pass - 1) / lags_per_pass;
    const uint64_t expected =
        2 + passes * search_pass + 40 + (test.edge ? 0 : full_pass + 560);
    bench.note(std::to_string(test.count) + " lags" + (test.edge ? ", peak at the edge" : "") +
               ": " + std::to_string(run.cycles) + " cycles, " +
               format("%.3f ms", run.cycles / kClockHz * 1e3));
    if (run.cycles != expected) {
      bench.fail("alignment took " + std::to_string(run.cycles) + " cycles, specified " +
                 std::to_string(expected));
    }
    if (run.not_found != test.edge) bench.fail("unexpected not-found flag");
  }
}

// =============================================================================
// Accuracy target
// =============================================================================

// Random paths: integer delays 0 to 1000, any fraction, gains within +/-6 dB,
// any phase, 45 dB observation noise, one or two carriers
KCF_DPD_TEST(align_accuracy, 6205) {
  Bench& bench = context.bench;
  const int trials = 6;
  const bool large = bench.lanes() == 2;
  Scene one(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  std::unique_ptr<Scene> two;
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::mt19937_64& rng = one.rng();

  double worst_delay = 0.0;
  double worst_gain = 0.0;
  double worst_phase = 0.0;
  double worst_nmse = -200.0;
  int worst_runs = 0;
  int lag_errors = 0;

  for (int trial = 0; trial < trials; ++trial) {
    PathSettings path;
    path.delay = std::floor(unit(rng) * 1001.0) + unit(rng);
    if (trial == 0) path.delay = 1000.0 + unit(rng);
    path.gain_db = (trial == 1) ? -6.0 : (trial == 2 ? 6.0 : -6.0 + 12.0 * unit(rng));
    path.phase_deg = 360.0 * unit(rng) - 180.0;
    path.snr_db = 45.0;

    // Two carriers on every other trial of the large build
    Scene* scene = &one;
    if (large && trial % 2 == 1) {
      if (!two) {
        two = std::make_unique<Scene>(bench, context.seed + 1, plan_for(bench, 2, kRmsDbfs), 1);
      }
      scene = two.get();
    }
    scene->observe_linear(path);
    scene->reset();
    const CaptureSetup setup;

    const AlignSearch search = align_search(bench, scene->pump(), setup);
    const AlignRun& coarse = search.runs[search.runs.size() - 2];
    const Residual after = residual(search.runs.back(), path);
    const double nmse = capture_nmse(bench, scene->pump(), setup);

    // Integer lag of the search against the path, before the refinement
    const double coarse_delay = coarse.idelay + coarse.fdelay / 64.0;
    const bool lag_exact = std::abs(coarse_delay - path.delay) < 0.5 + 1.0 / 64.0;
    if (!lag_exact) ++lag_errors;

    bench.note("trial " + std::to_string(trial) + (scene == &one ? ", one carrier" : ", two carriers") +
               ": path " + format("%.4f", path.delay) + format(" %+.2f dB", path.gain_db) +
               format(" %+.1f deg", path.phase_deg) + ", " + std::to_string(search.runs.size()) +
               " runs over " + std::to_string(search.ranges) + " search ranges, residual " +
               format("%+.4f samples", after.delay) + format(" %+.4f dB", after.gain_db) +
               format(" %+.3f deg", after.phase_deg) + format(", NMSE %.2f dB", nmse));
    if (!search.found) bench.fail("refinement not found");

    worst_delay = std::max(worst_delay, std::abs(after.delay));
    worst_gain = std::max(worst_gain, std::abs(after.gain_db));
    worst_phase = std::max(worst_phase, std::abs(after.phase_deg));
    worst_nmse = std::max(worst_nmse, nmse);
    worst_runs = std::max(worst_runs, search.most_runs_per_range);
  }

  bench.note("worst over " + std::to_string(trials) + " paths: delay " +
             format("%.4f samples", worst_delay) + format(", gain %.4f dB", worst_gain) +
             format(", phase %.3f deg", worst_phase) + format(", NMSE %.2f dB", worst_nmse) +
             ", " + std::to_string(lag_errors) + " integer lag errors");
  if (lag_errors > 0) bench.miss(target::kAlignLag, std::to_string(lag_errors) + " wrong lags");
  if (worst_delay > 1.0 / 32.0) {
    bench.miss(target::kAlignFrac, format("delay residual %.4f samples", worst_delay));
  }
  if (worst_gain > 0.05) bench.miss(target::kAlignGain, format("gain residual %.4f dB", worst_gain));
  if (worst_phase > 0.5) {
    bench.miss(target::kAlignPhase, format("phase residual %.3f deg", worst_phase));
  }
  if (worst_nmse > -40.0) bench.miss(target::kAlignNmse, format("NMSE %.2f dB", worst_nmse));
  if (worst_runs > 2) bench.miss(target::kAlignRuns, std::to_string(worst_runs) + " runs");
}

}  // namespace kcf_dpd_tb
