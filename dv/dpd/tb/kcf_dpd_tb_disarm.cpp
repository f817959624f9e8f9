// =============================================================================
// kcf_dpd_tb_disarm.cpp
// Disarm of the capture unit from Armed and Capture
// =============================================================================

#include <algorithm>
#include <cmath>
#include <set>
#include <string>
#include <vector>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

using State = kcf_dpd::ObsModel::State;

constexpr double kRmsDbfs = -20.0;
constexpr uint64_t kArmedWait = 20000;
constexpr uint64_t kLockedChecks = 2000;
constexpr uint32_t kCaptureBits = reg::kStatusArmed | reg::kStatusCapturing |
                                  reg::kStatusCaptureValid | reg::kStatusCaptureAborted;

PathSettings short_path() {
  PathSettings path;
  path.delay = 37.25;
  path.gain_db = -3.0;
  path.phase_deg = 40.0;
  return path;
}

// Full-scale samples on every 61st sample, the corners of the sample range
std::vector<Sample> with_full_scale(std::vector<Sample> record) {
  const Sample corners[] = {{32767, 32767}, {-32768, -32768}, {-32768, 32767},
                            {32767, -32768}, {-32768, 0},     {0, 32767}};
  size_t corner = 0;
  for (size_t n = 30; n < record.size(); n += 61) {
    record[n] = corners[corner];
    corner = (corner + 1) % 6;
  }
  return record;
}

std::vector<Sample> scaled(const std::vector<Sample>& record, double factor) {
  std::vector<Sample> result(record.size());
  for (size_t n = 0; n < record.size(); ++n) {
    result[n] = Sample{static_cast<int16_t>(std::lround(record[n].i * factor)),
                       static_cast<int16_t>(std::lround(record[n].q * factor))};
  }
  return result;
}

uint16_t largest_amplitude(const std::vector<Sample>& record) {
  uint16_t largest = 0;
  for (const Sample& sample : record) {
    largest = std::max(largest, kcf_dpd::amplitude(sample));
  }
  return largest;
}

void expect_true(Bench& bench, bool condition, const std::string& what) {
  if (!condition) bench.fail(what);
}

void expect_refused(Bench& bench, bool error, const std::string& what) {
  if (!error) bench.fail(what + " not refused");
}

void expect_accepted(Bench& bench, bool error, const std::string& what) {
  if (error) bench.fail(what + " refused");
}

// STATUS, IRQ_STATUS and the capture counts as software reads them. Every
// read is also compared with the model by the bench.
void expect_capture_status(Bench& bench, uint32_t bits, const std::string& what) {
  const uint32_t status = bench.read(reg::kStatus);
  if ((status & kCaptureBits) != bits) {
    bench.fail(what + ": STATUS " + hex(status, 4) + ", capture bits should be " +
               hex(bits, 4));
  }
}

void expect_counts(Bench& bench, uint32_t captures, uint32_t aborts,
                   const std::string& what) {
  const uint32_t done = bench.read(reg::kStatCaptures);
  const uint32_t aborted = bench.read(reg::kStatAborts);
  if (done != captures || aborted != aborts) {
    bench.fail(what + ": STAT_CAPTURES " + std::to_string(done) + ", STAT_ABORTS " +
               std::to_string(aborted));
  }
}

void expect_irq_status(Bench& bench, uint32_t bits, const std::string& what) {
  const uint32_t status = bench.read(reg::kIrqStatus);
  if (status != bits) bench.fail(what + ": IRQ_STATUS " + hex(status, 2));
}

// CMD.DISARM with its access cycle in the cycle given, which must lie ahead
void disarm_at(Bench& bench, const Pump& pump, uint64_t cycle) {
  if (bench.cycle() + 1 > cycle) bench.fail("disarm cycle already passed");
  run_pumped(bench, pump, [&] { return bench.cycle() + 1 == cycle; }, 1000000,
             "cycle before the disarm");
  bench.start_write(reg::kCmd, reg::kCmdDisarm);
  bench.step();
  bench.step();
  if (bench.apb_busy() || bench.last_error()) bench.fail("CMD.DISARM not accepted at once");
}

void disarm(Bench& bench) {
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdDisarm), "CMD.DISARM");
}

