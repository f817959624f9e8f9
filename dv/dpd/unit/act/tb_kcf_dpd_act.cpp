// =============================================================================
// tb_kcf_dpd_act.cpp
// Actuator datapath test against the product and sum formulas
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_dpd_act.h"
#include "act_model.h"
#include "verilated.h"

using act_model::Beat;
using act_model::Complex;
using act_model::Sample;

// -----------------------------------------------------------------------------
// Build
// -----------------------------------------------------------------------------

#ifdef ACT_SMALL
static const int LANES = 1;
static const int BRANCHES = 8;
#else
static const int LANES = 2;
static const int BRANCHES = 12;
#endif

static const int ENV_LAT = 11;
static const int LUT_LAT = 4;
static const int DPD_LAT = 24;
static const int LUT_STAGE = ENV_LAT + LUT_LAT;
static const int OUT_STAGE = DPD_LAT - 1;

static const int COEF_W = 18;
static const int BRANCH_W = 7;
static const int GAIN_W = 2 * COEF_W;
static const int GAIN_BITS = BRANCHES * LANES * GAIN_W;
static const int SETTING_BITS = BRANCHES * BRANCH_W;

static const int32_t COEF_MAX = (1 << (COEF_W - 1)) - 1;
static const int32_t COEF_MIN = -(1 << (COEF_W - 1));

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------

template <typename T>
static void put_bits(T &word, int offset, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const T bit = T(1) << (offset + k);
    if ((value >> k) & 1) {
      word |= bit;
    } else {
      word &= ~bit;
    }
  }
}

template <std::size_t N>
static void put_bits(VlWide<N> &word, int offset, int width, uint64_t value) {
  for (int k = 0; k < width; k++) {
    const int pos = offset + k;
    const EData bit = EData(1) << (pos % 32);
    if ((value >> k) & 1) {
      word[pos / 32] |= bit;
    } else {
      word[pos / 32] &= ~bit;
    }
  }
}

template <typename T>
static uint64_t get_bits(const T &word, int offset, int width) {
  return (uint64_t(word) >> offset) & ((uint64_t(1) << width) - 1);
}

static int32_t to_signed(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int32_t(int64_t(value ^ sign) - int64_t(sign));
}

