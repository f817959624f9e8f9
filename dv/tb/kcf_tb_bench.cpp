// =============================================================================
// kcf_tb_bench.cpp
// Port drivers, clocking and scoreboard around kcf_top
// =============================================================================

#include "kcf_tb_bench.h"

#include <cmath>
#include <cstdio>
#include <sstream>
#include <type_traits>

#include "Vkcf_top.h"
#include "verilated.h"

namespace kcf_tb {

namespace {

constexpr int kReleaseEdges = 2;
// PROTO_DATA may wait up to four cycles, so its access lasts at most five
constexpr uint64_t kApbAccessLimit = 5;
constexpr uint64_t kFlushLimit = 200000;

int bits_per_beat(const kcf::Config& config) { return 32 * config.lanes; }

}  // namespace

std::string hex(uint64_t value, int digits) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%0*llx", digits,
                static_cast<unsigned long long>(value));
  return text;
}

// =============================================================================
// Construction
// =============================================================================

Bench::Bench(const std::string& build, uint64_t seed, int argc, char** argv)
    : build_(build),
      config_(build == "small" ? kcf::Config::small() : kcf::Config::large()),
      context_(std::make_unique<VerilatedContext>()),
      rng_(seed) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(true);
  top_ = std::make_unique<Vkcf_top>(context_.get(), "top");
  model_ = std::make_unique<kcf::Model>(config_);
  model_->enable_double(true);

  // Reset falls after time zero so that the asynchronous reset is an event
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_tvalid = 0;
  top_->s_axis_tdata = 0;
  top_->s_axis_tuser = 0;
  top_->m_axis_tready = 0;
  top_->s_pwr_tvalid = 0;
  top_->s_pwr_tdata = 0;
  top_->s_pwr_tid = 0;
  top_->s_pwr_tlast = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->pwrite = 0;
  top_->paddr = 0;
  top_->pwdata = 0;
  top_->pstrb = 0;
  top_->pprot = 0;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
}

Bench::~Bench() { top_->final(); }

double Bench::sample_rate() const {
  return config_.lanes == 2 ? 983.04e6 : 491.52e6;
}

// =============================================================================
// Clocking
// =============================================================================