void write_observation(Bench& bench, int idelay, int fdelay, int32_t gain_i,
                       int32_t gain_q) {
  const uint32_t delay = static_cast<uint32_t>(idelay) |
                         (static_cast<uint32_t>(fdelay) << 16);
  expect_accepted(bench, bench.write(reg::kCapDelay, delay), "CAP_DELAY write");
  expect_accepted(bench, bench.write(reg::kCapGainI, static_cast<uint32_t>(gain_i) & 0x3FFFF),
                  "CAP_GAIN_I write");
  expect_accepted(bench, bench.write(reg::kCapGainQ, static_cast<uint32_t>(gain_q) & 0x3FFFF),
                  "CAP_GAIN_Q write");
}

// Reads both captures over APB; the bench compares every word with the model
void read_whole_capture(Bench& bench) {
  if (!obs_model(bench).words_known()) bench.fail("capture words unknown to the model");
  read_capture(bench, false);
  read_capture(bench, true);
}

// Arms with the software trigger and waits for the capture to run
void start_software_capture(Bench& bench, const Pump& pump) {
  CaptureSetup setup;
  write_capture_setup(bench, setup);
  arm(bench);
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdTrigger), "CMD.TRIGGER");
  kcf_dpd::ObsModel& unit = obs_model(bench);
  run_pumped(bench, pump, [&] { return unit.state() == State::kCapture; }, 5000,
             "capture start");
}

// =============================================================================
// A trigger that never comes
// =============================================================================

enum class Stuck { kLevelReset, kExternal, kMarker, kLevelLost };

const char* stuck_name(Stuck stuck) {
  switch (stuck) {
    case Stuck::kLevelReset: return "level at reset value";
    case Stuck::kExternal:   return "external without a pulse";
    case Stuck::kMarker:     return "marker without a marker";
    case Stuck::kLevelLost:  return "level no longer exceeded";
  }
  return "";
}

