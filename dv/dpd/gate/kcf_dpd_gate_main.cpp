// =============================================================================
// kcf_dpd_gate_main.cpp
// Short DPD scenario for the netlist in vvp
// =============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "kcf_dpd_tb_actuator.h"
#include "kcf_dpd_tb_obs.h"

namespace {

using namespace kcf_dpd_tb;

#ifdef KCF_DPD_BUILD_SMALL
const char* const kBuild = "small";
#else
const char* const kBuild = "large";
#endif

constexpr uint64_t kSeed         = 6501;
constexpr uint64_t kStreamBeats  = 256;
constexpr double   kRmsDbfs      = -20.0;
constexpr double   kPi           = 3.14159265358979323846;
constexpr int      kSampledWords = 256;

// Observation path of the alignment, and the smallest lag range around it
constexpr double kPathDelay   = 6.25;
constexpr double kPathGainDb  = -3.0;
constexpr double kPathPhase   = 40.0;
constexpr int    kLagCount    = 3;
constexpr int    kFirstLag    = 5;

// Alignment targets, met here by the first run
constexpr double kDelayLimit  = 1.0 / 32.0;
constexpr double kGainLimitDb = 0.05;
constexpr double kPhaseLimit  = 0.5;

std::string plusarg(int argc, char** argv, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (int n = 1; n < argc; ++n) {
    if (std::strncmp(argv[n], prefix.c_str(), prefix.size()) == 0) {
      return argv[n] + prefix.size();
    }
  }
  return "";
}

std::string format(const char* pattern, double value) {
  char text[64];
  std::snprintf(text, sizeof text, pattern, value);
  return text;
}

// =============================================================================
// Program
// =============================================================================

// Two enabled branches, one of them with memory
std::vector<BranchProgram> smoke_program(int branches) {
  std::vector<BranchProgram> program(branches);
  program[0] = {true, 0, 0, {{0.95, 0.05}, {0.0, 0.0}, {0.4, -0.2}}};
  program[branches - 1] = {true, 2, 1, {{0.03, -0.02}, {0.1, 0.0}, {-0.05, 0.02}}};
  return program;
}

// The tables of the disabled branches are written with zeros before the swap.
// A disabled branch takes a zero sample but still multiplies it by its table
// value, which reads X in simulation until the entry is written, and X times
// zero is X in both the RTL and the cell models.
void clear_disabled_tables(Bench& bench, const std::vector<BranchProgram>& program) {
  const kcf_dpd::Table zeros{};
  for (int b = 0; b < bench.branches(); ++b) {
    if (!program[b].enable) expect(bench, !write_table(bench, b, zeros), "table write refused");
  }
}

// =============================================================================
// Capture words
// =============================================================================

// Words 16 k + (k mod 16) of each capture, for k = 0 to 255, touch every macro
// row and every value of the low address bits. Reading all 8192 words would
// take 32,768 cycles, and the alignment reads every word of both captures.
std::vector<int> sampled_words() {
  const int stride = kcf_dpd::kCaptureSamples / kSampledWords;
  std::vector<int> words;
  for (int k = 0; k < kSampledWords; ++k) words.push_back(stride * k + k % stride);
  return words;
}

std::vector<Sample> read_words(Bench& bench, bool observation, const std::vector<int>& words) {
  std::vector<Sample> samples;
  for (int n : words) {
    bool error = false;
    const uint32_t word = bench.read(observation ? reg::cap_obs(n) : reg::cap_tx(n), &error);
    if (error) bench.fail("capture read " + std::to_string(n) + " refused");
    samples.push_back(kcf_dpd::unpack_sample(word));
  }
  return samples;
}

// With the input tap and fraction 0, transmit word k is tap sample m0 + k - D,
// and observation word k is the gain-scaled observation coincident with tap
// sample m0 + k.
void check_capture(Bench& bench, Scene& scene, const std::vector<int>& words,
                   const std::vector<Sample>& tx, const std::vector<Sample>& obs) {
  const kcf_dpd::ObsModel& unit = obs_model(bench);
  const kcf_dpd::CaptureSettings& settings = unit.capture_settings();
  const std::vector<Sample>& record = scene.feeder().record();
  const std::vector<Sample>& period = scene.feed().period();
  const int64_t m0 = unit.start_tap_sample();
  const int64_t length = static_cast<int64_t>(record.size());
  const int64_t periods = static_cast<int64_t>(period.size());

  int mismatches = 0;
  for (size_t n = 0; n < words.size(); ++n) {
    const int64_t k = words[n];
    const Sample expected_obs = kcf_dpd::gain_product(
        period[static_cast<size_t>((m0 + k) % periods)], settings.gain_i, settings.gain_q);
    const int64_t index = ((m0 + k - settings.idelay) % length + length) % length;
    const Sample expected_tx = record[static_cast<size_t>(index)];
    if (obs[n].i != expected_obs.i || obs[n].q != expected_obs.q) ++mismatches;
    if (tx[n].i != expected_tx.i || tx[n].q != expected_tx.q) ++mismatches;
  }
  if (mismatches > 0) {
    bench.fail(std::to_string(mismatches) + " capture words differ from the stimulus");
  }
}

// =============================================================================
// Scenario
// =============================================================================

void gate_smoke(TestContext& context, uint64_t stream_beats) {
  Bench& bench = context.bench;
  Scene scene(bench, context.seed, plan_for(bench, 1, kRmsDbfs), 1);
  PathSettings path;
  path.delay = kPathDelay;
  path.gain_db = kPathGainDb;
  path.phase_deg = kPathPhase;
  scene.observe_linear(path);
  scene.reset();

  expect(bench, bench.read(reg::kId) == reg::kIdValue, "ID");
  expect(bench, !bench.write(reg::kIrqMask, reg::kIrqMaskAll), "IRQ_MASK");

  // Shadow bank, then the swap and bypass off with beats in flight
  const std::vector<BranchProgram> program = smoke_program(bench.branches());
  clear_disabled_tables(bench, program);
  write_program(bench, program);
  scene.feeder().pump();
  swap_or_fail(bench);
  expect(bench, !bench.write(reg::kCtrl, 0), "bypass off");
  scene.run(stream_beats);
  wait_swap_done(bench);
  expect(bench, read_status(bench) == reg::kStatusActiveBank, "bank 1 in force");
  bench.note("swap done, " + std::to_string(bench.delivered()) + " beats out by cycle " +
             std::to_string(bench.cycle()));

  // Capture of the input tap
  CaptureSetup setup;
  if (!capture_now(bench, scene.pump(), setup)) bench.fail("capture aborted");
  const std::vector<int> words = sampled_words();
  const std::vector<Sample> tx = read_words(bench, false, words);
  const std::vector<Sample> obs = read_words(bench, true, words);
  check_capture(bench, scene, words, tx, obs);
  bench.note("capture from tap sample " + std::to_string(obs_model(bench).start_tap_sample()) +
             ", " + std::to_string(2 * words.size()) + " words checked by cycle " +
             std::to_string(bench.cycle()));

  // Alignment over the smallest range, with write-back
  write_align_setup(bench, kFirstLag, kLagCount, true);
  const AlignRun run = align_now(bench, scene.pump());
  if (!run.accepted) bench.fail("CMD.ALIGN refused");
  bench.note("alignment in " + std::to_string(run.cycles) + " cycles: lag " +
             std::to_string(run.lag) + " frac " + std::to_string(run.frac) + " gain " +
             std::to_string(run.gain_i) + " " + std::to_string(run.gain_q) + " metric " +
             std::to_string(run.metric) + ", CAP_DELAY " + std::to_string(run.idelay) +
             " + " + std::to_string(run.fdelay) + "/64");
  if (run.not_found) bench.fail("alignment not found");
  if (!run.written_back) bench.fail("found result not written back");

  const Complex path_gain =
      std::polar(std::pow(10.0, kPathGainDb / 20.0), kPathPhase * kPi / 180.0);
  const Complex residual = gain_value(run.cap_gain_i, run.cap_gain_q) * path_gain;
  const double delay_error = run.idelay + run.fdelay / 64.0 - kPathDelay;
  const double gain_error = 20.0 * std::log10(std::abs(residual));
  const double phase_error = std::arg(residual) * 180.0 / kPi;
  bench.note("residual after write-back " + format("%+.4f samples", delay_error) +
             format(", %+.4f dB", gain_error) + format(", %+.3f degrees", phase_error));
  if (std::abs(delay_error) > kDelayLimit || std::abs(gain_error) > kGainLimitDb ||
      std::abs(phase_error) > kPhaseLimit) {
    bench.fail("settings written back miss the path");
  }

  // Tail of the stream and the counters
  finish(bench);
  expect(bench, bench.read(reg::kStatSwaps) == 1, "STAT_SWAPS");
  expect(bench, bench.read(reg::kStatCaptures) == 1, "STAT_CAPTURES");
  bench.note(std::to_string(bench.cycle()) + " cycles in all");
}

}  // namespace

