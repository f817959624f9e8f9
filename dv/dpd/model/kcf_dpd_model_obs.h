// =============================================================================
// kcf_dpd_model_obs.h
// Capture and alignment part of the DPD model
// =============================================================================

#ifndef KCF_DPD_MODEL_OBS_H
#define KCF_DPD_MODEL_OBS_H

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "kcf_dpd_model.h"

namespace kcf_dpd {

// =============================================================================
// Capture numerics
// =============================================================================

constexpr int kCaptureSamples = 4096;
constexpr int kPhases         = 64;
constexpr int kFracTaps       = 8;
constexpr int kFracAhead      = 3;   // look-ahead of the filter, samples
constexpr int kFillMargin     = 8;   // F >= D + 8 before a start
constexpr int kMaxIdelay      = 1023;

constexpr int kTriggerSoftware = 0;
constexpr int kTriggerExternal = 1;
constexpr int kTriggerMarker   = 2;
constexpr int kTriggerLevel    = 3;

using FracTable = std::array<std::array<int32_t, kFracTaps>, kPhases>;

// h_f[k], Kaiser-windowed sinc, LSB 2^-16
const FracTable& frac_coefficients();

// One transmit word from u(s + 3 - k), k = 0 to 7
Sample frac_filter(const std::array<Sample, kFracTaps>& window, int phase);

// Observation word: the exact complex product, rounded once and saturated
Sample gain_product(Sample sample, int32_t gain_i, int32_t gain_q);

int32_t sign_extend(uint32_t value, int bits);

// Capture settings taken at the arm command
struct CaptureSettings {
  bool tx_tap = false;  // 0 actuator input, 1 actuator output
  int source = kTriggerSoftware;
  uint16_t level = 0xFFFF;
  int idelay = 0;
  int fdelay = 0;
  int32_t gain_i = 0x10000;
  int32_t gain_q = 0;
};

// Transmit words x(m0 + k) from the tap samples t(first), t(first + 1), ...
// The record must reach from m0 - D - 4 to m0 + 4098 - D.
std::vector<Sample> transmit_words(const std::vector<Sample>& tap,
                                   int64_t first, int64_t m0, int idelay,
                                   int fdelay);

// Capture pipeline Q and the cycles from c0 to the last write, for lane 0
int capture_pipeline(const Config& config);
int capture_span(const Config& config, int start_lane);

// =============================================================================
// Alignment numerics
// =============================================================================

constexpr int kSegmentFirst = 1536;
constexpr int kSegmentLast  = 2559;

struct AlignSettings {
  int first = 0;  // t0, signed
  int count = 64;
  uint16_t floor = 0x1000;
  bool write_back = false;
};

struct AlignResult {
  // Published
  int lag = 0;
  int frac = 0;
  int32_t gain_i = 0;
  int32_t gain_q = 0;
  uint16_t metric = 0;
  bool not_found = false;

  // Working values, for tests and notes
  int peak = 0;
  int steps = 0;  // u, -32 to 32
  bool edge = false;
  int64_t energy_tx = 0;
  int64_t energy_obs = 0;

  // Composed capture settings, when written back
  bool written_back = false;
  int idelay = 0;
  int fdelay = 0;
  int32_t cap_gain_i = 0;
  int32_t cap_gain_q = 0;

  uint32_t lag_word() const;
};

// The alignment of two complete captures. The write-back composes with the
// settings given, which are those that the captures were taken with.
AlignResult align_captures(const std::vector<Sample>& tx,
                           const std::vector<Sample>& obs,
                           const AlignSettings& settings, int idelay,
                           int fdelay, int32_t cap_gain_i, int32_t cap_gain_q);

// Cycles R from the start command to the completion cycle
uint64_t align_cycles(const Config& config, int count, bool edge);

// =============================================================================
// Unit
// =============================================================================

class ObsModel : public ObsUnit {
 public:
  explicit ObsModel(const Config& config);

