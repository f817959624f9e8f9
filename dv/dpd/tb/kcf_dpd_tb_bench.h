// =============================================================================
// kcf_dpd_tb_bench.h
// Port drivers, checker and test registration around kcf_dpd_top
// =============================================================================

#ifndef KCF_DPD_TB_BENCH_H
#define KCF_DPD_TB_BENCH_H

#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "kcf_dpd_model.h"

class Vkcf_dpd_top;
class VerilatedContext;

namespace kcf_dpd_tb {

using kcf_dpd::Beat;
using kcf_dpd::Coef;
using kcf_dpd::Sample;
using Complex = std::complex<double>;
namespace reg = kcf_dpd::reg;

// =============================================================================
// Targets
// =============================================================================

// Names printed on MISS lines and listed in the known failures
namespace target {
constexpr const char* kDoubleError = "double_error";
constexpr const char* kThroughput  = "throughput";
}  // namespace target

// =============================================================================
// Bench
// =============================================================================

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

struct Traffic {
  double gap = 0.0;        // chance of an idle transmit input cycle
  double stall = 0.0;      // chance that a sink stall starts
  int stall_max = 1;       // longest random stall, cycles
  double orx_gap = 0.0;    // chance of an idle observation cycle
};

// Returns true and fills the beat to offer on s_orx in this cycle
using OrxSource = std::function<bool(uint64_t cycle, Beat& beat)>;

// Called for every output beat after it has been checked
using OutputHook = std::function<void(const kcf_dpd::OutputBeat& beat)>;

class Bench {
 public:
  Bench(const std::string& build, uint64_t seed, int argc, char** argv);
  ~Bench();

  const kcf_dpd::Config& config() const { return config_; }
  const std::string& build() const { return build_; }
  int lanes() const { return config_.lanes; }
  int branches() const { return config_.branches; }
  int latency() const { return config_.latency; }
  double sample_rate() const;
  kcf_dpd::Model& model() { return *model_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }

  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }
  const Traffic& traffic() const { return traffic_; }
  // A test fails when it runs past this many cycles in all
  void set_watchdog(uint64_t cycles) { watchdog_ = cycles; }

  // Clock and reset. Every port is compared with the model on every cycle.
  void step();
  void run(uint64_t cycles);
  void run_until(const std::function<bool()>& done, uint64_t limit,
                 const std::string& what);
  void reset(int low_cycles = 4);  // returns with the ports open
  void assert_reset_now();
  void release_reset_now();
  bool in_reset() const;

  // APB. The response is checked against the model; write() returns pslverr.
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, bool* error = nullptr);
  void start_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  void start_read(uint32_t addr);
  bool apb_busy() const;
  void finish_apb();
  bool last_error() const { return last_error_; }
  uint32_t last_rdata() const { return last_rdata_; }

  // Transmit stream
  void send(const Beat& beat, bool user = false);
  void send_samples(const std::vector<Sample>& samples);  // whole beats
  size_t input_pending() const { return input_.size(); }
  void drain_input(uint64_t limit = 1000000);
  // N zero beats behind the queue, then runs until every beat is out
  void flush(uint64_t limit = 1000000);
  void hold_output(uint64_t cycles) { hold_cycles_ = cycles; }

  // Observation stream and external trigger
  void send_orx(const Beat& beat);
  size_t orx_pending() const { return orx_.size(); }
  void set_orx_source(OrxSource source) { orx_source_ = std::move(source); }
  void pulse_trigger() { trigger_next_ = true; }

  // Results since the last reset
  uint64_t accepted() const;
  uint64_t delivered() const { return delivered_.size(); }
  const std::vector<kcf_dpd::OutputBeat>& output_beats() const {
    return delivered_;
  }
  std::vector<Complex> output_signal() const;
  std::vector<Complex> ideal_signal() const;  // double evaluation
  void on_output(OutputHook hook) { output_hooks_.push_back(std::move(hook)); }

  // Output power over the power of the error against the double evaluation,
  // over every delivered beat that was not bypassed
  double double_error_db() const;
  uint64_t saturated_samples() const { return saturated_samples_; }

  // Beats per cycle over the cycles in which the input held a beat and the
  // sink was ready, since the last reset
  double both_ready_rate() const;

  // A failed check ends the test. A missed target is reported on a MISS line
  // and the test runs on, so that the checks after it still run.
  [[noreturn]] void fail(const std::string& message);
  void miss(const std::string& target, const std::string& message);
  int misses() const { return misses_; }
  void note(const std::string& message) const;

 private:
  enum class ApbPhase { kIdle, kSetup, kAccess };

  void drive_inputs();
  void compare_outputs(const kcf_dpd::PortOut& expected);
  void check_output_beat(uint64_t word, bool user);
  uint64_t dut_output_word() const;

  std::string build_;
  kcf_dpd::Config config_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkcf_dpd_top> top_;
  std::unique_ptr<kcf_dpd::Model> model_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  uint64_t watchdog_ = 20000000;
  uint64_t cycle_ = 0;
  kcf_dpd::PortIn port_in_;

  // Transmit stream and sink
  std::deque<std::pair<Beat, bool>> input_;
  bool input_valid_ = false;
  bool sink_ready_ = false;
  int stall_left_ = 0;
  uint64_t hold_cycles_ = 0;
  std::vector<kcf_dpd::OutputBeat> delivered_;
  std::vector<OutputHook> output_hooks_;
  double signal_power_ = 0.0;
  double error_power_ = 0.0;
  uint64_t saturated_samples_ = 0;
  uint64_t both_ready_cycles_ = 0;
  uint64_t both_ready_beats_ = 0;

  // Observation stream and trigger
  std::deque<Beat> orx_;
  OrxSource orx_source_;
  bool orx_valid_ = false;
  Beat orx_beat_{};
  bool trigger_next_ = false;

  // APB
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  uint32_t apb_addr_ = 0;
  uint32_t apb_wdata_ = 0;
  uint32_t apb_strb_ = 0;
  bool apb_write_ = false;
  uint64_t apb_cycles_ = 0;
  bool last_error_ = false;
  uint32_t last_rdata_ = 0;
  uint8_t pprot_ = 0;

  int misses_ = 0;
};