// Armed with a trigger that does not come, the refused accesses, 20,000
// cycles of traffic with full-scale samples, then CMD.DISARM and a capture
// with new settings
void stuck_then_disarm(TestContext& context, Stuck stuck) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const std::string name = stuck_name(stuck);
  const std::vector<Sample> loud = with_full_scale(scene.feeder().record());
  const std::vector<Sample> quiet = scaled(scene.feeder().record(), 0.1);
  constexpr uint16_t kLostLevel = 0x2000;
  constexpr int kLostDelay = 1000;

  // The lost level runs without full-scale samples and turns the carriers
  // down 20 dB after the arm. The loud beats still queued reach the tap
  // before the fill of D + 8 samples, so their triggers are lost.
  if (stuck == Stuck::kLevelLost) {
    if (largest_amplitude(quiet) >= kLostLevel ||
        largest_amplitude(scene.feeder().record()) <= kLostLevel) {
      bench.fail("the level does not separate the loud and the quiet record");
    }
  } else {
    scene.feeder().set_record(loud);
  }
  scene.observe_linear(short_path());
  scene.reset();
  expect_accepted(bench, bench.write(reg::kIrqMask, reg::kIrqMaskAll), "IRQ_MASK");
  kcf_dpd::ObsModel& unit = obs_model(bench);

  switch (stuck) {
    case Stuck::kLevelReset:
      expect_accepted(bench, bench.write(reg::kCapCtrl, kcf_dpd::kTriggerLevel), "CAP_CTRL");
      break;
    case Stuck::kExternal:
      expect_accepted(bench, bench.write(reg::kCapCtrl, kcf_dpd::kTriggerExternal), "CAP_CTRL");
      break;
    case Stuck::kMarker:
      expect_accepted(bench, bench.write(reg::kCapCtrl, kcf_dpd::kTriggerMarker), "CAP_CTRL");
      break;
    case Stuck::kLevelLost:
      expect_accepted(bench, bench.write(reg::kCapCtrl, kcf_dpd::kTriggerLevel), "CAP_CTRL");
      expect_accepted(bench, bench.write(reg::kCapLevel, kLostLevel), "CAP_LEVEL");
      expect_accepted(bench, bench.write(reg::kCapDelay, kLostDelay), "CAP_DELAY");
      break;
  }
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdArm), "CMD.ARM");
  const uint64_t armed_at = bench.cycle() - 1;
  if (stuck == Stuck::kLevelLost) scene.feeder().set_record(quiet);

  // Traffic on both streams while armed
  Traffic busy;
  busy.gap = 0.1;
  busy.stall = 0.05;
  busy.stall_max = 4;
  busy.orx_gap = 0.1;
  bench.set_traffic(busy);
  scene.run(kLockedChecks);

  // Refused and ignored accesses while armed
  expect_refused(bench, bench.write(reg::kCapCtrl, 0), "CAP_CTRL write while armed");
  expect_refused(bench, bench.write(reg::kCapLevel, 0x1000), "CAP_LEVEL write while armed");
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdArm), "CMD.ARM while armed");
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdTrigger), "CMD.TRIGGER while armed");
  bool error = false;
  bench.read(reg::cap_tx(0), &error);
  expect_refused(bench, error, "CAP_TX[0] read while armed");
  expect_refused(bench, bench.write(reg::kCapDelay, 7), "CAP_DELAY write while armed");
  expect_refused(bench, bench.write(reg::kCapGainI, 0x8000), "CAP_GAIN_I write while armed");
  expect_refused(bench, bench.write(reg::kCapGainQ, 0x100), "CAP_GAIN_Q write while armed");
  expect_refused(bench, bench.write(reg::kCtrl, reg::kCtrlBypass | reg::kCtrlTxTap),
                 "TX_TAP change while armed");
  bench.read(reg::cap_obs(4095), &error);
  expect_refused(bench, error, "CAP_OBS[4095] read while armed");
  expect_refused(bench, bench.write(reg::kCmd, reg::kCmdAlign), "CMD.ALIGN while armed");

  run_pumped(bench, scene.pump(), [&] { return bench.cycle() >= armed_at + kArmedWait; },
             kArmedWait, "end of the armed wait");
  if (unit.state() != State::kArmed) bench.fail(name + ": the trigger came after all");
  const uint32_t armed_status = bench.read(reg::kStatus);
  if (armed_status != reg::kStatusArmed) {
    bench.fail(name + ": STATUS " + hex(armed_status, 4) + " after the armed wait");
  }
  bench.note(name + ": armed for " + std::to_string(bench.cycle() - armed_at) +
             " cycles, " + std::to_string(unit.tap_samples()) + " tap samples");

  // Disarm, and the next access is decided on Idle
  const int next_source = stuck == Stuck::kExternal ? kcf_dpd::kTriggerExternal
                          : stuck == Stuck::kMarker ? kcf_dpd::kTriggerMarker
                                                    : kcf_dpd::kTriggerLevel;
  disarm(bench);
  expect_accepted(bench, bench.write(reg::kCapCtrl, static_cast<uint32_t>(next_source)),
                  "CAP_CTRL write in the access after the disarm");
  expect_capture_status(bench, 0, name + ", after the disarm");
  expect_irq_status(bench, 0, name + ", after the disarm");
  expect_counts(bench, 0, 0, name + ", after the disarm");
  expect_true(bench, !bench.model().registers().irq(), name + ": irq after the disarm");

  // Settings, TX_TAP and the window are open again
  std::mt19937_64& rng = scene.rng();
  const int idelay = std::uniform_int_distribution<int>(0, 600)(rng);
  const int fdelay = std::uniform_int_distribution<int>(0, 63)(rng);
  const Complex gain = std::polar(0.5 + std::uniform_real_distribution<double>(0.0, 1.0)(rng),
                                  std::uniform_real_distribution<double>(-3.1, 3.1)(rng));
  write_observation(bench, idelay, fdelay, gain_code(gain.real()), gain_code(gain.imag()));
  const bool output_tap = stuck == Stuck::kExternal || stuck == Stuck::kLevelLost;
  expect_accepted(bench,
                  bench.write(reg::kCtrl, reg::kCtrlBypass | (output_tap ? reg::kCtrlTxTap : 0)),
                  "TX_TAP change after the disarm");
  bench.read(reg::cap_tx(0), &error);
  expect_accepted(bench, error, "CAP_TX[0] read after the disarm");
  bench.read(reg::cap_obs(4095), &error);
  expect_accepted(bench, error, "CAP_OBS[4095] read after the disarm");
  expect_refused(bench, bench.write(reg::kCmd, reg::kCmdAlign), "CMD.ALIGN without a capture");
  scene.run(300);
  expect_capture_status(bench, 0, name + ", 300 cycles after the disarm");

  // A new arm with new settings completes
  uint16_t level = 0x1000;
  if (stuck == Stuck::kLevelLost) level = static_cast<uint16_t>(largest_amplitude(quiet) - 1);
  if (stuck == Stuck::kMarker) {
    std::set<size_t> markers;
    const size_t beats = scene.feeder().record().size() / static_cast<size_t>(bench.lanes());
    for (size_t beat = 500; beat < beats; beat += 1001) markers.insert(beat);
    scene.feeder().set_markers(markers);
  }
  expect_accepted(bench, bench.write(reg::kCapLevel, level), "CAP_LEVEL write");
  bench.set_traffic(Traffic{});
  scene.run(400);
  arm(bench);
  if (next_source == kcf_dpd::kTriggerExternal) {
    scene.run(std::uniform_int_distribution<int>(0, 900)(rng));
    bench.pulse_trigger();
  }
  if (!wait_capture_end(bench, scene.pump(), 400000)) {
    bench.fail(name + ": capture after the disarm not valid");
  }
  const kcf_dpd::CaptureSettings& taken = unit.capture_settings();
  if (taken.idelay != idelay || taken.fdelay != fdelay || taken.source != next_source ||
      taken.level != level || taken.tx_tap != output_tap) {
    bench.fail(name + ": the arm did not take the settings written after the disarm");
  }
  bench.note(name + ": capture after the disarm at tap sample " +
             std::to_string(unit.start_tap_sample()) + ", lane " +
             std::to_string(unit.start_lane()) + ", D " + std::to_string(idelay) + " f " +
             std::to_string(fdelay));
  read_whole_capture(bench);
  expect_counts(bench, 1, 0, name + ", after the capture");
  expect_irq_status(bench, reg::kIrqCaptureDone, name + ", after the capture");
}

}  // namespace