  void reset() override;
  bool maps(uint32_t addr) const override;
  ApbResult access(uint32_t addr, bool write, uint32_t wdata,
                   uint64_t cycle) override;
  bool command(uint32_t bit, uint64_t cycle) override;
  bool settings_locked() const override;
  uint32_t status_bits() const override;
  void clock(const ObsEdge& edge, ObsEvents& events) override;

  enum class State { kIdle, kArmed, kCapture };

  // State for tests
  State state() const { return state_; }
  bool valid() const { return valid_; }
  bool aborted() const { return aborted_; }
  bool align_busy() const { return align_busy_; }
  bool align_valid() const { return align_valid_; }
  const AlignResult& result() const { return result_; }
  const CaptureSettings& capture_settings() const { return armed_settings_; }
  const std::vector<Sample>& tx_words() const { return tx_words_; }
  const std::vector<Sample>& obs_words() const { return obs_words_; }
  bool words_known() const { return words_known_; }
  uint64_t start_cycle() const { return start_cycle_; }
  int start_lane() const { return start_lane_; }
  int64_t start_tap_sample() const { return start_tap_; }
  int64_t start_obs_sample() const { return start_obs_; }
  uint64_t align_start_cycle() const { return align_start_; }
  uint64_t align_end_cycle() const { return align_end_; }
  int64_t tap_samples() const { return tap_count_; }
  int64_t obs_samples() const { return obs_count_; }
  uint64_t completions() const { return completions_; }
  uint64_t aborts() const { return aborts_; }
  uint64_t disarms() const { return disarms_; }  // from Armed or Capture
  uint64_t alignments() const { return alignments_; }

  // Called on every completed alignment, found or not
  using AlignHook = void (*)(void* context, const AlignResult& result);
  void on_align(AlignHook hook, void* context) {
    align_hook_ = hook;
    align_context_ = context;
  }

 private:
  CaptureSettings current_settings(bool tx_tap) const;
  void start_capture(const ObsEdge& edge, int lane);
  void finish_capture();
  void stop_capture();
  bool capture_locked() const;

  Config config_;

  // Registers
  uint32_t cap_ctrl_ = 0;
  uint32_t cap_level_ = 0xFFFF;
  uint32_t cap_delay_ = 0;
  uint32_t cap_gain_i_ = 0x10000;
  uint32_t cap_gain_q_ = 0;
  uint32_t align_ctrl_ = 0;
  uint32_t align_range_ = 0x00400000;
  uint32_t align_floor_ = 0x1000;

  // Commands of the current cycle
  bool arm_now_ = false;
  bool disarm_now_ = false;
  bool trigger_now_ = false;
  bool align_now_ = false;

  // Capture control
  State state_ = State::kIdle;
  bool valid_ = false;
  bool aborted_ = false;
  bool remembered_ = false;
  bool done_pulse_ = false;
  bool abort_pulse_ = false;
  CaptureSettings armed_settings_;
  int64_t fill_ = 0;
  uint64_t start_cycle_ = 0;
  uint64_t end_cycle_ = 0;
  int start_lane_ = 0;
  int64_t start_tap_ = 0;
  int64_t start_obs_ = 0;

  // Streams since reset: tap history from tap_first_, and the observation
  // samples of the running capture
  int64_t tap_count_ = 0;
  int64_t obs_count_ = 0;
  std::deque<Sample> tap_history_;
  int64_t tap_first_ = 0;
  std::vector<Sample> obs_record_;

  // Capture RAMs
  std::vector<Sample> tx_words_;
  std::vector<Sample> obs_words_;
  bool words_known_ = false;

  // Alignment
  bool align_busy_ = false;
  bool align_valid_ = false;
  uint64_t align_start_ = 0;
  uint64_t align_end_ = 0;
  AlignSettings align_settings_;
  AlignResult pending_result_;
  AlignResult result_;
  AlignHook align_hook_ = nullptr;
  void* align_context_ = nullptr;

  uint64_t completions_ = 0;
  uint64_t aborts_ = 0;
  uint64_t alignments_ = 0;
  uint64_t disarms_ = 0;
};

}  // namespace kcf_dpd

#endif
