// =============================================================================
// tb_kcf_dpd_env.cpp
// Amplitude and envelope delay test against the integer reference
// =============================================================================

#include <array>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_dpd_env.h"
#include "env_ref.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

static const int LANES = TB_LANES;
static const int BRANCHES = TB_BRANCHES;
static const int ENV_LAT = 11;
static const int MAX_DELAY = 7;
static const int SAMPLE_W = 16;
static const int POS_W = 17;
static const int AMP_W = 16;
static const int BRANCH_W = 7;
static const int TAG_LSB = BRANCHES * LANES * POS_W;
static const long CYCLES = 400000;

struct Sample {
  int i = 0;
  int q = 0;
};

using Beat = std::array<Sample, LANES>;

struct Controls {
  bool bank = false;
  bool bypass = false;
  std::array<int, BRANCHES> env_delay{};
  std::array<int, BRANCHES> other{};  // enable and data delay, ignored here
};

struct Expected {
  bool bank = false;
  bool bypass = false;
  std::array<std::array<int, LANES>, BRANCHES> pos{};
  std::array<int, LANES> amp{};
};

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------

template <typename T>
static void put_bits(T &word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const T mask = T(1) << (lsb + bit);
    word = ((value >> bit) & 1) ? (word | mask) : (word & ~mask);
  }
}

template <std::size_t N>
static void put_bits(VlWide<N> &word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1)
      word[pos / 32] |= mask;
    else
      word[pos / 32] &= ~mask;
  }
}

template <typename T>
static uint64_t get_bits(const T &word, int lsb, int width) {
  return (uint64_t(word) >> lsb) & ((uint64_t(1) << width) - 1);
}

template <std::size_t N>
static uint64_t get_bits(const VlWide<N> &word, int lsb, int width) {
  uint64_t value = 0;
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    value |= uint64_t((word[pos / 32] >> (pos % 32)) & 1) << bit;
  }
  return value;
}

static void drive(Vkcf_dpd_env &dut, const Beat &beat, const Controls &controls) {
  for (int lane = 0; lane < LANES; lane++) {
    put_bits(dut.in_beat, 2 * SAMPLE_W * lane, SAMPLE_W, uint32_t(beat[lane].i) & 0xFFFF);
    put_bits(dut.in_beat, 2 * SAMPLE_W * lane + SAMPLE_W, SAMPLE_W, uint32_t(beat[lane].q) & 0xFFFF);
  }
  dut.bypass = controls.bypass;
  dut.active_bank = controls.bank;
  for (int branch = 0; branch < BRANCHES; branch++) {
    const uint64_t word = (uint64_t(controls.env_delay[branch]) << 4) | controls.other[branch];
    put_bits(dut.active_settings, BRANCH_W * branch, BRANCH_W, word);
  }
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

enum Kind {
  KIND_ZERO,
  KIND_FULL_SCALE,
  KIND_SAT_BOUNDARY,
  KIND_INDEX_EDGE,
  KIND_SMALL,
  KIND_RANDOM,
  KIND_COUNT
};

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  Sample sample(Kind kind) {
    Sample s;
    switch (kind) {
      case KIND_ZERO:
        break;
      case KIND_FULL_SCALE: {
        static const int corners[4] = {-32768, 32767, -32767, 0};
        s.i = corners[uniform(0, 3)];
        s.q = corners[uniform(0, 3)];
        if (chance(0.5)) s = Sample{uniform(0, 1) ? -32768 : 32767, uniform(0, 1) ? -32768 : 32767};
        break;
      }
      case KIND_SAT_BOUNDARY:
        s = boundary();
        break;
      case KIND_INDEX_EDGE: {
        // Near a multiple of 1024 of the extended amplitude, on an axis or
        // at a random angle
        const int target = 1024 * uniform(1, 63) + uniform(-3, 3);
        if (chance(0.5)) {
          s.i = (target / 2) * (chance(0.5) ? 1 : -1);
          s.q = uniform(-1, 1);
        } else {
          const double angle = std::uniform_real_distribution<double>(0.0, 6.283185307)(rng_);
          s.i = int(std::lround(0.5 * target * std::cos(angle)));
          s.q = int(std::lround(0.5 * target * std::sin(angle)));
        }
        if (chance(0.5)) std::swap(s.i, s.q);
        break;
      }
      case KIND_SMALL:
        s.i = uniform(-40, 40);
        s.q = uniform(-40, 40);
        break;
      default:
        s.i = uniform(-32768, 32767);
        s.q = uniform(-32768, 32767);
        break;
    }
    return s;
  }

  // S within a few LSB of 2^30, where A turns from 65535 to 65536
  Sample boundary() {
    const int64_t limit = int64_t(1) << 30;
    for (;;) {
      const int i = uniform(23171, 32768);
      const int64_t rest = limit + uniform(-3, 2) - int64_t(i) * i;
      if (rest < 0) continue;
      const int q = int(env_ref::isqrt(uint64_t(rest))) + uniform(0, 1);
      if (q > 32768) continue;
      Sample s{signed_magnitude(i), signed_magnitude(q)};
      if (chance(0.5)) std::swap(s.i, s.q);
      return s;
    }
  }

  // 32768 exists only as a negative component
  int signed_magnitude(int magnitude) {
    return (magnitude == 32768 || chance(0.5)) ? -magnitude : magnitude;
  }

  std::mt19937 &rng() { return rng_; }

 private:
  std::mt19937 rng_;
};