KCF_DPD_TEST(capture_disarm_level, 6601) {
  stuck_then_disarm(context, Stuck::kLevelReset);
}

KCF_DPD_TEST(capture_disarm_external, 6602) {
  stuck_then_disarm(context, Stuck::kExternal);
}

KCF_DPD_TEST(capture_disarm_marker, 6603) {
  stuck_then_disarm(context, Stuck::kMarker);
}

KCF_DPD_TEST(capture_disarm_level_lost, 6604) {
  stuck_then_disarm(context, Stuck::kLevelLost);
}

// =============================================================================
// Disarm against other events of its cycle
// =============================================================================

KCF_DPD_TEST(capture_disarm_meets, 6605) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(short_path());
  scene.reset();
  expect_accepted(bench, bench.write(reg::kIrqMask, reg::kIrqMaskAll), "IRQ_MASK");
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const Pump& pump = scene.pump();
  const kcf_dpd::Config& config = bench.config();

  // A running capture: stopped, nothing counted, no pulse up to c_end
  write_observation(bench, 21, 17, 0xE000, 0x1800);
  start_software_capture(bench, pump);
  const uint64_t end = unit.start_cycle() + static_cast<uint64_t>(kcf_dpd::capture_span(
                                                config, unit.start_lane()));
  scene.run(700);
  disarm(bench);
  expect_true(bench, unit.state() == State::kIdle && unit.disarms() == 1,
              "model not idle after a disarm in Capture");
  expect_capture_status(bench, 0, "disarm in Capture");
  bool error = false;
  bench.read(reg::cap_tx(1000), &error);
  expect_accepted(bench, error, "CAP_TX read after a stopped capture");
  run_pumped(bench, pump, [&] { return bench.cycle() > end + 50; }, 10000, "past c_end");
  expect_capture_status(bench, 0, "past the c_end of the stopped capture");
  expect_irq_status(bench, 0, "past the c_end of the stopped capture");
  expect_counts(bench, 0, 0, "stopped capture");
  expect_refused(bench, bench.write(reg::kCmd, reg::kCmdAlign), "CMD.ALIGN after a stop");

  // External trigger in the disarm cycle, with the fill done and the tap
  // moving in that cycle
  CaptureSetup external;
  external.source = kcf_dpd::kTriggerExternal;
  write_capture_setup(bench, external);
  arm(bench);
  scene.run(200);
  scene.feeder().pump();
  bench.start_write(reg::kCmd, reg::kCmdDisarm);
  bench.step();
  bench.pulse_trigger();
  const int64_t taps_before = unit.tap_samples();
  bench.step();
  if (bench.apb_busy() || bench.last_error()) bench.fail("CMD.DISARM with a trigger");
  if (unit.tap_samples() == taps_before) bench.fail("no tap move in the disarm cycle");
  expect_true(bench, unit.state() == State::kIdle, "model not idle after the trigger");
  scene.run(100);
  expect_capture_status(bench, 0, "trigger in the disarm cycle");

  // A remembered software trigger with the first tap move in the disarm
  // cycle. The input runs dry first, so the pipeline and the tap stand still.
  write_capture_setup(bench, CaptureSetup{});
  arm(bench);
  scene.run(200);
  scene.feeder().pause();
  bench.run_until(
      [&] { return bench.input_pending() == 0 && bench.model().input_slice_count() == 0; },
      2000, "input drained");
  bench.run(4);
  const int64_t frozen = unit.tap_samples();
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdTrigger), "CMD.TRIGGER");
  expect_true(bench, unit.state() == State::kArmed && unit.tap_samples() == frozen,
              "trigger not held while the tap stands still");
  scene.feeder().resume();
  scene.feeder().pump(1);
  bench.start_write(reg::kCmd, reg::kCmdDisarm);
  bench.step();
  const int64_t held = unit.tap_samples();
  bench.step();
  if (bench.apb_busy() || bench.last_error()) bench.fail("CMD.DISARM with a held trigger");
  if (held != frozen || unit.tap_samples() == held) {
    bench.fail("the first tap move is not in the disarm cycle");
  }
  expect_true(bench, unit.state() == State::kIdle, "model not idle after the held trigger");
  scene.run(100);
  expect_capture_status(bench, 0, "held trigger and disarm");

  // Disarm in cycle c_end: no done, not valid
  write_observation(bench, 5, 40, 0x10000, 0);
  start_software_capture(bench, pump);
  const uint64_t last = unit.start_cycle() + static_cast<uint64_t>(kcf_dpd::capture_span(
                                                 config, unit.start_lane()));
  disarm_at(bench, pump, last);
  expect_true(bench, unit.state() == State::kIdle && !unit.valid() && unit.completions() == 0,
              "model after a disarm in c_end");
  scene.run(20);
  expect_capture_status(bench, 0, "disarm in c_end");
  expect_irq_status(bench, 0, "disarm in c_end");
  expect_counts(bench, 0, 0, "disarm in c_end");

  // Disarm with an observation gap in its cycle: no aborting, not aborted
  start_software_capture(bench, pump);
  const uint64_t gap = bench.cycle() + 400;
  scene.feed().gap_at(gap);
  disarm_at(bench, pump, gap);
  expect_true(bench, unit.state() == State::kIdle && !unit.aborted() && unit.aborts() == 0,
              "model after a disarm with a gap");
  scene.run(20);
  expect_capture_status(bench, 0, "disarm with an observation gap");
  expect_irq_status(bench, 0, "disarm with an observation gap");
  expect_counts(bench, 0, 0, "disarm with an observation gap");

  // Disarm while an alignment runs and in its completion cycle, whose
  // write-back clears the valid capture
  write_observation(bench, 0, 0, 0x10000, 0);
  if (!capture_now(bench, pump, CaptureSetup{})) bench.fail("capture for the alignment");
  read_whole_capture(bench);
  write_align_setup(bench, -8, 64, true);
  expect_accepted(bench, bench.write(reg::kCmd, reg::kCmdAlign), "CMD.ALIGN");
  disarm(bench);
  expect_capture_status(bench, reg::kStatusCaptureValid, "disarm while aligning");
  expect_true(bench, unit.align_busy(), "alignment stopped by a disarm");
  disarm_at(bench, pump, unit.align_end_cycle());
  if (!unit.result().written_back) bench.fail("alignment not written back");
  bench.run(16);
  const uint32_t status = bench.read(reg::kStatus);
  if ((status & (reg::kStatusAlignValid | reg::kStatusCaptureValid | reg::kStatusAlignBusy)) !=
      reg::kStatusAlignValid) {
    bench.fail("STATUS " + hex(status, 4) + " after a disarm in the completion cycle");
  }
  AlignRun composed;
  read_capture_settings(bench, composed);
  bench.note("written back with a disarm in its cycle: D " + std::to_string(composed.idelay) +
             " f " + std::to_string(composed.fdelay));
  expect_irq_status(bench, reg::kIrqCaptureDone | reg::kIrqAlignDone, "after the alignment");

  // A clean capture at the end
  if (!capture_now(bench, pump, CaptureSetup{})) bench.fail("last capture");
  read_whole_capture(bench);
  expect_counts(bench, 2, 0, "at the end");
}

