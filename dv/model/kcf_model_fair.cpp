// =============================================================================
// kcf_model_fair.cpp
// Power reports and the carrier weight loop of the model
// =============================================================================

#include <algorithm>
#include <cmath>

#include "kcf_model_internal.h"

namespace kcf {

namespace {

constexpr uint64_t kReportSlack = 1024;  // cycles a report may trail its window
constexpr uint64_t kSumLimit    = (uint64_t{1} << 48) - 1;
constexpr uint64_t kLengthLimit = (uint64_t{1} << 24) - 1;
constexpr uint64_t kEnergyKnown = 7;     // D known from e + 7
constexpr uint64_t kBandSumMask = (uint64_t{1} << 52) - 1;

constexpr uint32_t kMissingReport = 1u << 1;
constexpr uint32_t kZeroPower     = 1u << 2;
constexpr uint32_t kSidebandIndex = 1u << 4;
constexpr uint32_t kQuietWindow   = 1u << 6;
constexpr uint32_t kEmptyBand     = 1u << 7;

// Register timing in access cycles, see the register events of the window start
constexpr uint64_t kFlagShows = 3;  // flags set from d + 2
constexpr uint64_t kHolds     = 1;  // a value held from cycle c is read from c + 1

uint64_t later(uint64_t cycle, uint64_t delay) { return cycle == kNever ? kNever : cycle + delay; }

// Study estimate in place of the band estimate, in the same formats
void replace_estimate(Estimate& result, const EstimateInput& input,
                      const std::vector<double>& evm2) {
  for (size_t k = 0; k < result.measured.size() && k < evm2.size(); ++k) {
    result.measured[k] = input.enable[k] && input.power[k] != 0 && evm2[k] > 0.0;
    if (!result.measured[k]) continue;
    const int64_t v = std::llround(65536.0 * std::log2(evm2[k]));
    result.v[k] = v;
    result.rho[k] = v - 2 * log2_fixed(input.budget[k]) + (int64_t{32} << 16);
    result.evm[k] = static_cast<int16_t>(std::clamp<int64_t>((v + 128) >> 8, -32768, 32767));
  }
}

int count_true(const std::vector<bool>& flags) {
  return static_cast<int>(std::count(flags.begin(), flags.end(), true));
}

}  // namespace

// =============================================================================
// Power reports
// =============================================================================

void ModelState::power_beat(int tid, uint32_t power, bool last, uint64_t cycle) {
  if (tid >= 0 && tid < config.carriers) {
    power_now[tid] = power;
    add_event(cycle + 2, cycle + 2, [tid, power](Registers& view) { view.car_power[tid] = power; });
  } else {
    flag_event(cycle, cycle, kSidebandIndex);
  }
  if (last) reports.push_back(Report{cycle, power_now});
}

// A report is decided in the cycle after its last beat. It belongs to the
// latest window that started more than 1024 cycles before that beat, or to
// window 0, whose interval starts at the reset.
void ModelState::decide_report(uint64_t cycle) {
  const Report report = reports.front();
  reports.pop_front();
  size_t index = 0;
  for (size_t candidate = windows.size(); candidate > 1; --candidate) {
    const Window& window = windows[candidate - 1];
    if (window.start + kReportSlack >= report.last) continue;
    const uint64_t latest = step_high(window.record.first_beat);
    if (latest == kNever || latest + kReportSlack >= report.last) {
      hazard(cycle, "power report at the edge of its window interval");
    }
    index = candidate - 1;
    break;
  }
  if (!requests.empty() && requests.front() == cycle) {
    hazard(cycle, "power report decided in the cycle of a commit request");
  }

  // Reading: a window that is not measured still takes its report
  Window& window = windows[index];
  if (window.has_report) return;
  window.has_report = true;
  window.report_decided = cycle;
  window.report_power = report.power;
  report_taken = report.power;
  report_taken_cycle = cycle;
}

// =============================================================================
// Window measurement
// =============================================================================

bool ModelState::measured(const Window& window) const {
  return window.context.bank_valid && window.context.controls.enable;
}

// =============================================================================
// Injected energy
// =============================================================================

// Every output beat adds |x - y|^2 over its lanes to the window of its input
// beat, and its difference enters the fold of each lane. Called after each
// pass of the sample path, before any output is taken.
void ModelState::measure_output() {
  while (measured_beats < output_beats) {
    const size_t back = static_cast<size_t>(output_beats - measured_beats);
    const OutputBeat& beat = outputs[outputs.size() - back];
    const std::array<Sample, 2>& input = held_input.front();
    uint64_t energy = 0;
    std::array<std::complex<double>, 2> difference{};
    std::vector<BandValue> lane_blocks[2];
    bool complete = false;
    for (int lane = 0; lane < config.lanes; ++lane) {
      const int64_t d_i = int64_t{input[lane].i} - beat.samples[lane].i;
      const int64_t d_q = int64_t{input[lane].q} - beat.samples[lane].q;
      energy += static_cast<uint64_t>(d_i * d_i + d_q * d_q);
      difference[lane] = std::complex<double>(static_cast<double>(d_i), static_cast<double>(d_q));
      complete = band_folds[lane].push(static_cast<int32_t>(d_i), static_cast<int32_t>(d_q),
                                       lane_blocks[lane]);
    }
    if (estimate_hook) difference_log.push_back(difference);
    Window& window = windows[window_at(energy_window, measured_beats)];
    window.record.injected += energy;
    if (complete) add_block(measured_beats >> 8, lane_blocks);
    held_input.pop_front();
    ++measured_beats;
  }
}

// Block h belongs to the window of output beat 256 h, and a block before the
// first window start belongs to none
void ModelState::add_block(int64_t block, const std::vector<BandValue>* lane_blocks) {
  Window& window = windows[window_at(band_window, 256 * block)];
  if (window.record.first_beat < 0) return;
  const std::vector<BandValue> spectrum =
      config.lanes == 2 ? band_join(band_fft(lane_blocks[0]), band_fft(lane_blocks[1]))
                        : band_fft(lane_blocks[0]);
  BandSums sums;
  sums.total = window.record.band_total;
  sums.band = window.record.band;
  add_block_power(spectrum, window.bands, config.lanes, sums);
  window.record.band_total = sums.total & kBandSumMask;
  for (uint64_t& value : sums.band) value &= kBandSumMask;
  window.record.band = sums.band;
  ++window.record.blocks;
}

std::vector<BandEdges> ModelState::window_bands(const std::vector<CarrierEntry>& table) const {
  std::vector<BandEdges> bands;
  for (const CarrierEntry& entry : table) {
    const uint16_t width = static_cast<uint16_t>(regs.slot_width[entry.slot % config.slots]);
    bands.push_back(band_edges(entry.enable, entry.offset, width));
  }
  return bands;
}

// D of a window is known seven cycles after step N of the next window
uint64_t ModelState::measure_low(size_t index) const {
  return later(step_low(windows[index].end_beat + latency.measure), kEnergyKnown);
}

uint64_t ModelState::measure_high(size_t index) const {
  return later(step_high(windows[index].end_beat + latency.measure), kEnergyKnown);
}

// F of a window is known C_B cycles after the push of output beat
// 256 h + 255 + K_B, h being its last block, and that push is the step of
// input beat N later
int64_t ModelState::band_step(size_t index) const {
  const int64_t last_block = (windows[index].end_beat - 1) >> 8;
  return 256 * last_block + 255 + latency.band_pushes + latency.measure;
}

uint64_t ModelState::band_low(size_t index) const {
  return later(step_low(band_step(index)), static_cast<uint64_t>(latency.band_cycles));
}

uint64_t ModelState::band_high(size_t index) const {
  return later(step_high(band_step(index)), static_cast<uint64_t>(latency.band_cycles));
}

// The record of the bank that the window used, copied at its end. No pass
// writes a bank while a window uses it.
std::shared_ptr<const BuildResult> ModelState::bank_record(size_t index) {
  return windows[index].context.build;
}

// Cycle d of the decision of an ended window as far as it is known now. A
// report still to come is decided earlier than the missing report.
uint64_t ModelState::decision_time(size_t index) const {
  const Window& window = windows[index];
  if (window.end_beat < 0 || index + 1 >= windows.size()) return kNever;
  if (!measured(window)) return windows[index + 1].start;
  const uint64_t energy = measure_low(index);
  const uint64_t band = band_low(index);
  if (energy == kNever || band == kNever) return kNever;
  const uint64_t known = std::max(energy, band);
  const uint64_t missing = windows[index + 1].start + kReportSlack + 1;
  return std::max(known, window.has_report ? window.report_decided : missing);
}

void ModelState::decide_window(size_t index, uint64_t decide) {
  Window& window = windows[index];
  window.decided = true;
  if (!measured(window)) return;
  const uint64_t report =
      window.has_report ? window.report_decided : windows[index + 1].start + kReportSlack + 1;

  // Events of the decision
  const bool has_report = window.has_report;
  const uint64_t sum = std::min<uint64_t>(window.record.csq_sum, kSumLimit);
  const uint64_t injected = window.record.injected;
  const uint64_t band_total = window.record.band_total;
  if (measured_beats < window.end_beat) hazard(decide, "injected energy incomplete at the decision");
  if (measured_beats < 256 * ((window.end_beat - 1) >> 8) + 256) {
    hazard(decide, "band sums incomplete at the decision");
  }
  uint32_t flags = 0;
  if (!has_report) flags |= kMissingReport;
  if (has_report && (injected == 0 || band_total == 0)) flags |= kQuietWindow;
  if (has_report) {
    const std::vector<CarrierEntry>& in_force = windows.back().context.table;
    for (int k = 0; k < config.carriers; ++k) {
      if (in_force[k].enable && window.report_power[k] == 0) flags |= kZeroPower;
      if (window.record.empty_band[k]) flags |= kEmptyBand;
    }
    const Window& latest = windows.back();
    if (latest.record.committed && (latest.start == decide || latest.start == decide + 1)) {
      hazard(decide, "update decided as a window start changes the table in force");
    }
  }
  const int64_t next_beat = windows[index + 1].record.first_beat;
  auto decide_high = [this, index, report, has_report, next_beat]() {
    const uint64_t energy = measure_high(index);
    const uint64_t band = band_high(index);
    const uint64_t end = step_high(next_beat);
    if (energy == kNever || band == kNever || (!has_report && end == kNever)) return kNever;
    return std::max({energy, band, has_report ? report : end + kReportSlack + 1});
  };
  if (flags != 0) {
    add_event(decide + kFlagShows, later(decide_high(), kFlagShows),
              [flags](Registers& view) { view.flags |= flags; }, kPlain,
              [decide_high]() { return later(decide_high(), kFlagShows); });
  }

  UpdateRecord record{};
  record.measured_window = index;
  record.commit = false;
  record.held = !has_report || injected == 0 || band_total == 0;
  record.flags = flags;
  record.evm = current_evm();
  record.logw = log_weight;
  record.weight = weight;
  record.decide_cycle = decide;
  record.csq_sum = sum;
  record.injected = injected;
  record.band_total = band_total;
  record.band = window.record.band;
  record.length = std::min<uint64_t>(
      static_cast<uint64_t>(window.end_beat - std::max<int64_t>(window.record.first_beat, 0)),
      kLengthLimit);
  if (has_report) record.power = window.report_power;
  update_log.push_back(record);
  if (record.held) return;

  Update update;
  update.window = index;
  update.log_index = update_log.size() - 1;
  update.decide = decide;
  update.decide_high = decide_high;
  updates.push_back(update);
}

// =============================================================================
// Window updates
// =============================================================================

uint64_t Update::start_high() const {
  const uint64_t high = decide_high ? decide_high() : decide;
  return high == kNever ? kNever : std::max(start, high + 1);
}

// First cycle from d + 1 on with the engine free; a request in the same
// cycle is processed first and makes the engine busy
uint64_t ModelState::update_candidate(const Update& update) const {
  return std::max(update.decide + 1, engine_free);
}

void ModelState::start_update(Update& update, uint64_t cycle) {
  update.started = true;
  update.start = cycle;
  const size_t index = update.log_index;
  const std::shared_ptr<const BuildResult> record = bank_record(update.window);
  UpdateRecord& log = update_log[index];

  // Estimate from D, L and the band sums of the window, copied now, with the
  // record's enables and budgets and the latest report taken, which is the
  // window's own with one report per window
  EstimateInput input;
  input.injected = log.injected;
  input.length = log.length;
  input.lambda = static_cast<int>(lambda);
  input.band_total = log.band_total;
  input.band = log.band;
  input.power = report_taken;
  log.power = report_taken;
  for (int k = 0; k < config.carriers; ++k) {
    input.enable.push_back(record->table[k].enable);
    input.budget.push_back(record->table[k].budget);
  }
  update.input = input;
  update.result = estimate(input);
  if (estimate_hook) hook_estimate(update, *record, log);

  // Controller over the carriers in use
  const std::vector<CarrierEntry>& in_force = windows.back().context.table;
  std::vector<bool> in_use(config.carriers, false);
  std::vector<bool> enabled(config.carriers, false);
  for (int k = 0; k < config.carriers; ++k) {
    enabled[k] = in_force[k].enable;
    in_use[k] = update.result.measured[k] && in_force[k].enable && input.budget[k] != 0;
  }
  update.moved = !commit_pending && count_true(in_use) >= 2;
  update.in_use = in_use;
  update.log_weight_before = log_weight;
  update.log_weight = log_weight;
  update.weight = weight;
  if (update.moved) {
    update.log_weight = control(log_weight, update.result.rho, in_use, regs.fair_step, limits());
    update.weight = normalize(update.log_weight, enabled);
  }

  // An update that moves nothing runs until its estimates show
  engine_free = update.moved ? cycle + latency.update : cycle + latency.estimate + 1;

  std::vector<int16_t> evm = current_evm();
  for (int k = 0; k < config.carriers; ++k) {
    if (update.result.measured[k]) evm[k] = update.result.evm[k];
  }
  log.started = true;
  log.start_cycle = cycle;
  log.moved = update.moved;
  log.measured = update.result.measured;
  log.rho = update.result.rho;
  log.evm = evm;
  log.logw = update.log_weight;
  log.weight = update.weight;

  // Register changes, each from a fixed distance after u
  const size_t number = static_cast<size_t>(&update - updates.data());
  auto shown = [this, number](uint64_t delay) {
    return [this, number, delay]() { return later(updates[number].start_high(), delay); };
  };
  const Estimate result = update.result;
  add_event(cycle + latency.estimate + kHolds, shown(latency.estimate + kHolds)(),
            [result](Registers& view) {
              for (size_t k = 0; k < result.measured.size(); ++k) {
                if (result.measured[k]) view.car_evm[k] = static_cast<uint16_t>(result.evm[k]);
              }
            }, estimate_tag(number), shown(latency.estimate + kHolds));
  if (!update.moved) return;

  abandon_build(cycle);
  add_event(cycle + 1 + kHolds, shown(1 + kHolds)(),
            [](Registers& view) {
              view.building = true;
              view.pulse_ready = false;
            }, kUpdateBuilding, shown(1 + kHolds));
  const std::vector<int16_t> shown_log = update.log_weight;
  const std::vector<uint32_t> shown_weight = update.weight;
  add_event(cycle + latency.update + kHolds, shown(latency.update + kHolds)(),
            [shown_log, shown_weight](Registers& view) {
              for (size_t k = 0; k < shown_log.size(); ++k) {
                view.car_logw[k] = static_cast<uint16_t>(shown_log[k]);
                view.car_weight[k] = shown_weight[k];
              }
            }, weight_tag(number), shown(latency.update + kHolds));
  set_build(in_force, update.weight, false, cycle, cycle + latency.update,
            shown(latency.update));
}

void ModelState::hook_estimate(Update& update, const BuildResult& record,
                               const UpdateRecord& log) {
  const Window& window = windows[update.window];
  EstimateQuery query;
  query.first_beat = std::max<int64_t>(window.record.first_beat, 0);
  query.end_beat = window.end_beat;
  query.injected = log.injected;
  query.length = log.length;
  query.power = update.input.power;
  query.table = record.table;
  query.weight = record.weight;
  query.band_total = log.band_total;
  query.band = log.band;
  query.difference = &difference_log;
  const std::vector<double> evm2 = estimate_hook(query);
  if (!evm2.empty()) replace_estimate(update.result, update.input, evm2);
}

void ModelState::show_estimates(Update& update) {
  update.estimates_shown = true;
  for (size_t k = 0; k < update.result.measured.size(); ++k) {
    if (update.result.measured[k]) evm_now[k] = static_cast<uint16_t>(update.result.evm[k]);
  }
}

void ModelState::show_weights(Update& update) {
  update.weights_shown = true;
  update.finished = true;
  if (!update.moved) return;
  log_weight = update.log_weight;
  weight = update.weight;
}

// A commit request abandons the update; what it had already written stays
void ModelState::abandon_update(Update& update, uint64_t cycle) {
  const size_t number = static_cast<size_t>(&update - updates.data());
  const uint64_t latest = update.start_high();
  if (latest != update.start) {
    hazard(cycle, "commit request during an update whose start is open");
  }
  if (!update.estimates_shown) drop_events(estimate_tag(number), cycle);
  if (!update.weights_shown) drop_events(weight_tag(number), cycle);
  update.finished = true;
  update_log[update.log_index].abandoned = true;
}

// =============================================================================
// Control timeline
// =============================================================================

// Processes the control events up to the limit in the order of their cycles.
// In one cycle the writes of a running update come before a commit request,
// which comes before an update start.
void ModelState::advance_control(uint64_t limit) {
  for (;;) {
    while (next_update < updates.size() && updates[next_update].finished) ++next_update;
    Update* running = nullptr;
    Update* waiting = nullptr;
    for (size_t index = next_update; index < updates.size(); ++index) {
      Update& update = updates[index];
      if (update.finished) continue;
      if (update.started && running == nullptr) running = &update;
      if (!update.started && waiting == nullptr) waiting = &update;
    }

    // Candidate times in priority order
    uint64_t times[6] = {kNever, kNever, kNever, kNever, kNever, kNever};
    if (running != nullptr) {
      times[0] = running->estimates_shown ? running->start + latency.update
                                          : running->start + latency.estimate;
    }
    if (normalizing) times[1] = normalize_done;
    if (!reports.empty()) times[2] = reports.front().last + 1;
    if (!requests.empty()) times[3] = requests.front();
    if (next_decide < windows.size()) times[4] = decision_time(next_decide);
    if (waiting != nullptr) times[5] = update_candidate(*waiting);

    uint64_t when = kNever;
    for (uint64_t time : times) when = std::min(when, time);
    if (when > limit) return;

    if (times[0] == when) {
      if (!running->estimates_shown) {
        show_estimates(*running);
        if (!running->moved || latency.estimate == latency.update) show_weights(*running);
      } else {
        show_weights(*running);
      }
      continue;
    }
    if (times[1] == when) {
      finish_normalize();
      continue;
    }
    if (times[2] == when) {
      decide_report(when);
      continue;
    }
    if (times[3] == when) {
      requests.pop_front();
      process_request(when);
      continue;
    }
    if (times[4] == when) {
      decide_window(next_decide, when);
      ++next_decide;
      continue;
    }
    start_update(*waiting, when);
  }
}

}  // namespace kcf
