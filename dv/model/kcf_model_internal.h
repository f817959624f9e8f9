// =============================================================================
// kcf_model_internal.h
// Internal state of the reference models
// =============================================================================

#ifndef KCF_MODEL_INTERNAL_H
#define KCF_MODEL_INTERNAL_H

#include <array>
#include <complex>
#include <cstdint>
#include <deque>
#include <functional>
#include <limits>
#include <memory>
#include <vector>

#include "kcf_model.h"
#include "kcf_model_numerics.h"

namespace kcf {

constexpr uint64_t kNever = std::numeric_limits<uint64_t>::max();

// =============================================================================
// Pipeline constants in beats
// =============================================================================

struct Latencies {
  int lookahead;
  int detect;
  int alloc;
  int excess;
  int cpg;
  int pulse_pre;
  int iteration;
  int assign;     // step of the assignment for beat 0 in iteration 0
  int bank_hold;  // steps from an assignment to the end of its bank hold
  int normalize;  // C_N in cycles
  int estimate;   // C_E
  int update;     // C_U
  int measure;    // N, enables from a window start to the closing of D
  int band_pushes;  // K_B, pushes from the last beat of a block to F
  int band_cycles;  // C_B, cycles from that push until F is known

  explicit Latencies(const Config& config);
};

// =============================================================================
// Control path values
// =============================================================================

// DP_LEVEL reset values, Q1.15 fractions of T per iteration
constexpr std::array<uint16_t, 3> kLevelReset = {0x799A, 0x799A, 0x8000};

struct Controls {
  bool enable = false;
  uint16_t threshold = 0x8000;
  int guard = 16;
  std::array<uint16_t, 3> level = {kLevelReset[0], kLevelReset[1], kLevelReset[2]};
};

struct BuildResult {
  int bank = 0;
  std::vector<CarrierEntry> table;
  std::vector<uint32_t> weight;
  std::vector<uint32_t> energy;
  Pulse pulse{};
  std::vector<std::complex<double>> ideal;  // u = -255 to 254, full scale
};

struct Context {
  Controls controls;
  std::vector<CarrierEntry> table;
  bool bank_valid = false;
  int bank = 0;
  std::shared_ptr<const BuildResult> build;
};

struct Window {
  WindowRecord record{};
  Context context;
  int64_t end_beat = -1;        // first beat of the next window, -1 while open
  int64_t last_hold_step = -1;  // last step of a peak's bank hold
  uint64_t start = 0;           // window start as assumed, the reset for window 0
  bool took_pulse = false;      // took a pulse built for the table in force

  // Band sums, with the bands latched at the window start
  std::vector<BandEdges> bands;

  // Weight loop
  bool has_report = false;
  uint64_t report_decided = 0;  // cycle after the last beat of its report
  std::vector<uint32_t> report_power;
  bool decided = false;
};

// A complete power report
struct Report {
  uint64_t last;  // cycle of the transfer of its last beat
  std::vector<uint32_t> power;
};

// The weight update of one measured window
struct Update {
  size_t window = 0;
  size_t log_index = 0;
  uint64_t decide = 0;                     // d as assumed
  std::function<uint64_t()> decide_high;   // latest d, kNever while open
  bool started = false;
  bool finished = false;
  uint64_t start = 0;                      // u as assumed
  bool moved = false;
  bool estimates_shown = false;
  bool weights_shown = false;
  EstimateInput input;
  Estimate result;
  std::vector<bool> in_use;
  std::vector<int16_t> log_weight_before;
  std::vector<int16_t> log_weight;
  std::vector<uint32_t> weight;
  uint64_t start_high() const;
};

// A window start decided for the cycle after the acceptance of its first beat
struct PendingStart {
  int64_t beat;
  uint64_t start;
  uint64_t ready_low;   // completion of the pass it waited for, if any
  uint64_t ready_high;
};

// =============================================================================
// Software-visible registers
// =============================================================================

struct Registers {
  uint32_t flags = 0;
  bool commit = false;
  Controls shadow_controls;
  std::vector<CarrierEntry> shadow_table;
  Controls active_controls;
  std::vector<CarrierEntry> active_table;
  uint16_t fair_step = 0x2000;
  uint16_t fair_floor = 0xE000;
  uint16_t fair_ceiling = 0x2000;
  uint32_t proto_addr = 0;
  uint32_t pulse_center = 0;
  std::vector<uint32_t> car_evm;
  uint32_t window_count = 0;
  std::vector<uint32_t> slot_energy;
  std::vector<uint32_t> slot_width;
  std::vector<uint32_t> car_power;
  std::vector<uint32_t> car_weight;
  std::vector<uint32_t> car_logw;
  std::vector<uint32_t> accepted_last, merged_last, dropped_last;
  std::vector<uint32_t> accepted_total, merged_total, dropped_total;
  uint32_t residual_last = 0;
  uint32_t residual_total = 0;
  bool bank_valid = false;
  bool building = false;
  bool pulse_ready = false;
  int active_bank = 0;
};

// A register change seen from cycle high on, and perhaps from cycle low on
struct RegisterEvent {
  uint64_t low;
  uint64_t high;
  std::function<void(Registers&)> apply;
  int tag;
  std::function<uint64_t()> resolve;  // refreshes high while it is kNever
  std::shared_ptr<bool> totals_cleared;  // publications only
};

enum EventTag : int {
  kPlain = 0,
  kPassReady = 1,
  kNormalized = 2,
  kPublication = 3,
  kUpdateBuilding = 4,
};

// Register changes of update i, so an abandoned update can withdraw them
inline int estimate_tag(size_t update) { return 16 + 2 * static_cast<int>(update); }
inline int weight_tag(size_t update) { return 17 + 2 * static_cast<int>(update); }

// =============================================================================
// One cancellation iteration of the sample path
// =============================================================================

struct DetectionSample {
  int32_t i;
  int32_t q;
  uint32_t energy;
};

struct IterationPath {
  static constexpr int64_t kRing = 4096;
  static constexpr int64_t kMask = kRing - 1;

