// =============================================================================
// kcf_dpd_tb_main.cpp
// Test registration, selection, seeding and verdict
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <exception>
#include <string>
#include <vector>

#include "kcf_dpd_tb_bench.h"

#ifdef KCF_DPD_BUILD_SMALL
static const char* const kBuild = "small";
#else
static const char* const kBuild = "large";
#endif

namespace kcf_dpd_tb {

namespace {

std::vector<TestCase>& registry() {
  static std::vector<TestCase> tests;
  return tests;
}

}  // namespace

TestRegistration::TestRegistration(const char* name, uint64_t seed,
                                   TestBody body) {
  registry().push_back(TestCase{name, seed, body});
}

// Sorted by name, because the order of static registration across files is
// not defined
const std::vector<TestCase>& test_list() {
  static bool sorted = false;
  if (!sorted) {
    std::sort(registry().begin(), registry().end(),
              [](const TestCase& a, const TestCase& b) {
                return std::strcmp(a.name, b.name) < 0;
              });
    sorted = true;
  }
  return registry();
}

}  // namespace kcf_dpd_tb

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
  const std::vector<kcf_dpd_tb::TestCase>& tests = kcf_dpd_tb::test_list();
  for (int n = 1; n < argc; ++n) {
    if (std::strcmp(argv[n], "+list") == 0) {
      for (const kcf_dpd_tb::TestCase& test : tests) std::printf("%s\n", test.name);
      return 0;
    }
  }

  const std::string name = plusarg(argc, argv, "test");
  const kcf_dpd_tb::TestCase* selected = nullptr;
  for (const kcf_dpd_tb::TestCase& test : tests) {
    if (name == test.name) selected = &test;
  }
  if (selected == nullptr) {
    std::fprintf(stderr, "unknown test '%s', +list shows the tests\n",
                 name.c_str());
    return 2;
  }

  const std::string seed_arg = plusarg(argc, argv, "seed");
  const uint64_t seed = seed_arg.empty()
                            ? selected->seed
                            : std::strtoull(seed_arg.c_str(), nullptr, 0);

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
    kcf_dpd_tb::Bench bench(kBuild, seed, static_cast<int>(args.size()),
                            args.data());
    kcf_dpd_tb::TestContext context{bench, seed};
    selected->body(context);
    misses = bench.misses();
  } catch (const kcf_dpd_tb::TestFailure& failure) {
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
