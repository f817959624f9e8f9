// =============================================================================
// kcf_tb_fair.cpp
// Carrier weight loop tests at the top level
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "kcf_tb_study.h"
#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr uint32_t kCenterOne     = 0x00004000;  // (16384, 0), exactly 1.0
constexpr int64_t  kWeightOne     = int64_t{1} << 17;
constexpr uint64_t kSnapshotBeats = 6000;  // into a window of kWindowBeats
constexpr uint64_t kCommitBeats   = 3500;  // after the update and its pass
constexpr double   kSpreadLimit   = 1.15;
constexpr int      kLogWeightOne  = 2048;  // Q5.11

// Exponent steps of the normalization, K_i for bit i of the fraction
constexpr int64_t kExpSteps[11] = {131028, 130983, 130895, 130718, 130364, 129660,
                                   128263, 125515, 120194, 110218, 92682};

// =============================================================================
// Register views
// =============================================================================

struct LoopState {
  std::vector<int16_t> evm;
  std::vector<int16_t> log_weight;
  std::vector<uint32_t> weight;
  uint32_t flags = 0;
  uint32_t center = 0;

  bool operator==(const LoopState& other) const {
    return evm == other.evm && log_weight == other.log_weight && weight == other.weight &&
           flags == other.flags && center == other.center;
  }
};

// Every read is also checked against the model by the bench
LoopState read_loop(Bench& bench) {
  LoopState state;
  for (int k = 0; k < bench.config().carriers; ++k) {
    state.evm.push_back(static_cast<int16_t>(bench.read(reg::car_evm(k))));
    state.weight.push_back(bench.read(reg::car_weight(k)));
    state.log_weight.push_back(static_cast<int16_t>(bench.read(reg::car_logw(k))));
  }
  state.flags = bench.read(reg::kFlags);
  state.center = bench.read(reg::kPulseCenter);
  return state;
}

std::string describe(const LoopState& state) {
  std::string text = "logw";
  for (int16_t value : state.log_weight) text += " " + std::to_string(value);
  text += ", weight";
  for (uint32_t value : state.weight) text += " " + std::to_string(value);
  text += ", evm";
  for (int16_t value : state.evm) text += " " + std::to_string(value);
  return text + ", flags " + hex(state.flags, 2);
}

// Snapshot of one window, with its flags cleared afterwards
LoopState window_snapshot(Bench& bench, int window) {
  const LoopState state = read_loop(bench);
  if (state.center != kCenterOne) {
    bench.fail("window " + std::to_string(window) + ": PULSE_CENTER " + hex(state.center) +
               ", expected exactly " + hex(kCenterOne));
  }
  if (state.flags != 0) bench.write(reg::kFlags, state.flags);
  return state;
}

void expect_flags(Bench& bench, const LoopState& state, uint32_t flags, int window) {
  if (state.flags != flags) {
    bench.fail("window " + std::to_string(window) + ": FLAGS " + hex(state.flags, 2) +
               ", expected " + hex(flags, 2));
  }
}

// Four carriers over 10 dB of power and 2:1 of budget, as in fairness
Setup spread_setup(Bench& bench) {
  const double offsets[] = {-300e6, -120e6, 60e6, 260e6};
  const double powers[] = {0.0, -3.0, -6.5, -10.0};
  const double budgets[] = {0.06, 0.04, 0.08, 0.05};
  const int widths[] = {100, 60, 80, 40};
  Setup setup;
  for (int k = 0; k < 4; ++k) {
    CarrierSpec carrier = one_carrier(bench, widths[k], offsets[k]);
    carrier.power_db = powers[k];
    carrier.budget = budgets[k];
    setup.carriers.push_back(carrier);
  }
  setup.rms_dbfs = -13.0;
  setup.threshold_db = 6.0;
  return setup;
}

// Table writes of a setup with only some of its carriers enabled
std::vector<RegisterWrite> subset_writes(Scenario& scenario, const Setup& setup,
                                         const std::vector<int>& enabled) {
  std::vector<RegisterWrite> writes = scenario.table_writes(setup);
  for (RegisterWrite& write : writes) {
    for (int k = 0; k < static_cast<int>(setup.carriers.size()); ++k) {
      const bool keep = std::find(enabled.begin(), enabled.end(), k) != enabled.end();
      if (write.first == reg::car_config(k) && !keep) write.second &= ~1u;
    }
  }
  return writes;
}

// =============================================================================
// Commit placement from the register values
// =============================================================================

struct TableEntry {
  bool enable = false;
  int64_t budget = 0;
  int64_t energy = 0;
};

struct LoopInputs {
  std::vector<TableEntry> in_force;
  std::vector<TableEntry> committed;
  std::vector<int64_t> log_weight;
  std::vector<int64_t> power;
  int64_t floor = 0;
  int64_t ceiling = 0;
};

struct LoopResult {
  std::vector<int64_t> log_weight;
  std::vector<int64_t> weight;
};

// Truncating base-2 logarithm with LSB 2^-16
int64_t log2_fixed(uint64_t x) {
  if (x == 0) return 0;
  const int n = 63 - __builtin_clzll(x);
  uint64_t m = n < 17 ? x << (17 - n) : x >> (n - 17);
  int64_t fraction = 0;
  for (int j = 1; j <= 16; ++j) {
    const uint64_t square = m * m;
    if (square >= (uint64_t{1} << 35)) {
      fraction |= int64_t{1} << (16 - j);
      m = square >> 18;
    } else {
      m = square >> 17;
    }
  }
  return (int64_t{n} << 16) + fraction;
}

int64_t divide(int64_t x, int64_t n) { return n == 0 ? 0 : x / n; }

TableEntry read_entry(Bench& bench, uint32_t config_addr, uint32_t budget_addr) {
  const uint32_t config = bench.read(config_addr);
  const int slot = static_cast<int>((config >> 8) & 0xF) % bench.config().slots;
  TableEntry entry;
  entry.enable = (config & 1u) != 0;
  entry.budget = bench.read(budget_addr) & 0xFFFF;
  entry.energy = bench.read(reg::slot_energy(slot)) & 0xFFFFFF;
  return entry;
}