static uint64_t from_complex(const Complex &c, int width) {
  const uint64_t mask = (uint64_t(1) << width) - 1;
  return (uint64_t(uint32_t(c.i)) & mask) | ((uint64_t(uint32_t(c.q)) & mask) << width);
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

enum SampleKind { SAMPLE_FULL, SAMPLE_SMALL, SAMPLE_EXTREME, SAMPLE_KIND_COUNT };
enum BeatKind { BEAT_FULL, BEAT_SCALED, BEAT_EXTREME, BEAT_ALL_OFF, BEAT_KIND_COUNT };

struct Record {
  std::vector<Complex> x;      // [lane]
  std::vector<uint32_t> amp;   // [lane]
  Beat table;
};

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  int uniform_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  Record make() {
    Record r;
    const SampleKind sample_kind = SampleKind(uniform_int(0, SAMPLE_KIND_COUNT - 1));
    for (int lane = 0; lane < LANES; lane++) {
      r.x.push_back(sample(sample_kind));
      r.amp.push_back(uint32_t(uniform_int(0, 65535)));
    }

    const BeatKind kind = BeatKind(uniform_int(0, BEAT_KIND_COUNT - 1));
    r.table.bank = uniform_int(0, 1) != 0;
    r.table.bypass = uniform_int(0, 7) == 0;
    const int scale = 1 << uniform_int(6, COEF_W - 1);
    for (int b = 0; b < BRANCHES; b++) {
      act_model::Branch branch;
      branch.enable = kind == BEAT_EXTREME || (kind != BEAT_ALL_OFF && uniform_int(0, 3) != 0);
      branch.data_delay = uniform_int(0, act_model::MAX_DELAY);
      branch.env_delay = uniform_int(0, act_model::MAX_DELAY);
      r.table.branch.push_back(branch);
      std::vector<Complex> gains;
      for (int lane = 0; lane < LANES; lane++) {
        Complex f;
        if (kind == BEAT_EXTREME) {
          f.i = uniform_int(0, 1) ? COEF_MAX : COEF_MIN;
          f.q = uniform_int(0, 1) ? COEF_MAX : COEF_MIN;
        } else if (kind == BEAT_SCALED) {
          f.i = std::max(COEF_MIN, std::min(COEF_MAX, uniform_int(-scale, scale)));
          f.q = std::max(COEF_MIN, std::min(COEF_MAX, uniform_int(-scale, scale)));
        } else {
          f.i = uniform_int(COEF_MIN, COEF_MAX);
          f.q = uniform_int(COEF_MIN, COEF_MAX);
        }
        gains.push_back(f);
      }
      r.table.gain.push_back(gains);
    }
    return r;
  }

 private:
  std::mt19937_64 rng_;

  Complex sample(SampleKind kind) {
    Complex c;
    switch (kind) {
      case SAMPLE_EXTREME:
        c.i = uniform_int(0, 1) ? 32767 : -32768;
        c.q = uniform_int(0, 1) ? 32767 : -32768;
        break;
      case SAMPLE_SMALL:
        c.i = uniform_int(-2048, 2048);
        c.q = uniform_int(-2048, 2048);
        break;
      default:
        c.i = uniform_int(-32768, 32767);
        c.q = uniform_int(-32768, 32767);
        break;
    }
    return c;
  }
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------

class Bench {
 public:
  uint64_t checked = 0;
  uint64_t failed = 0;
  uint64_t real_beats = 0;
  uint64_t bypassed = 0;
  uint64_t saturated = 0;
  uint64_t in_range = 0;
  uint64_t idle_cycles = 0;
  uint64_t resets = 0;

  Bench(VerilatedContext *context, uint64_t seed) : dut_(new Vkcf_dpd_act(context)), stim_(seed) {}

  ~Bench() { dut_->final(); }

  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->step = 0;
    dut_->clk = 0;
    dut_->eval();
    for (int k = 0; k < cycles; k++) clock();
    dut_->rst_n = 1;
    dut_->eval();
    steps_ = 0;
    records_.clear();
    samples_.clear();
    resets++;
    check(false);
  }

  void cycle(bool step) {
    drive(step);
    clock();
    if (step) {
      steps_++;
    } else {
      idle_cycles++;
    }
    check(step);
  }

  void run(uint64_t cycles, double step_rate) {
    for (uint64_t k = 0; k < cycles; k++) cycle(stim_.unit() < step_rate);
  }

  void drain() {
    for (int k = 0; k <= DPD_LAT; k++) cycle(true);
  }

  int uniform_int(int lo, int hi) { return stim_.uniform_int(lo, hi); }

 private:
  std::unique_ptr<Vkcf_dpd_act> dut_;
  Stimulus stim_;
  uint64_t steps_ = 0;
  std::vector<Record> records_;
  std::vector<Complex> samples_;

  void clock() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
  }

  // Beat m with m < 0 is the zero history that follows reset
  const Record *record(int64_t m) {
    if (m < 0) return nullptr;
    while (records_.size() <= size_t(m)) {
      records_.push_back(stim_.make());
      for (const Complex &c : records_.back().x) samples_.push_back(c);
    }
    return &records_[size_t(m)];
  }

  // After s steps, stage k holds beat s - 1 - k
  int64_t beat_at(int stage) const { return int64_t(steps_) - 1 - stage; }

  void drive(bool step) {
    dut_->step = step;

    const Record *in = record(beat_at(0));
    dut_->in_beat = 0;
    for (int lane = 0; lane < LANES; lane++) {
      put_bits(dut_->in_beat, 32 * lane, 32, in ? from_complex(in->x[size_t(lane)], 16) : 0);
    }

    const Record *env = record(beat_at(ENV_LAT));
    dut_->amp_in = 0;
    for (int lane = 0; lane < LANES; lane++) {
      put_bits(dut_->amp_in, 16 * lane, 16, env ? env->amp[size_t(lane)] : 0);
    }

    const Record *lut = record(beat_at(LUT_STAGE));
    for (int b = 0; b < BRANCHES; b++) {
      for (int lane = 0; lane < LANES; lane++) {
        const uint64_t gain = lut ? from_complex(lut->table.gain[size_t(b)][size_t(lane)], COEF_W) : 0;
        put_bits(dut_->lut_in, (b * LANES + lane) * GAIN_W, GAIN_W, gain);
      }
      uint64_t setting = 0;
      if (lut) {
        const act_model::Branch &branch = lut->table.branch[size_t(b)];
        setting = uint64_t(branch.enable) | (uint64_t(branch.data_delay) << 1) |
                  (uint64_t(branch.env_delay) << 4);
      }
      put_bits(dut_->lut_in, GAIN_BITS + b * BRANCH_W, BRANCH_W, setting);
    }
    put_bits(dut_->lut_in, GAIN_BITS + SETTING_BITS, 1, lut ? lut->table.bypass : 0);
    put_bits(dut_->lut_in, GAIN_BITS + SETTING_BITS + 1, 1, lut ? lut->table.bank : 0);
    dut_->eval();
  }

  void fail(const std::string &what) {
    if (failed < 20) std::printf("FAIL: %s\n", what.c_str());
    failed++;
  }

  // Outputs are checked in every cycle, and counted once per step
  void check(bool stepped) {
    const int64_t m = beat_at(OUT_STAGE);
    const Record *r = record(m);
    if (r && stepped) real_beats++;
    for (int lane = 0; lane < LANES; lane++) {
      Sample expect{};
      Complex tap{0, 0};
      uint32_t amp = 0;
      if (r) {
        expect = act_model::evaluate(samples_, m * LANES + lane, r->table);
        tap = r->x[size_t(lane)];
        amp = r->amp[size_t(lane)];
        if (stepped && r->table.bypass) bypassed++;
        if (stepped && expect.saturated) saturated++;
        if (stepped && !r->table.bypass && !expect.saturated) in_range++;
      }
      const Complex got{to_signed(get_bits(dut_->out_beat, 32 * lane, 16), 16),
                        to_signed(get_bits(dut_->out_beat, 32 * lane + 16, 16), 16)};
      const Complex got_tap{to_signed(get_bits(dut_->tap_beat, 32 * lane, 16), 16),
                            to_signed(get_bits(dut_->tap_beat, 32 * lane + 16, 16), 16)};
      const uint32_t got_amp = uint32_t(get_bits(dut_->tap_amp, 16 * lane, 16));
      const bool got_saturated = get_bits(dut_->saturated, lane, 1) != 0;
      checked++;
      if (got.i != expect.y.i || got.q != expect.y.q || got_saturated != expect.saturated ||
          got_tap.i != tap.i || got_tap.q != tap.q || got_amp != amp) {
        char text[300];
        std::snprintf(text, sizeof text,
                      "beat %lld lane %d: got y=(%d,%d) sat %d tap=(%d,%d) amp %u, "
                      "expect y=(%d,%d) sat %d tap=(%d,%d) amp %u",
                      (long long)m, lane, got.i, got.q, got_saturated, got_tap.i, got_tap.q, got_amp,
                      expect.y.i, expect.y.q, expect.saturated, tap.i, tap.q, amp);
        fail(text);
      }
    }
  }
};

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->randReset(2);

  uint64_t cycles = 200000;
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    const std::string arg = argv[k];
    if (arg.rfind("+cycles=", 0) == 0) cycles = std::strtoull(arg.c_str() + 8, nullptr, 10);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }

  Bench bench(context.get(), seed);

  // Reset from random state, then a step in the first cycle after it
  bench.reset(3);
  bench.cycle(true);

  // Steps on every cycle, then with random idle cycles
  bench.run(cycles / 4, 1.0);
  bench.run(cycles / 4, 0.6);

  // Resets in mid-traffic, each followed by a step in its first cycle
  for (int k = 0; k < 8; k++) {
    bench.reset(bench.uniform_int(1, 3));
    bench.cycle(true);
    bench.run(cycles / 16, 0.5 + 0.5 * (k % 2));
  }

  // Reset with the pipeline partly filled, then long idle stretches
  bench.run(10, 1.0);
  bench.reset(1);
  bench.run(cycles / 8, 0.2);
  bench.drain();

  std::printf("sample checks: %llu, mismatches: %llu\n", (unsigned long long)bench.checked,
              (unsigned long long)bench.failed);
  std::printf("beats %llu, samples bypassed %llu, saturated %llu, in range %llu\n",
              (unsigned long long)bench.real_beats, (unsigned long long)bench.bypassed,
              (unsigned long long)bench.saturated, (unsigned long long)bench.in_range);
  std::printf("idle cycles %llu, resets %llu\n", (unsigned long long)bench.idle_cycles,
              (unsigned long long)bench.resets);

  // A run that never reached a case it is meant to cover fails
  const bool covered = bench.real_beats > 0 && bench.bypassed > 0 && bench.saturated > 0 && bench.in_range > 0 &&
                       bench.idle_cycles > 0 && bench.resets > 1;
  if (!covered) std::printf("FAIL: a stimulus class was never reached\n");
  const bool ok = bench.failed == 0 && covered;
  std::printf("%d passed, %d failed\n", ok ? 1 : 0, ok ? 0 : 1);
  return ok ? 0 : 1;
}