  int index = 0;

  // Rings indexed by sample n or detection index m. The input rings hold a
  // second copy above kRing, so any interpolator window is contiguous.
  std::vector<Sample> input;
  std::vector<DetectionSample> detection;
  std::vector<std::array<int64_t, 2>> sum;
  int64_t input_end = 0;
  int64_t detection_end = 0;
  int64_t next_peak = 0;
  int64_t output_end = 0;

  // Window cursors, both move forward only
  size_t peak_window = 0;
  size_t output_window = 0;

  // Allocation
  bool has_last = false;
  int64_t last_accepted = 0;
  bool has_started = false;
  int64_t last_started = 0;
  std::vector<int64_t> free_beat;

  // Double path
  std::vector<std::complex<double>> ideal_input;
  std::vector<std::complex<double>> ideal_detection;
  std::vector<std::complex<double>> ideal_sum;
};

// =============================================================================
// Model state
// =============================================================================

class ModelState {
 public:
  explicit ModelState(const Config& config);

  Config config;
  Latencies latency;
  int lane_shift;
  uint64_t margin = 0;
  bool double_on = false;

  // Logs
  std::vector<PeakEvent> peak_log;
  std::vector<StartEvent> start_log;
  std::vector<UpdateRecord> update_log;
  std::vector<BuildRecord> build_log;
  std::vector<TimingHazard> hazard_log;
  std::vector<WindowRecord> window_cache;

  // Memories that survive reset
  std::vector<std::array<uint32_t, 128>> proto;
  std::vector<std::array<bool, 128>> proto_written;

  // Everything below is cleared by reset
  void clear(uint64_t cycle);

  // Time
  uint64_t now = 0;
  std::vector<uint64_t> accept;
  std::vector<uint64_t> taken;  // m_axis transfers, when the harness gives them
  mutable std::vector<uint64_t> step_earliest;  // bounds on the step of each beat
  mutable std::vector<uint64_t> step_latest;
  std::vector<uint8_t> markers;

  // Registers and their pending changes
  Registers regs;
  std::vector<RegisterEvent> events;

  // Weights
  std::vector<int16_t> log_weight;
  std::vector<uint32_t> weight;

  // Build engine
  bool commit_pending = false;
  std::deque<uint64_t> requests;  // commit requests not yet processed
  Controls committed_controls;
  std::vector<CarrierEntry> committed_table;
  uint64_t commit_cycle = 0;
  uint64_t taken_start = 0;     // window start that last took a commit
  bool normalizing = false;
  uint64_t normalize_done = 0;  // cycle the weights enter the register file
  std::vector<int16_t> pending_log_weight;
  std::vector<uint32_t> pending_weight;
  bool pass_wanted = false;     // a build is running or its pulse waits
  bool pass_commit = false;     // the build is for a pending commit
  uint64_t pass_origin = 0;     // request or update start of the build
  uint64_t pass_earliest = 0;   // first cycle that may precede the pass
  std::function<uint64_t()> pass_earliest_high;  // kNever while open
  bool pass_free_known = false; // the target bank's last held step is known
  int64_t pass_free_step = -1;  // last step that holds the target bank, -1 for none
  bool pass_event = false;      // ready event queued
  std::shared_ptr<BuildResult> pass_result;
  int active_bank = 0;

  // Weight loop
  std::vector<uint32_t> power_now;
  std::deque<Report> reports;
  bool report_open = false;
  std::vector<uint32_t> report_taken;  // powers of the latest report of a window
  uint64_t report_taken_cycle = 0;
  std::vector<Update> updates;
  size_t next_update = 0;              // first update not finished
  size_t next_decide = 0;              // first window not decided
  uint64_t engine_free = 0;            // first cycle no commit or update runs
  std::vector<uint32_t> evm_now;       // CAR_EVM as last written