LoopInputs read_inputs(Bench& bench) {
  LoopInputs inputs;
  for (int k = 0; k < bench.config().carriers; ++k) {
    inputs.in_force.push_back(read_entry(bench, reg::act_config(k), reg::act_budget(k)));
    inputs.committed.push_back(read_entry(bench, reg::car_config(k), reg::car_budget(k)));
    inputs.log_weight.push_back(static_cast<int16_t>(bench.read(reg::car_logw(k))));
    inputs.power.push_back(bench.read(reg::car_power(k)));
  }
  inputs.floor = static_cast<int16_t>(bench.read(reg::kFairFloor));
  inputs.ceiling = static_cast<int16_t>(bench.read(reg::kFairCeiling));
  return inputs;
}

std::vector<int64_t> normalize(const std::vector<int64_t>& log_weight,
                               const std::vector<bool>& in_use) {
  const size_t count = log_weight.size();
  std::vector<int64_t> weight(count, 0);
  int64_t top = INT64_MIN;
  for (size_t k = 0; k < count; ++k) {
    if (in_use[k]) top = std::max(top, log_weight[k]);
  }
  if (top == INT64_MIN) return weight;

  // Shares relative to the largest log weight
  std::vector<int64_t> share(count, 0);
  int64_t total = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    const int64_t d = top - log_weight[k];
    const int64_t whole = d >> 11;
    const int64_t fraction = d & 2047;
    int64_t x = kWeightOne;
    for (int i = 10; i >= 0; --i) {
      if ((fraction >> i) & 1) x = (x * kExpSteps[i] + (int64_t{1} << 16)) >> 17;
    }
    share[k] = whole >= 18 ? 0 : x >> whole;
    total += share[k];
  }

  // Reference carrier takes the remainder
  const int64_t scale = (int64_t{1} << 34) / total;
  int reference = -1;
  int64_t others = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!in_use[k]) continue;
    if (reference < 0 && log_weight[k] == top) {
      reference = static_cast<int>(k);
      continue;
    }
    weight[k] = (share[k] * scale + (int64_t{1} << 16)) >> 17;
    others += weight[k];
  }
  weight[reference] = kWeightOne - others;
  return weight;
}

LoopResult expected_commit(const LoopInputs& in) {
  const size_t count = in.log_weight.size();
  auto clamp = [&](int64_t x) { return std::min(std::max(x, in.floor), in.ceiling); };
  auto target = [](const TableEntry& entry, int64_t power) {
    return 2 * log2_fixed(entry.budget) + log2_fixed(power) - log2_fixed(entry.energy);
  };

  // Carriers in use for the seed, and the table in force
  int in_use = 0;
  int64_t seed_sum = 0;
  int enabled = 0;
  int64_t enabled_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    const TableEntry& entry = in.in_force[k];
    if (!entry.enable) continue;
    ++enabled;
    enabled_sum += in.log_weight[k];
    if (entry.budget != 0 && entry.energy != 0 && in.power[k] != 0) {
      ++in_use;
      seed_sum += 64 * in.log_weight[k] - target(entry, in.power[k]);
    }
  }

  // Retained and seeded carriers
  std::vector<bool> placed(count, false);
  std::vector<int64_t> x(count, 0);
  for (size_t k = 0; k < count; ++k) {
    const TableEntry& old_entry = in.in_force[k];
    const TableEntry& new_entry = in.committed[k];
    if (!new_entry.enable) continue;
    if (old_entry.enable) {
      placed[k] = true;
      x[k] = 64 * in.log_weight[k];
      if (old_entry.budget != 0 && old_entry.energy != 0 && new_entry.budget != 0 &&
          new_entry.energy != 0) {
        x[k] += target(new_entry, in.power[k]) - target(old_entry, in.power[k]);
      }
    } else if (new_entry.budget != 0 && new_entry.energy != 0 && in.power[k] != 0 &&
               in_use >= 1) {
      placed[k] = true;
      x[k] = divide(seed_sum, in_use) + target(new_entry, in.power[k]);
    }
  }

  int placed_count = 0;
  int64_t placed_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (placed[k]) {
      ++placed_count;
      placed_sum += x[k];
    }
  }
  const int64_t shift = enabled >= 1 && placed_count >= 1
                            ? divide(64 * enabled_sum, enabled) - divide(placed_sum, placed_count)
                            : 0;

  LoopResult result;
  result.log_weight = in.log_weight;
  int64_t placed_log_sum = 0;
  for (size_t k = 0; k < count; ++k) {
    if (!placed[k]) continue;
    result.log_weight[k] = clamp((x[k] + shift + 32) >> 6);
    placed_log_sum += result.log_weight[k];
  }

  // Normalization over the committed table
  std::vector<bool> committed_use(count, false);
  for (size_t k = 0; k < count; ++k) {
    committed_use[k] = in.committed[k].enable;
    if (committed_use[k] && !placed[k]) {
      result.log_weight[k] = divide(placed_log_sum, placed_count);
    }
  }
  result.weight = normalize(result.log_weight, committed_use);
  return result;
}

// Commit a table and check the placed log weights and the weights, computed
// here from the registers, once the commit shows them
void commit_and_check(Scenario& scenario, const std::vector<RegisterWrite>& table,
                      const std::string& what) {
  Bench& bench = scenario.bench();
  scenario.apply(table);
  const LoopInputs inputs = read_inputs(bench);
  const LoopResult expected = expected_commit(inputs);
  scenario.commit();
  bench.run(normalize_cycles(bench.config()) + 8);

  std::string text = what + ": placed logw";
  for (int k = 0; k < bench.config().carriers; ++k) {
    const int64_t log_weight = static_cast<int16_t>(bench.read(reg::car_logw(k)));
    const int64_t weight = bench.read(reg::car_weight(k));
    if (log_weight != expected.log_weight[k] || weight != expected.weight[k]) {
      bench.fail(what + ": carrier " + std::to_string(k) + " has CAR_LOGW " +
                 std::to_string(log_weight) + " and CAR_WEIGHT " + std::to_string(weight) +
                 ", the placement gives " + std::to_string(expected.log_weight[k]) + " and " +
                 std::to_string(expected.weight[k]));
    }
    text += " " + std::to_string(log_weight);
  }
  bench.note(text);
}

// Largest over smallest EVM / budget of one OFDM symbol
double spread(Scenario& scenario, const std::vector<Complex>& output, int symbol,
              const Setup& setup) {
  double low = 1e30;
  double high = 0.0;
  for (int k = 0; k < scenario.source().carriers(); ++k) {
    const double evm2 = measure_evm2(scenario.source(), k, output, symbol, symbol + 1);
    const double scaled = std::sqrt(evm2) / setup.carriers[k].budget;
    low = std::min(low, scaled);
    high = std::max(high, scaled);
  }
  return high / low;
}

