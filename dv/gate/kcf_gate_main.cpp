// =============================================================================
// kcf_gate_main.cpp
// Short smoke test of the netlist in vvp
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "kcf_tb_bench.h"
#include "kcf_tb_tests.h"

namespace {

#ifdef KCF_TB_BUILD_SMALL
const char* const kBuild = "small";
#else
const char* const kBuild = "large";
#endif

constexpr uint64_t kSeed = 101;
constexpr uint64_t kStreamBeats = 1024;

std::string plusarg(int argc, char** argv, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (int n = 1; n < argc; ++n) {
    if (std::strncmp(argv[n], prefix.c_str(), prefix.size()) == 0) {
      return argv[n] + prefix.size();
    }
  }
  return "";
}

// The smoke test cut to what a gate-level run can afford. Only the prototype
// of the one carrier is loaded, and the stream is one short window, so the
// run lasts about 3,500 cycles, against about 30,000 for smoke.
void smoke_short(kcf_tb::TestContext& context, uint64_t stream_beats) {
  using namespace kcf_tb;
  Bench& bench = context.bench;
  bench.reset();

  Setup setup;
  setup.carriers = {one_carrier(bench, 100, 150e6)};
  Scenario scenario(context, setup);

  // Prototype, table and commit
  const int slot = scenario.slot_of(100);
  std::vector<RegisterWrite> writes;
  writes.emplace_back(reg::kProtoAddr, static_cast<uint32_t>(slot) << 8);
  for (uint32_t word : scenario.prototypes().prototypes[slot].words) {
    writes.emplace_back(reg::kProtoData, word);
  }
  writes.emplace_back(reg::slot_energy(slot), scenario.prototypes().prototypes[slot].energy);
  scenario.apply(writes);
  scenario.program(setup);
  scenario.commit();
  scenario.wait_pulse_ready();
  bench.check_pulse_center();
  bench.note("pulse ready at cycle " + std::to_string(bench.cycle()));

  // Stream
  scenario.queue_window(stream_beats);
  scenario.run_windows();
  scenario.finish();

  const int started = count_outcome(bench, 0, kcf::PeakOutcome::Started);
  bench.note(std::to_string(started) + " peaks started in the first iteration, " +
             std::to_string(bench.cycle()) + " cycles");
  require(bench, started > 0, "no peak started");
}

}  // namespace

int main(int argc, char** argv) {
  const std::string seed_text = plusarg(argc, argv, "seed");
  const uint64_t seed = seed_text.empty() ? kSeed : std::strtoull(seed_text.c_str(), nullptr, 0);
  const std::string beats_text = plusarg(argc, argv, "beats");
  const uint64_t beats =
      beats_text.empty() ? kStreamBeats : std::strtoull(beats_text.c_str(), nullptr, 0);
  std::string cases = plusarg(argc, argv, "cases");
  if (cases.empty()) cases = KCF_TB_CASES_DIR;

  std::printf("TEST smoke_short build %s seed %llu beats %llu\n", kBuild,
              static_cast<unsigned long long>(seed), static_cast<unsigned long long>(beats));
  std::fflush(stdout);
  try {
    kcf_tb::Bench bench(kBuild, seed, argc, argv);
    kcf_tb::TestContext context{bench, cases + "/prototypes_" + kBuild + ".txt", seed};
    smoke_short(context, beats);
  } catch (const kcf_tb::TestFailure& failure) {
    std::printf("  %s\nFAIL smoke_short\n", failure.what());
    return 1;
  } catch (const std::exception& error) {
    std::printf("  error: %s\nFAIL smoke_short\n", error.what());
    return 1;
  }
  std::printf("PASS smoke_short\n");
  return 0;
}
