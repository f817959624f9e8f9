// =============================================================================
// kcf_dpd_tb_obs.h
// Stream feeds and capture and alignment steps for tests
// =============================================================================

#ifndef KCF_DPD_TB_OBS_H
#define KCF_DPD_TB_OBS_H

#include <cstdint>
#include <functional>
#include <set>
#include <string>
#include <vector>

#include "kcf_dpd_model_obs.h"
#include "kcf_dpd_tb_bench.h"
#include "kcf_dpd_tb_loop.h"
#include "kcf_dpd_tb_pa.h"

namespace kcf_dpd_tb {

// Names printed on MISS lines and listed in the known failures
namespace target {
constexpr const char* kAlignLag   = "align_lag";
constexpr const char* kAlignFrac  = "align_frac";
constexpr const char* kAlignGain  = "align_gain";
constexpr const char* kAlignPhase = "align_phase";
constexpr const char* kAlignNmse  = "align_nmse";
constexpr const char* kAlignRuns  = "align_runs";
constexpr const char* kLoopAclr   = "loop_aclr";
constexpr const char* kLoopNmse   = "loop_nmse";
}  // namespace target

kcf_dpd::ObsModel& obs_model(Bench& bench);

// =============================================================================
// Transmit feed
// =============================================================================

// Keeps the transmit queue filled from a record, cyclically, from sample 0
// of the record at beat 0 after reset
class Feeder {
 public:
  Feeder(Bench& bench, std::vector<Sample> record);

  void set_record(std::vector<Sample> record);
  const std::vector<Sample>& record() const { return record_; }
  // Beats of the record, by position in the record, that carry TUSER
  void set_markers(std::set<size_t> beats) { markers_ = std::move(beats); }
  void pause() { active_ = false; }
  void resume() { active_ = true; }
  // Back to record sample 0, for the first beat after a reset
  void restart() { next_beat_ = 0; }

  void pump(size_t ahead = 256);
  uint64_t queued() const { return next_beat_; }

 private:
  Bench& bench_;
  std::vector<Sample> record_;
  std::set<size_t> markers_;
  bool active_ = true;
  uint64_t next_beat_ = 0;
};

// =============================================================================
// Observation feed
// =============================================================================

// Offers on s_orx, in every cycle, the observation coincident with the tap
// beat that moves in that cycle (the capture specification, section Streams
// and coincidence), from a periodic record indexed by tap sample
class ObsFeed {
 public:
  explicit ObsFeed(Bench& bench);

  // Makes this feed the bench's observation source
  void install();

  void set_period(std::vector<Sample> period) { period_ = std::move(period); }
  const std::vector<Sample>& period() const { return period_; }
  void enable(bool on) { enabled_ = on; }
  // Cycles without an observation beat
  void gap_at(uint64_t cycle) { gaps_.insert(cycle); }
  void restart() { last_beat_ = 0; }

 private:
  bool offer(uint64_t cycle, Beat& beat);

  Bench& bench_;
  std::vector<Sample> period_;
  bool enabled_ = true;
  int64_t last_beat_ = 0;
  std::set<uint64_t> gaps_;
};

// The observation of a periodic transmit record through a PA (optional) and
// an observation path, one period, with the path's delay applied cyclically
std::vector<Sample> observe_period(const Signal& transmit, const PaModel* pa,
                                   ObservationPath& path);

// =============================================================================
// Capture and alignment steps
// =============================================================================

using Pump = std::function<void()>;

// Steps until done() holds, pumping before every cycle
void run_pumped(Bench& bench, const Pump& pump, const std::function<bool()>& done,
                uint64_t limit, const std::string& what);

// Arms the unit with the settings given, then waits for the end of the
// capture after the trigger that trigger_action gives. Returns true when it
// completed and false when it aborted.
struct CaptureSetup {
  bool tx_tap = false;
  int source = kcf_dpd::kTriggerSoftware;
  uint16_t level = 0xFFFF;
};

void write_capture_setup(Bench& bench, const CaptureSetup& setup);
void arm(Bench& bench);
bool wait_capture_end(Bench& bench, const Pump& pump, uint64_t limit = 400000);
bool capture_now(Bench& bench, const Pump& pump, const CaptureSetup& setup);

// Reads a whole capture over APB; the bench checks every word against the
// model
std::vector<Sample> read_capture(Bench& bench, bool observation);

struct AlignRun {
  bool accepted = false;
  bool not_found = false;
  int lag = 0;
  int frac = 0;
  int32_t gain_i = 0;
  int32_t gain_q = 0;
  uint16_t metric = 0;
  uint64_t cycles = 0;  // start command to completion
  int idelay = 0;       // CAP_DELAY after the run
  int fdelay = 0;
  int32_t cap_gain_i = 0;
  int32_t cap_gain_q = 0;
  bool written_back = false;
};

void write_align_setup(Bench& bench, int first, int count, bool write_back,
                       uint16_t floor = 0x1000);
AlignRun align_now(Bench& bench, const Pump& pump);

// Alignment as software runs it from any settings: a search over 512 lags
// from lag -8 with write-back, stepped by 504 lags while not found, then one
// refining run over lags -4 to 11 on a new capture
struct AlignSearch {
  std::vector<AlignRun> runs;
  int ranges = 0;  // search ranges run, the refinement not counted
  int most_runs_per_range = 0;
  bool found = false;
};

AlignSearch align_search(Bench& bench, const Pump& pump, const CaptureSetup& setup);

// Reads CAP_DELAY and CAP_GAIN into a run record
void read_capture_settings(Bench& bench, AlignRun& run);

Complex gain_value(int32_t gain_i, int32_t gain_q);
int32_t gain_code(double value);
double aligned_nmse_db(const std::vector<Sample>& tx, const std::vector<Sample>& obs);

// =============================================================================
// Scene
// =============================================================================

// OFDM record on the transmit input and its observation on s_orx
class Scene {
 public:
  Scene(Bench& bench, uint64_t seed, const CarrierPlan& plan, int symbols);

  Bench& bench() { return bench_; }
  CarrierSignal& carriers() { return carriers_; }
  Feeder& feeder() { return feeder_; }
  ObsFeed& feed() { return feed_; }
  const Pump& pump() const { return pump_; }
  std::mt19937_64& rng() { return rng_; }

  // Linear observation of the record itself, as with bypass set
  void observe_linear(const PathSettings& path);
  // Reset with the ports open again, the record restarting at sample 0
  void reset();
  // Steps with the feed running
  void run(uint64_t cycles);

 private:
  Bench& bench_;
  std::mt19937_64 rng_;
  CarrierSignal carriers_;
  Feeder feeder_;
  ObsFeed feed_;
  Pump pump_;
};

CarrierPlan plan_for(const Bench& bench, int carriers, double rms_dbfs);

}  // namespace kcf_dpd_tb

#endif
