// =============================================================================
// kcf_dpd_model.h
// DPD actuator reference model, cycle mirror and registers
// =============================================================================

#ifndef KCF_DPD_MODEL_H
#define KCF_DPD_MODEL_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <vector>

namespace kcf_dpd {

// =============================================================================
// Build configuration
// =============================================================================

constexpr int kMaxLanes    = 2;
constexpr int kMaxBranches = 12;
constexpr int kEntries     = 65;
constexpr int kMaxDelay    = 7;
constexpr int kEnvTap      = 11;  // stage where a beat takes its tags
constexpr int kLatency     = 24;  // N, beats
constexpr int kPendSteps   = kLatency - kEnvTap;
constexpr int kReleaseEdges = 2;

struct Config {
  int lanes;
  int branches;
  int latency = kLatency;

  static Config large();
  static Config small();
  static Config build(const std::string& name);
  bool is_small() const { return lanes == 1; }
  std::string name() const { return is_small() ? "small" : "large"; }
};

// =============================================================================
// Sample and table formats
// =============================================================================

struct Sample {
  int16_t i = 0;
  int16_t q = 0;
};

// Table entry, Q2.16, each component 18 bits signed
struct Coef {
  int32_t i = 0;
  int32_t q = 0;
};

// Lane 0 is the earlier sample and sits in the low 32 bits of a word
using Beat = std::array<Sample, kMaxLanes>;

inline uint32_t pack_sample(Sample sample) {
  return static_cast<uint16_t>(sample.i) |
         (static_cast<uint32_t>(static_cast<uint16_t>(sample.q)) << 16);
}

inline Sample unpack_sample(uint32_t word) {
  return Sample{static_cast<int16_t>(word & 0xFFFF),
                static_cast<int16_t>(word >> 16)};
}

uint64_t pack_beat(const Beat& beat, int lanes);
Beat unpack_beat(uint64_t word, int lanes);
std::complex<double> to_complex(Sample sample);  // full scale 1

// Sign-extends the low 18 bits of a register word
int32_t coef_from_word(uint32_t word);
uint32_t coef_to_word(int32_t value);  // 18 bits, upper bits clear

// =============================================================================
// Fixed-point numerics
// =============================================================================

// Extended amplitude A, 0 to 65536, LSB 2^-16 of full scale
uint32_t amplitude_ext(Sample sample);
uint16_t amplitude(Sample sample);  // min(A, 65535)

struct Position {
  int index;  // 0 to 64
  int frac;   // 0 to 1023
};

Position position(Sample sample);
Coef interpolate(const Coef& lower, const Coef& upper, int frac);
int16_t round_saturate(int64_t sum, bool* limited);

// =============================================================================
// Banked settings and tables
// =============================================================================

struct BranchSetting {
  bool enable = false;
  int data_delay = 0;
  int env_delay = 0;

  uint32_t word() const;
  static BranchSetting from_word(uint32_t word);
};

using Table = std::array<Coef, kEntries>;

struct Bank {
  std::vector<BranchSetting> settings;
  std::vector<Table> tables;
  // written[b][k][c], c 0 for I and 1 for Q, cleared by reset
  std::vector<std::array<std::array<bool, 2>, kEntries>> written;
  // Entries written since power-up, whose content the model knows
  std::vector<std::array<std::array<bool, 2>, kEntries>> defined;

  void resize(int branches);
  void clear_written();
  bool complete() const;  // every enabled branch fully written
};

// =============================================================================
// Actuator datapath
// =============================================================================

struct Tags {
  int bank = 0;
  bool bypass = true;
};

struct ActuatorResult {
  Beat output;
  std::array<bool, kMaxLanes> saturated{};
  std::array<std::complex<double>, kMaxLanes> ideal{};  // double evaluation
};

// Sample history across beats, zero before the first beat after reset. A beat
// enters with push() and is computed against the bank and tags it took.
class Actuator {
 public:
  explicit Actuator(const Config& config);

  void reset();
  void push(const Beat& beat);
  // The most recently pushed beat, under the given bank and bypass tag
  ActuatorResult compute(const Bank& bank, bool bypass) const;
  Sample history(int back) const;  // back 0 is the newest sample