// =============================================================================
// Disarm in Idle and with other command bits
// =============================================================================

KCF_DPD_TEST(capture_disarm_commands, 6606) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  scene.observe_linear(short_path());
  scene.reset();
  expect_accepted(bench, bench.write(reg::kIrqMask, reg::kIrqMaskAll), "IRQ_MASK");
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const Pump& pump = scene.pump();
  const uint32_t combined[] = {0x21, 0x22, 0x24, 0x28, 0x30, 0x3F, 0xFFFFFFE1, 0x80000022};

  // Disarm in Idle before any capture
  disarm(bench);
  expect_capture_status(bench, 0, "disarm after reset");

  // Valid capture: a disarm in Idle changes nothing
  write_observation(bench, 9, 31, 0xF000, -0x0800);
  if (!capture_now(bench, pump, CaptureSetup{})) bench.fail("first capture");
  read_whole_capture(bench);
  disarm(bench);
  expect_capture_status(bench, reg::kStatusCaptureValid, "disarm in Idle, capture valid");
  expect_true(bench, unit.words_known(), "words lost by a disarm in Idle");
  for (int n = 0; n < 64; ++n) {
    bench.read(reg::cap_tx(n * 61));
    bench.read(reg::cap_obs(4095 - n * 59));
  }

  // Disarm with another bit: refused, no swap, no arm, no alignment, no clear
  for (const uint32_t bits : combined) {
    expect_refused(bench, bench.write(reg::kCmd, bits), "CMD " + hex(bits));
    scene.run(5);
  }
  const uint32_t idle_status = bench.read(reg::kStatus);
  if (idle_status != reg::kStatusCaptureValid) {
    bench.fail("STATUS " + hex(idle_status, 4) + " after refused commands in Idle");
  }
  expect_counts(bench, 1, 0, "refused commands in Idle");
  expect_true(bench, bench.read(reg::kStatSwaps) == 0, "STAT_SWAPS after refused commands");

  // The same while armed, then a disarm with reserved bits set
  CaptureSetup marker;
  marker.source = kcf_dpd::kTriggerMarker;
  write_capture_setup(bench, marker);
  arm(bench);
  for (const uint32_t bits : combined) {
    expect_refused(bench, bench.write(reg::kCmd, bits), "CMD " + hex(bits) + " while armed");
  }
  expect_capture_status(bench, reg::kStatusArmed, "refused commands while armed");
  expect_accepted(bench, bench.write(reg::kCmd, 0xFFFFFFE0), "CMD.DISARM with reserved bits");
  expect_capture_status(bench, 0, "disarm with reserved bits");

  // Arm and disarm back to back, each decided on the state of its cycle
  for (int round = 0; round < 4; ++round) {
    arm(bench);
    disarm(bench);
    disarm(bench);
  }
  expect_capture_status(bench, 0, "arm and disarm back to back");
  expect_counts(bench, 1, 0, "arm and disarm back to back");

  // Aborted capture: a disarm in Idle keeps CAPTURE_ABORTED
  start_software_capture(bench, pump);
  scene.feed().gap_at(bench.cycle() + 100);
  if (wait_capture_end(bench, pump)) bench.fail("capture with a gap completed");
  disarm(bench);
  expect_capture_status(bench, reg::kStatusCaptureAborted, "disarm after an abort");
  expect_counts(bench, 1, 1, "disarm after an abort");
  expect_irq_status(bench, reg::kIrqCaptureDone | reg::kIrqError, "disarm after an abort");
}