// Convexity bound on the weight of a carrier outside the set in use, with the
// set at its mean log weight
double weight_bound(int64_t outside, double mean, int count) {
  const double own = std::exp2(static_cast<double>(outside) / kLogWeightOne);
  const double rest = count * std::exp2(mean / kLogWeightOne);
  return static_cast<double>(kWeightOne) * own / (own + rest);
}

// =============================================================================
// fair_backpressure
// =============================================================================

constexpr int kHeldWindows[] = {2, 4};
constexpr int kDrainWindows[] = {3, 5};  // held while F of the window before drains
constexpr uint64_t kHoldCycles = 3000;
constexpr int kReportDelay = 200;

struct LoopRun {
  std::vector<LoopState> windows;
  std::vector<uint64_t> output;
  uint64_t cycles = 0;
};

bool listed(const int* first, const int* last, int w) { return std::find(first, last, w) != last; }

LoopRun backpressure_run(TestContext& context, bool hold) {
  Bench& bench = context.bench;
  bench.reset();
  const Setup setup = spread_setup(bench);
  Scenario scenario(context, setup);
  scenario.configure();

  // The report of every window arrives 200 cycles after its marker is taken
  Traffic traffic;
  traffic.report_delay_min = kReportDelay;
  traffic.report_delay_max = kReportDelay;
  bench.set_traffic(traffic);
  const int windows = 7;
  for (int w = 0; w < windows; ++w) scenario.queue_window(kWindowBeats);

  // A hold after the marker stalls D and F of the window before. A hold
  // K_B / 2 beats past the latency comes after D is known, while the output
  // beats that complete F still wait.
  LoopRun run;
  std::vector<uint64_t> drain_holds(windows, 0);
  const uint64_t begin = bench.cycle();
  for (int w = 0; w < windows; ++w) {
    const uint64_t marker = scenario.marker_beats()[w];
    if (hold && listed(std::begin(kHeldWindows), std::end(kHeldWindows), w)) {
      scenario.run_to(marker + 3);
      bench.hold_output(kHoldCycles);
    }
    if (hold && listed(std::begin(kDrainWindows), std::end(kDrainWindows), w)) {
      scenario.run_to(marker + bench.latency() + kBandPushes / 2);
      drain_holds[w] = bench.cycle();
      bench.hold_output(kHoldCycles);
    }
    scenario.run_to(marker + kSnapshotBeats);
    run.windows.push_back(window_snapshot(bench, w));
    expect_flags(bench, run.windows.back(), 0, w);
  }
  scenario.run_windows();
  scenario.finish();
  run.output = bench.output_words();
  run.cycles = bench.cycle() - begin;

  // The stalls must have put the decision after them. Window w of the model
  // ends at marker w.
  if (hold) {
    const std::vector<kcf::WindowRecord>& records = bench.model().windows();
    auto decided_after = [&](int w, uint64_t cycle, const std::string& what) {
      bool found = false;
      for (const kcf::UpdateRecord& update : bench.model().updates()) {
        if (update.commit || update.measured_window != static_cast<uint64_t>(w)) continue;
        found = true;
        require(bench, update.decide_cycle >= cycle,
                "update of window " + std::to_string(w) + " decided after " + what);
      }
      require(bench, found, "update of window " + std::to_string(w));
    };
    for (int w : kHeldWindows) {
      decided_after(w, records.at(w + 1).start_cycle + kHoldCycles, "the stall");
    }
    for (int w : kDrainWindows) {
      decided_after(w, drain_holds[w] + kHoldCycles, "the stall in the drain of F");
    }
  }
  bench.note((hold ? "held run: " : "flowing run: ") + describe(run.windows.back()) + ", " +
             std::to_string(run.cycles) + " cycles");
  return run;
}

}  // namespace

void test_fair_backpressure(TestContext& context) {
  Bench& bench = context.bench;
  const LoopRun held = backpressure_run(context, true);
  const LoopRun flowing = backpressure_run(context, false);

  require(bench, held.cycles >= flowing.cycles + 4 * kHoldCycles, "output held in the first run");
  bool moved = false;
  for (int16_t value : flowing.windows.back().log_weight) moved = moved || value != 0;
  require(bench, moved, "log weights moved");

  for (size_t w = 0; w < held.windows.size(); ++w) {
    if (!(held.windows[w] == flowing.windows[w])) {
      bench.fail("window " + std::to_string(w) + " differs between the runs: held " +
                 describe(held.windows[w]) + "; flowing " + describe(flowing.windows[w]));
    }
  }
  if (held.output != flowing.output) {
    size_t beat = 0;
    while (beat < std::min(held.output.size(), flowing.output.size()) &&
           held.output[beat] == flowing.output[beat]) {
      ++beat;
    }
    bench.fail("output differs between the runs from beat " + std::to_string(beat));
  }
  bench.note(std::to_string(held.windows.size()) + " windows and " +
             std::to_string(held.output.size()) + " output beats identical in both runs");
}

// =============================================================================
// fair_swap
// =============================================================================

// Model alone over N seeds: the spread of every window after the swap
void estimate_fair_swap(TestContext& context, const Setup& setup, const Setup& swapped,
                        int before, int after) {
  Bench& bench = context.bench;
  double worst = 0.0;
  LoopGain gain;
  for (int s = 0; s < context.estimate_seeds; ++s) {
    TestContext seeded{bench, context.prototype_file, context.seed + s};
    Scenario scenario(seeded, setup);
    scenario.source().schedule(CarrierChange{before, 3, swapped.carriers[3].offset_hz,
                                             swapped.carriers[3].power_db});
    Replay replay(scenario, true);
    if (context.study == "band") use_band_estimate(scenario, replay, &gain);
    const uint64_t symbol_beats = scenario.source().symbol_length() / bench.config().lanes;
    std::vector<uint64_t> markers;
    for (int w = 0; w < before + after; ++w) markers.push_back(w * symbol_beats);
    replay.push_until((before - 1) * symbol_beats + kCommitBeats, markers);
    replay.apply(scenario.table_writes(swapped));
    replay.commit();
    replay.push_until((before + after) * symbol_beats, markers);
    replay.flush();
    double run_worst = 0.0;
    for (int w = before; w < before + after; ++w) {
      run_worst = std::max(run_worst, spread(scenario, replay.output(), w, swapped));
    }
    worst = std::max(worst, run_worst);
    char text[120];
    std::snprintf(text, sizeof text, "seed %llu: largest spread %.3f after the swap",
                  static_cast<unsigned long long>(seeded.seed), run_worst);
    bench.note(text);
  }
  char text[80];
  std::snprintf(text, sizeof text, "largest spread %.3f", worst);
  bench.note(text);
  if (context.study == "band") print_loop_gain(bench, gain);
}