 private:
  Config config_;
  std::deque<Sample> samples_;  // newest at the front
};

// Double-precision GMP from the same tables: exact amplitude, exact linear
// interpolation between entries and exact products, no rounding
std::complex<double> ideal_gain(const Table& table, Sample sample);

// =============================================================================
// Register map
// =============================================================================

namespace reg {
constexpr uint32_t kId            = 0x0000;
constexpr uint32_t kBuild         = 0x0004;
constexpr uint32_t kLatency       = 0x0008;
constexpr uint32_t kCtrl          = 0x0010;
constexpr uint32_t kCmd           = 0x0014;
constexpr uint32_t kStatus        = 0x0018;
constexpr uint32_t kIrqStatus     = 0x0020;
constexpr uint32_t kIrqMask       = 0x0024;
constexpr uint32_t kIrqClear      = 0x0028;
constexpr uint32_t kStatSaturated = 0x0030;
constexpr uint32_t kStatCaptures  = 0x0034;
constexpr uint32_t kStatAborts    = 0x0038;
constexpr uint32_t kStatSwaps     = 0x003C;
constexpr uint32_t kCapCtrl       = 0x0100;
constexpr uint32_t kCapLevel      = 0x0104;
constexpr uint32_t kCapDelay      = 0x0108;
constexpr uint32_t kCapGainI      = 0x010C;
constexpr uint32_t kCapGainQ      = 0x0110;
constexpr uint32_t kAlignCtrl     = 0x0140;
constexpr uint32_t kAlignRange    = 0x0144;
constexpr uint32_t kAlignFloor    = 0x0148;
constexpr uint32_t kAlignLag      = 0x0150;
constexpr uint32_t kAlignGainI    = 0x0154;
constexpr uint32_t kAlignGainQ    = 0x0158;
constexpr uint32_t kAlignMetric   = 0x015C;

constexpr uint32_t branch(int b) { return 0x0040 + 4 * b; }
constexpr uint32_t table_i(int b, int k) { return 0x4000 + 0x400 * b + 8 * k; }
constexpr uint32_t table_q(int b, int k) { return 0x4004 + 0x400 * b + 8 * k; }
constexpr uint32_t cap_tx(int n) { return 0x8000 + 4 * n; }
constexpr uint32_t cap_obs(int n) { return 0xC000 + 4 * n; }

// CTRL
constexpr uint32_t kCtrlBypass = 1u << 0;
constexpr uint32_t kCtrlTxTap  = 1u << 1;

// CMD
constexpr uint32_t kCmdSwap       = 1u << 0;
constexpr uint32_t kCmdArm        = 1u << 1;
constexpr uint32_t kCmdTrigger    = 1u << 2;
constexpr uint32_t kCmdAlign      = 1u << 3;
constexpr uint32_t kCmdStatsClear = 1u << 4;
constexpr uint32_t kCmdDisarm     = 1u << 5;

// STATUS
constexpr uint32_t kStatusActiveBank     = 1u << 0;
constexpr uint32_t kStatusSwapPending    = 1u << 1;
constexpr uint32_t kStatusSwapRefused    = 1u << 2;
constexpr uint32_t kStatusArmed          = 1u << 4;
constexpr uint32_t kStatusCapturing      = 1u << 5;
constexpr uint32_t kStatusCaptureValid   = 1u << 6;
constexpr uint32_t kStatusCaptureAborted = 1u << 7;
constexpr uint32_t kStatusAlignBusy      = 1u << 8;
constexpr uint32_t kStatusAlignValid     = 1u << 9;
constexpr uint32_t kStatusAlignNotFound  = 1u << 10;
constexpr uint32_t kStatusObsMask        = 0x7F0;

// IRQ_STATUS, IRQ_MASK, IRQ_CLEAR
constexpr uint32_t kIrqCaptureDone = 1u << 0;
constexpr uint32_t kIrqAlignDone   = 1u << 1;
constexpr uint32_t kIrqError       = 1u << 2;
constexpr uint32_t kIrqMaskAll     = 0x7;

// BRANCH
constexpr uint32_t kBranchEnable         = 1u << 0;
constexpr uint32_t kBranchDataDelayShift = 4;
constexpr uint32_t kBranchEnvDelayShift  = 8;
constexpr uint32_t kBranchMask           = 0x771;

constexpr uint32_t kIdValue = 0x4B445002;
}  // namespace reg

// =============================================================================
// Capture and alignment unit
// =============================================================================

// The capture and alignment part of the model plugs in here. The register
// model owns the APB decode and hands the capture addresses (0x0100 to 0x015C
// and the two capture windows), the capture commands and the STATUS, IRQ and
// statistics events to it. Without a registered unit a plain stand-in keeps
// the capture settings as storage and never captures.

// Outcome of one access, decided in its first access cycle
struct ApbResult {
  bool error = false;
  uint32_t rdata = 0;
  int waits = 0;      // cycles with pready low before the response
  bool known = true;  // false where the model cannot predict the read data
};

// The beat at stage N - 1 and the observation port, one clock edge
struct ObsEdge {
  uint64_t cycle = 0;
  bool step = false;
  bool tap_valid = false;  // the beat at stage N - 1 is a real beat
  Beat tap_input;          // bypass-matched actuator input
  Beat tap_output;         // actuator output
  std::array<uint16_t, kMaxLanes> tap_amp{};
  bool tap_user = false;
  bool tx_tap = false;  // CTRL.TX_TAP now
  bool orx_valid = false;
  Beat orx;
  bool trigger = false;
};

// Events the unit reports from one clock edge
struct ObsEvents {
  bool capture_done = false;
  bool capture_aborted = false;
  bool align_done = false;
  bool align_not_found = false;
};

class ObsUnit {
 public:
  virtual ~ObsUnit() = default;