// =============================================================================
// Random commands under traffic
// =============================================================================

KCF_DPD_TEST(capture_disarm_random, 6607) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  const size_t beats = scene.feeder().record().size() / static_cast<size_t>(bench.lanes());
  std::set<size_t> markers;
  for (size_t beat = 300; beat < beats; beat += 777) markers.insert(beat);
  scene.feeder().set_markers(markers);
  scene.observe_linear(short_path());
  scene.reset();
  expect_accepted(bench, bench.write(reg::kIrqMask, reg::kIrqMaskAll), "IRQ_MASK");
  write_align_setup(bench, -8, 16, true);
  kcf_dpd::ObsModel& unit = obs_model(bench);
  std::mt19937_64& rng = scene.rng();

  std::uniform_int_distribution<int> action(0, 99);
  std::uniform_int_distribution<int> pause(0, 20);
  std::uniform_int_distribution<int> wait(0, 5000);
  const uint16_t levels[] = {0x1000, 0x2800, 0x4000, 0x8000, 0xFFFF};
  Traffic busy;
  busy.gap = 0.05;
  busy.stall = 0.02;
  busy.stall_max = 3;
  busy.orx_gap = 0.02;
  uint64_t from_armed = 0;
  uint64_t from_capture = 0;
  uint64_t in_idle = 0;

  for (int round = 0; round < 1500; ++round) {
    const int choice = action(rng);
    if (choice < 8) {
      bench.write(reg::kCapCtrl, static_cast<uint32_t>(rng() & 3));
    } else if (choice < 13) {
      bench.write(reg::kCapLevel, levels[rng() % 5]);
    } else if (choice < 17) {
      bench.write(reg::kCapDelay, static_cast<uint32_t>(rng() & 0x003F00FF));
    } else if (choice < 19) {
      bench.write(reg::kCapGainI, static_cast<uint32_t>(0x8000 + (rng() & 0xFFFF)));
    } else if (choice < 29) {
      bench.write(reg::kCmd, reg::kCmdArm);
    } else if (choice < 37) {
      const State before = unit.state();
      const uint64_t disarms = unit.disarms();
      bench.write(reg::kCmd, reg::kCmdDisarm);
      if (unit.disarms() != disarms) {
        (before == State::kCapture ? from_capture : from_armed)++;
      } else {
        ++in_idle;
      }
    } else if (choice < 44) {
      bench.write(reg::kCmd, reg::kCmdTrigger);
    } else if (choice < 50) {
      bench.pulse_trigger();
    } else if (choice < 53) {
      bench.write(reg::kCtrl, reg::kCtrlBypass | ((rng() & 1) ? reg::kCtrlTxTap : 0));
    } else if (choice < 61) {
      bench.read(reg::kStatus);
    } else if (choice < 65) {
      bench.read((rng() & 1) ? reg::cap_tx(static_cast<int>(rng() % 4096))
                             : reg::cap_obs(static_cast<int>(rng() % 4096)));
    } else if (choice < 70) {
      bench.write(reg::kCmd, reg::kCmdAlign);
    } else if (choice < 72) {
      bench.write(reg::kCmd, static_cast<uint32_t>(rng() & 0x3E));
    } else if (choice < 74) {
      bench.read((rng() & 1) ? reg::kStatCaptures : reg::kStatAborts);
    } else if (choice < 76) {
      bench.set_traffic((rng() & 3) == 0 ? busy : Traffic{});
    } else if (choice < 86) {
      scene.run(static_cast<uint64_t>(wait(rng)));
    }
    scene.run(static_cast<uint64_t>(pause(rng)));
  }
  bench.note(std::to_string(from_armed) + " disarms in Armed, " +
             std::to_string(from_capture) + " in Capture and " + std::to_string(in_idle) +
             " in Idle; " + std::to_string(unit.completions()) + " captures completed, " +
             std::to_string(unit.aborts()) + " aborted, " + std::to_string(unit.alignments()) +
             " alignments");
  if (from_armed == 0 || from_capture == 0 || unit.completions() == 0 ||
      unit.alignments() == 0) {
    bench.fail("the random commands missed a disarm in Armed or Capture, a capture or an "
               "alignment");
  }

  // Back to a clean capture, read whole
  bench.set_traffic(Traffic{});
  run_pumped(bench, scene.pump(), [&] { return !unit.align_busy(); }, 600000,
             "end of the alignment");
  disarm(bench);
  write_observation(bench, 40, 8, 0x10000, 0);
  if (!capture_now(bench, scene.pump(), CaptureSetup{})) bench.fail("last capture");
  read_whole_capture(bench);
}

}  // namespace kcf_dpd_tb
