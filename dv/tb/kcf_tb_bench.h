// =============================================================================
// kcf_tb_bench.h
// Port drivers, clocking and scoreboard around kcf_top
// =============================================================================

#ifndef KCF_TB_BENCH_H
#define KCF_TB_BENCH_H

#include <cstdint>
#include <deque>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "kcf_model.h"
#include "kcf_tb_signal.h"

class Vkcf_top;
class VerilatedContext;

namespace kcf_tb {

// =============================================================================
// Register map
// =============================================================================

namespace reg {
constexpr uint32_t kId            = 0x000;
constexpr uint32_t kBuild         = 0x004;
constexpr uint32_t kLatency       = 0x008;
constexpr uint32_t kCtrl          = 0x010;
constexpr uint32_t kStatus        = 0x014;
constexpr uint32_t kFlags         = 0x018;
constexpr uint32_t kDpEnable      = 0x020;
constexpr uint32_t kDpThreshold   = 0x024;
constexpr uint32_t kDpGuard       = 0x028;
constexpr uint32_t kActEnable     = 0x030;
constexpr uint32_t kActThreshold  = 0x034;
constexpr uint32_t kActGuard      = 0x038;
constexpr uint32_t kFairStep      = 0x040;
constexpr uint32_t kFairFloor     = 0x044;
constexpr uint32_t kFairCeiling   = 0x048;
constexpr uint32_t kProtoAddr     = 0x050;
constexpr uint32_t kProtoData     = 0x054;
constexpr uint32_t kPulseCenter   = 0x060;
constexpr uint32_t kWindowCount   = 0x064;
constexpr uint32_t kResidualLast  = 0x580;
constexpr uint32_t kResidualTotal = 0x584;

constexpr uint32_t car_offset(int k) { return 0x100 + 16 * k; }
constexpr uint32_t car_config(int k) { return 0x104 + 16 * k; }
constexpr uint32_t car_budget(int k) { return 0x108 + 16 * k; }
constexpr uint32_t dp_level(int i) { return 0x070 + 4 * i; }
constexpr uint32_t act_level(int i) { return 0x080 + 4 * i; }
constexpr uint32_t act_offset(int k) { return 0x200 + 16 * k; }
constexpr uint32_t act_config(int k) { return 0x204 + 16 * k; }
constexpr uint32_t act_budget(int k) { return 0x208 + 16 * k; }
constexpr uint32_t slot_energy(int s) { return 0x300 + 4 * s; }
constexpr uint32_t slot_width(int s) { return 0x340 + 4 * s; }
constexpr uint32_t car_power(int k) { return 0x400 + 16 * k; }
constexpr uint32_t car_evm(int k) { return 0x404 + 16 * k; }
constexpr uint32_t car_weight(int k) { return 0x408 + 16 * k; }
constexpr uint32_t car_logw(int k) { return 0x40C + 16 * k; }
constexpr uint32_t accepted_last(int i) { return 0x500 + 32 * i; }
constexpr uint32_t merged_last(int i) { return 0x504 + 32 * i; }
constexpr uint32_t dropped_last(int i) { return 0x508 + 32 * i; }
constexpr uint32_t accepted_total(int i) { return 0x510 + 32 * i; }
constexpr uint32_t merged_total(int i) { return 0x514 + 32 * i; }
constexpr uint32_t dropped_total(int i) { return 0x518 + 32 * i; }

constexpr uint32_t kCommit         = 1u << 0;
constexpr uint32_t kStatsClear     = 1u << 1;
constexpr uint32_t kBankValid      = 1u << 0;
constexpr uint32_t kBuilding       = 1u << 1;
constexpr uint32_t kPulseReady     = 1u << 2;
constexpr uint32_t kActiveBank     = 1u << 3;
constexpr uint32_t kFlagOverrun    = 1u << 0;
constexpr uint32_t kFlagMissing    = 1u << 1;
constexpr uint32_t kFlagZeroPower  = 1u << 2;
constexpr uint32_t kFlagRefused    = 1u << 3;
constexpr uint32_t kFlagSideband   = 1u << 4;
constexpr uint32_t kFlagShort      = 1u << 5;
constexpr uint32_t kFlagQuiet      = 1u << 6;
constexpr uint32_t kFlagEmptyBand  = 1u << 7;

constexpr uint32_t kBuildIterationsShift = 4;
constexpr uint32_t kBuildGeneratorsShift = 8;
constexpr uint32_t kBuildCarriersShift   = 12;
constexpr uint32_t kBuildSlotsShift      = 16;
constexpr uint32_t kConfigEnable         = 1u << 0;
constexpr uint32_t kSlotShift            = 8;  // CAR_CONFIG and PROTO_ADDR
constexpr uint32_t kSlotWidthMask        = 0xFFFF;

constexpr uint32_t kIdValue          = 0x4B434601;
constexpr uint32_t kThresholdReset   = 0x8000;
constexpr uint32_t kGuardReset       = 16;
constexpr uint32_t kFairStepReset    = 0x2000;
constexpr uint32_t kFairFloorReset   = 0xE000;
constexpr uint32_t kFairCeilingReset = 0x2000;
constexpr uint32_t kBudgetReset      = 0x1000;
}  // namespace reg

// =============================================================================
// Targets
// =============================================================================

// Names printed on MISS lines and listed in the known failures
namespace target {
constexpr const char* kPaprBound   = "papr_bound";
constexpr const char* kDrops       = "drops";
constexpr const char* kEvmSpread   = "evm_spread";
constexpr const char* kEvmEstimate = "evm_estimate";
constexpr const char* kDoubleError = "double_error";
}  // namespace target

// =============================================================================
// Bench
// =============================================================================

class TestFailure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

struct Traffic {
  double gap = 0.0;          // chance of an idle input cycle
  double stall = 0.0;        // chance that a sink stall starts
  int stall_max = 1;         // longest random stall, cycles
  int report_delay_min = 16;
  int report_delay_max = 400;
};

class Bench {
 public:
  Bench(const std::string& build, uint64_t seed, int argc, char** argv);
  ~Bench();

