// =============================================================================
// kcf_dpd_tb_obs.cpp
// Capture tests: triggers, aborts, resets and traffic
// =============================================================================

#include <algorithm>
#include <cmath>
#include <string>

#include "kcf_dpd_model_regs.h"
#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr double kRmsDbfs = -20.0;

// Random path within the alignment targets
PathSettings random_path(std::mt19937_64& rng, double max_delay) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  PathSettings path;
  path.delay = 4.0 + unit(rng) * (max_delay - 4.0);
  path.gain_db = -6.0 + 12.0 * unit(rng);
  path.phase_deg = 360.0 * unit(rng);
  return path;
}

void write_observation_settings(Bench& bench, int idelay, int fdelay,
                                int32_t gain_i, int32_t gain_q) {
  const uint32_t delay = static_cast<uint32_t>(idelay) |
                         (static_cast<uint32_t>(fdelay) << 16);
  if (bench.write(reg::kCapDelay, delay) ||
      bench.write(reg::kCapGainI, static_cast<uint32_t>(gain_i) & 0x3FFFF) ||
      bench.write(reg::kCapGainQ, static_cast<uint32_t>(gain_q) & 0x3FFFF)) {
    bench.fail("capture setting write refused while idle");
  }
}

// A mild predistorter, so that the output tap differs from the input tap
void load_mild_program(Bench& bench) {
  std::vector<BranchProgram> program(2);
  program[0].enable = true;
  program[0].coefficients = {Complex(0.95, 0.05), Complex(0.0, 0.0),
                             Complex(0.4, -0.2)};
  program[1].enable = true;
  program[1].data_delay = 1;
  program[1].env_delay = 1;
  program[1].coefficients = {Complex(0.02, -0.01), Complex(0.1, 0.0)};
  if (!load_program(bench, program)) bench.fail("program load refused");
}

// Words of the last capture against the stimulus: with fraction 0 the
// transmit word is the tap sample D earlier, and the observation word is the
// gain-scaled coincident observation sample
void check_words_against_stimulus(Scene& scene, const std::vector<Sample>& tx,
                                  const std::vector<Sample>& obs) {
  Bench& bench = scene.bench();
  const kcf_dpd::ObsModel& unit = obs_model(bench);
  const kcf_dpd::CaptureSettings& settings = unit.capture_settings();
  const std::vector<Sample>& record = scene.feeder().record();
  const std::vector<Sample>& period = scene.feed().period();
  const int64_t m0 = unit.start_tap_sample();
  const int64_t length = static_cast<int64_t>(record.size());

  int mismatches = 0;
  for (int k = 0; k < kcf_dpd::kCaptureSamples; ++k) {
    const Sample expected_obs = kcf_dpd::gain_product(
        period[static_cast<size_t>((m0 + k) % static_cast<int64_t>(period.size()))],
        settings.gain_i, settings.gain_q);
    if (obs[k].i != expected_obs.i || obs[k].q != expected_obs.q) ++mismatches;
    if (settings.fdelay == 0 && !settings.tx_tap && bench.model().registers().bypass()) {
      const int64_t index = ((m0 + k - settings.idelay) % length + length) % length;
      const Sample expected_tx = record[static_cast<size_t>(index)];
      if (tx[k].i != expected_tx.i || tx[k].q != expected_tx.q) ++mismatches;
    }
  }
  if (mismatches > 0) {
    bench.fail(std::to_string(mismatches) +
               " capture words differ from the stimulus at the coincident samples");
  }
}

void expect_status(Bench& bench, uint32_t mask, uint32_t value, const std::string& what) {
  const uint32_t status = bench.read(reg::kStatus);
  if ((status & mask) != value) {
    bench.fail(what + ": STATUS " + hex(status, 4));
  }
}

}  // namespace

// =============================================================================
// Every trigger source, both taps
// =============================================================================

