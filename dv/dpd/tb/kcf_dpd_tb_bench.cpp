// =============================================================================
// kcf_dpd_tb_bench.cpp
// Port drivers, clocking and checker around kcf_dpd_top
// =============================================================================

#include "kcf_dpd_tb_bench.h"

#include <cmath>
#include <cstdio>
#include <type_traits>

#include "Vkcf_dpd_top.h"
#include "verilated.h"

namespace kcf_dpd_tb {

namespace {

// The longest access of the map waits two cycles; beyond this the port hangs
constexpr uint64_t kApbAccessLimit = 16;

template <typename Port>
void drive_word(Port& port, uint64_t word) {
  port = static_cast<std::remove_reference_t<Port>>(word);
}

uint64_t lane_mask(int lanes) {
  return lanes == 2 ? ~uint64_t{0} : 0xFFFFFFFFull;
}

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
      config_(kcf_dpd::Config::build(build)),
      context_(std::make_unique<VerilatedContext>()),
      rng_(seed) {
  context_->commandArgs(argc, argv);
  context_->fatalOnError(true);
  top_ = std::make_unique<Vkcf_dpd_top>(context_.get(), "top");
  model_ = std::make_unique<kcf_dpd::Model>(config_);

  // Reset falls after time zero so that the asynchronous reset is an event
  top_->clk = 0;
  top_->rst_n = 1;
  top_->s_axis_tvalid = 0;
  drive_word(top_->s_axis_tdata, 0);
  top_->s_axis_tuser = 0;
  top_->m_axis_tready = 0;
  top_->s_orx_tvalid = 0;
  drive_word(top_->s_orx_tdata, 0);
  top_->trigger = 0;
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
  model_->assert_reset();
}

Bench::~Bench() { top_->final(); }

double Bench::sample_rate() const {
  return config_.lanes == 2 ? 983.04e6 : 491.52e6;
}

bool Bench::in_reset() const { return model_->in_reset(); }

uint64_t Bench::accepted() const { return model_->counters().accepted; }

// =============================================================================
// Clocking
// =============================================================================

void Bench::step() {
  if (cycle_ >= watchdog_) {
    fail("watchdog, " + std::to_string(watchdog_) + " cycles");
  }
  drive_inputs();
  top_->clk = 0;
  context_->timeInc(1);
  top_->eval();

  // Handshakes are decided on the values just before the rising edge
  // Before the first edge the flops hold their random initial values, because
  // a reset that is low from time zero gives the simulator no reset edge
  const kcf_dpd::PortOut expected = model_->clock(port_in_);
  if (cycle_ > 0) compare_outputs(expected);
  const bool input_fire = port_in_.s_valid && expected.s_ready;
  const bool output_fire = expected.m_valid && port_in_.m_ready;
  const bool orx_fire = port_in_.orx_valid && expected.orx_ready;
  const bool access = port_in_.psel && port_in_.penable;
  if (port_in_.s_valid && port_in_.m_ready) {
    ++both_ready_cycles_;
    if (input_fire) ++both_ready_beats_;
  }

  top_->clk = 1;
  context_->timeInc(1);
  top_->eval();
  ++cycle_;

  // APB
  if (apb_phase_ == ApbPhase::kSetup) {
    apb_phase_ = ApbPhase::kAccess;
    apb_cycles_ = 0;
  } else if (apb_phase_ == ApbPhase::kAccess && access) {
    ++apb_cycles_;
    if (expected.pready) {
      last_error_ = expected.pslverr;
      last_rdata_ = expected.prdata;
      apb_phase_ = ApbPhase::kIdle;
    } else if (apb_cycles_ >= kApbAccessLimit) {
      fail("APB access to " + hex(apb_addr_, 4) + " not ready after " +
           std::to_string(apb_cycles_) + " cycles");
    }
  }

  // Streams
  if (input_fire) {
    input_.pop_front();
    input_valid_ = false;
  }
  if (orx_fire) orx_valid_ = false;
  if (output_fire) {
    std::deque<kcf_dpd::OutputBeat>& taken = model_->taken_beats();
    if (taken.empty()) fail("model took no output beat on a transfer");
    const kcf_dpd::OutputBeat beat = taken.front();
    taken.pop_front();
    if (!beat.tags.bypass) {
      for (int lane = 0; lane < config_.lanes; ++lane) {
        const Complex output = kcf_dpd::to_complex(beat.data[lane]);
        signal_power_ += std::norm(output);
        error_power_ += std::norm(output - beat.ideal[lane]);
      }
    }
    for (int lane = 0; lane < config_.lanes; ++lane) {
      if (beat.saturated[lane]) ++saturated_samples_;
    }
    delivered_.push_back(beat);
    for (const OutputHook& hook : output_hooks_) hook(beat);
  }
}

void Bench::run(uint64_t cycles) {
  for (uint64_t n = 0; n < cycles; ++n) step();
}

void Bench::run_until(const std::function<bool()>& done, uint64_t limit,
                      const std::string& what) {
  for (uint64_t n = 0; n < limit; ++n) {
    if (done()) return;
    step();
  }
  if (!done()) fail(what + " not reached in " + std::to_string(limit) + " cycles");
}

void Bench::drive_inputs() {
  std::uniform_real_distribution<double> chance(0.0, 1.0);
  const bool open = model_->ports_open();
  kcf_dpd::PortIn& in = port_in_;

  // Transmit input, holding a presented beat until it is taken
  if (open && !input_valid_ && !input_.empty()) {
    input_valid_ = !(traffic_.gap > 0.0 && chance(rng_) < traffic_.gap);
  }
  in.s_valid = input_valid_;
  if (input_valid_) {
    in.s_data = kcf_dpd::pack_beat(input_.front().first, config_.lanes);
    in.s_user = input_.front().second;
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
  in.m_ready = sink_ready_;

  // Observation stream, from the source or the queue, with random gaps
  if (open && !orx_valid_) {
    const bool idle = traffic_.orx_gap > 0.0 && chance(rng_) < traffic_.orx_gap;
    if (orx_source_) {
      orx_valid_ = orx_source_(cycle_, orx_beat_) && !idle;
    } else if (!orx_.empty() && !idle) {
      orx_beat_ = orx_.front();
      orx_.pop_front();
      orx_valid_ = true;
    }
  }
  in.orx_valid = orx_valid_;
  if (orx_valid_) in.orx_data = kcf_dpd::pack_beat(orx_beat_, config_.lanes);
  in.trigger = open && trigger_next_;
  trigger_next_ = false;

  // APB
  in.psel = apb_phase_ != ApbPhase::kIdle;
  in.penable = apb_phase_ == ApbPhase::kAccess;
  in.pwrite = apb_write_;
  in.paddr = apb_addr_;
  in.pwdata = apb_wdata_;
  in.pstrb = apb_strb_;

  top_->s_axis_tvalid = in.s_valid;
  drive_word(top_->s_axis_tdata, in.s_data);
  top_->s_axis_tuser = in.s_user;
  top_->m_axis_tready = in.m_ready;
  top_->s_orx_tvalid = in.orx_valid;
  drive_word(top_->s_orx_tdata, in.orx_data);
  top_->trigger = in.trigger;
  top_->psel = in.psel;
  top_->penable = in.penable;
  top_->pwrite = in.pwrite;
  top_->paddr = in.paddr;
  top_->pwdata = in.pwdata;
  top_->pstrb = in.pstrb;
  // pprot is ignored, so it carries noise, held through each transfer
  if (!in.psel) pprot_ = static_cast<uint8_t>(rng_() & 7);
  top_->pprot = pprot_;
}

uint64_t Bench::dut_output_word() const {
  return static_cast<uint64_t>(top_->m_axis_tdata) & lane_mask(config_.lanes);
}

// =============================================================================
// Port checks
// =============================================================================

void Bench::compare_outputs(const kcf_dpd::PortOut& expected) {
  const auto check = [&](const char* name, bool observed, bool wanted) {
    if (observed != wanted) {
      fail(std::string(name) + " is " + (observed ? "1" : "0") +
           ", model " + (wanted ? "1" : "0") +
           (model_->in_reset() ? " during reset" : ""));
    }
  };
  check("s_axis_tready", top_->s_axis_tready, expected.s_ready);
  check("m_axis_tvalid", top_->m_axis_tvalid, expected.m_valid);
  check("s_orx_tready", top_->s_orx_tready, expected.orx_ready);
  check("irq", top_->irq, expected.irq);
  if (!model_->ports_open()) check("pready", top_->pready, false);

  if (expected.m_valid) {
    const uint64_t word = dut_output_word();
    const bool user = top_->m_axis_tuser & 1;
    if (word != expected.m_data || user != expected.m_user) {
      fail("output beat " + std::to_string(delivered_.size()) + " is " +
           hex(word, 4 * config_.lanes * 2) + " user " + std::to_string(user) +
           ", model " + hex(expected.m_data, 4 * config_.lanes * 2) +
           " user " + std::to_string(expected.m_user));
    }
  }

  if (expected.prdata_known && top_->prdata != expected.prdata) {
    fail("prdata " + hex(top_->prdata) + ", model " + hex(expected.prdata) +
         (expected.pready ? " on a completed read of " + hex(port_in_.paddr, 4)
                          : " outside a completed read"));
  }

  if (port_in_.psel && port_in_.penable && model_->ports_open()) {
    const std::string access = std::string(port_in_.pwrite ? "write" : "read") +
                               " of " + hex(port_in_.paddr, 4);
    if (static_cast<bool>(top_->pready) != expected.pready) {
      fail("pready " + std::to_string(top_->pready) + " in the " +
           std::to_string(apb_cycles_ + 1) + ". access cycle of a " + access +
           ", model " + std::to_string(expected.pready));
    }
    if (expected.pready) {
      if (static_cast<bool>(top_->pslverr) != expected.pslverr) {
        fail("pslverr " + std::to_string(top_->pslverr) + " on a " + access +
             ", model " + std::to_string(expected.pslverr));
      }
    }
  }
}

// =============================================================================
// Reset
// =============================================================================

void Bench::assert_reset_now() {
  top_->rst_n = 0;
  top_->eval();
  model_->assert_reset();

  input_.clear();
  input_valid_ = false;
  orx_.clear();
  orx_valid_ = false;
  trigger_next_ = false;
  stall_left_ = 0;
  hold_cycles_ = 0;
  apb_phase_ = ApbPhase::kIdle;
  delivered_.clear();
  both_ready_cycles_ = 0;
  both_ready_beats_ = 0;

  port_in_ = kcf_dpd::PortIn{};
  top_->s_axis_tvalid = 0;
  top_->s_orx_tvalid = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->eval();
}

void Bench::release_reset_now() {
  top_->rst_n = 1;
  top_->eval();
  model_->release_reset();
}

void Bench::reset(int low_cycles) {
  assert_reset_now();
  run(low_cycles);
  release_reset_now();
  run(kcf_dpd::kReleaseEdges);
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
  // pstrb is ignored on a read, so a read carries noise there
  apb_strb_ = static_cast<uint32_t>(rng_() & 0xF);
}

bool Bench::apb_busy() const { return apb_phase_ != ApbPhase::kIdle; }

void Bench::finish_apb() {
  while (apb_phase_ != ApbPhase::kIdle) step();
}

bool Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  start_write(addr, data, strb);
  finish_apb();
  return last_error_;
}

uint32_t Bench::read(uint32_t addr, bool* error) {
  start_read(addr);
  finish_apb();
  if (error != nullptr) *error = last_error_;
  return last_rdata_;
}

// =============================================================================
// Streams
// =============================================================================

void Bench::send(const Beat& beat, bool user) { input_.emplace_back(beat, user); }

void Bench::send_samples(const std::vector<Sample>& samples) {
  const size_t lanes = static_cast<size_t>(config_.lanes);
  for (size_t first = 0; first + lanes <= samples.size(); first += lanes) {
    Beat beat{};
    for (size_t lane = 0; lane < lanes; ++lane) beat[lane] = samples[first + lane];
    send(beat);
  }
}

void Bench::send_orx(const Beat& beat) { orx_.push_back(beat); }

void Bench::drain_input(uint64_t limit) {
  run_until([this] { return input_.empty(); }, limit, "input drained");
}

void Bench::flush(uint64_t limit) {
  for (int n = 0; n < config_.latency; ++n) send(Beat{});
  const uint64_t target = accepted() + input_.size() - config_.latency;
  run_until(
      [this, target] {
        return input_.empty() && model_->counters().delivered >= target;
      },
      limit, "flush");
}

std::vector<Complex> Bench::output_signal() const {
  std::vector<Complex> signal;
  for (const kcf_dpd::OutputBeat& beat : delivered_) {
    for (int lane = 0; lane < config_.lanes; ++lane) {
      signal.push_back(kcf_dpd::to_complex(beat.data[lane]));
    }
  }
  return signal;
}

std::vector<Complex> Bench::ideal_signal() const {
  std::vector<Complex> signal;
  for (const kcf_dpd::OutputBeat& beat : delivered_) {
    for (int lane = 0; lane < config_.lanes; ++lane) {
      signal.push_back(beat.ideal[lane]);
    }
  }
  return signal;
}

double Bench::double_error_db() const {
  if (error_power_ <= 0.0) return 300.0;
  return 10.0 * std::log10(signal_power_ / error_power_);
}

double Bench::both_ready_rate() const {
  return both_ready_cycles_ == 0
             ? 0.0
             : static_cast<double>(both_ready_beats_) / both_ready_cycles_;
}

// =============================================================================
// Verdicts
// =============================================================================

void Bench::fail(const std::string& message) {
  throw TestFailure(message + " (cycle " + std::to_string(cycle_) + ")");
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

}  // namespace kcf_dpd_tb