// The testbench's own tests come with the helpers that are linked here, and
// they are never run
kcf_dpd_tb::TestRegistration::TestRegistration(const char*, uint64_t, TestBody) {}

int main(int argc, char** argv) {
  const std::string seed_text = plusarg(argc, argv, "seed");
  const uint64_t seed = seed_text.empty() ? kSeed : std::strtoull(seed_text.c_str(), nullptr, 0);
  const std::string beats_text = plusarg(argc, argv, "beats");
  const uint64_t beats =
      beats_text.empty() ? kStreamBeats : std::strtoull(beats_text.c_str(), nullptr, 0);

  std::printf("TEST gate_smoke build %s seed %llu beats %llu\n", kBuild,
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(beats));
  std::fflush(stdout);
  try {
    kcf_dpd_tb::Bench bench(kBuild, seed, argc, argv);
    kcf_dpd_tb::TestContext context{bench, seed};
    gate_smoke(context, beats);
  } catch (const kcf_dpd_tb::TestFailure& failure) {
    std::printf("ERROR %s\nFAIL gate_smoke\n", failure.what());
    return 1;
  } catch (const std::exception& error) {
    std::printf("ERROR %s\nFAIL gate_smoke\n", error.what());
    return 1;
  }
  std::printf("PASS gate_smoke\n");
  return 0;
}