std::string hex(uint64_t value, int digits = 8);

// =============================================================================
// Software layer
// =============================================================================

// Settings and GMP coefficients of one branch, as software holds them
struct BranchProgram {
  bool enable = false;
  int data_delay = 0;
  int env_delay = 0;
  std::vector<Complex> coefficients;  // a_k of F(r) = sum a_k r^k
};

// F(r) at r = k / 64, Q2.16 with saturation to 18 bits
kcf_dpd::Table table_from_polynomial(const std::vector<Complex>& coefficients);

// Shadow-bank writes as software issues them; each returns pslverr
bool write_setting(Bench& bench, int branch, const kcf_dpd::BranchSetting& setting);
bool write_entry(Bench& bench, int branch, int entry, const Coef& value);
bool write_table(Bench& bench, int branch, const kcf_dpd::Table& table);
bool swap(Bench& bench);  // CMD.SWAP, true when accepted
void wait_swap_done(Bench& bench, uint64_t limit = 100000);

// Every branch of the build into the shadow bank, then a swap
bool load_program(Bench& bench, const std::vector<BranchProgram>& program);

// =============================================================================
// Test signals
// =============================================================================

// Sum of random-phase tones across the given fraction of the band, scaled to
// an RMS in dBFS, roughly Gaussian like an OFDM composite
std::vector<Sample> ofdm_like(std::mt19937_64& rng, size_t samples,
                              double rms_dbfs, double occupied = 0.8);
std::vector<Sample> random_samples(std::mt19937_64& rng, size_t samples);

// =============================================================================
// Test registration
// =============================================================================

struct TestContext {
  Bench& bench;
  uint64_t seed;
};

using TestBody = void (*)(TestContext&);

struct TestCase {
  const char* name;
  uint64_t seed;
  TestBody body;
};

const std::vector<TestCase>& test_list();

struct TestRegistration {
  TestRegistration(const char* name, uint64_t seed, TestBody body);
};

}  // namespace kcf_dpd_tb

// Defines and registers a test: KCF_DPD_TEST(smoke, 101) { ... context ... }
#define KCF_DPD_TEST(name, seed)                                           \
  static void kcf_dpd_test_##name(::kcf_dpd_tb::TestContext& context);     \
  static const ::kcf_dpd_tb::TestRegistration kcf_dpd_registration_##name( \
      #name, seed, &kcf_dpd_test_##name);                                  \
  static void kcf_dpd_test_##name(::kcf_dpd_tb::TestContext& context)

#endif