void test_fair_swap(TestContext& context) {
  Bench& bench = context.bench;
  const kcf::Config& config = bench.config();
  const Setup setup = spread_setup(bench);
  const int before = 10;
  const int after = 6;

  // Carrier 3 moves up the band and carrier 1 takes a larger budget
  Setup swapped = setup;
  swapped.carriers[3].offset_hz = one_carrier(bench, 40, 380e6).offset_hz;
  swapped.carriers[1].budget = 0.06;
  if (context.estimate_seeds > 0) {
    estimate_fair_swap(context, setup, swapped, before, after);
    return;
  }
  bench.reset();
  Scenario scenario(context, setup);
  const int symbol_beats = scenario.source().symbol_length() / config.lanes;
  scenario.source().schedule(CarrierChange{before, 3, swapped.carriers[3].offset_hz,
                                           swapped.carriers[3].power_db});
  scenario.configure();
  for (int w = 0; w < before + after; ++w) scenario.queue_window(symbol_beats);

  // One window per symbol, committed in the last window before the swap
  uint64_t commit_beat = 0;
  for (int w = 0; w < before + after; ++w) {
    const uint64_t marker = scenario.marker_beats()[w];
    if (w == before - 1) {
      scenario.run_to(marker + kCommitBeats);
      commit_beat = bench.accepted();
      commit_and_check(scenario, scenario.table_writes(swapped), "swap");
    }
    scenario.run_to(marker + symbol_beats - 4000);
    const LoopState state = window_snapshot(bench, w);
    expect_flags(bench, state, 0, w);
  }
  scenario.run_windows();
  scenario.finish();

  // The swap took effect at the planned window, with pulses in flight
  const std::vector<kcf::WindowRecord>& records = bench.model().windows();
  require(bench, records.size() > static_cast<size_t>(before + 1) &&
                     records[before + 1].committed && records[before + 1].bank_valid,
          "swap at the first window start after the commit");
  const int64_t swap_beat = static_cast<int64_t>(scenario.marker_beats()[before]);
  int at_commit = 0;
  int old_bank = 0;
  int new_bank = 0;
  for (const kcf::StartEvent& start : bench.model().starts()) {
    if (start.beat <= static_cast<int64_t>(commit_beat) &&
        start.beat + bench.latency() > static_cast<int64_t>(commit_beat)) {
      ++at_commit;
    }
    if (start.window == static_cast<uint64_t>(before) &&
        start.beat + config.pulse_beats > swap_beat) {
      ++old_bank;
    }
    if (start.window == static_cast<uint64_t>(before + 1) &&
        start.beat < swap_beat + config.pulse_beats) {
      ++new_bank;
    }
  }
  bench.note(std::to_string(at_commit) + " pulses in flight at the commit, " +
             std::to_string(old_bank) + " old and " + std::to_string(new_bank) +
             " new pulses within a pulse length of the swap");
  require(bench, at_commit > 0 && old_bank > 0 && new_bank > 0, "pulses in flight");

  // Measured spread of every window, by symbol
  const std::vector<Complex> output = bench.output_signal();
  char text[120];
  const double settled = spread(scenario, output, before - 1, setup);
  std::snprintf(text, sizeof text, "EVM/budget spread %.3f in the window before the swap",
                settled);
  bench.note(text);
  double worst = 0.0;
  for (int w = before; w < before + after; ++w) {
    const double ratio = spread(scenario, output, w, swapped);
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f in window %d after the swap", ratio,
                  w - before);
    bench.note(text);
    worst = std::max(worst, ratio);
  }
  if (worst > kSpreadLimit) {
    std::snprintf(text, sizeof text, "EVM/budget spread %.3f after the swap, above 1.15", worst);
    bench.miss(target::kEvmSpread, text);
  }
}