void Bench::step() {
  drive_inputs();
  top_->clk = 0;
  context_->timeInc(1);
  top_->eval();

  // Handshakes are decided on the values just before the rising edge
  const bool input_fire = input_valid_ && top_->s_axis_tready;
  const bool power_fire = power_valid_ && top_->s_pwr_tready;
  const bool output_fire = top_->m_axis_tvalid && sink_ready_;
  const bool apb_fire = apb_phase_ == ApbPhase::kAccess && top_->pready;
  const uint64_t output_word = output_data();
  const bool output_marker = top_->m_axis_tuser & 1;
  const bool apb_error = top_->pslverr;
  const uint32_t apb_rdata = top_->prdata;
  sample_outputs();

  top_->clk = 1;
  context_->timeInc(1);
  top_->eval();
  ++cycle_;
  if (!in_reset_ && edges_since_release_ < kReleaseEdges) {
    ++edges_since_release_;
  }

  // Register file
  if (apb_phase_ == ApbPhase::kAccess) {
    ++apb_cycles_;
    if (apb_fire) {
      apb_complete(apb_error, apb_rdata);
    } else if (apb_addr_ != reg::kProtoData || apb_cycles_ >= kApbAccessLimit) {
      fail("APB access to " + hex(apb_addr_, 3) + " not ready after " +
           std::to_string(apb_cycles_) + " access cycles");
    }
  } else if (apb_phase_ == ApbPhase::kSetup) {
    apb_phase_ = ApbPhase::kAccess;
    apb_cycles_ = 0;
  }

  // Power sideband
  if (power_fire) {
    const PowerBeat& beat = power_.front();
    model_->power_beat(beat.tid, beat.power, beat.last, cycle_);
    record({PortKind::kPower, cycle_, beat.power, 0, 0, beat.tid, beat.last});
    power_.pop_front();
    power_valid_ = false;
  }

  // Input stream
  if (input_fire) {
    const InputBeat& beat = input_.front();
    model_->push_beat(beat.tdata, beat.marker, cycle_);
    record({PortKind::kBeat, cycle_, beat.tdata, 0, 0, 0, beat.marker});
    accept_cycles_.push_back(cycle_);
    ++accepted_;
    if (!beat.report.empty()) {
      std::uniform_int_distribution<int> delay(traffic_.report_delay_min,
                                               traffic_.report_delay_max);
      const uint64_t not_before = cycle_ + delay(rng_);
      for (size_t k = 0; k < beat.report.size(); ++k) {
        power_.push_back(PowerBeat{static_cast<int>(k), beat.report[k],
                                   k + 1 == beat.report.size(), not_before});
      }
    }
    input_.pop_front();
    input_valid_ = false;
  }

  // Output stream
  if (output_fire) {
    model_->output_taken(cycle_);
    record({PortKind::kTaken, cycle_, 0, 0, 0, 0, false});
    observed_.push_back(ObservedBeat{delivered_, output_word, output_marker});
    output_words_.push_back(output_word);
    ++delivered_;
  }

  model_->advance(cycle_);
  record({PortKind::kAdvance, cycle_, 0, 0, 0, 0, false});
  compare_outputs();
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Bench::drive_inputs() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  const bool ports_open = !in_reset_;

  // Input stream, holding a presented beat until it is taken
  if (ports_open && !input_valid_ && !input_.empty()) {
    input_valid_ = !(traffic_.gap > 0.0 && chance(rng_) < traffic_.gap);
  }
  top_->s_axis_tvalid = input_valid_;
  if (input_valid_) {
    using Data = std::remove_reference_t<decltype(top_->s_axis_tdata)>;
    top_->s_axis_tdata = static_cast<Data>(input_.front().tdata);
    top_->s_axis_tuser = input_.front().marker;
  }

  // Power sideband
  if (ports_open && !power_valid_ && !power_.empty() &&
      cycle_ >= power_.front().not_before) {
    power_valid_ = true;
  }
  top_->s_pwr_tvalid = power_valid_;
  if (power_valid_) {
    top_->s_pwr_tdata = power_.front().power;
    top_->s_pwr_tid = power_.front().tid;
    top_->s_pwr_tlast = power_.front().last;
  }

  // Sink
  if (hold_cycles_ > 0) {
    --hold_cycles_;
    sink_ready_ = false;
  } else if (stall_left_ > 0) {
    --stall_left_;
    sink_ready_ = false;
  } else if (traffic_.stall > 0.0 && chance(rng_) < traffic_.stall) {
    std::uniform_int_distribution<int> length(1, traffic_.stall_max);
    stall_left_ = length(rng_) - 1;
    sink_ready_ = false;
  } else {
    sink_ready_ = true;
  }
  top_->m_axis_tready = sink_ready_;

  // Register file
  top_->psel = apb_phase_ != ApbPhase::kIdle;
  top_->penable = apb_phase_ == ApbPhase::kAccess;
  top_->pwrite = apb_write_;
  top_->paddr = apb_addr_;
  top_->pwdata = apb_wdata_;
  top_->pstrb = apb_strb_;
}

void Bench::sample_outputs() {
  check_reset_outputs();
  if (top_->m_axis_tvalid && !in_reset_) {
    // Output beat j needs input beat j + N already inside the block
    if (delivered_ + config_.latency >= accepted_) {
      fail("output beat " + std::to_string(delivered_) +
           " valid with only " + std::to_string(accepted_) +
           " input beats accepted, latency " +
           std::to_string(config_.latency));
    }
    if (first_valid_cycles_.size() == delivered_) {
      first_valid_cycles_.push_back(cycle_ + 1);
    }
  }
}

void Bench::check_reset_outputs() {
  if (!in_reset_ && edges_since_release_ >= kReleaseEdges) return;
  const char* name = nullptr;
  if (top_->s_axis_tready) name = "s_axis_tready";
  if (top_->s_pwr_tready) name = "s_pwr_tready";
  if (top_->pready) name = "pready";
  if (top_->m_axis_tvalid) name = "m_axis_tvalid";
  if (name != nullptr) {
    fail(std::string(name) + " high " +
         (in_reset_ ? "during reset"
                    : "before two edges after reset release"));
  }
}

uint64_t Bench::output_data() const {
  const uint64_t word = top_->m_axis_tdata;
  return bits_per_beat(config_) == 64 ? word : (word & 0xFFFFFFFFull);
}

// =============================================================================
// Reset
// =============================================================================

void Bench::assert_reset_now() {
  top_->rst_n = 0;
  top_->eval();
  in_reset_ = true;
  edges_since_release_ = 0;

  input_.clear();
  input_valid_ = false;
  power_.clear();
  power_valid_ = false;
  apb_phase_ = ApbPhase::kIdle;
  observed_.clear();
  expected_.clear();
  accepted_ = 0;
  delivered_ = 0;
  checked_ = 0;
  accept_cycles_.clear();
  first_valid_cycles_.clear();
  output_words_.clear();
  top_->s_axis_tvalid = 0;
  top_->s_pwr_tvalid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
}

void Bench::release_reset_now() {
  top_->rst_n = 1;
  top_->eval();
  in_reset_ = false;
  edges_since_release_ = 0;
  model_->reset(cycle_);
  record({PortKind::kReset, cycle_, 0, 0, 0, 0, false});
}

