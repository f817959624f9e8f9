// =============================================================================
// kcf_dpd_tb_obs_steps.cpp
// Stream feeds and capture and alignment steps for tests
// =============================================================================

#include <algorithm>
#include <cmath>

#include "kcf_dpd_tb_obs.h"

namespace kcf_dpd_tb {

namespace {

constexpr uint32_t kCapDelayIdelay = 0x3FF;
constexpr uint64_t kApbSlack = 16;

}  // namespace

kcf_dpd::ObsModel& obs_model(Bench& bench) {
  auto* unit = dynamic_cast<kcf_dpd::ObsModel*>(&bench.model().obs());
  if (unit == nullptr) bench.fail("the capture model is not linked");
  return *unit;
}

// =============================================================================
// Transmit feed
// =============================================================================

Feeder::Feeder(Bench& bench, std::vector<Sample> record) : bench_(bench) {
  set_record(std::move(record));
}

void Feeder::set_record(std::vector<Sample> record) {
  if (record.empty() || record.size() % bench_.lanes() != 0) {
    bench_.fail("feed record is not whole beats");
  }
  record_ = std::move(record);
}

void Feeder::pump(size_t ahead) {
  if (!active_) return;
  const size_t lanes = static_cast<size_t>(bench_.lanes());
  const size_t beats = record_.size() / lanes;
  while (bench_.input_pending() < ahead) {
    const size_t position = next_beat_ % beats;
    Beat beat{};
    for (size_t lane = 0; lane < lanes; ++lane) {
      beat[lane] = record_[position * lanes + lane];
    }
    bench_.send(beat, markers_.count(position) != 0);
    ++next_beat_;
  }
}

// =============================================================================
// Observation feed
// =============================================================================

ObsFeed::ObsFeed(Bench& bench) : bench_(bench) { install(); }

void ObsFeed::install() {
  bench_.set_orx_source(
      [this](uint64_t cycle, Beat& beat) { return offer(cycle, beat); });
}

bool ObsFeed::offer(uint64_t cycle, Beat& beat) {
  if (!enabled_ || period_.empty() || gaps_.count(cycle) != 0) return false;

  // The tap beat of this cycle is input beat steps - N, when a step moves a
  // real beat out of stage N - 1
  kcf_dpd::Model& model = bench_.model();
  const uint64_t steps = model.counters().steps;
  const uint64_t latency = static_cast<uint64_t>(bench_.latency());
  if (model.step_now() && steps >= latency) {
    last_beat_ = static_cast<int64_t>(steps - latency);
  }
  const int lanes = bench_.lanes();
  const int64_t length = static_cast<int64_t>(period_.size());
  for (int lane = 0; lane < lanes; ++lane) {
    beat[lane] = period_[static_cast<size_t>((last_beat_ * lanes + lane) % length)];
  }
  return true;
}

std::vector<Sample> observe_period(const Signal& transmit, const PaModel* pa,
                                   ObservationPath& path) {
  // Three periods, so that memory and delay wrap around, and the middle kept
  const size_t length = transmit.size();
  Signal repeated;
  repeated.reserve(3 * length);
  for (int copy = 0; copy < 3; ++copy) {
    repeated.insert(repeated.end(), transmit.begin(), transmit.end());
  }
  const Signal driven = pa != nullptr ? pa->apply(repeated) : repeated;
  const std::vector<Sample> observed = path.apply(driven);
  return std::vector<Sample>(observed.begin() + length, observed.begin() + 2 * length);
}

// =============================================================================
// Capture and alignment steps
// =============================================================================

void run_pumped(Bench& bench, const Pump& pump, const std::function<bool()>& done,
                uint64_t limit, const std::string& what) {
  for (uint64_t n = 0; n < limit; ++n) {
    if (pump) pump();
    if (done()) return;
    bench.step();
  }
  if (!done()) bench.fail(what + " not reached in " + std::to_string(limit) + " cycles");
}

void write_capture_setup(Bench& bench, const CaptureSetup& setup) {
  const uint32_t ctrl = bench.read(reg::kCtrl);
  const uint32_t tap = setup.tx_tap ? reg::kCtrlTxTap : 0;
  if (bench.write(reg::kCtrl, (ctrl & ~reg::kCtrlTxTap) | tap)) {
    bench.fail("CTRL write refused");
  }
  if (bench.write(reg::kCapCtrl, static_cast<uint32_t>(setup.source)) ||
      bench.write(reg::kCapLevel, setup.level)) {
    bench.fail("capture setting write refused");
  }
}

void arm(Bench& bench) {
  if (bench.write(reg::kCmd, reg::kCmdArm)) bench.fail("CMD.ARM refused");
}

bool wait_capture_end(Bench& bench, const Pump& pump, uint64_t limit) {
  // Idle after an arm means completed or aborted, possibly already
  kcf_dpd::ObsModel& unit = obs_model(bench);
  run_pumped(
      bench, pump, [&] { return unit.state() == kcf_dpd::ObsModel::State::kIdle; },
      limit, "end of the capture");

  // STATUS as software sees it, checked against the model by the bench
  bench.run(2);
  const uint32_t status = bench.read(reg::kStatus);
  return (status & reg::kStatusCaptureValid) != 0;
}

bool capture_now(Bench& bench, const Pump& pump, const CaptureSetup& setup) {
  write_capture_setup(bench, setup);
  if (pump) pump();
  arm(bench);
  if (setup.source == kcf_dpd::kTriggerSoftware) {
    // Any trigger before the fill is remembered
    if (bench.write(reg::kCmd, reg::kCmdTrigger)) bench.fail("CMD.TRIGGER refused");
  } else if (setup.source == kcf_dpd::kTriggerExternal) {
    bench.pulse_trigger();
  }
  return wait_capture_end(bench, pump);
}

std::vector<Sample> read_capture(Bench& bench, bool observation) {
  std::vector<Sample> words(kcf_dpd::kCaptureSamples);
  for (int n = 0; n < kcf_dpd::kCaptureSamples; ++n) {
    bool error = false;
    const uint32_t word =
        bench.read(observation ? reg::cap_obs(n) : reg::cap_tx(n), &error);
    if (error) bench.fail("capture read " + std::to_string(n) + " refused");
    words[n] = kcf_dpd::unpack_sample(word);
  }
  return words;
}

void write_align_setup(Bench& bench, int first, int count, bool write_back,
                       uint16_t floor) {
  const uint32_t range = (static_cast<uint32_t>(first) & 0x7FF) |
                         (static_cast<uint32_t>(count) << 16);
  if (bench.write(reg::kAlignRange, range) ||
      bench.write(reg::kAlignCtrl, write_back ? 1 : 0) ||
      bench.write(reg::kAlignFloor, floor)) {
    bench.fail("alignment setting write refused");
  }
}

void read_capture_settings(Bench& bench, AlignRun& run) {
  const uint32_t delay = bench.read(reg::kCapDelay);
  run.idelay = static_cast<int>(delay & kCapDelayIdelay);
  run.fdelay = static_cast<int>((delay >> 16) & 0x3F);
  run.cap_gain_i = kcf_dpd::sign_extend(bench.read(reg::kCapGainI), 18);
  run.cap_gain_q = kcf_dpd::sign_extend(bench.read(reg::kCapGainQ), 18);
}

AlignRun align_now(Bench& bench, const Pump& pump) {
  AlignRun run;
  kcf_dpd::ObsModel& unit = obs_model(bench);
  const uint64_t before = unit.alignments();
  bool error = bench.write(reg::kCmd, reg::kCmdAlign);
  run.accepted = !error;
  if (!run.accepted) return run;
  const uint64_t start = unit.align_start_cycle();

  run_pumped(bench, pump, [&] { return unit.alignments() != before; }, 600000,
             "end of the alignment");
  run.cycles = unit.align_end_cycle() - start;
  run.written_back = unit.result().written_back;

  // Results as software reads them, checked against the model by the bench
  bench.run(kApbSlack);
  const uint32_t status = bench.read(reg::kStatus);
  run.not_found = (status & reg::kStatusAlignNotFound) != 0;
  const uint32_t lag = bench.read(reg::kAlignLag);
  run.lag = kcf_dpd::sign_extend(lag, 11);
  run.frac = static_cast<int>((lag >> 16) & 0x3F);
  run.gain_i = kcf_dpd::sign_extend(bench.read(reg::kAlignGainI), 18);
  run.gain_q = kcf_dpd::sign_extend(bench.read(reg::kAlignGainQ), 18);
  run.metric = static_cast<uint16_t>(bench.read(reg::kAlignMetric));
  read_capture_settings(bench, run);
  if ((status & reg::kStatusAlignValid) == 0) bench.fail("no alignment result");
  return run;
}

AlignSearch align_search(Bench& bench, const Pump& pump, const CaptureSetup& setup) {
  constexpr int kSearchLags = 512;
  constexpr int kStep = 504;
  AlignSearch search;

  // Coarse search, range by range
  int first = -8;
  while (!search.found) {
    if (first > 1021) bench.fail("no range of the search found the path");
    ++search.ranges;
    if (!capture_now(bench, pump, setup)) bench.fail("capture for the alignment aborted");
    write_align_setup(bench, first, std::min(kSearchLags, 1024 - first), true);
    const AlignRun run = align_now(bench, pump);
    if (!run.accepted) bench.fail("CMD.ALIGN refused on a valid capture");
    search.runs.push_back(run);
    search.most_runs_per_range = 1;
    if (run.not_found) {
      first += kStep;
    } else {
      search.found = true;
    }
  }

  // Refinement on a capture taken with the composed settings, the second run
  // for the path found
  search.most_runs_per_range = 2;
  if (!capture_now(bench, pump, setup)) bench.fail("capture for the refinement aborted");
  write_align_setup(bench, -4, 16, true);
  const AlignRun refine = align_now(bench, pump);
  search.runs.push_back(refine);
  search.found = !refine.not_found;
  return search;
}

Complex gain_value(int32_t gain_i, int32_t gain_q) {
  return Complex(gain_i / 65536.0, gain_q / 65536.0);
}

int32_t gain_code(double value) {
  return static_cast<int32_t>(std::clamp(std::nearbyint(value * 65536.0), -131072.0, 131071.0));
}

double aligned_nmse_db(const std::vector<Sample>& tx, const std::vector<Sample>& obs) {
  double error = 0.0;
  double power = 0.0;
  for (size_t k = 0; k < tx.size(); ++k) {
    const Complex reference(tx[k].i, tx[k].q);
    const Complex observed(obs[k].i, obs[k].q);
    error += std::norm(observed - reference);
    power += std::norm(reference);
  }
  return power_db(error / power);
}

// =============================================================================
// Scene
// =============================================================================

CarrierPlan plan_for(const Bench& bench, int carriers, double rms_dbfs) {
  CarrierPlan plan;
  plan.sample_rate = bench.sample_rate();
  plan.offsets_hz = carriers == 2 ? std::vector<double>{-50e6, 50e6}
                                  : std::vector<double>{0.0};
  plan.rms_dbfs = rms_dbfs;
  return plan;
}

// The carriers draw from their own generator, seeded apart from the scene's
Scene::Scene(Bench& bench, uint64_t seed, const CarrierPlan& plan, int symbols)
    : bench_(bench),
      rng_(seed),
      carriers_(plan, seed ^ 0x5DEECE66Dull),
      feeder_(bench, [&] {
        carriers_.add_symbols(symbols);
        return carriers_.samples();
      }()),
      feed_(bench) {
  pump_ = [this] { feeder_.pump(); };
}

void Scene::observe_linear(const PathSettings& path) {
  ObservationPath observation(path, rng_());
  feed_.set_period(observe_period(carriers_.signal(), nullptr, observation));
}

void Scene::reset() {
  bench_.reset();
  feeder_.restart();
  feed_.install();
  feed_.restart();
  feeder_.pump();
}

void Scene::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) {
    feeder_.pump();
    bench_.step();
  }
}

}  // namespace kcf_dpd_tb