namespace {

// =============================================================================
// fair_corners, band estimate
// =============================================================================

// Scenario window 2 of the band corners is scaled by 1/16 from 512 beats
// before it, so that no block of it holds a difference of its neighbours, and
// carries one spike
constexpr int kSpikeWindow = 2;
constexpr int kBandWindows = 5;
constexpr uint64_t kQuietLead = 512;
constexpr uint64_t kSpikeBeat = 3000;  // into the window
constexpr size_t kSpikeClear = 32;     // zero samples on each side
constexpr int kSpikeHeights = 64;
constexpr uint16_t kLevelOne = 0x8000;
constexpr uint16_t kNarrowWidth = 64;

// The samples around the spike are cleared, because the interpolated
// neighbours of a spike on the scaled record are uneven and the doubled
// parabola excess then corrects it by several LSB. With both neighbours equal
// the correction is the spike's own excess over the threshold.
void scale_for_spike(Scenario& scenario, int16_t height) {
  const int lanes = scenario.bench().config().lanes;
  OfdmSource& source = scenario.source();
  scenario.ensure_samples((kBandWindows + 1) * kWindowBeats * lanes);
  const size_t first = (kSpikeWindow * kWindowBeats - kQuietLead) * lanes;
  const size_t end = (kSpikeWindow + 1) * kWindowBeats * lanes + 256;
  for (size_t n = first; n < end; ++n) {
    source.overwrite(n, static_cast<int16_t>(source.i()[n] / 16),
                     static_cast<int16_t>(source.q()[n] / 16));
  }
  const size_t spike = (kSpikeWindow * kWindowBeats + kSpikeBeat) * lanes;
  for (size_t n = spike - kSpikeClear; n <= spike + kSpikeClear; ++n) source.overwrite(n, 0, 0);
  source.overwrite(spike, height, 0);
}

// Carrier 3 moved to a subcarrier 32 above a multiple of 64, which puts its
// centre half way between two bin centres in both builds. Every level is 1.0,
// so that a spike at the threshold moves few samples by an LSB.
Setup narrow_setup(Bench& bench) {
  Setup setup = spread_setup(bench);
  const double bin = std::round((setup.carriers[3].offset_hz / 30e3 - 32.0) / 64.0) * 64.0 + 32.0;
  setup.carriers[3].offset_hz = bin * 30e3;
  setup.levels.assign(bench.config().iterations, kLevelOne);
  return setup;
}

// The 40 MHz slot of carrier 3 narrowed below a bin before the table uses it
std::vector<RegisterWrite> band_corner_writes(Scenario& scenario, const Setup& setup) {
  std::vector<RegisterWrite> writes = scenario.prototype_writes();
  writes.emplace_back(reg::slot_width(scenario.slot_of(40)), kNarrowWidth);
  for (RegisterWrite& write : scenario.table_writes(setup)) writes.push_back(write);
  return writes;
}

// The lowest spike height whose window, on the model alone, has D above zero
// and F zero. F is zero whenever every difference of the window is at most
// one LSB per component and the changed samples of each lane lie within
// fewer than 16 consecutive beats, because the second transform stage then
// rounds every value to zero. Whether the spike's pulse stays that short
// depends on the weights of the window, so the heights are searched.
int16_t find_spike(TestContext& context, const Setup& setup, uint64_t* injected,
                   uint64_t* band_total) {
  Bench& bench = context.bench;
  const double threshold =
      std::pow(10.0, (setup.rms_dbfs + setup.threshold_db) / 20.0) * 32768.0;
  const int16_t lowest = static_cast<int16_t>(std::floor(threshold));
  for (int16_t height = lowest; height < lowest + kSpikeHeights; ++height) {
    Scenario trial(context, setup);
    scale_for_spike(trial, height);
    Replay replay(trial, band_corner_writes(trial, setup));
    std::vector<uint64_t> markers;
    for (int w = 0; w <= kSpikeWindow + 1; ++w) markers.push_back(w * kWindowBeats);
    replay.push_until((kSpikeWindow + 1) * kWindowBeats + 1, markers);
    replay.flush();
    const kcf::WindowRecord& record = replay.model().windows().at(kSpikeWindow + 1);
    if (record.injected == 0) continue;
    if (record.band_total != 0) {
      char text[120];
      std::snprintf(text, sizeof text, "spike of %d LSB passed over: D %llu and F %llu", height,
                    static_cast<unsigned long long>(record.injected),
                    static_cast<unsigned long long>(record.band_total));
      bench.note(text);
      continue;
    }
    *injected = record.injected;
    *band_total = record.band_total;
    return height;
  }
  bench.fail("stimulus did not reach its case: no spike height gives D above zero and F zero");
}

// A window with D above zero and F zero, and a carrier whose band holds no
// bin centre
void band_corners(TestContext& context) {
  Bench& bench = context.bench;
  const kcf::Config& config = bench.config();
  const Setup setup = narrow_setup(bench);
  uint64_t trial_injected = 0;
  uint64_t trial_total = 0;
  const int16_t height = find_spike(context, setup, &trial_injected, &trial_total);
  char text[160];
  std::snprintf(text, sizeof text, "spike of %d LSB: model alone gives D %llu and F %llu", height,
                static_cast<unsigned long long>(trial_injected),
                static_cast<unsigned long long>(trial_total));
  bench.note(text);

  // The narrow band holds no bin centre: 128 units apart in the large
  // build, 256 in the small one
  const int32_t spacing = 65536 / (256 * config.lanes);
  const int64_t symbol = std::llround(bench.sample_rate() / 30e3);
  const int64_t bin = std::llround(setup.carriers[3].offset_hz / 30e3);
  const int32_t centre = static_cast<int32_t>(bin * 65536 / symbol);
  const int32_t low = centre - kNarrowWidth / 2;
  bool empty = true;
  for (int32_t unit = low; unit < low + kNarrowWidth; ++unit) empty = empty && unit % spacing != 0;
  require(bench, empty, "narrow band between two bin centres");

  bench.reset();
  Scenario scenario(context, setup);
  scale_for_spike(scenario, height);
  scenario.apply(band_corner_writes(scenario, setup));
  scenario.commit();
  scenario.wait_pulse_ready();
  for (int w = 0; w < kBandWindows; ++w) scenario.queue_window(kWindowBeats);

  std::vector<LoopState> states;
  for (int w = 0; w < kBandWindows; ++w) {
    scenario.run_to(scenario.marker_beats()[w] + kSnapshotBeats);
    states.push_back(window_snapshot(bench, w));
    bench.note("band corners, window " + std::to_string(w) + ": " + describe(states.back()));
  }
  scenario.run_windows();
  scenario.finish();

  // Every update with a report flags the empty band, and the spike window
  // is quiet
  const kcf::WindowRecord& spike = bench.model().windows().at(kSpikeWindow + 1);
  require(bench, spike.injected > 0 && spike.band_total == 0, "window with D above zero and F zero");
  for (int w = 1; w < kBandWindows; ++w) {
    uint32_t flags = reg::kFlagEmptyBand;
    if (w == kSpikeWindow + 1) flags |= reg::kFlagQuiet;
    expect_flags(bench, states[w], flags, w);
  }

  // The quiet window holds every estimate and weight, the others move them,
  // and the carrier with the empty band is never measured
  const LoopState& quiet = states[kSpikeWindow + 1];
  const LoopState& before = states[kSpikeWindow];
  if (quiet.evm != before.evm || quiet.log_weight != before.log_weight ||
      quiet.weight != before.weight) {
    bench.fail("window with F zero changed estimates or weights, " + describe(quiet));
  }
  require(bench, states[kSpikeWindow].log_weight != states[1].log_weight, "log weights moved");
  for (int w = 0; w < kBandWindows; ++w) {
    if (states[w].evm[3] != 0 || states[w].log_weight[3] != states[0].log_weight[3]) {
      bench.fail("window " + std::to_string(w) + ": carrier with an empty band measured or moved");
    }
  }
}

}  // namespace

// =============================================================================
// fair_corners
// =============================================================================

