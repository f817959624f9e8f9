// =============================================================================
// kcf_tb_study.h
// PAPR residual and EVM estimator studies
// =============================================================================

#ifndef KCF_TB_STUDY_H
#define KCF_TB_STUDY_H

#include <map>
#include <string>
#include <vector>

#include "kcf_model.h"
#include "kcf_model_numerics.h"
#include "kcf_tb_signal.h"
#include "kcf_tb_tests.h"

namespace kcf_tb {

enum class HeightRule { Power, Magnitude, Quarter };

// Each switch removes one cause or tries one change of the algorithm
struct StudyOptions {
  bool exact_height = false;  // qualify and correct on the true peak height
  bool exact_place = false;   // pulse placed at the true peak position
  bool no_guard = false;      // guard of four and nothing merged
  bool no_drop = false;       // a generator for every accepted peak
  int extra_iterations = 0;
  HeightRule height = HeightRule::Power;
  double excess_scale = 1.0;  // parabola excess u scaled before the root
  bool offgrid = false;       // correction over the pulse at the vertex offset
  bool self_scale = false;    // correction times the estimated height over |d|
  std::vector<double> level;  // fraction of T aimed at, per iteration
  int secondary_guard = 0;    // shorter guard of peaks that the guard passes over
  int reserve = 0;            // generators kept free of such peaks
  int secondary_from = 0;     // first iteration that takes such peaks
  int guard = 0;              // guard of the run, if not the test's
};

struct StudyVariant {
  std::string name;
  StudyOptions options;
};

// One seed: the input record, the pulse in force and the measured span
struct StudyRecord {
  std::vector<Complex> input;
  std::vector<Complex> pulse;  // u = -255 to 254
  size_t first = 0;
  size_t end = 0;
};

struct StudyResult {
  std::string name;
  double papr_mean = 0.0;
  double papr_worst = 0.0;
  std::map<std::string, double> split;  // 4x samples above T + 0.3 dB by cause
  double over_fraction = 0.0;
  double measured = 0.0;
  std::vector<double> started, merged, dropped, underrated;  // per iteration, per run
};

struct StudyInput {
  kcf::Config config;
  std::string which;  // causes, candidates or all
  double threshold = 0.0;
  double threshold_db = 7.0;
  int guard = 16;
  std::vector<StudyRecord> records;
  std::vector<StudyResult> results;
  std::vector<double> height_error_db;  // estimate over the 4x peak, started peaks
};

std::vector<StudyVariant> study_variants(const std::string& which);
void study_papr(StudyInput& input);

// =============================================================================
// EVM estimators
// =============================================================================

// A carrier set as fairness and fair_estimate run it on the model alone
struct EvmStudyPlan {
  std::string name;
  Setup setup;
  int windows = 8;       // one OFDM symbol each
  int swap_window = -1;  // window in which the swapped table is committed
  Setup swapped;
};

void study_evm(TestContext& context, const std::vector<EvmStudyPlan>& plans);

// The model's band sums checked against the recipes block by block
// (+study=band), and the loop gain that the band estimate gives per carrier
struct LoopGain {
  std::vector<double> xx;
  std::vector<double> xy;
  std::vector<double> yy;
  int pairs = 0;
};

void use_band_estimate(Scenario& scenario, Replay& replay, LoopGain* gain);
void print_loop_gain(Bench& bench, const LoopGain& gain);

}  // namespace kcf_tb

#endif