  const kcf::Config& config() const { return config_; }
  kcf::Model& model() { return *model_; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t cycle() const { return cycle_; }
  int latency() const { return config_.latency; }
  double sample_rate() const;

  void set_traffic(const Traffic& traffic) { traffic_ = traffic; }
  void check_double(bool on) { check_double_ = on; }

  // Clock and reset
  void step();
  void run(uint64_t cycles);
  void reset(int low_cycles = 4);
  void assert_reset_now();
  void release_reset_now();

  // APB; the expected response comes from the model
  bool write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  uint32_t read(uint32_t addr, bool* error = nullptr);
  void start_write(uint32_t addr, uint32_t data, uint32_t strb = 0xF);
  void start_read(uint32_t addr);
  bool apb_busy() const { return apb_phase_ != ApbPhase::kIdle; }
  void finish_apb();

  // Sample stream, power sideband and sink
  void send(uint64_t tdata, bool marker,
            const std::vector<uint32_t>* report = nullptr);
  void send_power(int tid, uint32_t power, bool last);
  void hold_output(uint64_t cycles) { hold_cycles_ = cycles; }
  void end_stall() { stall_left_ = 0; }
  size_t input_pending() const { return input_.size(); }
  void drain_input();
  void flush(uint64_t extra_cycles = 64);

  // Counts since the last reset
  uint64_t accepted() const { return accepted_; }
  uint64_t delivered() const { return delivered_; }
  uint64_t checked() const { return checked_; }
  const std::vector<uint64_t>& accept_cycles() const { return accept_cycles_; }
  const std::vector<uint64_t>& first_valid_cycles() const {
    return first_valid_cycles_;
  }
  const std::vector<uint64_t>& output_words() const { return output_words_; }
  std::vector<Complex> output_signal() const;

  // Double-precision error, output power over error power
  double double_error_db() const;
  bool double_checked() const { return ideal_power_ > 0.0; }
  uint64_t saturated() const { return saturated_; }
  size_t power_pending() const { return power_.size(); }

  // Independent checks
  void check_pulse_center();
  void check_no_hazards();

  // A commit written now, tried on a fresh model fed with every port event
  // since recording began, so that a test can hold a commit off a case that
  // the specification leaves open. Recording starts before the first reset.
  void record_ports() { recording_ = true; }
  bool commit_meets_open_case();

  // A failed check ends the test. A missed target is reported on a MISS line
  // and the test runs on, so that the checks after it still run.
  [[noreturn]] void fail(const std::string& message);
  void miss(const std::string& target, const std::string& message);
  int misses() const { return misses_; }
  void note(const std::string& message) const;

 private:
  enum class ApbPhase { kIdle, kSetup, kAccess };

  struct InputBeat {
    uint64_t tdata;
    bool marker;
    std::vector<uint32_t> report;
  };

  struct PowerBeat {
    int tid;
    uint32_t power;
    bool last;
    uint64_t not_before;
  };

  struct ObservedBeat {
    uint64_t index;
    uint64_t tdata;
    bool marker;
  };

  enum class PortKind { kReset, kWrite, kRead, kPower, kBeat, kTaken, kAdvance };

  struct PortEvent {
    PortKind kind;
    uint64_t cycle;
    uint64_t data;
    uint32_t addr;
    uint32_t strb;
    int tid;
    bool flag;
  };

  void drive_inputs();
  void sample_outputs();
  void compare_outputs();
  void apb_complete(bool error, uint32_t rdata);
  void check_reset_outputs();
  uint64_t output_data() const;

  std::string build_;
  kcf::Config config_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vkcf_top> top_;
  std::unique_ptr<kcf::Model> model_;
  std::mt19937_64 rng_;
  Traffic traffic_;
  bool check_double_ = true;

  uint64_t cycle_ = 0;
  bool in_reset_ = false;
  int edges_since_release_ = 0;

  // Input stream
  std::deque<InputBeat> input_;
  bool input_valid_ = false;
  uint64_t accepted_ = 0;
  std::vector<uint64_t> accept_cycles_;

  // Power sideband
  std::deque<PowerBeat> power_;
  bool power_valid_ = false;

  // Sink
  bool sink_ready_ = true;
  int stall_left_ = 0;
  uint64_t hold_cycles_ = 0;
  uint64_t delivered_ = 0;
  uint64_t checked_ = 0;
  std::vector<uint64_t> first_valid_cycles_;
  std::vector<uint64_t> output_words_;
  std::deque<ObservedBeat> observed_;
  std::deque<kcf::OutputBeat> expected_;
  double ideal_power_ = 0.0;
  double error_power_ = 0.0;
  uint64_t saturated_ = 0;

  // APB
  ApbPhase apb_phase_ = ApbPhase::kIdle;
  uint32_t apb_addr_ = 0;
  uint32_t apb_wdata_ = 0;
  uint32_t apb_strb_ = 0;
  bool apb_write_ = false;
  bool apb_error_ = false;
  uint32_t apb_rdata_ = 0;
  uint64_t apb_cycles_ = 0;

  void record(const PortEvent& event);

  bool recording_ = false;
  std::vector<PortEvent> events_;
  int misses_ = 0;
};

std::string hex(uint64_t value, int digits = 8);

}  // namespace kcf_tb

#endif