void test_fair_corners(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int lanes = config.lanes;
  const Setup setup = spread_setup(bench);
  Scenario scenario(context, setup);

  // Window plan
  const int quiet = 2;            // no peak
  const int zero_report = 4;      // carrier 1 reports zero power for window 3
  const int missing = 5;          // no report for window 4
  const int sideband = 6;         // report with a beat beyond the build
  const int new_carrier = 7;      // commit enabling carrier 3
  const int single = 9;           // commit of carrier 2 alone
  const int single_swap = 10;     // commit of carrier 0 alone
  const int windows = 13;
  const int silenced = 1;

  // Window 2 scaled by 1/16 keeps every sample below the threshold. The scaled
  // span reaches 256 samples into both neighbours, so that no pulse of theirs
  // reaches window 2 and its injected energy is zero.
  const size_t margin = 256;
  scenario.ensure_samples((windows + 1) * kWindowBeats * lanes);
  OfdmSource& source = scenario.source();
  for (size_t n = quiet * kWindowBeats * lanes - margin;
       n < (quiet + 1) * kWindowBeats * lanes + margin; ++n) {
    source.overwrite(n, static_cast<int16_t>(source.i()[n] / 16),
                     static_cast<int16_t>(source.q()[n] / 16));
  }

  // Carriers 0 to 2 in force, carrier 3 reported but not yet enabled
  scenario.load_prototypes();
  scenario.apply(subset_writes(scenario, setup, {0, 1, 2}));
  scenario.commit();
  scenario.wait_pulse_ready();
  for (int w = 0; w < windows; ++w) {
    if (w == zero_report) scenario.silence_next_report(silenced);
    if (w == missing || w == sideband) scenario.skip_next_report();
    scenario.queue_window(kWindowBeats);
  }

  std::vector<LoopState> states;
  for (int w = 0; w < windows; ++w) {
    const uint64_t marker = scenario.marker_beats()[w];

    // Report of window 5 by hand, out of order and with a beat beyond the build
    if (w == sideband) {
      scenario.run_to(marker + 100);
      const std::vector<uint32_t> powers =
          scenario.report(scenario.marker_beats()[w - 1] * lanes, marker * lanes);
      for (int k = config.carriers - 1; k >= 1; --k) {
        bench.send_power(k, powers[k], false);
        if (k == 2 && config.carriers < 8) bench.send_power(config.carriers, 0x7654321, false);
      }
      bench.send_power(0, powers[0], true);
    }
    if (w == new_carrier) {
      scenario.run_to(marker + kCommitBeats);
      commit_and_check(scenario, subset_writes(scenario, setup, {0, 1, 2, 3}), "new carrier");
    }
    if (w == single) {
      scenario.run_to(marker + kCommitBeats);
      commit_and_check(scenario, subset_writes(scenario, setup, {2}), "carrier 2 alone");
    }
    if (w == single_swap) {
      scenario.run_to(marker + kCommitBeats);
      commit_and_check(scenario, subset_writes(scenario, setup, {0}), "carrier 0 alone");
    }
    scenario.run_to(marker + kSnapshotBeats);
    states.push_back(window_snapshot(bench, w));
    bench.note("window " + std::to_string(w) + ": " + describe(states.back()));
  }
  scenario.run_windows();
  scenario.finish();

  // Flags of each window's update
  for (int w = 0; w < windows; ++w) {
    uint32_t flags = 0;
    if (w == quiet + 1) flags = reg::kFlagQuiet;
    if (w == zero_report) flags = reg::kFlagZeroPower;
    if (w == missing) flags = reg::kFlagMissing;
    if (w == sideband && config.carriers < 8) flags = reg::kFlagSideband;
    expect_flags(bench, states[w], flags, w);
  }

  // Quiet window and missing report hold every estimate and weight
  require(bench, bench.model().windows().at(quiet + 1).csq_sum == 0, "window without a peak");
  for (int w : {quiet + 1, missing}) {
    const LoopState& now = states[w];
    const LoopState& last = states[w - 1];
    if (now.evm != last.evm || now.log_weight != last.log_weight || now.weight != last.weight) {
      bench.fail("window " + std::to_string(w) + ": estimates or weights changed, " +
                 describe(now));
    }
  }

  // Zero power: carrier held and left out, the others measured
  {
    const LoopState& now = states[zero_report];
    const LoopState& last = states[zero_report - 1];
    if (now.log_weight[silenced] != last.log_weight[silenced] ||
        now.evm[silenced] != last.evm[silenced]) {
      bench.fail("carrier reporting zero power changed its log weight or estimate");
    }
    require(bench, now.evm[0] != last.evm[0] && now.evm[2] != last.evm[2],
            "estimates of the other carriers");
    const kcf::WindowRecord& record = bench.model().windows().at(zero_report);
    require(bench, record.band.at(silenced) > 0 && record.band_total > record.band.at(silenced),
            "band energy of the carrier reporting zero power counted in F");
    require(bench, now.log_weight[0] != last.log_weight[0], "log weights of the others moved");
  }

  // A sole carrier has the whole weight, and its update moves nothing
  for (int w = single; w < windows; ++w) {
    const int only = w == single ? 2 : 0;
    for (int k = 0; k < config.carriers; ++k) {
      const int64_t want = k == only ? kWeightOne : 0;
      if (states[w].weight[k] != want) {
        bench.fail("window " + std::to_string(w) + ": CAR_WEIGHT[" + std::to_string(k) +
                   "] " + std::to_string(states[w].weight[k]) + " with carrier " +
                   std::to_string(only) + " alone");
      }
    }
    if (w > single_swap && states[w].log_weight != states[w - 1].log_weight) {
      bench.fail("window " + std::to_string(w) + ": log weight of a sole carrier moved");
    }
  }

  band_corners(context);
}

// =============================================================================
// fair_drift
// =============================================================================

