// =============================================================================
// kcf_tb_replay.cpp
// Bare model runs for placing stimulus
// =============================================================================

#include <algorithm>

#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr uint64_t kResetCycle = 10;
constexpr uint64_t kBuildWait = 20000;
constexpr uint64_t kReportDelay = 200;
constexpr uint64_t kFlushExtra = 576;

std::vector<RegisterWrite> scenario_programming(const Scenario& scenario) {
  std::vector<RegisterWrite> writes = scenario.prototype_writes();
  for (const RegisterWrite& write : scenario.table_writes(scenario.setup())) {
    writes.push_back(write);
  }
  return writes;
}

}  // namespace

Replay::Replay(Scenario& scenario, bool collect, bool double_model)
    : Replay(scenario, scenario_programming(scenario), collect, double_model) {}

// Same cycle plan as the bench: APB writes two cycles apart, and the first
// pulse complete long before the stream starts
Replay::Replay(Scenario& scenario, const std::vector<RegisterWrite>& programming, bool collect,
               bool double_model)
    : scenario_(scenario), model_(scenario.bench().config()), collect_(collect) {
  model_.enable_double(double_model);
  cycle_ = kResetCycle;
  model_.reset(cycle_);
  cycle_ += 3;
  apply(programming);
  commit();
  idle(kBuildWait);
}

void Replay::apply(const std::vector<RegisterWrite>& writes) {
  for (const RegisterWrite& write : writes) {
    model_.apb_write(write.first, write.second, 0xF, cycle_);
    cycle_ += 2;
  }
}

void Replay::commit() {
  model_.apb_write(reg::kCtrl, reg::kCommit, 0xF, cycle_);
  cycle_ += 2;
}

void Replay::idle(uint64_t cycles) {
  cycle_ += cycles;
  model_.advance(cycle_);
}

void Replay::push(bool marker) {
  const int lanes = scenario_.bench().config().lanes;
  if (marker) {
    if (window_begin_ >= 0) {
      const std::vector<uint32_t> powers =
          scenario_.report(static_cast<size_t>(window_begin_) * lanes, next_beat_ * lanes);
      for (size_t k = 0; k < powers.size(); ++k) {
        power_.push_back(PowerBeat{cycle_ + kReportDelay + k, static_cast<int>(k), powers[k],
                                   k + 1 == powers.size()});
      }
    }
    window_begin_ = static_cast<int64_t>(next_beat_);
  }
  while (!power_.empty() && power_.front().cycle <= cycle_) {
    const PowerBeat& beat = power_.front();
    model_.power_beat(beat.tid, beat.power, beat.last, cycle_);
    power_.pop_front();
  }
  model_.push_beat(scenario_.beat_word(next_beat_), marker, cycle_);
  ++next_beat_;
  ++cycle_;
  advance();
}

void Replay::push_until(uint64_t end_beat, const std::vector<uint64_t>& markers) {
  while (next_beat_ < end_beat) {
    const bool marker = std::find(markers.begin(), markers.end(), next_beat_) != markers.end();
    push(marker);
  }
}

void Replay::flush() {
  const uint64_t end = next_beat_ + scenario_.bench().latency() + kFlushExtra;
  while (next_beat_ < end) push(false);
}

void Replay::advance() {
  model_.advance(cycle_);
  kcf::OutputBeat beat;
  while (model_.pop_output(beat)) {
    if (!collect_) continue;
    for (int lane = 0; lane < scenario_.bench().config().lanes; ++lane) {
      output_.emplace_back(beat.samples[lane].i / 32768.0, beat.samples[lane].q / 32768.0);
      ideal_.push_back(beat.ideal[lane] / 32768.0);
    }
  }
}

}  // namespace kcf_tb