KCF_DPD_TEST(capture_triggers, 6101) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const int lanes = bench.lanes();

  // A spike in lane 1 (or lane 0 of the small build), the record's largest
  // amplitude, for the level trigger
  std::vector<Sample> record = scene.feeder().record();
  const size_t spike = 2 * (record.size() / 3) + 1;
  record[spike] = Sample{26000, -17000};
  scene.feeder().set_record(record);

  // Markers every 3001 beats
  std::set<size_t> markers;
  for (size_t beat = 1500; beat < record.size() / lanes; beat += 3001) markers.insert(beat);
  scene.feeder().set_markers(markers);

  scene.observe_linear(random_path(scene.rng(), 200.0));
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqMaskAll);
  load_mild_program(bench);
  if (bench.write(reg::kCtrl, reg::kCtrlBypass)) bench.fail("CTRL write refused");

  struct Case {
    const char* name;
    int source;
    bool tx_tap;
    bool bypass;
  };
  const Case cases[] = {
      {"software, input tap", kcf_dpd::kTriggerSoftware, false, true},
      {"external, output tap", kcf_dpd::kTriggerExternal, true, false},
      {"marker, input tap", kcf_dpd::kTriggerMarker, false, true},
      {"level, output tap", kcf_dpd::kTriggerLevel, true, false},
      {"level, input tap, spike", kcf_dpd::kTriggerLevel, false, true},
  };
  std::uniform_int_distribution<int> idelay(0, 1023);
  std::uniform_int_distribution<int> fdelay(0, 63);
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  uint32_t captures = 0;

  for (int index = 0; index < 5; ++index) {
    const Case& test = cases[index];
    kcf_dpd::ObsModel& model = obs_model(bench);

    // Settings, with fraction 0 on every other case for the stimulus check
    const int fraction = (index % 2 == 0) ? 0 : fdelay(scene.rng());
    const Complex gain = std::polar(0.5 + unit(scene.rng()), 6.283 * unit(scene.rng()));
    write_observation_settings(bench, idelay(scene.rng()), fraction,
                               gain_code(gain.real()), gain_code(gain.imag()));
    const uint32_t ctrl = test.bypass ? reg::kCtrlBypass : 0;
    bench.write(reg::kCtrl, ctrl | (test.tx_tap ? reg::kCtrlTxTap : 0));

    CaptureSetup setup;
    setup.source = test.source;
    setup.tx_tap = test.tx_tap;
    if (test.source == kcf_dpd::kTriggerLevel) {
      if (index == 4) {
        setup.level = static_cast<uint16_t>(
            kcf_dpd::amplitude(record[spike]) - 1);
      } else {
        setup.level = 0x6000;
      }
    }
    write_capture_setup(bench, setup);
    arm(bench);
    scene.run(std::uniform_int_distribution<int>(0, 700)(scene.rng()));
    if (test.source == kcf_dpd::kTriggerSoftware) {
      bench.write(reg::kCmd, reg::kCmdTrigger);
    } else if (test.source == kcf_dpd::kTriggerExternal) {
      bench.pulse_trigger();
    }
    if (!wait_capture_end(bench, scene.pump(), 200000)) {
      bench.fail(std::string(test.name) + ": capture not valid");
    }
    ++captures;

    // Start sample by source
    const int64_t m0 = model.start_tap_sample();
    const int64_t length = static_cast<int64_t>(record.size());
    const int64_t position = m0 % length;
    bench.note(std::string(test.name) + ": start at tap sample " + std::to_string(m0) +
               ", lane " + std::to_string(model.start_lane()));
    if (test.source != kcf_dpd::kTriggerLevel && m0 % lanes != 0) {
      bench.fail("capture does not start at lane 0");
    }
    if (test.source == kcf_dpd::kTriggerMarker &&
        markers.count(static_cast<size_t>(position / lanes)) == 0) {
      bench.fail("marker capture does not start at a marker beat");
    }
    if (test.source == kcf_dpd::kTriggerLevel &&
        kcf_dpd::amplitude(record[static_cast<size_t>(position)]) <= setup.level) {
      bench.fail("level capture does not start above the level");
    }
    if (index == 4 && position != static_cast<int64_t>(spike)) {
      bench.fail("level capture does not start at the spike");
    }

    const std::vector<Sample> tx = read_capture(bench, false);
    const std::vector<Sample> obs = read_capture(bench, true);
    check_words_against_stimulus(scene, tx, obs);

    // Completion as software sees it
    const uint32_t irq_status = bench.read(reg::kIrqStatus);
    if ((irq_status & reg::kIrqCaptureDone) == 0) bench.fail("CAPTURE_DONE not set");
    bench.write(reg::kIrqClear, reg::kIrqMaskAll);
    if (bench.read(reg::kStatCaptures) != captures) bench.fail("STAT_CAPTURES");
  }
  bench.note(std::to_string(captures) + " captures, 8192 words each checked");
}

// =============================================================================
// Aborts
// =============================================================================

