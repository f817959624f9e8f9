// =============================================================================
// kcf_tb_tests.h
// Test list and shared scenario helpers
// =============================================================================

#ifndef KCF_TB_TESTS_H
#define KCF_TB_TESTS_H

#include <cstdint>
#include <deque>
#include <memory>
#include <string>
#include <utility>
#include <vector>

#include "kcf_tb_bench.h"
#include "kcf_tb_signal.h"

namespace kcf_tb {

struct TestContext {
  Bench& bench;
  std::string prototype_file;
  uint64_t seed;
  int estimate_seeds = 0;  // +estimate=N, runs the bare model on N seeds instead
  std::string study;       // +study=causes|candidates|all|evm|band, with +estimate
};

struct TestCase {
  const char* name;
  uint64_t seed;
  void (*body)(TestContext&);
};

const std::vector<TestCase>& test_list();

// =============================================================================
// Scenario
// =============================================================================

struct Setup {
  std::vector<CarrierSpec> carriers;
  double rms_dbfs = -12.0;
  double threshold_db = 7.0;  // above the composite RMS
  int threshold = -1;         // code, overrides threshold_db
  int guard = 16;
  bool enable = true;
  std::vector<uint16_t> levels;  // DP_LEVEL per iteration, reset values if empty
};

using RegisterWrite = std::pair<uint32_t, uint32_t>;

class Scenario {
 public:
  Scenario(TestContext& context, const Setup& setup);

  Bench& bench() { return bench_; }
  OfdmSource& source() { return *source_; }
  const Setup& setup() const { return setup_; }
  const PrototypeSet& prototypes() const { return prototypes_; }
  uint16_t threshold_code(double threshold_db) const;

  // Programming, as lists of writes so that a bare model can replay them
  std::vector<RegisterWrite> prototype_writes() const;
  std::vector<RegisterWrite> table_writes(const Setup& setup) const;
  int slot_of(int bandwidth_mhz) const;
  uint32_t slot_width(const Prototype& prototype) const;
  void apply(const std::vector<RegisterWrite>& writes);
  void load_prototypes();
  void program(const Setup& setup);
  void commit();
  void wait_pulse_ready(uint64_t limit = 40000);
  void configure();  // load, program, commit and wait

  // Stream from the OFDM record
  void queue_window(uint64_t beats);
  void queue_beats(uint64_t beats);
  void queue_flush();
  void silence_next_report(int carrier) { scale_next_report(carrier, 0.0); }
  void scale_next_report(int carrier, double factor);
  void skip_next_report() { skip_report_ = true; }
  uint64_t queued_beats() const { return next_beat_; }
  const std::vector<uint64_t>& marker_beats() const { return marker_beats_; }
  void ensure_samples(size_t samples);
  uint64_t beat_word(uint64_t beat);
  std::vector<uint32_t> report(size_t begin_sample, size_t end_sample) const;

  // Run until the queued input is taken, reading every window's statistics
  void run_windows();
  void run_to(uint64_t accepted_beats);
  void read_statistics();
  void finish(bool check_double = true);

 private:
  Bench& bench_;
  Setup setup_;
  PrototypeSet prototypes_;
  std::unique_ptr<OfdmSource> source_;
  std::vector<int> slot_bandwidths_;
  uint64_t next_beat_ = 0;
  std::vector<uint64_t> marker_beats_;
  size_t statistics_read_ = 0;
  std::vector<double> report_scale_;  // per carrier, next report only
  bool skip_report_ = false;

  void poll_statistics();
};

// =============================================================================
// Bare model run
// =============================================================================

// The programming and stream of a scenario on a model of its own, one beat per
// cycle, so that a test can place its stimulus before the run
class Replay {
 public:
  explicit Replay(Scenario& scenario, bool collect = false, bool double_model = false);
  Replay(Scenario& scenario, const std::vector<RegisterWrite>& programming, bool collect = false,
         bool double_model = false);

  kcf::Model& model() { return model_; }
  uint64_t cycle() const { return cycle_; }
  uint64_t beats() const { return next_beat_; }
  const std::vector<Complex>& output() const { return output_; }
  const std::vector<Complex>& ideal() const { return ideal_; }  // double model, if on

  void apply(const std::vector<RegisterWrite>& writes);
  void commit();
  void idle(uint64_t cycles);

  // The next beat of the scenario's record, with a power report of the window
  // just ended when it carries a marker
  void push(bool marker);
  void push_until(uint64_t end_beat, const std::vector<uint64_t>& markers);
  void flush();

 private:
  struct PowerBeat {
    uint64_t cycle;
    int tid;
    uint32_t power;
    bool last;
  };

  void advance();

  Scenario& scenario_;
  kcf::Model model_;
  bool collect_;
  uint64_t cycle_ = 0;
  uint64_t next_beat_ = 0;
  int64_t window_begin_ = -1;
  std::deque<PowerBeat> power_;
  std::vector<Complex> output_;
  std::vector<Complex> ideal_;
};

// =============================================================================
// Shared helpers
// =============================================================================

constexpr uint64_t kWindowBeats = 8192;

// K_B: F of a window is known C_B cycles after the push of output beat
// 256 h + 255 + K_B, h being the last block of the window
constexpr uint64_t kBandPushes = 304;

// Commit request to new weights, C_N, in cycles
inline uint64_t normalize_cycles(const kcf::Config& config) {
  return 155 + 136 * static_cast<uint64_t>(config.carriers);
}

std::vector<CarrierSpec> random_carriers(Bench& bench, int count);
CarrierSpec one_carrier(Bench& bench, int bandwidth_mhz, double offset_hz);
CarrierSpec carrier_at(int bandwidth_mhz, double offset_hz);
int count_outcome(Bench& bench, int iteration, kcf::PeakOutcome outcome);
void require(Bench& bench, bool condition, const std::string& what);
void run_until_accepted(Scenario& scenario, uint64_t beats);
void check_exact_latency(Bench& bench, uint64_t first, uint64_t last);

// =============================================================================
// Tests outside kcf_tb_tests.cpp
// =============================================================================

void test_papr_full(TestContext& context);
void test_papr_mixed(TestContext& context);
void test_papr_edges(TestContext& context);
void estimate_papr(TestContext& context, const Setup& setup, int measured_windows);
void test_accuracy(TestContext& context);
void test_burst_all(TestContext& context);
void test_straddle(TestContext& context);
void test_reuse_stall(TestContext& context);
void test_proto_reads(TestContext& context);
void test_swap_near_pass(TestContext& context);
void test_latency_all(TestContext& context);
void test_empty_commit(TestContext& context);
void test_stats_windows(TestContext& context);
void test_edge_cycles(TestContext& context);
void test_fair_backpressure(TestContext& context);
void test_fair_swap(TestContext& context);
void test_fair_corners(TestContext& context);
void test_fair_drift(TestContext& context);
void test_fair_mean(TestContext& context);
void test_proto_release(TestContext& context);
void test_fair_estimate(TestContext& context);
void estimate_fairness(TestContext& context);

}  // namespace kcf_tb

#endif