  virtual void reset() = 0;

  // True for the addresses the unit decodes. The register model has already
  // refused unmapped addresses, bits 1 and 0 and partial strobes.
  virtual bool maps(uint32_t addr) const = 0;
  // An access in its first access cycle, acting at the edge that ends it
  virtual ApbResult access(uint32_t addr, bool write, uint32_t wdata,
                           uint64_t cycle) = 0;
  // CMD.ARM, CMD.TRIGGER, CMD.ALIGN or CMD.DISARM in its first access cycle;
  // true when refused
  virtual bool command(uint32_t bit, uint64_t cycle) = 0;
  // True while a CTRL write that changes TX_TAP must return pslverr
  virtual bool settings_locked() const = 0;
  virtual uint32_t status_bits() const = 0;  // STATUS bits 4 to 10

  // The clock edge that ends a cycle, after the APB access of the cycle
  virtual void clock(const ObsEdge& edge, ObsEvents& events) = 0;
};

using ObsFactory = std::unique_ptr<ObsUnit> (*)(const Config& config);

// Called from a static object of the unit's own file
void register_obs_unit(ObsFactory factory);
std::unique_ptr<ObsUnit> make_obs_unit(const Config& config);

// =============================================================================
// Cycle mirror of the block
// =============================================================================

// Port values of one cycle, as driven before the rising edge
struct PortIn {
  bool s_valid = false;
  uint64_t s_data = 0;
  bool s_user = false;
  bool m_ready = false;
  bool orx_valid = false;
  uint64_t orx_data = 0;
  bool trigger = false;
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint32_t pstrb = 0;
};

// Port values that the model predicts for the same cycle. The data fields
// hold only when their valid or ready says so.
struct PortOut {
  bool s_ready = false;
  bool m_valid = false;
  uint64_t m_data = 0;
  bool m_user = false;
  bool orx_ready = false;
  bool pready = false;
  uint32_t prdata = 0;  // zero except in the cycle that completes a read
  bool prdata_known = true;
  bool pslverr = false;
  bool irq = false;
};

// One beat on its way out, with the tags it took at the envelope tap
struct OutputBeat {
  uint64_t index = 0;  // input beat carried, from the first beat after reset
  Beat data;
  bool user = false;
  Tags tags;
  std::array<bool, kMaxLanes> saturated{};
  std::array<std::complex<double>, kMaxLanes> ideal{};
  uint64_t accept_cycle = 0;  // cycle in which input beat index was accepted
};

// Counts of the mirror, since the last reset
struct Counters {
  uint64_t accepted = 0;
  uint64_t steps = 0;
  uint64_t pushed = 0;     // beats into the output slice
  uint64_t delivered = 0;  // beats taken from the output slice
  uint64_t swaps = 0;
  uint64_t refused_swaps = 0;
  uint64_t saturated_samples = 0;
};

class Registers;

class Model {
 public:
  explicit Model(const Config& config);
  ~Model();

  const Config& config() const { return config_; }

  // rst_n low, and its release before the next edge
  void assert_reset();
  void release_reset();
  bool in_reset() const { return in_reset_; }
  bool ports_open() const;  // two edges after release

  // The outputs of the current cycle for the given inputs, then the rising
  // edge that ends the cycle
  PortOut clock(const PortIn& in);
  uint64_t cycle() const { return cycle_; }

  // Beats taken from the output slice, oldest first; the bench pops them
  std::deque<OutputBeat>& taken_beats() { return taken_; }

  // State for tests
  Registers& registers() { return *registers_; }
  const Registers& registers() const { return *registers_; }
  ObsUnit& obs() { return *obs_; }
  const Counters& counters() const { return counters_; }
  int input_slice_count() const { return static_cast<int>(input_slice_.size()); }
  int output_slice_count() const { return static_cast<int>(output_slice_.size()); }
  bool step_now() const;  // the step condition of the current cycle
  int active_bank() const;
  bool swap_pending() const;

 private:
  struct InputBeat {
    Beat data;
    bool user = false;
    uint64_t index = 0;
    uint64_t accept_cycle = 0;
  };

  struct Stage {
    bool real = false;  // false for the beats that reset leaves in the stages
    InputBeat beat;
    OutputBeat result;
  };

  void do_step(const Tags& tags);

  Config config_;
  std::unique_ptr<Registers> registers_;
  std::unique_ptr<ObsUnit> obs_;
  Actuator actuator_;

  bool in_reset_ = true;
  int edges_since_release_ = 0;
  bool was_open_ = false;
  uint64_t cycle_ = 0;

  std::deque<InputBeat> input_slice_;
  std::deque<OutputBeat> output_slice_;
  std::vector<Stage> stages_;  // stage 0 to N - 1
  uint64_t next_index_ = 0;
  std::deque<OutputBeat> taken_;
  Counters counters_;
};

}  // namespace kcf_dpd

// The register model completes Model::registers() for every user of the model
#include "kcf_dpd_model_regs.h"

#endif