KCF_DPD_TEST(capture_abort_stall, 6102) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(random_path(scene.rng(), 100.0));
  scene.reset();
  bench.write(reg::kIrqMask, reg::kIrqError);

  // Output held low in mid-capture
  CaptureSetup setup;
  arm(bench);
  bench.write(reg::kCmd, reg::kCmdTrigger);
  kcf_dpd::ObsModel& unit = obs_model(bench);
  run_pumped(bench, scene.pump(),
             [&] { return unit.state() == kcf_dpd::ObsModel::State::kCapture; }, 5000,
             "capture start");
  scene.run(700);
  bench.hold_output(3);
  if (wait_capture_end(bench, scene.pump())) bench.fail("stalled capture completed");
  expect_status(bench, reg::kStatusObsMask, reg::kStatusCaptureAborted, "after a stall");
  if (bench.read(reg::kStatAborts) != 1) bench.fail("STAT_ABORTS after a stall");
  if ((bench.read(reg::kIrqStatus) & reg::kIrqError) == 0) bench.fail("ERROR not set");
  if (!bench.write(reg::kCmd, reg::kCmdAlign)) bench.fail("CMD.ALIGN accepted after an abort");

  // Capture window after an abort: readable, words not specified
  bench.read(reg::cap_tx(0));
  bench.read(reg::cap_obs(4095));

  // Transmit input gap in the last write cycles
  bench.write(reg::kIrqClear, reg::kIrqMaskAll);
  arm(bench);
  expect_status(bench, reg::kStatusCaptureAborted, 0, "arm clears ABORTED");
  bench.write(reg::kCmd, reg::kCmdTrigger);
  run_pumped(bench, scene.pump(),
             [&] { return unit.state() == kcf_dpd::ObsModel::State::kCapture; }, 5000,
             "capture start");
  const uint64_t end = unit.start_cycle() +
                       static_cast<uint64_t>(kcf_dpd::capture_span(bench.config(), 0));
  // The queue holds the pump's 256 beats, so the input runs dry about 20
  // cycles before the last write
  run_pumped(bench, scene.pump(), [&] { return bench.cycle() + 256 + 20 >= end; }, 10000,
             "near the last write");
  scene.feeder().pause();
  if (wait_capture_end(bench, nullptr)) bench.fail("starved capture completed");
  if (bench.read(reg::kStatAborts) != 2) bench.fail("STAT_ABORTS after a gap");
  scene.feeder().resume();

  // A clean capture afterwards completes
  write_observation_settings(bench, 17, 0, 0x10000, 0);
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("clean capture after aborts");
  const std::vector<Sample> tx = read_capture(bench, false);
  const std::vector<Sample> obs = read_capture(bench, true);
  check_words_against_stimulus(scene, tx, obs);
  if (bench.read(reg::kStatCaptures) != 1) bench.fail("STAT_CAPTURES");
}

KCF_DPD_TEST(capture_abort_gap, 6103) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(random_path(scene.rng(), 100.0));
  scene.reset();
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const CaptureSetup setup;

  // Observation gaps in the start cycle, mid-capture and in the last cycle.
  // A command written now acts in the access cycle, one after the setup.
  for (int where = 0; where < 3; ++where) {
    arm(bench);
    scene.run(40);
    if (where == 0) scene.feed().gap_at(bench.cycle() + 1);
    bench.write(reg::kCmd, reg::kCmdTrigger);
    if (where > 0) {
      run_pumped(bench, scene.pump(),
                 [&] { return unit.state() == kcf_dpd::ObsModel::State::kCapture; },
                 5000, "capture start");
      const uint64_t span =
          static_cast<uint64_t>(kcf_dpd::capture_span(bench.config(), 0));
      scene.feed().gap_at(unit.start_cycle() + (where == 1 ? span / 2 : span));
    }
    if (wait_capture_end(bench, scene.pump())) bench.fail("capture with a gap completed");
    bench.note("gap " + std::to_string(where) + ": aborted, start cycle " +
               std::to_string(unit.start_cycle()));
  }
  if (bench.read(reg::kStatAborts) != 3) bench.fail("STAT_ABORTS after three gaps");
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("clean capture after gaps");
}

// =============================================================================
// Reset during a capture and during an alignment
// =============================================================================

namespace {

// Reset with the first transfer starting in the first cycle with the ports
// open, its setup phase in that cycle
void reset_with_early_access(Scene& scene) {
  Bench& bench = scene.bench();
  bench.assert_reset_now();
  bench.run(5);
  bench.release_reset_now();
  bench.run(kcf_dpd::kReleaseEdges);
  bench.start_read(reg::kStatus);
  bench.finish_apb();
  if (bench.last_rdata() != 0) bench.fail("STATUS after reset " + hex(bench.last_rdata(), 4));
  scene.feeder().restart();
  scene.feed().restart();
  scene.feeder().pump();
}

}  // namespace

