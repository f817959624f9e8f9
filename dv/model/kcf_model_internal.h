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
  int hold;
  int normalize;  // C_N in cycles

  explicit Latencies(const Config& config);
};

// =============================================================================
// Control path values
// =============================================================================

struct Controls {
  bool enable = false;
  uint16_t threshold = 0x8000;
  int guard = 16;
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
  int64_t last_hold_step = -1;  // latest reservation end in pipeline steps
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
  uint32_t window_count = 0;
  std::vector<uint32_t> slot_energy;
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
};

enum EventTag : int {
  kPlain = 0,
  kPassReady = 1,
  kNormalized = 2,
};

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
  std::vector<uint8_t> markers;

  // Registers and their pending changes
  Registers regs;
  std::vector<RegisterEvent> events;

  // Weights
  std::vector<int16_t> log_weight;
  std::vector<uint32_t> weight;

  // Build engine
  bool commit_pending = false;
  Controls committed_controls;
  std::vector<CarrierEntry> committed_table;
  uint64_t commit_cycle = 0;
  bool normalizing = false;
  uint64_t normalize_done = 0;  // cycle the weights enter the register file
  std::vector<int16_t> pending_log_weight;
  std::vector<uint32_t> pending_weight;
  bool pass_wanted = false;     // a pending commit needs a pass
  uint64_t pass_earliest = 0;   // first cycle that may precede the pass
  bool pass_free_known = false; // the target bank's free step is known
  int64_t pass_free_step = -1;  // step after which the target bank is free
  bool pass_event = false;      // ready event queued
  std::shared_ptr<BuildResult> pass_result;
  int active_bank = 0;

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

  // Time helpers
  uint64_t step_low(int64_t step) const;
  uint64_t step_high(int64_t step) const;
  void tick(uint64_t cycle);
  void hazard(uint64_t cycle, const std::string& what);
  void add_event(uint64_t low, uint64_t high, std::function<void(Registers&)> apply,
                 int tag = kPlain, std::function<uint64_t()> resolve = nullptr);
  void drop_events(int tag, uint64_t cycle);
  void resolve_events();
  void settle_registers(uint64_t cycle);
  Registers speculative(uint64_t cycle) const;

  // Control path
  void settle(uint64_t cycle);
  void start_commit(uint64_t cycle);
  void finish_normalize();
  bool bank_free_step(int bank, int64_t& step);
  uint64_t pass_ready_low() const;
  uint64_t pass_ready_high() const;
  void time_pass();
  void window_start(int64_t beat, uint64_t cycle);
  void publish_windows();

  // Registers
  uint32_t read_register(const Registers& view, uint32_t addr, bool& error,
                         uint32_t& known) const;
  bool write_register(Registers& view, uint32_t addr, uint32_t data,
                      uint32_t strb, uint64_t cycle, bool actions);
  bool slot_in_use(const Registers& view, int slot) const;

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
