// =============================================================================
// kcf_tb_scenario.cpp
// Carrier programming and windowed OFDM traffic
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdio>

#include "kcf_tb_tests.h"

namespace kcf_tb {

namespace {

constexpr uint64_t kPollInterval = 32;
constexpr uint64_t kStatisticsMargin = 8;
constexpr uint64_t kFlushExtra = 576;  // F of the last ended window is known within it
constexpr double kDoubleErrorLimitDb = 70.0;

}  // namespace

Scenario::Scenario(TestContext& context, const Setup& setup)
    : bench_(context.bench),
      setup_(setup),
      prototypes_(kcf_tb::load_prototypes(context.prototype_file)) {
  source_ = std::make_unique<OfdmSource>(bench_.sample_rate(), setup.carriers,
                                         setup.rms_dbfs, context.seed ^ 0x5A5A);
  if (static_cast<int>(prototypes_.prototypes.size()) > bench_.config().slots) {
    throw std::runtime_error("more prototypes than slots");
  }
}

uint16_t Scenario::threshold_code(double threshold_db) const {
  const double level =
      std::pow(10.0, (setup_.rms_dbfs + threshold_db) / 20.0) * 65536.0;
  if (level >= 65535.5) throw std::runtime_error("threshold above full scale");
  return static_cast<uint16_t>(std::lround(level));
}

// =============================================================================
// Programming
// =============================================================================

int Scenario::slot_of(int bandwidth_mhz) const {
  for (size_t s = 0; s < prototypes_.prototypes.size(); ++s) {
    if (prototypes_.prototypes[s].bandwidth_mhz == bandwidth_mhz) {
      return static_cast<int>(s);
    }
  }
  throw std::runtime_error("no slot for the bandwidth");
}

std::vector<RegisterWrite> Scenario::prototype_writes() const {
  std::vector<RegisterWrite> writes;
  for (size_t s = 0; s < prototypes_.prototypes.size(); ++s) {
    const Prototype& prototype = prototypes_.prototypes[s];
    writes.emplace_back(reg::kProtoAddr, static_cast<uint32_t>(s) << reg::kSlotShift);
    for (uint32_t word : prototype.words) {
      writes.emplace_back(reg::kProtoData, word);
    }
    writes.emplace_back(reg::slot_energy(static_cast<int>(s)),
                        prototype.energy);
    writes.emplace_back(reg::slot_width(static_cast<int>(s)), slot_width(prototype));
  }
  return writes;
}

// Occupied width of the prototype's carrier in units of Fs / 2^16
uint32_t Scenario::slot_width(const Prototype& prototype) const {
  const double subcarriers = 12.0 * prototype.resource_blocks;
  return static_cast<uint32_t>(std::llround(subcarriers * 65536.0 / source_->symbol_length()));
}

std::vector<RegisterWrite> Scenario::table_writes(const Setup& setup) const {
  std::vector<RegisterWrite> writes;
  writes.emplace_back(reg::kDpEnable, setup.enable ? 1u : 0u);
  writes.emplace_back(reg::kDpThreshold,
                      setup.threshold >= 0
                          ? static_cast<uint32_t>(setup.threshold)
                          : threshold_code(setup.threshold_db));
  writes.emplace_back(reg::kDpGuard, static_cast<uint32_t>(setup.guard));
  for (size_t i = 0; i < setup.levels.size(); ++i) {
    writes.emplace_back(reg::dp_level(static_cast<int>(i)), setup.levels[i]);
  }

  const int64_t grid = (int64_t{1} << 32) / source_->symbol_length();
  for (int k = 0; k < bench_.config().carriers; ++k) {
    if (k < static_cast<int>(setup.carriers.size())) {
      const CarrierSpec& carrier = setup.carriers[k];
      const int64_t bin = std::lround(carrier.offset_hz / 30e3);
      const uint32_t budget = static_cast<uint32_t>(
          std::min(65535L, std::lround(carrier.budget * 65536.0)));
      writes.emplace_back(reg::car_offset(k),
                          static_cast<uint32_t>(bin * grid));
      writes.emplace_back(
          reg::car_config(k),
          reg::kConfigEnable |
              (static_cast<uint32_t>(slot_of(carrier.bandwidth_mhz)) << reg::kSlotShift));
      writes.emplace_back(reg::car_budget(k), budget);
    } else {
      writes.emplace_back(reg::car_config(k), 0u);
    }
  }
  return writes;
}

void Scenario::apply(const std::vector<RegisterWrite>& writes) {
  for (const RegisterWrite& write : writes) {
    if (bench_.write(write.first, write.second)) {
      bench_.fail("write " + hex(write.second) + " to " +
                  hex(write.first, 3) + " refused");
    }
  }
}

void Scenario::load_prototypes() { apply(prototype_writes()); }

void Scenario::program(const Setup& setup) { apply(table_writes(setup)); }

void Scenario::commit() {
  if (bench_.write(reg::kCtrl, reg::kCommit)) bench_.fail("commit refused");
}

void Scenario::wait_pulse_ready(uint64_t limit) {
  const uint64_t start = bench_.cycle();

  // Polling starts once the build should be complete, so that this helper
  // does not depend on build timing, which regs checks cycle by cycle
  bench_.run(2 + normalize_cycles(bench_.config()) + 510 * setup_.carriers.size() + 12 + 64);
  while ((bench_.read(reg::kStatus) & reg::kPulseReady) == 0) {
    if (bench_.cycle() - start > limit) {
      bench_.fail("STATUS.PULSE_READY not set " + std::to_string(limit) +
                  " cycles after the commit");
    }
    bench_.run(kPollInterval);
  }
}

void Scenario::configure() {
  load_prototypes();
  program(setup_);
  commit();
  wait_pulse_ready();
  bench_.check_pulse_center();
}

// =============================================================================
// Stream
// =============================================================================

void Scenario::ensure_samples(size_t samples) {
  while (source_->length() < samples) source_->next_symbol();
}

uint64_t Scenario::beat_word(uint64_t beat) {
  const int lanes = bench_.config().lanes;
  ensure_samples((beat + 1) * lanes);
  uint64_t word = 0;
  for (int lane = 0; lane < lanes; ++lane) {
    const size_t n = beat * lanes + lane;
    const kcf::Sample sample{source_->i()[n], source_->q()[n]};
    word |= static_cast<uint64_t>(kcf::pack_sample(sample)) << (32 * lane);
  }
  return word;
}

std::vector<uint32_t> Scenario::report(size_t begin_sample,
                                       size_t end_sample) const {
  std::vector<uint32_t> powers(bench_.config().carriers, 0);
  for (int k = 0; k < source_->carriers() && k < bench_.config().carriers;
       ++k) {
    const double power = source_->carrier_power(k, begin_sample, end_sample);
    powers[k] = static_cast<uint32_t>(
        std::min(4294967295.0, std::nearbyint(power * 1073741824.0)));
  }
  return powers;
}

void Scenario::scale_next_report(int carrier, double factor) {
  if (report_scale_.empty()) report_scale_.assign(bench_.config().carriers, 1.0);
  report_scale_.at(carrier) *= factor;
}

void Scenario::queue_window(uint64_t beats) {
  const int lanes = bench_.config().lanes;
  ensure_samples((next_beat_ + beats + 1) * lanes);
  std::vector<uint32_t> powers;
  if (!marker_beats_.empty() && !skip_report_) {
    powers = report(marker_beats_.back() * lanes, next_beat_ * lanes);
    for (size_t k = 0; k < report_scale_.size(); ++k) {
      powers[k] = static_cast<uint32_t>(std::nearbyint(powers[k] * report_scale_[k]));
    }
  }
  report_scale_.clear();
  skip_report_ = false;
  marker_beats_.push_back(next_beat_);
  bench_.send(beat_word(next_beat_), true, powers.empty() ? nullptr : &powers);
  ++next_beat_;
  queue_beats(beats - 1);
}

void Scenario::queue_beats(uint64_t beats) {
  for (uint64_t n = 0; n < beats; ++n) {
    bench_.send(beat_word(next_beat_), false);
    ++next_beat_;
  }
}

void Scenario::queue_flush() { queue_beats(bench_.latency() + kFlushExtra); }

// =============================================================================
// Running and checking
// =============================================================================

void Scenario::run_windows() {
  while (bench_.input_pending() > 0) {
    bench_.step();
    poll_statistics();
  }
}

void Scenario::run_to(uint64_t accepted_beats) {
  while (bench_.accepted() < accepted_beats && bench_.input_pending() > 0) {
    bench_.step();
    poll_statistics();
  }
}

void Scenario::poll_statistics() {
  while (statistics_read_ < marker_beats_.size() &&
         bench_.delivered() > marker_beats_[statistics_read_] + kStatisticsMargin) {
    ++statistics_read_;
    read_statistics();
  }
}

void Scenario::read_statistics() {
  const kcf::Config& config = bench_.config();
  bench_.read(reg::kWindowCount);
  bench_.read(reg::kStatus);
  bench_.read(reg::kFlags);
  bench_.read(reg::kCtrl);
  for (int i = 0; i < config.iterations; ++i) {
    bench_.read(reg::accepted_last(i));
    bench_.read(reg::merged_last(i));
    bench_.read(reg::dropped_last(i));
    bench_.read(reg::accepted_total(i));
    bench_.read(reg::merged_total(i));
    bench_.read(reg::dropped_total(i));
  }
  bench_.read(reg::kResidualLast);
  bench_.read(reg::kResidualTotal);
  for (int k = 0; k < config.carriers; ++k) {
    bench_.read(reg::car_power(k));
    bench_.read(reg::car_evm(k));
    bench_.read(reg::car_weight(k));
    bench_.read(reg::car_logw(k));
  }
  bench_.read(reg::kPulseCenter);
  bench_.read(reg::kActEnable);
  bench_.read(reg::kActThreshold);
  bench_.read(reg::kActGuard);
}

void Scenario::finish(bool check_double) {
  queue_flush();
  run_windows();
  bench_.flush();
  read_statistics();
  bench_.check_no_hazards();

  // Decision summary from the model
  const kcf::Config& config = bench_.config();
  std::vector<int> started(config.iterations, 0);
  std::vector<int> merged(config.iterations, 0);
  std::vector<int> dropped(config.iterations, 0);
  for (const kcf::PeakEvent& peak : bench_.model().peaks()) {
    if (peak.outcome == kcf::PeakOutcome::Started) ++started[peak.iteration];
    if (peak.outcome == kcf::PeakOutcome::Merged) ++merged[peak.iteration];
    if (peak.outcome == kcf::PeakOutcome::Dropped) ++dropped[peak.iteration];
  }
  for (int i = 0; i < config.iterations; ++i) {
    bench_.note("iteration " + std::to_string(i) + ": " +
                std::to_string(started[i]) + " started, " +
                std::to_string(merged[i]) + " merged, " +
                std::to_string(dropped[i]) + " dropped");
  }

  char text[128];
  std::snprintf(text, sizeof text,
                "%llu beats bit-exact, error against double model %.1f dB, %llu samples "
                "above full scale in the double model",
                static_cast<unsigned long long>(bench_.checked()), bench_.double_error_db(),
                static_cast<unsigned long long>(bench_.saturated()));
  bench_.note(text);
  if (check_double && bench_.double_error_db() < kDoubleErrorLimitDb) {
    std::snprintf(text, sizeof text,
                  "error against the double model %.1f dB below signal power, less than 70 dB",
                  bench_.double_error_db());
    bench_.miss(target::kDoubleError, text);
  }
}

}  // namespace kcf_tb