KCF_DPD_TEST(capture_reset, 6104) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(random_path(scene.rng(), 100.0));
  scene.reset();
  kcf_dpd::ObsModel& unit = obs_model(bench);

  write_observation_settings(bench, 33, 21, 0xC000, 0x2000);
  arm(bench);
  bench.write(reg::kCmd, reg::kCmdTrigger);
  run_pumped(bench, scene.pump(),
             [&] { return unit.state() == kcf_dpd::ObsModel::State::kCapture; }, 5000,
             "capture start");
  scene.run(900);
  reset_with_early_access(scene);

  // Settings back to reset values, nothing valid
  if (bench.read(reg::kCapDelay) != 0 || bench.read(reg::kCapGainI) != 0x10000) {
    bench.fail("capture settings not reset");
  }
  if (bench.read(reg::kStatCaptures) != 0 || bench.read(reg::kStatAborts) != 0) {
    bench.fail("a capture stopped by reset was counted");
  }
  if (!bench.write(reg::kCmd, reg::kCmdAlign)) bench.fail("CMD.ALIGN accepted after reset");
  bench.read(reg::cap_tx(100));

  // A capture after the reset completes with the new record numbering
  const CaptureSetup setup;
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture after reset");
  const std::vector<Sample> tx = read_capture(bench, false);
  const std::vector<Sample> obs = read_capture(bench, true);
  check_words_against_stimulus(scene, tx, obs);
}

KCF_DPD_TEST(align_reset, 6105) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  PathSettings path = random_path(scene.rng(), 400.0);
  scene.observe_linear(path);
  scene.reset();
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const CaptureSetup setup;

  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture");
  write_align_setup(bench, -8, 512, true);
  if (bench.write(reg::kCmd, reg::kCmdAlign)) bench.fail("CMD.ALIGN refused");
  scene.run(20000);
  if (!unit.align_busy()) bench.fail("alignment not running");
  expect_status(bench, reg::kStatusAlignBusy, reg::kStatusAlignBusy, "busy");
  reset_with_early_access(scene);

  const uint32_t results[] = {reg::kAlignLag, reg::kAlignGainI, reg::kAlignGainQ,
                              reg::kAlignMetric, reg::kCapDelay};
  for (uint32_t addr : results) {
    if (bench.read(addr) != 0) bench.fail("register " + hex(addr, 4) + " not zero after reset");
  }
  if (!bench.write(reg::kCmd, reg::kCmdAlign)) bench.fail("CMD.ALIGN accepted after reset");

  // The whole sequence again, to completion
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture after reset");
  write_align_setup(bench, -8, 512, true);
  const AlignRun run = align_now(bench, scene.pump());
  bench.note("after reset: lag " + std::to_string(run.lag) + " frac " +
             std::to_string(run.frac) + ", path delay " + std::to_string(path.delay));
  if (run.not_found && path.delay < 503.0) bench.fail("alignment after reset not found");
}

// =============================================================================
// Traffic and backpressure before the trigger
// =============================================================================

KCF_DPD_TEST(capture_backpressure, 6106) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const PathSettings path = random_path(scene.rng(), 400.0);
  scene.observe_linear(path);
  scene.reset();
  kcf_dpd::ObsModel& unit = obs_model(bench);

  Traffic busy;
  busy.gap = 0.3;
  busy.stall = 0.15;
  busy.stall_max = 6;
  busy.orx_gap = 0.2;

  for (int round = 0; round < 3; ++round) {
    CaptureSetup setup;
    setup.source = round == 1 ? kcf_dpd::kTriggerLevel : kcf_dpd::kTriggerExternal;
    setup.level = 0x4000;
    write_capture_setup(bench, setup);
    bench.set_traffic(busy);
    arm(bench);
    scene.run(std::uniform_int_distribution<int>(500, 4000)(scene.rng()));
    bench.set_traffic(Traffic{});
    if (setup.source == kcf_dpd::kTriggerExternal) bench.pulse_trigger();
    const bool valid = wait_capture_end(bench, scene.pump());
    bench.note("round " + std::to_string(round) + (valid ? ": complete" : ": aborted"));
    if (!valid) continue;
    const std::vector<Sample> tx = read_capture(bench, false);
    const std::vector<Sample> obs = read_capture(bench, true);
    check_words_against_stimulus(scene, tx, obs);

    // The alignment runs on under traffic
    bench.set_traffic(busy);
    write_align_setup(bench, -8, 512, true);
    const AlignRun run = align_now(bench, scene.pump());
    bench.set_traffic(Traffic{});
    bench.note("  lag " + std::to_string(run.lag) + " frac " + std::to_string(run.frac) +
               (run.not_found ? ", not found" : ", found"));
  }
  if (unit.completions() < 2) bench.fail("fewer than two captures completed");

  // Backpressure during a capture aborts it
  bench.set_traffic(busy);
  CaptureSetup setup;
  if (capture_now(bench, scene.pump(), setup)) bench.fail("capture under backpressure completed");
  bench.set_traffic(Traffic{});
}

}  // namespace kcf_dpd_tb
