// =============================================================================
// kcf_tb_main.cpp
// Test selection, seeding and verdict
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "kcf_tb_bench.h"
#include "kcf_tb_tests.h"

#ifdef KCF_TB_BUILD_SMALL
static const char* const kBuild = "small";
#else
static const char* const kBuild = "large";
#endif

static std::string plusarg(int argc, char** argv, const std::string& name) {
  const std::string prefix = "+" + name + "=";
  for (int n = 1; n < argc; ++n) {
    if (std::strncmp(argv[n], prefix.c_str(), prefix.size()) == 0) {
      return argv[n] + prefix.size();
    }
  }
  return "";
}

int main(int argc, char** argv) {
  const std::vector<kcf_tb::TestCase>& tests = kcf_tb::test_list();
  for (int n = 1; n < argc; ++n) {
    if (std::strcmp(argv[n], "+list") == 0) {
      for (const kcf_tb::TestCase& test : tests) std::printf("%s\n", test.name);
      return 0;
    }
  }

  const std::string name = plusarg(argc, argv, "test");
  const kcf_tb::TestCase* selected = nullptr;
  for (const kcf_tb::TestCase& test : tests) {
    if (name == test.name) selected = &test;
  }
  if (selected == nullptr) {
    std::fprintf(stderr, "unknown test '%s', +list shows the tests\n",
                 name.c_str());
    return 2;
  }

  const std::string seed_arg = plusarg(argc, argv, "seed");
  const uint64_t seed =
      seed_arg.empty() ? selected->seed : std::strtoull(seed_arg.c_str(), nullptr, 0);
  std::string cases = plusarg(argc, argv, "cases");
  if (cases.empty()) cases = KCF_TB_CASES_DIR;

  // Random initial state of every register, seeded from the test seed
  std::vector<std::string> words(argv, argv + argc);
  words.push_back("+verilator+rand+reset+2");
  words.push_back("+verilator+seed+" + std::to_string(seed % 2147483647 + 1));
  std::vector<char*> args;
  for (std::string& word : words) args.push_back(word.data());

  std::printf("TEST %s build %s seed %llu\n", selected->name, kBuild,
              static_cast<unsigned long long>(seed));
  std::fflush(stdout);
  int misses = 0;
  try {
    kcf_tb::Bench bench(kBuild, seed, static_cast<int>(args.size()),
                        args.data());
    kcf_tb::TestContext context{bench, cases + "/prototypes_" + kBuild + ".txt",
                                seed};
    const std::string estimate = plusarg(argc, argv, "estimate");
    if (!estimate.empty()) context.estimate_seeds = std::atoi(estimate.c_str());
    context.study = plusarg(argc, argv, "study");
    selected->body(context);
    misses = bench.misses();
  } catch (const kcf_tb::TestFailure& failure) {
    std::printf("ERROR %s\nFAIL %s\n", failure.what(), selected->name);
    return 1;
  } catch (const std::exception& error) {
    std::printf("ERROR %s\nFAIL %s\n", error.what(), selected->name);
    return 1;
  }
  if (misses > 0) {
    std::printf("FAIL %s\n", selected->name);
    return 1;
  }
  std::printf("PASS %s\n", selected->name);
  return 0;
}