void Bench::reset(int low_cycles) {
  assert_reset_now();
  run(low_cycles);
  release_reset_now();
  run(kReleaseEdges);
}

// =============================================================================
// APB
// =============================================================================

void Bench::start_write(uint32_t addr, uint32_t data, uint32_t strb) {
  finish_apb();
  apb_phase_ = ApbPhase::kSetup;
  apb_write_ = true;
  apb_addr_ = addr;
  apb_wdata_ = data;
  apb_strb_ = strb;
}

void Bench::start_read(uint32_t addr) {
  finish_apb();
  apb_phase_ = ApbPhase::kSetup;
  apb_write_ = false;
  apb_addr_ = addr;
  apb_wdata_ = 0;
  apb_strb_ = 0;
}

void Bench::finish_apb() {
  while (apb_phase_ != ApbPhase::kIdle) step();
}

bool Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  start_write(addr, data, strb);
  finish_apb();
  return apb_error_;
}

uint32_t Bench::read(uint32_t addr, bool* error) {
  start_read(addr);
  finish_apb();
  if (error != nullptr) *error = apb_error_;
  return apb_rdata_;
}

void Bench::apb_complete(bool error, uint32_t rdata) {
  apb_phase_ = ApbPhase::kIdle;
  apb_error_ = error;
  apb_rdata_ = rdata;

  if (apb_write_) {
    const bool expected =
        model_->apb_write(apb_addr_, apb_wdata_, apb_strb_, cycle_);
    record({PortKind::kWrite, cycle_, apb_wdata_, apb_addr_, apb_strb_, 0, false});
    if (expected != error) {
      fail("write " + hex(apb_wdata_) + " to " + hex(apb_addr_, 3) +
           " strobes " + hex(apb_strb_, 1) + ": pslverr expected " +
           std::to_string(expected) + ", observed " + std::to_string(error));
    }
    return;
  }

  const kcf::ReadResult expected = model_->apb_read(apb_addr_, cycle_);
  record({PortKind::kRead, cycle_, 0, apb_addr_, 0, 0, false});
  const uint32_t known = expected.known;
  const bool data_ok =
      ((rdata ^ expected.data) & known) == 0 ||
      (!expected.exact && ((rdata ^ expected.alternate) & known) == 0);
  if (expected.error != error || !data_ok) {
    std::string want = hex(expected.data);
    if (!expected.exact) want += " or " + hex(expected.alternate);
    if (known != 0xFFFFFFFF) want += " in bits " + hex(known);
    fail("read of " + hex(apb_addr_, 3) + " at cycle " +
         std::to_string(cycle_) + ": expected " + want + " pslverr " +
         std::to_string(expected.error) + ", observed " + hex(rdata) +
         " pslverr " + std::to_string(error));
  }
}

// =============================================================================
// Streams
// =============================================================================

void Bench::send(uint64_t tdata, bool marker,
                 const std::vector<uint32_t>* report) {
  InputBeat beat{tdata, marker, {}};
  if (report != nullptr) beat.report = *report;
  input_.push_back(std::move(beat));
}

void Bench::send_power(int tid, uint32_t power, bool last) {
  power_.push_back(PowerBeat{tid, power, last, 0});
}

void Bench::drain_input() {
  while (!input_.empty()) step();
}

void Bench::flush(uint64_t extra_cycles) {
  drain_input();
  const uint64_t target = accepted_ > static_cast<uint64_t>(config_.latency)
                              ? accepted_ - config_.latency
                              : 0;
  uint64_t waited = 0;
  while (delivered_ < target || !power_.empty() || apb_busy()) {
    step();
    if (++waited > kFlushLimit) {
      fail("output stopped at beat " + std::to_string(delivered_) + " of " +
           std::to_string(target));
    }
  }
  run(extra_cycles);
  if (delivered_ != target) {
    fail("block delivered " + std::to_string(delivered_) +
         " beats, expected exactly " + std::to_string(target));
  }
  if (checked_ != delivered_) {
    fail("model produced only " + std::to_string(checked_) + " of " +
         std::to_string(delivered_) + " output beats");
  }
}

// =============================================================================
// Scoreboard
// =============================================================================

