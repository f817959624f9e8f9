// =============================================================================
// tb_kcf_fair_math.cpp
// Normalization engine against the reference arithmetic
// =============================================================================

#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "Vkcf_fair_math.h"
#include "kcf_ctl_bits.h"
#include "kcf_ctl_ref.h"
#include "verilated.h"

using ctlbits::get;
using ctlbits::put;

namespace {

constexpr int kLogwW = 16;
constexpr int kWeightW = 18;

#ifdef KCF_BUILD_SMALL
constexpr int kCarriers = 4;
constexpr int kCycles = 27 * 4 + 44;
#else
constexpr int kCarriers = 8;
constexpr int kCycles = 27 * 8 + 44;
#endif

struct Bench {
  Vkcf_fair_math top;
  uint64_t cycle = 0;

  void tick() {
    top.clk = 0;
    top.eval();
    top.clk = 1;
    top.eval();
    cycle++;
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (const char* arg = Verilated::commandArgsPlusMatch("seed=")) {
    seed = static_cast<uint32_t>(std::atoi(arg + 6));
  }
  std::printf("seed %u\n", seed);
  std::mt19937 rng(seed);

  Bench bench;
  Vkcf_fair_math& top = bench.top;
  top.rst_n = 0;
  top.start = 0;
  top.clk = 0;
  top.eval();
  bench.tick();
  bench.tick();
  top.rst_n = 1;
  bench.tick();

  int failures = 0;
  const int cases = 400;
  for (int c = 0; c < cases; c++) {
    std::vector<int32_t> logw(kCarriers);
    std::vector<bool> use(kCarriers);
    std::vector<bool> old(kCarriers);
    const int spread = (c % 3 == 0) ? 32768 : ((c % 3 == 1) ? 8192 : 64);
    for (int k = 0; k < kCarriers; k++) {
      logw[k] = static_cast<int32_t>(rng() % (2 * spread)) - spread;
      use[k] = (c < 8) ? (k == c % kCarriers) : (rng() % 3 != 0);
      old[k] = (c % 5 == 0) ? false : (rng() % 2 == 0);
    }
    if (c % 7 == 0 && kCarriers > 2) logw[1] = logw[2];

    uint32_t use_bits = 0;
    uint32_t old_bits = 0;
    for (int k = 0; k < kCarriers; k++) {
      use_bits |= use[k] << k;
      old_bits |= old[k] << k;
      put(top.logw_in, k * kLogwW, kLogwW, static_cast<uint64_t>(logw[k]) & 0xFFFF);
    }
    top.use_mask = use_bits;
    top.old_mask = old_bits;
    top.start = 1;
    bench.tick();
    top.start = 0;
    const uint64_t start_cycle = bench.cycle - 1;

    int guard = 0;
    top.eval();
    while (!top.done && guard++ < 2000) bench.tick();
    const uint64_t took = bench.cycle - start_cycle;

    const ctlref::Weights expected = ctlref::normalize(logw, use, old);
    bool ok = (took == kCycles);
    uint64_t sum = 0;
    for (int k = 0; k < kCarriers; k++) {
      const int32_t lw =
          static_cast<int32_t>(ctlbits::sext(get(top.logw_out, k * kLogwW, kLogwW), kLogwW));
      const uint32_t w = static_cast<uint32_t>(get(top.weight_out, k * kWeightW, kWeightW));
      sum += w;
      if (lw != expected.logw[k] || w != expected.weight[k]) ok = false;
    }
    if (!ok) {
      failures++;
      if (failures < 5) {
        std::printf("case %d: cycles %llu (expected %d)\n", c, (unsigned long long)took, kCycles);
        for (int k = 0; k < kCarriers; k++) {
          std::printf("  k%d use %d old %d lw_in %6d lw %6lld/%6d w %6llu/%6u\n", k, int(use[k]),
                      int(old[k]), logw[k],
                      (long long)ctlbits::sext(get(top.logw_out, k * kLogwW, kLogwW), kLogwW),
                      expected.logw[k],
                      (unsigned long long)get(top.weight_out, k * kWeightW, kWeightW),
                      expected.weight[k]);
        }
      }
    }
    for (int i = 0; i < static_cast<int>(rng() % 4); i++) bench.tick();
  }

  // A restart in the middle of a normalization
  top.start = 1;
  bench.tick();
  top.start = 0;
  for (int i = 0; i < 50; i++) bench.tick();
  top.start = 1;
  bench.tick();
  top.start = 0;
  const uint64_t restart = bench.cycle - 1;
  top.eval();
  while (!top.done && bench.cycle < restart + 2000) bench.tick();
  if (bench.cycle - restart != kCycles) {
    failures++;
    std::printf("restart: %llu cycles\n", (unsigned long long)(bench.cycle - restart));
  }

  std::printf("normalization takes %d cycles, %d of %d cases failed\n", kCycles, failures, cases);
  std::printf("%s fair_math\n", failures ? "FAIL" : "PASS");
  top.final();
  return failures ? 1 : 0;
}