// -----------------------------------------------------------------------------
// Reference of the unit
// -----------------------------------------------------------------------------

class Reference {
 public:
  void reset() {
    consumed_.clear();
    expected_ = Expected{};
  }

  long zero_history() const { return zero_history_; }

  // The step moves beat s - 10 into the envelope tap with the controls of
  // the step's own cycle
  void step(const Beat &stage0, const Controls &controls) {
    consumed_.push_back(stage0);
    const long tap = long(consumed_.size()) - ENV_LAT;
    expected_.bank = controls.bank;
    expected_.bypass = controls.bypass;
    for (int lane = 0; lane < LANES; lane++) {
      const long n = tap * LANES + lane;
      const Sample own = sample(n);
      expected_.amp[lane] = env_ref::amplitude(own.i, own.q);
      for (int branch = 0; branch < BRANCHES; branch++) {
        const Sample delayed = sample(n - controls.env_delay[branch]);
        if (n >= 0 && n - controls.env_delay[branch] < 0) zero_history_++;
        expected_.pos[branch][lane] = env_ref::amplitude_ext(delayed.i, delayed.q);
      }
    }
  }

  const Expected &expected() const { return expected_; }

 private:
  Sample sample(long n) const {
    if (n < 0) return Sample{};
    return consumed_[size_t(n / LANES)][size_t(n % LANES)];
  }

  std::vector<Beat> consumed_;
  Expected expected_;
  long zero_history_ = 0;
};

// -----------------------------------------------------------------------------
// Coverage of the run
// -----------------------------------------------------------------------------

struct Coverage {
  long checks = 0;
  long steps = 0;
  long held = 0;
  long resets = 0;
  long saturated = 0;
  long amp_max = 0;
  long below_full = 0;
  long index_top = 0;
  std::array<long, MAX_DELAY + 1> delays{};
  std::array<long, KIND_COUNT> kinds{};
};