  // Inputs of the last commit placement, kept to judge a FAIR_ write
  struct PlacementInputs {
    std::vector<int16_t> log_weight;
    PlacementTable before;
    PlacementTable after;
    std::vector<uint32_t> power;
    std::vector<int16_t> result;
    uint64_t until = 0;
  } placement_inputs;
  int64_t lambda = 0;

  // Cycles around which a window start decides differently
  std::vector<std::pair<uint64_t, uint64_t>> boundaries;
  std::vector<PendingStart> pending_starts;
  void check_starts(uint64_t cycle);

  // Windows
  std::vector<Window> windows;
  std::vector<int64_t> window_first;
  int64_t current_start = -1;  // first beat of the window in force, -1 for window 0
  size_t next_publish = 0;

  // Sample path
  std::vector<IterationPath> paths;
  std::deque<OutputBeat> outputs;
  int64_t output_beats = 0;
  int64_t samples_pushed = 0;
  std::vector<Sample> out_lanes;
  std::vector<std::complex<double>> out_ideal;

  // Injected energy, input beats held until their output beat is measured
  std::deque<std::array<Sample, 2>> held_input;
  int64_t measured_beats = 0;
  size_t energy_window = 0;

  // Band path, fed with the difference of every output beat
  std::vector<BandFold> band_folds;
  size_t band_window = 0;

  // Study hook and the difference it reads
  EstimateHook estimate_hook;
  std::vector<std::array<std::complex<double>, 2>> difference_log;

  // Time helpers
  uint64_t step_low(int64_t step) const;
  uint64_t step_high(int64_t step) const;
  void tick(uint64_t cycle);
  void hazard(uint64_t cycle, const std::string& what);
  void add_event(uint64_t low, uint64_t high, std::function<void(Registers&)> apply,
                 int tag = kPlain, std::function<uint64_t()> resolve = nullptr);
  void flag_event(uint64_t event, uint64_t last_event, uint32_t bits);
  void drop_events(int tag, uint64_t cycle);
  void resolve_events();
  void settle_registers(uint64_t cycle);
  Registers speculative(uint64_t cycle) const;

  // Control path
  void settle(uint64_t cycle);
  void start_commit(uint64_t cycle);
  void finish_normalize();
  void advance_control(uint64_t limit);
  void process_request(uint64_t cycle);
  void abandon_build(uint64_t cycle);
  void set_build(std::vector<CarrierEntry> table, std::vector<uint32_t> build_weight,
                 bool commit, uint64_t origin, uint64_t earliest,
                 std::function<uint64_t()> earliest_high);
  bool building_at(uint64_t cycle) const;
  LogLimits limits() const;
  std::vector<int16_t> current_evm() const;

  // Weight loop
  void power_beat(int tid, uint32_t power, bool last, uint64_t cycle);
  void decide_report(uint64_t cycle);
  uint64_t measure_low(size_t index) const;
  uint64_t measure_high(size_t index) const;
  int64_t band_step(size_t index) const;
  uint64_t band_low(size_t index) const;
  uint64_t band_high(size_t index) const;
  std::vector<BandEdges> window_bands(const std::vector<CarrierEntry>& table) const;
  void add_block(int64_t block, const std::vector<BandValue>* lane_blocks);
  uint64_t decision_time(size_t index) const;
  void decide_window(size_t index, uint64_t decide);
  uint64_t update_candidate(const Update& update) const;
  void start_update(Update& update, uint64_t cycle);
  void hook_estimate(Update& update, const BuildResult& record, const UpdateRecord& log);
  void show_estimates(Update& update);
  void show_weights(Update& update);
  void abandon_update(Update& update, uint64_t cycle);
  bool measured(const Window& window) const;
  std::shared_ptr<const BuildResult> bank_record(size_t index);
  bool bank_free_step(int bank, int64_t& step);
  uint64_t pass_ready_low() const;
  uint64_t pass_ready_high() const;
  void time_pass();
  void window_start(int64_t beat, uint64_t cycle);
  void measure_output();
  void publish_windows();

  // Registers
  uint32_t read_register(const Registers& view, uint32_t addr, bool& error,
                         uint32_t& known) const;
  bool write_register(Registers& view, uint32_t addr, uint32_t data,
                      uint32_t strb, uint64_t cycle, bool actions);
  bool slot_in_use(const Registers& view, int slot) const;
  bool loop_depends(const Registers& view, uint64_t cycle) const;

  // Sample path
  size_t window_at(size_t& cursor, int64_t beat) const;
  void push_samples(const Sample* samples, bool marker, uint64_t cycle);
  void run_paths();
  void run_path(IterationPath& path);
  void decide_peak(IterationPath& path, int64_t m);
  void start_pulse(IterationPath& path, int64_t m, Window& window, int generator);
  void emit_sample(IterationPath& path, int64_t n, Sample value,
                   std::complex<double> ideal);
  static void store_input(IterationPath& path, int64_t n, Sample value,
                          std::complex<double> ideal);
};

}  // namespace kcf

#endif
