// =============================================================================
// kcf_dpd_tb_mutants.cpp
// Capture and alignment corners left open by planted faults
// =============================================================================

#include <algorithm>
#include <string>
#include <vector>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kRmsDbfs = -20.0;

PathSettings short_path() {
  PathSettings path;
  path.delay = 37.25;
  path.gain_db = -3.0;
  path.phase_deg = 40.0;
  return path;
}

void open_capture(Scene& scene, bool bypass) {
  Bench& bench = scene.bench();
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqMaskAll);
  if (bench.write(reg::kCtrl, bypass ? reg::kCtrlBypass : 0)) bench.fail("CTRL write refused");
}

// One capture and one alignment over lags -8 to 55. The bench checks every
// port against the model, the result registers included.
AlignRun capture_and_align(Scene& scene) {
  Bench& bench = scene.bench();
  const CaptureSetup setup;
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture aborted");
  write_align_setup(bench, -8, 64, false);
  return align_now(bench, scene.pump());
}

}  // namespace

// =============================================================================
// Level trigger over every lane of one beat
// =============================================================================

// Every lane of one beat exceeds the level, and nothing before it does, so
// the start sample is lane 0 of that beat. In the small build the two spikes
// are consecutive beats.
KCF_DPD_TEST(capture_level_lanes, 6401) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const size_t lanes = static_cast<size_t>(bench.lanes());

  std::vector<Sample> record = scene.feeder().record();
  const size_t spike = lanes * (record.size() / lanes / 2);
  record[spike] = Sample{26000, -17000};
  record[spike + 1] = Sample{-17500, 25500};
  const uint16_t level = static_cast<uint16_t>(
      std::min(kcf_dpd::amplitude(record[spike]), kcf_dpd::amplitude(record[spike + 1])) - 1);
  for (size_t n = 0; n < record.size(); ++n) {
    if (n != spike && n != spike + 1 && kcf_dpd::amplitude(record[n]) > level) {
      bench.fail("record sample " + std::to_string(n) + " exceeds the level");
    }
  }
  scene.feeder().set_record(record);
  scene.observe_linear(short_path());
  open_capture(scene, true);

  CaptureSetup setup;
  setup.source = kcf_dpd::kTriggerLevel;
  setup.level = level;
  write_capture_setup(bench, setup);
  arm(bench);
  scene.run(std::uniform_int_distribution<int>(0, 300)(scene.rng()));
  if (!wait_capture_end(bench, scene.pump(), 200000)) bench.fail("capture not valid");

  const kcf_dpd::ObsModel& model = obs_model(bench);
  const int64_t position = model.start_tap_sample() % static_cast<int64_t>(record.size());
  bench.note("start at record sample " + std::to_string(position) + ", lane " +
             std::to_string(model.start_lane()));
  if (position != static_cast<int64_t>(spike)) bench.fail("capture does not start at the spike");

  read_capture(bench, false);
  read_capture(bench, true);
}

// =============================================================================
// Alignment of a silent stream
// =============================================================================

// A silent observation and then a silent transmit input. Every correlation of
// the search is zero, so the first lag of the range is the peak and the
// result is not found.
KCF_DPD_TEST(align_silent, 6402) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const std::vector<Sample> record = scene.feeder().record();
  const std::vector<Sample> silence(record.size(), Sample{0, 0});

  struct Case {
    const char* name;
    bool silent_transmit;
  };
  const Case cases[] = {{"silent observation", false}, {"silent transmit", true}};

  for (const Case& test : cases) {
    if (test.silent_transmit) {
      scene.feeder().set_record(silence);
      scene.observe_linear(short_path());
    } else {
      scene.feeder().set_record(record);
      scene.feed().set_period(silence);
    }
    open_capture(scene, true);

    const AlignRun run = capture_and_align(scene);
    const kcf_dpd::AlignResult& result = obs_model(bench).result();
    bench.note(std::string(test.name) + ": peak at lag " + std::to_string(result.peak) +
               (run.not_found ? ", not found" : ", found"));
    if (!run.accepted) bench.fail(std::string(test.name) + ": CMD.ALIGN refused");
    if (!run.not_found || run.lag != -8) {
      bench.fail(std::string(test.name) + ": expected not found at lag -8");
    }
  }
}

}  // namespace kcf_dpd_tb