// -----------------------------------------------------------------------------
// Test
// -----------------------------------------------------------------------------

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char *seed_arg = Verilated::commandArgsPlusMatch("seed=");
  if (seed_arg && *seed_arg) seed = uint32_t(std::strtoul(std::string(seed_arg).substr(6).c_str(), nullptr, 10));

  auto context = std::make_unique<VerilatedContext>();
  auto dut = std::make_unique<Vkcf_dpd_env>(context.get());
  Stimulus stim(seed);
  Reference ref;
  Coverage cov;

  // Directed samples first, each kind in a block, then a random mix
  std::deque<Sample> directed;
  for (int kind = 0; kind < KIND_COUNT; kind++) {
    for (int n = 0; n < 400; n++) directed.push_back(stim.sample(Kind(kind)));
  }
  for (int i : {0, 32767, -32768, -32767, 1, -1}) {
    for (int q : {0, 32767, -32768, -32767, 1, -1}) directed.push_back(Sample{i, q});
  }

  auto next_beat = [&]() {
    Beat beat;
    for (int lane = 0; lane < LANES; lane++) {
      if (!directed.empty()) {
        beat[lane] = directed.front();
        directed.pop_front();
      } else {
        const Kind kind = Kind(stim.uniform(0, KIND_COUNT - 1));
        cov.kinds[kind]++;
        beat[lane] = stim.sample(kind);
      }
    }
    return beat;
  };

  Controls controls;
  Beat stage0{};
  double step_rate = 1.0;
  int reset_left = 2;
  long errors = 0;

  dut->clk = 0;
  dut->rst_n = 0;
  dut->step = 0;
  drive(*dut, stage0, controls);
  dut->eval();

  for (long cycle = 0; cycle < CYCLES; cycle++) {
    // Controls change at random and between steps
    if (cycle % 997 == 0) {
      static const double rates[5] = {1.0, 1.0, 0.7, 0.3, 0.05};
      step_rate = rates[stim.uniform(0, 4)];
    }
    if (stim.chance(0.01)) controls.bank = !controls.bank;
    if (stim.chance(0.01)) controls.bypass = !controls.bypass;
    if (stim.chance(0.05)) {
      const int branch = stim.uniform(0, BRANCHES - 1);
      controls.env_delay[branch] = stim.uniform(0, MAX_DELAY);
      controls.other[branch] = stim.uniform(0, 15);
    }
    if (reset_left == 0 && cycle > 2000 && stim.chance(1.0 / 25000)) {
      reset_left = stim.uniform(1, 4);
      cov.resets++;
    }

    const bool in_reset = reset_left > 0;
    const bool step = !in_reset && stim.chance(step_rate);
    dut->rst_n = !in_reset;
    dut->step = step;
    drive(*dut, stage0, controls);
    dut->eval();

    // Reference and stage 0 move with the same clock edge
    if (in_reset) {
      ref.reset();
      stage0 = Beat{};
      reset_left--;
    } else if (step) {
      ref.step(stage0, controls);
      for (int branch = 0; branch < BRANCHES; branch++) cov.delays[controls.env_delay[branch]]++;
      stage0 = next_beat();
      cov.steps++;
    } else {
      cov.held++;
    }

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();

    // Outputs
    const Expected &want = ref.expected();
    bool bad = false;
    bad |= get_bits(dut->env_out, TAG_LSB + 1, 1) != uint64_t(want.bank);
    bad |= get_bits(dut->env_out, TAG_LSB, 1) != uint64_t(want.bypass);
    for (int lane = 0; lane < LANES; lane++) {
      const int amp = int(get_bits(dut->amp_out, AMP_W * lane, AMP_W));
      bad |= amp != want.amp[lane];
      if (want.amp[lane] == env_ref::AMP_MAX) cov.amp_max++;
      for (int branch = 0; branch < BRANCHES; branch++) {
        const int pos = int(get_bits(dut->env_out, POS_W * (branch * LANES + lane), POS_W));
        if (pos != want.pos[branch][lane]) {
          bad = true;
          if (errors < 10) {
            std::printf("cycle %ld branch %d lane %d: position 0x%05x, expected 0x%05x\n", cycle, branch,
                        lane, pos, want.pos[branch][lane]);
          }
        }
        if (want.pos[branch][lane] == env_ref::AMPX_FULL) cov.saturated++;
        if (want.pos[branch][lane] == env_ref::AMP_MAX) cov.below_full++;
        if (env_ref::index_of(want.pos[branch][lane]) == 63) cov.index_top++;
      }
    }
    if (bad) {
      if (errors < 10) std::printf("cycle %ld: output differs from the reference\n", cycle);
      errors++;
    }
    cov.checks++;
  }

  dut->final();

  // The run must have reached every corner it is meant to test
  std::printf("checks %ld, steps %ld, held %ld, resets %ld\n", cov.checks, cov.steps, cov.held, cov.resets);
  std::printf("positions 65536 %ld, 65535 %ld, amplitude 65535 %ld, index 63 %ld\n", cov.saturated,
              cov.below_full, cov.amp_max, cov.index_top);
  std::printf("reads of the zero history before the first beat %ld\n", ref.zero_history());
  std::printf("envelope delays used:");
  for (long count : cov.delays) std::printf(" %ld", count);
  std::printf("\n");
  bool covered = cov.resets >= 3 && cov.saturated > 0 && cov.below_full > 0 && cov.amp_max > 0 && cov.index_top > 0 &&
                 cov.held > 0 && ref.zero_history() > 0;
  for (long count : cov.delays) covered = covered && count > 0;
  if (!covered) std::printf("error: a corner of the test was not reached\n");

  if (errors || !covered) {
    std::printf("FAIL: %ld mismatching cycles\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