void Bench::compare_outputs() {
  kcf::OutputBeat beat;
  while (model_->pop_output(beat)) expected_.push_back(beat);

  while (!observed_.empty() && !expected_.empty()) {
    const ObservedBeat& seen = observed_.front();
    const kcf::OutputBeat& want = expected_.front();
    if (want.index != seen.index) {
      fail("model output index " + std::to_string(want.index) +
           " against block beat " + std::to_string(seen.index));
    }

    for (int lane = 0; lane < config_.lanes; ++lane) {
      const kcf::Sample got =
          kcf::unpack_sample(static_cast<uint32_t>(seen.tdata >> (32 * lane)));
      const kcf::Sample exp = want.samples[lane];
      if (got.i != exp.i || got.q != exp.q) {
        std::ostringstream text;
        text << "beat " << seen.index << " lane " << lane << ": expected I "
             << exp.i << " Q " << exp.q << ", observed I " << got.i << " Q "
             << got.q;
        fail(text.str());
      }
      // A sample that the double model puts beyond full scale is saturated in
      // the block, so it is counted and left out of the arithmetic error
      bool beyond = false;
      for (double part : {want.ideal[lane].real(), want.ideal[lane].imag()}) {
        if (part > 32767.5 || part < -32768.5) beyond = true;
      }
      if (beyond) ++saturated_;
      if (check_double_ && !beyond) {
        const Complex rtl(got.i, got.q);
        error_power_ += std::norm(rtl - want.ideal[lane]);
        ideal_power_ += std::norm(want.ideal[lane]);
      }
    }
    if (want.marker != seen.marker) {
      fail("beat " + std::to_string(seen.index) + ": marker expected " +
           std::to_string(want.marker) + ", observed " +
           std::to_string(seen.marker));
    }

    observed_.pop_front();
    expected_.pop_front();
    ++checked_;
  }
}

double Bench::double_error_db() const {
  if (error_power_ == 0.0) return 300.0;
  return to_db(ideal_power_ / error_power_);
}

std::vector<Complex> Bench::output_signal() const {
  std::vector<Complex> samples;
  samples.reserve(output_words_.size() * config_.lanes);
  for (uint64_t word : output_words_) {
    for (int lane = 0; lane < config_.lanes; ++lane) {
      const kcf::Sample sample =
          kcf::unpack_sample(static_cast<uint32_t>(word >> (32 * lane)));
      samples.emplace_back(sample.i / 32768.0, sample.q / 32768.0);
    }
  }
  return samples;
}

// =============================================================================
// Independent checks
// =============================================================================

void Bench::check_pulse_center() {
  const uint32_t center = read(reg::kPulseCenter);
  const kcf::Sample sample = kcf::unpack_sample(center);
  if (std::abs(sample.i - 16384) > 1 || std::abs(sample.q) > 1) {
    fail("pulse center " + hex(center) + " is not 1.0 within one LSB");
  }
}

void Bench::check_no_hazards() {
  const std::vector<kcf::TimingHazard>& hazards = model_->hazards();
  if (hazards.empty()) return;
  fail("stimulus meets a timing case the specification leaves open at cycle " +
       std::to_string(hazards.front().cycle) + ": " + hazards.front().what);
}

void Bench::record(const PortEvent& event) {
  if (recording_) events_.push_back(event);
}

// The write of CTRL.COMMIT completes two cycles from now, and its request
// comes in the cycle after
bool Bench::commit_meets_open_case() {
  if (!recording_) fail("port events not recorded for a trial commit");
  kcf::Model trial(config_);
  kcf::OutputBeat discard;
  for (const PortEvent& event : events_) {
    switch (event.kind) {
      case PortKind::kReset:
        trial.reset(event.cycle);
        break;
      case PortKind::kWrite:
        trial.apb_write(event.addr, static_cast<uint32_t>(event.data), event.strb, event.cycle);
        break;
      case PortKind::kRead:
        trial.apb_read(event.addr, event.cycle);
        break;
      case PortKind::kPower:
        trial.power_beat(event.tid, static_cast<uint32_t>(event.data), event.flag, event.cycle);
        break;
      case PortKind::kBeat:
        trial.push_beat(event.data, event.flag, event.cycle);
        break;
      case PortKind::kTaken:
        trial.output_taken(event.cycle);
        break;
      case PortKind::kAdvance:
        trial.advance(event.cycle);
        break;
    }
    while (trial.pop_output(discard)) {
    }
  }
  const size_t before = trial.hazards().size();
  trial.apb_write(reg::kCtrl, reg::kCommit, 0xF, cycle_ + 2);
  trial.advance(cycle_ + 4);
  return trial.hazards().size() > before;
}

void Bench::fail(const std::string& message) {
  throw TestFailure("cycle " + std::to_string(cycle_) + ": " + message);
}

void Bench::miss(const std::string& target, const std::string& message) {
  std::printf("MISS %s %s\n", target.c_str(), message.c_str());
  std::fflush(stdout);
  ++misses_;
}

void Bench::note(const std::string& message) const {
  std::printf("  %s\n", message.c_str());
  std::fflush(stdout);
}

}  // namespace kcf_tb
