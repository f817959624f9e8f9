// =============================================================================
// kcf_model.cpp
// Registers, windows and pulse builds of the fixed-point model
// =============================================================================

#include <algorithm>

#include "kcf_model_internal.h"

namespace kcf {

namespace {

constexpr uint32_t kId         = 0x4B434601;
constexpr int      kWindowMin    = 8192;
constexpr uint64_t kPassTail     = 10;   // cycles from f to PULSE_READY, less 510 N
constexpr int64_t  kPulseReach   = 128;  // samples a pulse reaches before its peak
constexpr int64_t  kPublishSteps = 4;

// Register timing in access cycles. A change that holds in the register file
// from cycle c is seen by a read whose access cycle is c + 1 or later.
constexpr uint64_t kStartShows = 2;  // window start t, setup cycle t + 1
constexpr uint64_t kStatsShows = 2;  // publication step s, setup cycle s + 1
constexpr uint64_t kFlagEarly  = 2;  // other flags, setup cycle e + 1 at the earliest
constexpr uint64_t kFlagLate   = 4;  // and e + 3 at the latest

// FLAGS bits set here; the weight loop sets its own
constexpr uint32_t kOverrun      = 1u << 0;
constexpr uint32_t kProtoRefused = 1u << 3;
constexpr uint32_t kShortWindow  = 1u << 5;
constexpr uint32_t kFlagMask     = 0xFF;

bool any_enabled(const std::vector<CarrierEntry>& table) {
  for (const CarrierEntry& entry : table) {
    if (entry.enable) return true;
  }
  return false;
}

int count_enabled(const std::vector<CarrierEntry>& table) {
  int count = 0;
  for (const CarrierEntry& entry : table) count += entry.enable ? 1 : 0;
  return count;
}

uint32_t saturating_add(uint32_t total, uint32_t value) {
  const uint64_t sum = uint64_t{total} + value;
  return sum > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(sum);
}

}  // namespace

// =============================================================================
// Configuration
// =============================================================================

Config Config::large() {
  Config config{};
  config.lanes = 2;
  config.carriers = 8;
  config.iterations = 3;
  config.generators = 8;
  config.pulse_beats = 128;
  config.slots = 16;
  config.latency = 480;
  config.busy_beats = 129;
  return config;
}

Config Config::small() {
  Config config{};
  config.lanes = 1;
  config.carriers = 4;
  config.iterations = 2;
  config.generators = 6;
  config.pulse_beats = 255;
  config.slots = 8;
  config.latency = 478;
  config.busy_beats = 255;
  return config;
}

Latencies::Latencies(const Config& config) {
  lookahead = 64 / (2 * config.lanes) + 1;
  detect = 24 + lookahead;
  alloc = 4;
  excess = 40;
  cpg = 8;
  pulse_pre = (config.lanes == 2) ? 64 : 127;
  iteration = detect + alloc + excess + cpg + pulse_pre + 3;
  assign = (config.lanes == 2) ? 43 : 59;
  bank_hold = config.busy_beats + 50;
  normalize = 155 + 136 * config.carriers;
  estimate = 62 + 61 * config.carriers;
  update = 180 + 99 * config.carriers;
  measure = config.latency;
  band_pushes = 304;
  band_cycles = 32;
}

// =============================================================================
// State and reset
// =============================================================================

ModelState::ModelState(const Config& model_config)
    : config(model_config), latency(model_config), lane_shift(model_config.lanes == 2 ? 1 : 0) {
  proto.assign(config.slots, std::array<uint32_t, 128>{});
  proto_written.assign(config.slots, std::array<bool, 128>{});
  clear(0);
}

void ModelState::clear(uint64_t cycle) {
  const int carriers = config.carriers;
  now = cycle;
  accept.clear();
  taken.clear();
  step_earliest.clear();
  step_latest.clear();
  markers.clear();

  regs = Registers{};
  regs.shadow_table.assign(carriers, CarrierEntry{false, 0, 0x1000, 0});
  regs.active_table = regs.shadow_table;
  regs.slot_energy.assign(config.slots, 0);
  regs.slot_width.assign(config.slots, 0);
  regs.car_power.assign(carriers, 0);
  regs.car_weight.assign(carriers, 0);
  regs.car_logw.assign(carriers, 0);
  regs.car_evm.assign(carriers, 0);
  for (auto* counts : {&regs.accepted_last, &regs.merged_last, &regs.dropped_last,
                       &regs.accepted_total, &regs.merged_total, &regs.dropped_total}) {
    counts->assign(config.iterations, 0);
  }
  events.clear();

  log_weight.assign(carriers, 0);
  weight.assign(carriers, 0);

  commit_pending = false;
  requests.clear();
  taken_start = 0;
  committed_controls = Controls{};
  committed_table = regs.active_table;
  commit_cycle = 0;
  normalizing = false;
  normalize_done = 0;
  pending_log_weight = log_weight;
  pending_weight = weight;
  pass_wanted = false;
  pass_commit = false;
  pass_origin = 0;
  pass_earliest = 0;
  pass_earliest_high = nullptr;
  pass_free_known = false;
  pass_free_step = -1;
  pass_event = false;
  pass_result.reset();
  active_bank = 0;

  power_now.assign(carriers, 0);
  reports.clear();
  report_taken.assign(carriers, 0);
  report_taken_cycle = 0;
  updates.clear();
  next_update = 0;
  next_decide = 0;
  engine_free = 0;
  evm_now.assign(carriers, 0);
  placement_inputs = PlacementInputs{};
  lambda = config.lanes == 2 ? 1 : 0;

  boundaries.clear();
  pending_starts.clear();
  windows.clear();
  window_first.clear();
  Window first;
  first.record.window = 0;
  first.record.first_beat = -1;
  first.record.start_cycle = cycle;
  first.start = cycle;
  first.context.table = regs.active_table;
  first.record.threshold = first.context.controls.threshold;
  first.record.guard = first.context.controls.guard;
  first.record.bank = -1;
  first.record.accepted.assign(config.iterations, 0);
  first.record.merged.assign(config.iterations, 0);
  first.record.dropped.assign(config.iterations, 0);
  first.bands = window_bands(first.context.table);
  first.record.band_total = 0;
  first.record.band.assign(carriers, 0);
  first.record.empty_band.assign(carriers, false);
  first.record.blocks = 0;
  windows.push_back(first);
  window_first.push_back(0);
  current_start = -1;
  next_publish = 0;

  paths.assign(config.iterations, IterationPath{});
  for (int i = 0; i < config.iterations; ++i) {
    IterationPath& path = paths[i];
    path.index = i;
    path.input.assign(2 * IterationPath::kRing, Sample{0, 0});
    path.detection.assign(IterationPath::kRing, DetectionSample{0, 0, 0});
    path.sum.assign(IterationPath::kRing, {0, 0});
    path.detection_end = -4;

    // Samples before the first beat are zero at the block input, but the
    // pulses of early peaks reach back into them, and later iterations see
    // that as their input before the first beat.
    path.output_end = -kPulseReach;
    path.input_end = (i == 0) ? 0 : -kPulseReach;
    path.free_beat.assign(config.generators, 0);
    path.ideal_input.assign(2 * IterationPath::kRing, 0.0);
    path.ideal_detection.assign(IterationPath::kRing, 0.0);
    path.ideal_sum.assign(IterationPath::kRing, 0.0);
  }
  outputs.clear();
  output_beats = 0;
  samples_pushed = 0;
  held_input.clear();
  measured_beats = 0;
  difference_log.clear();
  energy_window = 0;
  band_folds.clear();
  for (int lane = 0; lane < config.lanes; ++lane) band_folds.emplace_back(config.lanes, lane);
  band_window = 0;
  out_lanes.clear();
  out_ideal.clear();
}

// =============================================================================
// Time helpers
// =============================================================================

// The pipeline step that consumes input beat k follows the acceptance of beat
// k and the step of beat k - 1. It waits for room in the output slice only
// while output beats k - N - 2 and k - N - 1 are both still in it. It comes no
// later than the acceptance of beat k + 2, because the input slice holds two
// beats, and before the transfer of output beat k - N.
uint64_t ModelState::step_low(int64_t step) const {
  if (step < 0) return 0;
  if (step >= static_cast<int64_t>(accept.size())) return kNever;
  while (static_cast<int64_t>(step_earliest.size()) <= step) {
    const int64_t beat = static_cast<int64_t>(step_earliest.size());
    uint64_t bound = accept[beat] + 1;
    if (beat > 0) bound = std::max(bound, step_earliest[beat - 1] + 1);
    const int64_t blocking = beat - config.latency - 2;
    if (blocking >= 0 && blocking < static_cast<int64_t>(taken.size())) {
      bound = std::max(bound, taken[blocking]);
    }
    step_earliest.push_back(bound);
  }
  return step_earliest[step];
}

uint64_t ModelState::step_high(int64_t step) const {
  if (step < 0) return 0;
  uint64_t bound = kNever;
  if (step + 2 < static_cast<int64_t>(accept.size())) bound = accept[step + 2];

  // Output beat k - N enters the output slice on the step of input beat k
  const int64_t output = step - config.latency;
  if (output >= 0 && output < static_cast<int64_t>(taken.size())) {
    bound = std::min(bound, taken[output] - 1);
  }

  // Latest step from the acceptances and the transfers seen so far
  while (static_cast<int64_t>(step_latest.size()) <= step &&
         step_latest.size() < accept.size()) {
    const int64_t beat = static_cast<int64_t>(step_latest.size());
    uint64_t latest = accept[beat] + 1;
    if (beat > 0) latest = std::max(latest, step_latest[beat - 1] + 1);
    const int64_t blocking = beat - config.latency - 2;
    if (blocking >= 0) {
      if (blocking >= static_cast<int64_t>(taken.size())) break;
      latest = std::max(latest, taken[blocking] + 1);
    }
    step_latest.push_back(latest);
  }
  if (step < static_cast<int64_t>(step_latest.size())) bound = std::min(bound, step_latest[step]);
  return bound;
}

void ModelState::tick(uint64_t cycle) {
  if (cycle < now) hazard(cycle, "cycle number went backwards");
  now = std::max(now, cycle);
}

void ModelState::hazard(uint64_t cycle, const std::string& what) {
  hazard_log.push_back(TimingHazard{cycle, what});
}

void ModelState::add_event(uint64_t low, uint64_t high,
                           std::function<void(Registers&)> apply, int tag,
                           std::function<uint64_t()> resolve) {
  events.push_back(RegisterEvent{low, high, std::move(apply), tag, std::move(resolve), nullptr});
}

// A flag whose event lies in cycles event to last_event
void ModelState::flag_event(uint64_t event, uint64_t last_event, uint32_t bits) {
  add_event(event + kFlagEarly, last_event == kNever ? kNever : last_event + kFlagLate,
            [bits](Registers& view) { view.flags |= bits; });
}

void ModelState::drop_events(int tag, uint64_t cycle) {
  std::vector<RegisterEvent> kept;
  for (RegisterEvent& event : events) {
    if (event.tag == tag) {
      if (event.low <= cycle) hazard(cycle, "abandoned build near its completion");
      continue;
    }
    kept.push_back(std::move(event));
  }
  events.swap(kept);
}

void ModelState::resolve_events() {
  for (RegisterEvent& event : events) {
    if (event.high == kNever && event.resolve) event.high = event.resolve();
  }
}

void ModelState::settle_registers(uint64_t cycle) {
  publish_windows();
  resolve_events();
  std::vector<size_t> due;
  for (size_t index = 0; index < events.size(); ++index) {
    if (events[index].high <= cycle) due.push_back(index);
  }
  std::stable_sort(due.begin(), due.end(), [this](size_t left, size_t right) {
    return events[left].high < events[right].high;
  });
  for (size_t index : due) events[index].apply(regs);
  std::vector<RegisterEvent> kept;
  for (RegisterEvent& event : events) {
    if (event.high > cycle) kept.push_back(std::move(event));
  }
  events.swap(kept);
}

Registers ModelState::speculative(uint64_t cycle) const {
  Registers view = regs;
  std::vector<size_t> open;
  for (size_t index = 0; index < events.size(); ++index) {
    if (events[index].low <= cycle) open.push_back(index);
  }
  std::stable_sort(open.begin(), open.end(), [this](size_t left, size_t right) {
    return events[left].low < events[right].low;
  });
  for (size_t index : open) events[index].apply(view);
  return view;
}

// =============================================================================
// Statistics publication
// =============================================================================

// The counts of a window are published four pipeline steps after the first
// beat of the next window leaves the last iteration, and they hold in the
// register file from the cycle after that step.
void ModelState::publish_windows() {
  while (next_publish < windows.size() && windows[next_publish].end_beat >= 0) {
    const int64_t step = windows[next_publish].end_beat + config.latency + kPublishSteps;
    const uint64_t low = step_low(step);
    if (low == kNever) return;
    const uint64_t high = step_high(step);
    const size_t index = next_publish;
    auto resolve = [this, step]() {
      const uint64_t value = step_high(step);
      return value == kNever ? kNever : value + kStatsShows;
    };

    // A statistics clear in the same cycle wins over the totals
    auto cleared = std::make_shared<bool>(false);
    add_event(low + kStatsShows, high == kNever ? kNever : high + kStatsShows,
              [this, index, cleared](Registers& view) {
      const WindowRecord& record = windows[index].record;
      for (int i = 0; i < config.iterations; ++i) {
        view.accepted_last[i] = record.accepted[i];
        view.merged_last[i] = record.merged[i];
        view.dropped_last[i] = record.dropped[i];
        if (*cleared) continue;
        view.accepted_total[i] = saturating_add(view.accepted_total[i], record.accepted[i]);
        view.merged_total[i] = saturating_add(view.merged_total[i], record.merged[i]);
        view.dropped_total[i] = saturating_add(view.dropped_total[i], record.dropped[i]);
      }
      view.residual_last = record.residual;
      if (*cleared) return;
      view.residual_total = saturating_add(view.residual_total, record.residual);
      view.window_count += 1;
    }, kPublication, resolve);
    events.back().totals_cleared = cleared;
    windows[index].record.published = true;
    ++next_publish;
  }
}

// =============================================================================
// Pulse builds
// =============================================================================

// A commit write. Its request, which abandons the running work and places
// the weights, follows in cycle a + 1, and window starts see the commit from
// cycle a + 2.
void ModelState::start_commit(uint64_t cycle) {
  commit_pending = true;
  commit_cycle = cycle;
  committed_controls = regs.shadow_controls;
  committed_table = regs.shadow_table;
  requests.push_back(cycle + 1);
  boundaries.push_back({cycle + 2, cycle + 2});
  if (any_enabled(committed_table)) {
    add_event(cycle + 3, cycle + 3, [](Registers& view) { view.building = true; });
  }
}

void ModelState::process_request(uint64_t cycle) {
  // Reading: whether the request abandons a pulse that a window start takes
  // in the same cycle is open
  const Window& latest = windows.back();
  if (latest.took_pulse && latest.start <= cycle) {
    const uint64_t high = step_high(latest.record.first_beat);
    if (high == kNever || high >= cycle) {
      hazard(cycle, "commit request as a window start takes a pulse");
    }
  }

  for (Update& update : updates) {
    if (update.started && !update.finished) abandon_update(update, cycle);
  }
  if (normalizing) {
    drop_events(kNormalized, cycle);
    normalizing = false;
  }
  abandon_build(cycle);
  const bool empty = !any_enabled(committed_table);
  add_event(cycle, cycle + kFlagLate, [empty](Registers& view) {
    view.pulse_ready = false;
    if (empty) view.building = false;
  });

  // Placement for the committed table, then the normalization
  const std::vector<CarrierEntry>& in_force = windows.back().context.table;
  std::vector<int16_t> next_log = log_weight;
  std::vector<uint32_t> next_weight(config.carriers, 0);
  if (!empty) {
    PlacementTable before;
    PlacementTable after;
    std::vector<bool> in_use(config.carriers, false);
    for (int k = 0; k < config.carriers; ++k) {
      const int slot_before = in_force[k].slot % config.slots;
      const int slot_after = committed_table[k].slot % config.slots;
      before.enable.push_back(in_force[k].enable);
      before.budget.push_back(in_force[k].budget);
      before.energy.push_back(regs.slot_energy[slot_before]);
      after.enable.push_back(committed_table[k].enable);
      after.budget.push_back(committed_table[k].budget);
      after.energy.push_back(regs.slot_energy[slot_after]);
      in_use[k] = committed_table[k].enable;
    }
    const Placement placement = place(log_weight, before, after, report_taken, limits());
    placement_inputs = PlacementInputs{log_weight, before, after, report_taken,
                                       placement.log_weight, cycle + latency.normalize};
    next_log = placement.log_weight;
    next_weight = normalize_placed(next_log, in_use, placement.placed);
  }
  pending_log_weight = next_log;
  pending_weight = next_weight;
  normalizing = true;
  normalize_done = cycle + latency.normalize;
  engine_free = normalize_done;

  UpdateRecord update{};
  update.measured_window = windows.size() - 1;
  update.commit = true;
  update.held = false;
  update.flags = 0;
  update.evm = current_evm();
  update.logw = pending_log_weight;
  update.weight = pending_weight;
  update.start_cycle = cycle;
  update.power = report_taken;
  update_log.push_back(update);

  const std::vector<int16_t> shown_log = pending_log_weight;
  const std::vector<uint32_t> shown_weight = pending_weight;
  add_event(normalize_done + 1, normalize_done + 1, [shown_log, shown_weight](Registers& view) {
    for (size_t k = 0; k < shown_log.size(); ++k) {
      view.car_logw[k] = static_cast<uint16_t>(shown_log[k]);
      view.car_weight[k] = shown_weight[k];
    }
  }, kNormalized);

  if (empty) return;
  const uint64_t ready = normalize_done;
  set_build(committed_table, pending_weight, true, cycle, ready, [ready]() { return ready; });
}

void ModelState::finish_normalize() {
  log_weight = pending_log_weight;
  weight = pending_weight;
  normalizing = false;
}

LogLimits ModelState::limits() const {
  return LogLimits{static_cast<int16_t>(regs.fair_floor), static_cast<int16_t>(regs.fair_ceiling)};
}

std::vector<int16_t> ModelState::current_evm() const {
  std::vector<int16_t> evm;
  for (uint32_t value : evm_now) evm.push_back(static_cast<int16_t>(value));
  return evm;
}

// The pulse is computed when the build is set up, because the slots of its
// table are write-protected from then on
void ModelState::set_build(std::vector<CarrierEntry> table, std::vector<uint32_t> build_weight,
                           bool commit, uint64_t origin, uint64_t earliest,
                           std::function<uint64_t()> earliest_high) {
  auto result = std::make_shared<BuildResult>();
  result->bank = 1 - active_bank;
  result->weight = build_weight;
  std::vector<SynthCarrier> carriers;
  for (int k = 0; k < config.carriers; ++k) {
    const CarrierEntry& entry = table[k];
    const int slot = entry.slot % config.slots;
    result->energy.push_back(regs.slot_energy[slot]);
    if (!entry.enable) continue;
    carriers.push_back(SynthCarrier{entry.offset, build_weight[k], proto[slot].data()});
  }
  result->table = std::move(table);
  synthesize(carriers, result->pulse);
  result->ideal = synthesize_ideal(carriers);

  pass_wanted = true;
  pass_commit = commit;
  pass_origin = origin;
  pass_earliest = earliest;
  pass_earliest_high = std::move(earliest_high);
  pass_free_known = false;
  pass_event = false;
  pass_result = result;
}

// A build is abandoned, complete or not, and a pass that has not begun
// writes no record
void ModelState::abandon_build(uint64_t cycle) {
  if (!pass_wanted) return;
  BuildRecord record{};
  record.bank = pass_result->bank;
  record.abandoned = true;
  record.commit = pass_commit;
  record.start_cycle = pass_origin;
  record.complete_cycle = 0;
  record.table = pass_result->table;
  record.weight = pass_result->weight;
  record.energy = pass_result->energy;
  record.pulse = pass_result->pulse;
  record.center = pass_result->pulse.taps[0][127];
  build_log.push_back(record);
  drop_events(kPassReady, cycle);
  pass_wanted = false;
  pass_commit = false;
  pass_event = false;
  pass_free_known = false;
  pass_result.reset();
}

// STATUS.BUILDING in a cycle, from the cycle after the request or the update
// start until the pulse is complete
bool ModelState::building_at(uint64_t cycle) const {
  if (!pass_wanted) return false;
  return cycle >= pass_origin + 1;
}

// Returns false while the last held step is not yet known; step -1 means the
// bank was never held since reset
bool ModelState::bank_free_step(int bank, int64_t& step) {
  int last = -1;
  for (int index = static_cast<int>(windows.size()) - 1; index >= 0; --index) {
    const Context& context = windows[index].context;
    if (context.bank_valid && context.bank == bank) {
      last = index;
      break;
    }
  }
  if (last < 0) {
    step = -1;
    return true;
  }
  const Window& window = windows[last];
  if (window.end_beat < 0) return false;

  const IterationPath& final_path = paths.back();
  const int64_t decided_beat = final_path.next_peak / (2 * config.lanes);
  if (decided_beat < window.end_beat) return false;

  // Last beat at the assignment of the last iteration, or the end of the
  // latest peak hold
  const int64_t passed = window.end_beat - 1 + (config.iterations - 1) * latency.iteration +
                         latency.assign;
  step = std::max(passed, window.last_hold_step);
  return true;
}

// A bank is free in a cycle when it was not held in the cycle before, so the
// first free cycle is the second one after its last held step. f is the later
// of that cycle and the earliest one that the weights allow.
uint64_t ModelState::pass_ready_low() const {
  if (!pass_wanted || !pass_free_known) return kNever;
  uint64_t start = pass_earliest;
  if (pass_free_step >= 0) {
    const uint64_t held = step_low(pass_free_step);
    if (held == kNever) return kNever;
    start = std::max(start, held + 2);
  }
  return start + 510ull * count_enabled(pass_result->table) + kPassTail;
}

uint64_t ModelState::pass_ready_high() const {
  if (!pass_wanted || !pass_free_known) return kNever;
  uint64_t start = pass_earliest_high ? pass_earliest_high() : pass_earliest;
  if (start == kNever) return kNever;
  if (pass_free_step >= 0) {
    const uint64_t held = step_high(pass_free_step);
    if (held == kNever) return kNever;
    start = std::max(start, held + 2);
  }
  return start + 510ull * count_enabled(pass_result->table) + kPassTail;
}

void ModelState::time_pass() {
  if (!pass_wanted) return;
  if (!pass_free_known) {
    pass_free_known = bank_free_step(1 - active_bank, pass_free_step);
    if (!pass_free_known) return;
  }
  if (pass_event) return;
  const uint64_t low = pass_ready_low();
  if (low == kNever) return;
  pass_event = true;
  const uint32_t center = pack_sample(pass_result->pulse.taps[0][127]);
  const uint64_t high = pass_ready_high();
  add_event(low + 1, high == kNever ? kNever : high + 1, [center](Registers& view) {
    view.building = false;
    view.pulse_ready = true;
    view.pulse_center = center;
  }, kPassReady, [this]() {
    const uint64_t value = pass_ready_high();
    return value == kNever ? kNever : value + 1;
  });
}

void ModelState::settle(uint64_t cycle) {
  advance_control(cycle);
  time_pass();
}

// =============================================================================
// Window starts
// =============================================================================

// The window start is the cycle in which the first beat enters the pipeline.
// The model takes the cycle after its acceptance and checks, once the step of
// the beat is bounded, that no decision changes within the possible stall.
void ModelState::window_start(int64_t beat, uint64_t cycle) {
  settle(cycle);
  resolve_events();

  if (current_start >= 0 && beat - current_start < kWindowMin) {
    // Reading: the event is the acceptance or the pipeline entry of the marker
    flag_event(cycle, step_high(beat), kShortWindow);
    if (events.back().high == kNever) {
      events.back().resolve = [this, beat]() {
        const uint64_t bound = step_high(beat);
        return bound == kNever ? kNever : bound + kFlagLate;
      };
    }
    return;
  }

  const uint64_t start = cycle + 1;
  const Context previous = windows.back().context;
  Context next = previous;
  bool take_commit = false;
  bool take_pulse = false;
  bool overrun = false;
  uint64_t ready = 0;
  PendingStart check{beat, start, kNever, kNever};

  // Updates that have not started are dropped
  for (Update& update : updates) {
    if (update.finished) continue;
    if (!update.started) {
      if (update_candidate(update) <= start) hazard(cycle, "update start meets a window start");
      update.finished = true;
      update_log[update.log_index].dropped = true;
      continue;
    }
    const uint64_t latest = update.start_high();
    if (update.start < start && (latest == kNever || latest >= start)) {
      hazard(cycle, "window start near an update start");
    }
  }

  const bool commit_seen = commit_pending && start >= commit_cycle + 2;
  if (commit_seen && !any_enabled(committed_table)) {
    take_commit = true;
    next.controls = committed_controls;
    next.table = committed_table;
    next.bank_valid = false;
    next.build.reset();
  } else if (pass_wanted) {
    const uint64_t low = pass_ready_low();
    const uint64_t high = pass_ready_high();
    check.ready_low = low;
    check.ready_high = high;
    // Open only while stalls leave the cycle of the completion unknown. A start
    // in the completion cycle itself takes the pulse.
    if (low != kNever && start + margin >= low && (high == kNever || start < high + margin)) {
      hazard(cycle, "window start near the completion of a pulse build");
    }
    if (high != kNever && start >= high) {
      take_commit = pass_commit;
      take_pulse = !pass_commit;
      ready = high;
      if (pass_commit) {
        next.controls = committed_controls;
        next.table = committed_table;
      }
      next.bank_valid = true;
      next.bank = 1 - active_bank;
      next.build = pass_result;
    } else if (building_at(start)) {
      // The pass starts over once its weights are ready and the bank is free
      overrun = true;
      pass_earliest = std::max(pass_earliest, start + 1);
      const std::function<uint64_t()> earlier = pass_earliest_high;
      pass_earliest_high = [earlier, start]() {
        const uint64_t value = earlier ? earlier() : start + 1;
        return value == kNever ? kNever : std::max(value, start + 1);
      };
      pass_event = false;
      drop_events(kPassReady, cycle);
    }
  }
  pending_starts.push_back(check);

  if (take_commit || take_pulse) {
    if (take_commit) taken_start = start;
    if (next.bank_valid) {
      BuildRecord record{};
      record.bank = next.bank;
      record.abandoned = false;
      record.commit = pass_commit;
      record.start_cycle = ready - 510ull * count_enabled(pass_result->table) - kPassTail + 1;
      record.complete_cycle = ready;
      record.table = pass_result->table;
      record.weight = pass_result->weight;
      record.energy = pass_result->energy;
      record.pulse = pass_result->pulse;
      record.center = pass_result->pulse.taps[0][127];
      build_log.push_back(record);
      active_bank = next.bank;
      pass_wanted = false;
      pass_commit = false;
      pass_free_known = false;
      pass_event = false;
      pass_result.reset();
    }
    if (take_commit) commit_pending = false;
  }

  Window window;
  window.record.window = windows.size();
  window.record.first_beat = beat;
  window.record.start_cycle = cycle;
  window.record.enable = next.controls.enable;
  window.record.threshold = next.controls.threshold;
  window.record.guard = next.controls.guard;
  window.record.bank_valid = next.bank_valid;
  window.record.bank = next.bank_valid ? next.bank : -1;
  window.record.committed = take_commit;
  window.record.overrun = overrun;
  window.record.accepted.assign(config.iterations, 0);
  window.record.merged.assign(config.iterations, 0);
  window.record.dropped.assign(config.iterations, 0);
  window.record.residual = 0;
  window.record.csq_sum = 0;
  window.record.published = false;
  window.record.band_total = 0;
  window.record.band.assign(config.carriers, 0);
  window.bands = window_bands(next.table);
  window.record.empty_band.clear();
  for (const BandEdges& band : window.bands) {
    window.record.empty_band.push_back(band.enable && band_empty(band, config.lanes));
  }
  window.record.blocks = 0;
  window.context = next;
  window.start = start;
  window.took_pulse = take_pulse;
  windows.back().end_beat = beat;
  windows.push_back(window);
  window_first.push_back(beat);
  current_start = beat;

  const Controls controls = next.controls;
  const std::vector<CarrierEntry> table = next.table;
  const bool bank_valid = next.bank_valid;
  const int bank = active_bank;
  const bool taken = take_commit || take_pulse;
  const uint64_t shown_high = step_high(beat);
  add_event(start + kStartShows, shown_high == kNever ? kNever : shown_high + kStartShows,
            [take_commit, taken, overrun, controls, table, bank_valid, bank](Registers& view) {
              if (take_commit) {
                view.commit = false;
                view.active_controls = controls;
                view.active_table = table;
              }
              if (taken) view.pulse_ready = false;
              if (overrun) view.flags |= kOverrun;
              view.bank_valid = bank_valid;
              view.active_bank = bank;
            }, kPlain, [this, beat]() {
              const uint64_t bound = step_high(beat);
              return bound == kNever ? kNever : bound + kStartShows;
            });
}

// Once the step of a window's first beat is bounded, its start lies between
// the assumed cycle and that bound
void ModelState::check_starts(uint64_t cycle) {
  std::vector<PendingStart> kept;
  for (const PendingStart& check : pending_starts) {
    const uint64_t bound = step_high(check.beat);
    if (bound == kNever) {
      kept.push_back(check);
      continue;
    }
    bool changes = check.ready_low <= bound && check.ready_high > check.start;
    for (const auto& boundary : boundaries) {
      changes = changes || (boundary.second > check.start && boundary.first <= bound);
    }
    if (changes) hazard(cycle, "window start during a stall near a build or commit boundary");
  }
  pending_starts.swap(kept);

  const uint64_t oldest = pending_starts.empty() ? cycle : pending_starts.front().start;
  std::vector<std::pair<uint64_t, uint64_t>> recent;
  for (const auto& boundary : boundaries) {
    if (boundary.second + 2 >= oldest) recent.push_back(boundary);
  }
  boundaries.swap(recent);
}

// =============================================================================
// Register file
// =============================================================================

// Whether a running placement or update would end differently with the
// FAIR_ values of the view
bool ModelState::loop_depends(const Registers& view, uint64_t cycle) const {
  const LogLimits changed{static_cast<int16_t>(view.fair_floor),
                          static_cast<int16_t>(view.fair_ceiling)};
  const PlacementInputs& placement = placement_inputs;
  if (placement.until >= cycle && !placement.result.empty()) {
    const Placement again = place(placement.log_weight, placement.before, placement.after,
                                  placement.power, changed);
    if (again.log_weight != placement.result) return true;
  }
  for (const Update& update : updates) {
    if (!update.started || update.finished || !update.moved) continue;
    const std::vector<int16_t> again = control(update.log_weight_before, update.result.rho,
                                               update.in_use, view.fair_step, changed);
    if (again != update.log_weight) return true;
  }
  return false;
}

bool ModelState::slot_in_use(const Registers& view, int slot) const {
  for (int k = 0; k < config.carriers; ++k) {
    const int slots = config.slots;
    if (view.active_table[k].enable && view.active_table[k].slot % slots == slot) return true;
    if (view.shadow_table[k].enable && view.shadow_table[k].slot % slots == slot) return true;
    if (commit_pending && committed_table[k].enable && committed_table[k].slot % slots == slot) {
      return true;
    }
  }
  return false;
}

uint32_t ModelState::read_register(const Registers& view, uint32_t addr, bool& error,
                                   uint32_t& known) const {
  error = false;
  known = 0xFFFFFFFFu;
  const uint32_t carriers = config.carriers;
  const uint32_t slots = config.slots;
  const uint32_t iterations = config.iterations;
  if (addr & 3) {
    error = true;
    return 0;
  }

  switch (addr) {
    case 0x000:
      return kId;
    case 0x004:
      return config.lanes | (config.iterations << 4) | (config.generators << 8) |
             (config.carriers << 12) | (config.slots << 16);
    case 0x008:
      return config.latency;
    case 0x010:
      return view.commit ? 1u : 0u;
    case 0x014:
      return (view.bank_valid ? 1u : 0u) | (view.building ? 2u : 0u) |
             (view.pulse_ready ? 4u : 0u) | (view.active_bank ? 8u : 0u);
    case 0x018:
      return view.flags;
    case 0x020:
      return view.shadow_controls.enable ? 1u : 0u;
    case 0x024:
      return view.shadow_controls.threshold;
    case 0x028:
      return static_cast<uint32_t>(view.shadow_controls.guard);
    case 0x030:
      return view.active_controls.enable ? 1u : 0u;
    case 0x034:
      return view.active_controls.threshold;
    case 0x038:
      return static_cast<uint32_t>(view.active_controls.guard);
    case 0x040:
      return view.fair_step;
    case 0x044:
      return view.fair_floor;
    case 0x048:
      return view.fair_ceiling;
    case 0x050:
      return view.proto_addr;
    case 0x054: {
      const uint32_t slot = (view.proto_addr >> 8) & 0xF;
      const uint32_t word = view.proto_addr & 0x7F;
      // Reading: a read refused for its slot returns zero
      if (slot >= slots) {
        error = true;
        return 0;
      }
      if (!proto_written[slot][word]) known = 0;
      return proto[slot][word];
    }
    case 0x060:
      return view.pulse_center;
    case 0x064:
      return view.window_count;
    case 0x070:
    case 0x074:
    case 0x078:
      if ((addr - 0x070) / 4 >= iterations) break;
      return view.shadow_controls.level[(addr - 0x070) / 4];
    case 0x080:
    case 0x084:
    case 0x088:
      if ((addr - 0x080) / 4 >= iterations) break;
      return view.active_controls.level[(addr - 0x080) / 4];
    case 0x580:
      return view.residual_last;
    case 0x584:
      return view.residual_total;
    default:
      break;
  }

  if (addr >= 0x100 && addr < 0x100 + 16 * carriers) {
    const CarrierEntry& entry = view.shadow_table[(addr - 0x100) >> 4];
    switch (addr & 0xF) {
      case 0x0:
        return static_cast<uint32_t>(entry.offset);
      case 0x4:
        return (entry.enable ? 1u : 0u) | (static_cast<uint32_t>(entry.slot) << 8);
      case 0x8:
        return entry.budget;
      default:
        break;
    }
  }
  if (addr >= 0x200 && addr < 0x200 + 16 * carriers) {
    const CarrierEntry& entry = view.active_table[(addr - 0x200) >> 4];
    switch (addr & 0xF) {
      case 0x0:
        return static_cast<uint32_t>(entry.offset);
      case 0x4:
        return (entry.enable ? 1u : 0u) | (static_cast<uint32_t>(entry.slot) << 8);
      case 0x8:
        return entry.budget;
      default:
        break;
    }
  }
  if (addr >= 0x300 && addr < 0x300 + 4 * slots) {
    return view.slot_energy[(addr - 0x300) >> 2];
  }
  if (addr >= 0x340 && addr < 0x340 + 4 * slots) {
    return view.slot_width[(addr - 0x340) >> 2];
  }
  if (addr >= 0x400 && addr < 0x400 + 16 * carriers) {
    const uint32_t k = (addr - 0x400) >> 4;
    switch (addr & 0xF) {
      case 0x0:
        return view.car_power[k];
      case 0x4:
        return view.car_evm[k] & 0xFFFF;
      case 0x8:
        return view.car_weight[k];
      case 0xC:
        return view.car_logw[k];
      default:
        break;
    }
  }
  if (addr >= 0x500 && addr < 0x500 + 32 * iterations) {
    const uint32_t i = (addr - 0x500) >> 5;
    switch (addr & 0x1F) {
      case 0x00:
        return view.accepted_last[i];
      case 0x04:
        return view.merged_last[i];
      case 0x08:
        return view.dropped_last[i];
      case 0x10:
        return view.accepted_total[i];
      case 0x14:
        return view.merged_total[i];
      case 0x18:
        return view.dropped_total[i];
      default:
        break;
    }
  }
  error = true;
  return 0;
}

// Returns pslverr. With actions set, a commit, a statistics clear and memory
// writes also reach the model state; without, only the view changes.
bool ModelState::write_register(Registers& view, uint32_t addr, uint32_t data,
                                uint32_t strb, uint64_t cycle, bool actions) {
  bool unused_error = false;
  uint32_t unused_known = 0;
  read_register(view, addr, unused_error, unused_known);
  const bool mapped = !unused_error || addr == 0x054;
  if (!mapped || (strb & 0xF) != 0xF) return true;

  const uint32_t carriers = config.carriers;
  const uint32_t slots = config.slots;

  // Read-only ranges
  const bool read_only =
      addr == 0x000 || addr == 0x004 || addr == 0x008 || addr == 0x014 || addr == 0x030 ||
      addr == 0x034 || addr == 0x038 || addr == 0x060 || addr == 0x064 || addr == 0x580 ||
      addr == 0x584 || (addr >= 0x080 && addr < 0x08C) ||
      (addr >= 0x200 && addr < 0x200 + 16 * carriers) ||
      (addr >= 0x400 && addr < 0x400 + 16 * carriers) || (addr >= 0x500 && addr < 0x600);
  if (read_only) return true;

  switch (addr) {
    case 0x010:
      if (data & 2) {
        std::fill(view.accepted_total.begin(), view.accepted_total.end(), 0);
        std::fill(view.merged_total.begin(), view.merged_total.end(), 0);
        std::fill(view.dropped_total.begin(), view.dropped_total.end(), 0);
        view.residual_total = 0;
        view.window_count = 0;
      }
      // A write of 1 while a commit is pending has no effect
      if ((data & 1) && !view.commit) {
        view.commit = true;
        if (actions) start_commit(cycle);
      }
      return false;
    case 0x018:
      view.flags &= ~(data & kFlagMask);
      return false;
    case 0x020:
      if (view.commit) return true;
      view.shadow_controls.enable = data & 1;
      return false;
    case 0x024:
      if (view.commit) return true;
      view.shadow_controls.threshold = static_cast<uint16_t>(data & 0xFFFF);
      return false;
    case 0x070:
    case 0x074:
    case 0x078:
      if (view.commit || (data & 0xFFFF) > 0x8000) return true;
      view.shadow_controls.level[(addr - 0x070) / 4] = static_cast<uint16_t>(data & 0xFFFF);
      return false;
    case 0x028: {
      if (view.commit) return true;
      // Reserved bits are ignored, so only bits 6 to 0 are range checked
      const int guard = static_cast<int>(data & 0x7F);
      if (guard < 4 || guard > 64) return true;
      view.shadow_controls.guard = guard;
      return false;
    }
    case 0x040:
    case 0x044:
    case 0x048: {
      const uint16_t value = static_cast<uint16_t>(data & 0xFFFF);
      Registers next = view;
      if (addr == 0x040) next.fair_step = value;
      if (addr == 0x044) next.fair_floor = value;
      if (addr == 0x048) next.fair_ceiling = value;

      // Reading: the loop samples these when an update or a commit request
      // starts, so a write that changes the result of a running one is open
      if (actions && loop_depends(next, cycle)) {
        hazard(cycle, "weight loop register written while the loop uses it");
      }
      view.fair_step = next.fair_step;
      view.fair_floor = next.fair_floor;
      view.fair_ceiling = next.fair_ceiling;
      return false;
    }
    case 0x050:
      view.proto_addr = data & 0xF7F;
      return false;
    case 0x054: {
      const uint32_t slot = (view.proto_addr >> 8) & 0xF;
      const uint32_t word = view.proto_addr & 0x7F;
      if (slot >= slots || slot_in_use(view, static_cast<int>(slot))) {
        if (actions) flag_event(cycle, cycle, kProtoRefused);
        return true;
      }
      if (actions) {
        proto[slot][word] = data;
        proto_written[slot][word] = true;
      }
      view.proto_addr = (view.proto_addr & 0xF00) | ((word + 1) & 0x7F);
      return false;
    }
    default:
      break;
  }

  if (addr >= 0x100 && addr < 0x100 + 16 * carriers) {
    if (view.commit) return true;
    CarrierEntry& entry = view.shadow_table[(addr - 0x100) >> 4];
    switch (addr & 0xF) {
      case 0x0:
        entry.offset = static_cast<int32_t>(data);
        return false;
      case 0x4:
        if (((data >> 8) & 0xF) >= slots) return true;
        entry.enable = data & 1;
        entry.slot = static_cast<int>((data >> 8) & 0xF);
        return false;
      case 0x8:
        entry.budget = static_cast<uint16_t>(data & 0xFFFF);
        return false;
      default:
        return true;
    }
  }
  if (addr >= 0x300 && addr < 0x300 + 4 * slots) {
    const int slot = static_cast<int>((addr - 0x300) >> 2);
    if (slot_in_use(view, slot)) {
      if (actions) flag_event(cycle, cycle, kProtoRefused);
      return true;
    }
    view.slot_energy[slot] = data & 0xFFFFFF;
    return false;
  }
  if (addr >= 0x340 && addr < 0x340 + 4 * slots) {
    const int slot = static_cast<int>((addr - 0x340) >> 2);
    if (slot_in_use(view, slot)) {
      if (actions) flag_event(cycle, cycle, kProtoRefused);
      return true;
    }
    view.slot_width[slot] = data & 0xFFFF;
    return false;
  }
  return true;
}

// =============================================================================
// Sample path entry
// =============================================================================

size_t ModelState::window_at(size_t& cursor, int64_t beat) const {
  while (cursor + 1 < window_first.size() && window_first[cursor + 1] <= beat) ++cursor;
  return cursor;
}

void ModelState::push_samples(const Sample* samples, bool marker, uint64_t cycle) {
  const int64_t beat = static_cast<int64_t>(accept.size());
  accept.push_back(cycle);
  markers.push_back(marker ? 1 : 0);
  tick(cycle);
  settle(cycle);
  check_starts(cycle);
  if (marker) window_start(beat, cycle);

  IterationPath& first = paths.front();
  for (int lane = 0; lane < config.lanes; ++lane) {
    const int64_t n = samples_pushed++;
    store_input(first, n, samples[lane], std::complex<double>(samples[lane].i, samples[lane].q));
  }
  held_input.push_back({samples[0], config.lanes == 2 ? samples[1] : Sample{0, 0}});
  run_paths();
  measure_output();
}

// =============================================================================
// Public interface
// =============================================================================

Model::Model(const Config& config) : state_(std::make_unique<ModelState>(config)) {}

Model::~Model() = default;

const Config& Model::config() const { return state_->config; }

void Model::reset(uint64_t cycle) {
  ModelState& state = *state_;
  state.clear(cycle);
  state.peak_log.clear();
  state.start_log.clear();
  state.update_log.clear();
  state.build_log.clear();
}

// A write acts on the register file as it holds in the access cycle a, in the
// same cycle as the changes that a read sees from a + 2
bool Model::apb_write(uint32_t addr, uint32_t data, uint32_t strb, uint64_t cycle) {
  ModelState& state = *state_;
  state.tick(cycle);
  state.settle(cycle);
  state.settle_registers(cycle + 1);

  // A stall can put the window start that took the commit later than the
  // model assumes, so such a write may still find the commit pending
  const bool shadow = addr == 0x020 || addr == 0x024 || addr == 0x028 ||
                      (addr >= 0x070 && addr < 0x070 + 4u * state.config.iterations) ||
                      (addr >= 0x100 && addr < 0x100 + 16u * state.config.carriers);
  if (state.regs.commit && !state.commit_pending && cycle > state.taken_start &&
      (shadow || (addr == 0x010 && (data & 1)))) {
    state.hazard(cycle, "commit or shadow write as a window start takes the commit");
  }

  const Registers before = state.regs;
  const size_t known_events = state.events.size();
  const bool error = state.write_register(state.regs, addr, data, strb, cycle, true);

  // A statistics clear wins over the totals of a publication in its cycle
  if (!error && addr == 0x010 && (data & 2)) {
    for (RegisterEvent& event : state.events) {
      if (event.tag != kPublication || event.low > cycle + 2 || event.high < cycle + 2) continue;
      if (event.low != event.high) {
        state.hazard(cycle, "statistics clear races a publication");
      } else {
        *event.totals_cleared = true;
      }
    }
  }

  // An unsettled register change must not alter the outcome of the write
  bool open = false;
  for (size_t index = 0; index < known_events; ++index) {
    open = open || state.events[index].low <= cycle + 1;
  }
  if (!open) return error;
  std::vector<size_t> racing;
  for (size_t index = 0; index < known_events; ++index) {
    if (state.events[index].low <= cycle + 1) racing.push_back(index);
  }
  std::stable_sort(racing.begin(), racing.end(), [&state](size_t left, size_t right) {
    return state.events[left].low < state.events[right].low;
  });
  Registers ahead = before;
  Registers after = state.regs;
  for (size_t index : racing) {
    state.events[index].apply(ahead);
    state.events[index].apply(after);
  }
  const bool ahead_error = state.write_register(ahead, addr, data, strb, cycle, false);
  bool differs = ahead_error != error;
  bool unused_error = false;
  uint32_t unused_known = 0;
  for (uint32_t probe = 0; probe < 0x600 && !differs; probe += 4) {
    if (probe == 0x054) continue;
    differs = state.read_register(ahead, probe, unused_error, unused_known) !=
              state.read_register(after, probe, unused_error, unused_known);
  }
  if (differs) state.hazard(cycle, "register write races a register change");
  return error;
}

ReadResult Model::apb_read(uint32_t addr, uint64_t cycle) {
  ModelState& state = *state_;
  state.tick(cycle);
  state.settle(cycle);
  state.settle_registers(cycle);

  ReadResult result{};
  uint32_t known = 0;
  result.data = state.read_register(state.regs, addr, result.error, known);
  result.known = known;
  result.exact = true;
  result.alternate = result.data;
  if (!state.events.empty()) {
    Registers ahead = state.speculative(cycle);
    bool ahead_error = false;
    uint32_t ahead_known = 0;
    const uint32_t other = state.read_register(ahead, addr, ahead_error, ahead_known);
    if (other != result.data) {
      result.exact = false;
      result.alternate = other;
    }
  }

  // Side effects of a prototype data read
  if (addr == 0x054) {
    const uint32_t slot = (state.regs.proto_addr >> 8) & 0xF;
    if (result.error) {
      state.flag_event(cycle, cycle, kProtoRefused);
    } else {
      const uint32_t word = state.regs.proto_addr & 0x7F;
      state.regs.proto_addr = (slot << 8) | ((word + 1) & 0x7F);
    }
  }
  return result;
}

void Model::power_beat(int tid, uint32_t power, bool last, uint64_t cycle) {
  ModelState& state = *state_;
  state.tick(cycle);
  state.settle(cycle);
  state.power_beat(tid, power, last, cycle);
}

void Model::output_taken(uint64_t cycle) {
  ModelState& state = *state_;
  state.tick(cycle);
  state.taken.push_back(cycle);
  state.check_starts(cycle);
}

void Model::push_beat(uint64_t tdata, bool marker, uint64_t cycle) {
  Sample samples[2];
  samples[0] = unpack_sample(static_cast<uint32_t>(tdata));
  samples[1] = unpack_sample(static_cast<uint32_t>(tdata >> 32));
  state_->push_samples(samples, marker, cycle);
}

void Model::push_beat(const Sample* samples, bool marker, uint64_t cycle) {
  state_->push_samples(samples, marker, cycle);
}

void Model::advance(uint64_t cycle) {
  ModelState& state = *state_;
  state.tick(cycle);
  state.settle(cycle);
  state.settle_registers(cycle);
}

bool Model::pop_output(OutputBeat& beat) {
  ModelState& state = *state_;
  if (state.outputs.empty()) return false;
  beat = state.outputs.front();
  state.outputs.pop_front();
  return true;
}

uint64_t Model::beats_pushed() const { return state_->accept.size(); }

uint64_t Model::beats_output() const { return state_->output_beats; }

void Model::enable_double(bool on) { state_->double_on = on; }

const std::vector<PeakEvent>& Model::peaks() const { return state_->peak_log; }

const std::vector<StartEvent>& Model::starts() const { return state_->start_log; }

const std::vector<WindowRecord>& Model::windows() const {
  ModelState& state = *state_;
  state.window_cache.clear();
  for (const Window& window : state.windows) state.window_cache.push_back(window.record);
  return state.window_cache;
}

const std::vector<UpdateRecord>& Model::updates() const { return state_->update_log; }

const std::vector<BuildRecord>& Model::builds() const { return state_->build_log; }

const std::vector<TimingHazard>& Model::hazards() const { return state_->hazard_log; }

void Model::clear_logs() {
  ModelState& state = *state_;
  state.peak_log.clear();
  state.start_log.clear();
  state.update_log.clear();
  state.build_log.clear();
  state.hazard_log.clear();
}

const Pulse& Model::bank_pulse(int bank) const {
  static const Pulse empty{};
  const ModelState& state = *state_;
  for (auto index = state.windows.size(); index > 0; --index) {
    const Context& context = state.windows[index - 1].context;
    if (context.bank_valid && context.bank == bank && context.build) {
      return context.build->pulse;
    }
  }
  return empty;
}

bool Model::bank_valid(int bank) const {
  const ModelState& state = *state_;
  for (const Window& window : state.windows) {
    if (window.context.bank_valid && window.context.bank == bank) return true;
  }
  return false;
}

std::vector<uint32_t> Model::weights() const { return state_->weight; }

std::vector<int16_t> Model::log_weights() const { return state_->log_weight; }

void Model::set_timing_margin(uint64_t cycles) { state_->margin = cycles; }

void Model::set_estimate_hook(EstimateHook hook) { state_->estimate_hook = std::move(hook); }

}  // namespace kcf
