// =============================================================================
// kcf_dpd_model_cycle.cpp
// Slices, steps and stage tags of the model, cycle by cycle
// =============================================================================

#include "kcf_dpd_model_regs.h"

namespace kcf_dpd {

// =============================================================================
// Construction and reset
// =============================================================================

Model::Model(const Config& config)
    : config_(config),
      obs_(make_obs_unit(config)),
      actuator_(config) {
  registers_ = std::make_unique<Registers>(config_, *obs_);
  assert_reset();
}

Model::~Model() = default;

void Model::assert_reset() {
  in_reset_ = true;
  edges_since_release_ = 0;
  was_open_ = false;
  registers_->reset();
  actuator_.reset();
  input_slice_.clear();
  output_slice_.clear();
  stages_.assign(config_.latency, Stage{});
  next_index_ = 0;
  taken_.clear();
  counters_ = Counters{};
}

void Model::release_reset() {
  in_reset_ = false;
  edges_since_release_ = 0;
}

bool Model::ports_open() const {
  return !in_reset_ && edges_since_release_ >= kReleaseEdges;
}

bool Model::step_now() const {
  return ports_open() && !input_slice_.empty() && output_slice_.size() < 2;
}

int Model::active_bank() const { return registers_->active_bank(); }

bool Model::swap_pending() const { return registers_->pending(); }

// =============================================================================
// Step
// =============================================================================

// Every beat moves one stage on. The beat that reaches the envelope tap takes
// the tags, and its output is formed there from the sample history, because
// no write can reach its bank before it leaves.
void Model::do_step(const Tags& tags) {
  for (int stage = config_.latency - 1; stage > 0; --stage) {
    stages_[stage] = stages_[stage - 1];
  }
  Stage& entry = stages_[0];
  entry = Stage{};
  entry.real = true;
  entry.beat = input_slice_.front();
  input_slice_.pop_front();

  Stage& tap = stages_[kEnvTap];
  actuator_.push(tap.beat.data);
  const ActuatorResult result =
      actuator_.compute(registers_->bank(tags.bank), tags.bypass);
  tap.result.index = tap.beat.index;
  tap.result.data = result.output;
  tap.result.user = tap.beat.user;
  tap.result.tags = tags;
  tap.result.saturated = result.saturated;
  tap.result.ideal = result.ideal;
  tap.result.accept_cycle = tap.beat.accept_cycle;
  ++counters_.steps;
}

// =============================================================================
// Clock
// =============================================================================

PortOut Model::clock(const PortIn& in) {
  PortOut out;
  const uint64_t cycle = cycle_++;
  if (in_reset_) return out;

  // Outputs of the cycle
  const bool open = ports_open();
  out.s_ready = open && input_slice_.size() < 2;
  out.m_valid = open && !output_slice_.empty();
  if (out.m_valid) {
    out.m_data = pack_beat(output_slice_.front().data, config_.lanes);
    out.m_user = output_slice_.front().user;
  }
  out.orx_ready = open;
  out.irq = registers_->irq();

  // Tags and settings in force before this edge
  const Tags tags{registers_->active_bank(), registers_->bypass()};
  const bool tx_tap = registers_->tx_tap();
  const bool step = step_now();
  const bool input_fire = in.s_valid && out.s_ready;
  const bool output_fire = out.m_valid && in.m_ready;

  if (open) registers_->apb_cycle(in, cycle, !was_open_, out);
  was_open_ = open;

  // Beat leaving stage N - 1, the tap of the capture unit
  ObsEdge edge;
  edge.cycle = cycle;
  edge.step = step;
  edge.tx_tap = tx_tap;
  const Stage leaving = stages_[config_.latency - 1];
  if (step) {
    edge.tap_valid = leaving.real;
    edge.tap_input = leaving.beat.data;
    edge.tap_output = leaving.result.data;
    edge.tap_user = leaving.beat.user;
    for (int lane = 0; lane < config_.lanes; ++lane) {
      edge.tap_amp[lane] = amplitude(leaving.beat.data[lane]);
    }
    do_step(tags);
    registers_->step(cycle);
  }

  // Output slice
  if (output_fire) {
    taken_.push_back(output_slice_.front());
    output_slice_.pop_front();
    ++counters_.delivered;
  }
  if (step && leaving.real) {
    output_slice_.push_back(leaving.result);
    ++counters_.pushed;
    int limited = 0;
    for (int lane = 0; lane < config_.lanes; ++lane) {
      if (leaving.result.saturated[lane]) ++limited;
    }
    counters_.saturated_samples += limited;
    registers_->saturated(limited);
  }

  // Input slice
  if (input_fire) {
    InputBeat beat;
    beat.data = unpack_beat(in.s_data, config_.lanes);
    beat.user = in.s_user;
    beat.index = next_index_++;
    beat.accept_cycle = cycle;
    input_slice_.push_back(beat);
    ++counters_.accepted;
  }

  // Observation side
  edge.orx_valid = open && in.orx_valid;
  if (edge.orx_valid) edge.orx = unpack_beat(in.orx_data, config_.lanes);
  edge.trigger = open && in.trigger;
  ObsEvents events;
  obs_->clock(edge, events);
  registers_->obs_events(events);
  registers_->end_cycle(cycle);

  if (edges_since_release_ < kReleaseEdges) ++edges_since_release_;
  return out;
}

}  // namespace kcf_dpd