void test_fair_drift(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const int windows = 22;
  const int fall = 4;        // A and B 10 dB down
  const int a_back = 12;     // A recovers
  const int b_back = 18;     // B recovers
  const int in_use = 3;
  const int quiet_carrier = 3;

  // A, B and C equal, D enabled without signal so that it reports zero power
  Setup setup;
  const double offsets[] = {-250e6, -50e6, 150e6, 350e6};
  for (int k = 0; k < 4; ++k) {
    CarrierSpec carrier = one_carrier(bench, k == quiet_carrier ? 40 : 60, offsets[k]);
    carrier.power_db = k == quiet_carrier ? -200.0 : 0.0;
    setup.carriers.push_back(carrier);
  }
  setup.rms_dbfs = -13.0;
  setup.threshold_db = 4.0;
  Scenario scenario(context, setup);

  // Two windows per OFDM symbol
  const int per_symbol = scenario.source().symbol_length() / config.lanes / kWindowBeats;
  auto level = [&](int window, int carrier, double power_db) {
    scenario.source().schedule(CarrierChange{window / per_symbol, carrier,
                                             setup.carriers[carrier].offset_hz, power_db});
  };
  level(fall, 0, -10.0);
  level(fall, 1, -10.0);
  level(a_back, 0, 0.0);
  level(b_back, 1, 0.0);
  scenario.configure();
  for (int w = 0; w < windows; ++w) scenario.queue_window(kWindowBeats);

  std::vector<LoopState> states;
  double largest = 0.0;
  int quiet_windows = 0;
  for (int w = 0; w < windows; ++w) {
    scenario.run_to(scenario.marker_beats()[w] + kSnapshotBeats);
    const LoopState state = window_snapshot(bench, w);
    bench.note("window " + std::to_string(w) + ": " + describe(state));

    // Every report gives D zero power, and a window without a peak is quiet
    uint32_t flags = 0;
    if (w > 0) {
      flags = reg::kFlagZeroPower;
      if (bench.model().windows().at(w).csq_sum == 0) {
        flags |= reg::kFlagQuiet;
        ++quiet_windows;
      }
    }
    expect_flags(bench, state, flags, w);

    // D is never in use, so it keeps its log weight and has no estimate
    if (state.log_weight[quiet_carrier] != 0 || state.evm[quiet_carrier] != 0) {
      bench.fail("window " + std::to_string(w) + ": carrier reporting zero power moved");
    }

    // The update keeps the sum of the log weights in use to within n - 1 LSB
    int64_t sum = 0;
    for (int k = 0; k < in_use; ++k) sum += state.log_weight[k];
    if (w > 0) {
      int64_t last_sum = 0;
      for (int k = 0; k < in_use; ++k) last_sum += states.back().log_weight[k];
      if (std::llabs(sum - last_sum) > in_use - 1) {
        bench.fail("window " + std::to_string(w) + ": sum of log weights in use moved from " +
                   std::to_string(last_sum) + " to " + std::to_string(sum));
      }
    }

    // D's share no larger than with A, B and C all at their mean
    const double bound = weight_bound(state.log_weight[quiet_carrier],
                                      static_cast<double>(sum) / in_use, in_use);
    const double excess = state.weight[quiet_carrier] - bound;
    largest = std::max(largest, excess);
    if (excess > 4.0) {
      bench.fail("window " + std::to_string(w) + ": CAR_WEIGHT of the carrier reporting zero " +
                 "power " + std::to_string(state.weight[quiet_carrier]) + " above " +
                 std::to_string(bound));
    }
    states.push_back(state);
  }
  scenario.run_windows();
  scenario.finish();

  char text[120];
  std::snprintf(text, sizeof text,
                "zero-power weight at most %.2f LSB above its bound, %d quiet windows", largest,
                quiet_windows);
  bench.note(text);
  const LoopState& fallen = states[a_back - 1];
  require(bench, fallen.log_weight[0] < fallen.log_weight[2] &&
                     fallen.log_weight[1] < fallen.log_weight[2],
          "A and B below C after the fall");
  const LoopState& recovered = states[b_back - 1];
  require(bench, recovered.log_weight[0] > recovered.log_weight[1], "A above B after A recovers");
}

// =============================================================================
// fair_mean
// =============================================================================

namespace {

constexpr int      kMeanWindows     = 38;
constexpr int      kMeanSilent      = 3;     // reports zero power throughout
constexpr int      kMeanInUse       = 3;     // carriers 0 to 2
constexpr int      kMeanReportDelay = 300;   // cycles after the window's end
constexpr uint32_t kMeanBudget      = 0x1000;
constexpr double   kTenth           = 0.1;

// Carriers whose report of window w gives a tenth of their power. The plan of
// windows 7 to 18 repeats from window 25.
std::vector<int> tenth_carriers(int window) {
  const int phase = window >= 25 ? window - 18 : window;
  if (phase >= 7 && phase <= 12) return {0, 1};
  if (phase >= 13 && phase <= 18) return {1};
  return {};
}

// Four equal carriers of the widest channel of the build, spread evenly over
// -0.36 Fs to 0.36 Fs
Setup mean_setup(Bench& bench) {
  const double rate = bench.sample_rate();
  const int width_mhz = bench.config().lanes == 2 ? 100 : 80;
  const double width = width_mhz * 1e6;
  Setup setup;
  for (int k = 0; k < 4; ++k) {
    CarrierSpec carrier =
        carrier_at(width_mhz, -0.36 * rate + width / 2 + k * (0.72 * rate - width) / 3);
    carrier.budget = kMeanBudget / 65536.0;
    setup.carriers.push_back(carrier);
  }
  setup.threshold_db = 7.0;
  setup.guard = 64;
  return setup;
}

// Steps 1 to 3 of the controller, enough to tell whether a clamp can act:
// with every lw_k + v_k - vbar strictly inside the bounds, the remainder LSB
// keeps t_k inside as well, S is zero and step 6 clamps nothing either
bool clamp_free(const std::vector<int16_t>& log_weight, const std::vector<int64_t>& rho,
                const std::vector<bool>& in_use, int64_t step, int64_t floor, int64_t ceiling) {
  int64_t high = INT64_MIN;
  int64_t low = INT64_MAX;
  int64_t count = 0;
  for (size_t k = 0; k < in_use.size(); ++k) {
    if (!in_use[k]) continue;
    high = std::max(high, rho[k]);
    low = std::min(low, rho[k]);
    ++count;
  }
  if (count < 2) return true;
  const int64_t middle = (high + low) >> 1;
  std::vector<int64_t> move(in_use.size(), 0);
  int64_t move_sum = 0;
  for (size_t k = 0; k < in_use.size(); ++k) {
    if (!in_use[k]) continue;
    const int64_t error = std::clamp<int64_t>((rho[k] - middle) >> 5, -131072, 131071);
    move[k] = -((step * error + 32768) >> 16);
    move_sum += move[k];
  }
  for (size_t k = 0; k < in_use.size(); ++k) {
    if (!in_use[k]) continue;
    const int64_t trial = log_weight[k] + move[k] - divide(move_sum, count);
    if (trial <= floor || trial >= ceiling) return false;
  }
  return true;
}

// Largest CAR_WEIGHT of the silent carrier above 2^15 that the rounding of
// the normalization allows while the log weights in use sum to zero. Every
// multiply of step 3 is off by at most one LSB, with K_i rounded, so e_k of
// a carrier below the largest is within 11 of its exact share s_k, and T is
// within 33 of its exact value T'. Then w_3 <= 2^17 (s_3 + 11) / (T' - 33) +
// 1/2. The exact share s_3 / T' is at most 1/4 by convexity, and T' >= 2^17,
// or T' >= 4 s_3 > 2^18 when the largest log weight M is below 2048. The
// bound is therefore 10 for M below 2048 and 19 otherwise.
int64_t silent_weight_margin(const std::vector<int16_t>& log_weight) {
  const int16_t largest = *std::max_element(log_weight.begin(), log_weight.end());
  return largest < kLogWeightOne ? 10 : 19;
}

}  // namespace

void test_fair_mean(TestContext& context) {
  Bench& bench = context.bench;
  bench.reset();
  const kcf::Config& config = bench.config();
  const Setup setup = mean_setup(bench);
  Scenario scenario(context, setup);
  Traffic traffic;
  traffic.report_delay_min = kMeanReportDelay;
  traffic.report_delay_max = kMeanReportDelay;
  bench.set_traffic(traffic);

  // One commit from reset places every log weight at zero
  scenario.configure();
  const LoopState placed = read_loop(bench);
  for (int k = 0; k < 4; ++k) {
    if (placed.log_weight[k] != 0 || placed.weight[k] != kWeightOne / 4) {
      bench.fail("commit from reset: " + describe(placed) + ", expected log weights 0 and " +
                 "weights 2^15");
    }
  }
  const int64_t step = bench.read(reg::kFairStep) & 0xFFFF;
  const int64_t floor = static_cast<int16_t>(bench.read(reg::kFairFloor));
  const int64_t ceiling = static_cast<int16_t>(bench.read(reg::kFairCeiling));

  for (int w = 0; w < kMeanWindows; ++w) {
    if (w > 0) {
      scenario.silence_next_report(kMeanSilent);
      for (int k : tenth_carriers(w - 1)) scenario.scale_next_report(k, kTenth);
    }
    scenario.queue_window(kWindowBeats);
  }

  // Every check of a window is noted, and the test fails at its end, so that
  // one run shows each window that breaks the rule
  std::vector<std::string> faults;
  auto fault = [&](int w, const std::string& text) {
    faults.push_back("window " + std::to_string(w) + ": " + text);
    bench.note("window " + std::to_string(w) + ": " + text);
  };

  std::vector<LoopState> states;
  std::vector<uint64_t> read_begin;
  std::vector<uint64_t> read_end;
  int64_t expected_sum = 0;
  int clamps = 0;
  int64_t highest = INT64_MIN;
  int64_t lowest = INT64_MAX;
  for (int w = 0; w < kMeanWindows; ++w) {
    scenario.run_to(scenario.marker_beats()[w] + kSnapshotBeats);
    read_begin.push_back(bench.cycle());
    states.push_back(window_snapshot(bench, w));
    read_end.push_back(bench.cycle());
    const LoopState& state = states.back();
    int64_t sum = 0;
    for (int k = 0; k < kMeanInUse; ++k) sum += state.log_weight[k];
    bench.note("window " + std::to_string(w) + ": " + describe(state) + ", sum " +
               std::to_string(sum));
    if (w == 0) continue;

    // The update of the window before, in the model's numbering, must have
    // moved the weights, shown them before this read and after the last one
    const kcf::UpdateRecord* update = nullptr;
    for (const kcf::UpdateRecord& record : bench.model().updates()) {
      if (!record.commit && record.measured_window == static_cast<uint64_t>(w)) update = &record;
    }
    const uint64_t shown =
        update == nullptr ? 0 : update->start_cycle + 180 + 99 * config.carriers;
    if (update == nullptr || !update->started || !update->moved || update->abandoned ||
        shown > read_begin[w] || shown <= read_end[w - 1]) {
      bench.fail("window " + std::to_string(w) + ": no update of window " +
                 std::to_string(w - 1) + " that moved the weights between the reads");
    }
    std::vector<bool> in_use(config.carriers, false);
    for (int k = 0; k < config.carriers; ++k) in_use[k] = update->measured.at(k);
    for (int k = 0; k < config.carriers; ++k) {
      if (in_use[k] != (k < kMeanInUse)) {
        bench.fail("window " + std::to_string(w) + ": carrier " + std::to_string(k) +
                   (in_use[k] ? " in use" : " not in use"));
      }
    }
    expect_flags(bench, state, reg::kFlagZeroPower, w);

    // Sum of the log weights in use, zero after the commit and kept by every
    // update without a clamp
    if (clamp_free(states[w - 1].log_weight, update->rho, in_use, step, floor, ceiling)) {
      if (sum != expected_sum) {
        fault(w, "sum of CAR_LOGW of carriers 0 to 2 is " + std::to_string(sum) + ", expected " +
                     std::to_string(expected_sum));
      }
    } else {
      ++clamps;
      expected_sum = sum;
      bench.note("window " + std::to_string(w) + ": a clamp can act, sum " + std::to_string(sum) +
                 " taken as the new reference");
    }

    // The silent carrier keeps log weight 0 and at most a quarter of the pulse
    const int64_t silent = state.weight[kMeanSilent];
    highest = std::max(highest, silent);
    lowest = std::min(lowest, silent);
    if (state.log_weight[kMeanSilent] != 0) {
      fault(w, "CAR_LOGW of carrier 3 is " + std::to_string(state.log_weight[kMeanSilent]));
    }
    const int64_t margin = silent_weight_margin(state.log_weight);
    if (silent > kWeightOne / 4 + margin) {
      fault(w, "CAR_WEIGHT of carrier 3 is " + hex(silent, 5) + ", more than 2^15 + " +
                   std::to_string(margin));
    }
  }
  scenario.run_windows();
  scenario.finish();

  char text[160];
  std::snprintf(text, sizeof text,
                "%d windows, %d updates where a clamp can act, CAR_WEIGHT of carrier 3 from "
                "2^15 %+lld to 2^15 %+lld",
                kMeanWindows, clamps, static_cast<long long>(lowest - kWeightOne / 4),
                static_cast<long long>(highest - kWeightOne / 4));
  bench.note(text);
  const LoopState& split = states[13];
  require(bench, split.log_weight[0] < split.log_weight[2] &&
                     split.log_weight[1] < split.log_weight[2],
          "carriers 0 and 1 below carrier 2 after their tenth reports");
  if (!faults.empty()) {
    bench.fail(std::to_string(faults.size()) + " failed checks, the first in " + faults.front());
  }
}

}  // namespace kcf_tb
