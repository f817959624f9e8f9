// =============================================================================
// tb_kcf_band_fft.cpp
// Band FFT and join rotator against the reference recipes
// =============================================================================

#include <array>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_band_fft_tb.h"
#include "kcf_model_numerics.h"
#include "verilated.h"

using kcf::BandValue;

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

static const int POINTS = 256;
static const int FFT_LATENCY = 269;  // pushes, input index 0 to output index 0
static const int ROTATE_LATENCY = 4;
static const int JOIN_LENGTH = 512;
static const int POINT_MAX = 131071;
static const int POINT_MIN = -131072;
static const int TAG_MASK = 0xFF;
static const int EPOCHS = 6;
static const int MAX_ERRORS = 10;

static int32_t from_bits(uint32_t value) { return int32_t(value << 14) >> 14; }
static uint32_t to_bits(int32_t value) { return uint32_t(value) & 0x3FFFF; }

static int digit_reverse(int index) {
  int reversed = 0;
  for (int digit = 0; digit < 4; digit++, index >>= 2) reversed = (reversed << 2) | (index & 3);
  return reversed;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

enum Kind {
  KIND_RANDOM,
  KIND_SMALL,
  KIND_IMPULSE,
  KIND_TONE,
  KIND_TWO_TONES,
  KIND_FULL_SCALE,
  KIND_SATURATE,
  KIND_DC,
  KIND_NYQUIST,
  KIND_ZERO,
  KIND_COUNT
};

static const char *const KIND_NAMES[KIND_COUNT] = {"random", "small", "impulse", "tone", "two tones",
                                                   "full scale", "saturating", "dc", "nyquist", "zero"};

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }
  int extreme() { return chance(0.5) ? POINT_MAX : POINT_MIN; }
  int component() { return uniform(POINT_MIN, POINT_MAX); }

  std::vector<BandValue> block(Kind kind) {
    std::vector<BandValue> x(POINTS, BandValue{0, 0});
    switch (kind) {
      case KIND_RANDOM:
        for (BandValue &v : x) v = BandValue{component(), component()};
        break;
      case KIND_SMALL:
        for (BandValue &v : x) v = BandValue{uniform(-64, 64), uniform(-64, 64)};
        break;
      case KIND_IMPULSE: {
        const int position = chance(0.3) ? 0 : uniform(0, POINTS - 1);
        x[position] = chance(0.5) ? BandValue{extreme(), extreme()} : BandValue{component(), component()};
        break;
      }
      case KIND_TONE:
        add_tone(x, uniform(0, POINTS - 1), 0.999);
        break;
      case KIND_TWO_TONES:
        add_tone(x, uniform(0, POINTS - 1), 0.5);
        add_tone(x, uniform(0, POINTS - 1), 0.49);
        break;
      case KIND_FULL_SCALE:
        for (BandValue &v : x) v = BandValue{extreme(), extreme()};
        break;
      case KIND_SATURATE: {
        // Quarters a, b, c, e that drive (a - c) - j (b - e) to 4 (2^17 - 1) + 2
        // in both components, so the first butterfly and its rotation saturate
        static const BandValue corners[4] = {
            {POINT_MAX, POINT_MAX}, {POINT_MIN, POINT_MAX}, {POINT_MIN, POINT_MIN}, {POINT_MAX, POINT_MIN}};
        const int turn = uniform(0, 3);
        for (int n = 0; n < POINTS; n++) x[n] = corners[(n / (POINTS / 4) + turn) % 4];
        break;
      }
      case KIND_DC: {
        const BandValue level = chance(0.5) ? BandValue{POINT_MIN, POINT_MIN} : BandValue{extreme(), extreme()};
        for (BandValue &v : x) v = level;
        break;
      }
      case KIND_NYQUIST:
        for (int n = 0; n < POINTS; n++) {
          x[n] = (n % 2) ? BandValue{POINT_MIN, POINT_MAX} : BandValue{POINT_MAX, POINT_MIN};
        }
        break;
      default:
        break;
    }
    return x;
  }

  Kind kind() {
    // Random blocks most of the time, each directed kind now and then
    return chance(0.4) ? KIND_RANDOM : Kind(uniform(0, KIND_COUNT - 1));
  }

  std::mt19937 &rng() { return rng_; }

 private:
  void add_tone(std::vector<BandValue> &x, int bin, double scale) {
    const double phase = std::uniform_real_distribution<double>(0.0, 6.283185307179586)(rng_);
    for (int n = 0; n < POINTS; n++) {
      const double angle = 6.283185307179586 * bin * n / POINTS + phase;
      const int re = x[n].re + int(std::lround(scale * POINT_MAX * std::cos(angle)));
      const int im = x[n].im + int(std::lround(scale * POINT_MAX * std::sin(angle)));
      x[n] = BandValue{std::max(POINT_MIN, std::min(POINT_MAX, re)),
                       std::max(POINT_MIN, std::min(POINT_MAX, im))};
    }
  }

  std::mt19937 rng_;
};

// -----------------------------------------------------------------------------
// FFT scoreboard
// -----------------------------------------------------------------------------

struct Block {
  std::vector<BandValue> input;
  std::vector<BandValue> spectrum;  // natural order, from band_fft()
  int tag = 0;
  Kind kind = KIND_RANDOM;
  int checked = 0;
};

struct Counts {
  long cycles = 0;
  long pushes = 0;
  long dropped = 0;
  long held = 0;
  long resets = 0;
  long outputs = 0;
  long blocks = 0;
  long cut = 0;
  std::array<long, KIND_COUNT> kinds{};
  long join_checks = 0;
  long join_saturated = 0;
  long taper_checks = 0;
  long errors = 0;
};

class Bench {
 public:
  Bench(Vkcf_band_fft_tb &dut, Stimulus &stim) : dut_(dut), stim_(stim) {}

  Counts &counts() { return counts_; }

  void error(const std::string &text) {
    if (counts_.errors < MAX_ERRORS) std::printf("cycle %ld: %s\n", counts_.cycles, text.c_str());
    counts_.errors++;
  }

  // One clock. Inputs are set before, outputs are compared just before the edge.
  void cycle(bool reset, bool push) {
    dut_.rst_n = !reset;
    dut_.push = push;
    drive_join();
    dut_.clk = 0;
    dut_.eval();

    check_fft(reset, push);
    check_join();

    dut_.clk = 1;
    dut_.eval();
    counts_.cycles++;

    if (reset) {
      clear_stream();
    } else if (push) {
      take_push();
    }
  }

  // --------------------------------------------------------------------------
  // Input stream
  // --------------------------------------------------------------------------

  // Pushes that come before the first block after reset carry no in_first
  void lead_in(int count) { lead_ = count; }

  void set_input(bool push) {
    if (!push) {
      // Garbage between pushes must not matter
      dut_.in_re = to_bits(stim_.component());
      dut_.in_im = to_bits(stim_.component());
      dut_.in_first = stim_.chance(0.5);
      dut_.in_tag = stim_.uniform(0, TAG_MASK);
      return;
    }
    if (lead_ > 0) {
      dut_.in_re = to_bits(stim_.component());
      dut_.in_im = to_bits(stim_.component());
      dut_.in_first = 0;
      dut_.in_tag = stim_.uniform(0, TAG_MASK);
      return;
    }
    const int position = int(advances_ % POINTS);
    if (position == 0) start_block();
    const Block &block = blocks_.back();
    dut_.in_re = to_bits(block.input[position].re);
    dut_.in_im = to_bits(block.input[position].im);
    dut_.in_first = position == 0;
    dut_.in_tag = block.tag;
  }

  void finish() {
    for (const Block &block : blocks_) {
      if (block.checked != 0 && block.checked != POINTS) counts_.cut++;
    }
  }

 private:
  void start_block() {
    Block block;
    block.kind = stim_.kind();
    block.input = stim_.block(block.kind);
    block.spectrum = kcf::band_fft(block.input);
    block.tag = stim_.uniform(0, TAG_MASK);
    blocks_.push_back(block);
  }

  void take_push() {
    counts_.pushes++;
    if (lead_ > 0) {
      lead_--;
      counts_.dropped++;
      return;
    }
    advances_++;
  }

  void clear_stream() {
    finish();
    blocks_.clear();
    advances_ = 0;
    have_last_ = false;
  }

  // --------------------------------------------------------------------------
  // FFT outputs
  // --------------------------------------------------------------------------

  void check_fft(bool reset, bool push) {
    const bool valid = dut_.out_valid;
    const int re = from_bits(dut_.out_re);
    const int im = from_bits(dut_.out_im);
    const int bin = dut_.out_bin;
    const bool first = dut_.out_first;
    const int tag = dut_.out_tag;

    // Outputs move only on a push
    if (!reset && have_last_ && !last_push_) {
      if (valid != last_.valid || re != last_.re || im != last_.im || bin != last_.bin || first != last_.first ||
          tag != last_.tag) {
        error("outputs changed without a push");
      }
    }
    if (!push && !reset) counts_.held++;
    last_ = Observed{valid, re, im, bin, first, tag};
    have_last_ = !reset;
    last_push_ = push;

    if (reset) {
      if (valid) error("out_valid during reset");
      return;
    }
    if (!push) return;

    // Output on this push: output index n - FFT_LATENCY of the stream
    const long n = advances_;
    const bool advance = lead_ == 0;
    const bool expect_valid = advance && n >= FFT_LATENCY;
    if (valid != expect_valid) {
      error("out_valid " + std::to_string(valid) + ", expected " + std::to_string(expect_valid) + " at push " +
            std::to_string(n));
      return;
    }
    if (!expect_valid) return;

    const long index = n - FFT_LATENCY;
    Block &block = blocks_[index / POINTS];
    const int position = int(index % POINTS);
    const int want_bin = digit_reverse(position);
    const BandValue want = block.spectrum[want_bin];
    counts_.outputs++;
    if (bin != want_bin || first != (position == 0) || tag != block.tag || re != want.re || im != want.im) {
      char text[256];
      std::snprintf(text, sizeof(text),
                    "block %ld (%s) output %d: bin %d first %d tag %d value (%d, %d), expected bin %d first %d "
                    "tag %d value (%d, %d)",
                    index / POINTS, KIND_NAMES[block.kind], position, bin, first, tag, re, im, want_bin,
                    position == 0, block.tag, want.re, want.im);
      error(text);
    }
    if (++block.checked == POINTS) {
      counts_.blocks++;
      counts_.kinds[block.kind]++;
    }
  }

  // --------------------------------------------------------------------------
  // Join rotator
  // --------------------------------------------------------------------------

  struct JoinInput {
    BandValue value;
    int bin;
  };

  void drive_join() {
    join_en_ = stim_.chance(0.7);
    JoinInput input;
    if (sweep_ < POINTS * 9) {
      // Every W_512^k on the corners of the input range and on zero
      static const BandValue corners[9] = {{POINT_MAX, POINT_MAX}, {POINT_MIN, POINT_MIN}, {POINT_MAX, POINT_MIN},
                                           {POINT_MIN, POINT_MAX}, {POINT_MAX, 0},         {0, POINT_MIN},
                                           {POINT_MIN, 0},         {0, POINT_MAX},         {0, 0}};
      input = JoinInput{corners[sweep_ % 9], sweep_ / 9};
    } else {
      input = JoinInput{BandValue{stim_.component(), stim_.component()}, stim_.uniform(0, POINTS - 1)};
      if (stim_.chance(0.1)) input.value = BandValue{stim_.uniform(-3, 3), stim_.uniform(-3, 3)};
    }
    dut_.join_en = join_en_;
    dut_.join_re = to_bits(input.value.re);
    dut_.join_im = to_bits(input.value.im);
    dut_.join_bin = input.bin;
    if (join_en_) {
      join_taken_.push_back(input);
      sweep_++;
    }
  }

  void check_join() {
    if (!join_en_) return;

    // The input taken ROTATE_LATENCY enables before this one is on the outputs
    if (join_taken_.size() <= size_t(ROTATE_LATENCY)) return;
    const JoinInput input = join_taken_.front();
    join_taken_.pop_front();
    const BandValue want = input.bin == 0 ? input.value : kcf::band_rotate(input.value, input.bin, JOIN_LENGTH);
    const int re = from_bits(dut_.join_out_re);
    const int im = from_bits(dut_.join_out_im);
    counts_.join_checks++;

    // Saturation counted from the exact rotation, apart from the recipe
    const double angle = -2.0 * M_PI * input.bin / JOIN_LENGTH;
    const double exact_re = input.value.re * std::cos(angle) - input.value.im * std::sin(angle);
    const double exact_im = input.value.re * std::sin(angle) + input.value.im * std::cos(angle);
    if (std::fabs(exact_re) > POINT_MAX + 1.0 || std::fabs(exact_im) > POINT_MAX + 1.0) counts_.join_saturated++;

    if (re != want.re || im != want.im) {
      char text[160];
      std::snprintf(text, sizeof(text), "join k %d of (%d, %d): (%d, %d), expected (%d, %d)", input.bin,
                    input.value.re, input.value.im, re, im, want.re, want.im);
      error(text);
    }
  }

  struct Observed {
    bool valid;
    int re;
    int im;
    int bin;
    bool first;
    int tag;
  };

  Vkcf_band_fft_tb &dut_;
  Stimulus &stim_;
  Counts counts_;
  std::vector<Block> blocks_;
  long advances_ = 0;
  int lead_ = 0;
  Observed last_{};
  bool have_last_ = false;
  bool last_push_ = false;
  bool join_en_ = false;
  std::deque<JoinInput> join_taken_;
  int sweep_ = 0;
};

// -----------------------------------------------------------------------------
// Taper tables
// -----------------------------------------------------------------------------

static void check_tapers(Vkcf_band_fft_tb &dut, Bench &bench) {
  const std::vector<uint32_t> &one = kcf::band_taper(1);
  const std::vector<uint32_t> &two = kcf::band_taper(2);
  for (int i = 0; i < 2 * POINTS; i++) {
    dut.taper_index = i;
    dut.eval();
    if (i < POINTS) {
      bench.counts().taper_checks++;
      if (dut.taper_1 != one[i]) bench.error("TAPER_1[" + std::to_string(i) + "] differs from band_taper(1)");
    }
    bench.counts().taper_checks++;
    if (dut.taper_2 != two[i]) bench.error("TAPER_2[" + std::to_string(i) + "] differs from band_taper(2)");
  }
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  const char *arg = Verilated::commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = uint32_t(std::strtoul(arg + 6, nullptr, 10));

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vkcf_band_fft_tb>(context.get());
  Stimulus stim(seed);
  Bench bench(*dut, stim);

  dut->clk = 0;
  dut->taper_index = 0;
  check_tapers(*dut, bench);

  // Each epoch starts with a reset, sometimes with pushes before its first
  // block, and ends in a reset at a random point of the stream. The last one
  // runs until every block it started has left.
  for (int epoch = 0; epoch < EPOCHS; epoch++) {
    const int reset_cycles = stim.uniform(1, 4);
    for (int i = 0; i < reset_cycles; i++) {
      const bool push = stim.chance(0.5);
      bench.set_input(push);
      bench.cycle(true, push);
    }
    bench.counts().resets++;
    bench.lead_in(epoch % 2 ? stim.uniform(1, 40) : 0);

    const bool last = epoch == EPOCHS - 1;
    const long blocks = stim.uniform(40, 90);
    const long pushes = last ? (blocks + 2) * POINTS + FFT_LATENCY : blocks * POINTS + stim.uniform(0, 2 * POINTS);
    long pushed = 0;
    double rate = 1.0;
    int pause = 0;

    // A push in the first cycle after reset
    bool push = stim.chance(0.5);
    while (pushed < pushes) {
      if (stim.chance(0.002)) {
        static const double rates[5] = {1.0, 1.0, 0.9, 0.5, 0.1};
        rate = rates[stim.uniform(0, 4)];
      }
      if (pause == 0 && stim.chance(0.0005)) pause = stim.uniform(20, 300);
      bench.set_input(push);
      bench.cycle(false, push);
      if (push) pushed++;
      if (pause > 0) pause--;
      push = pause == 0 && stim.chance(rate);
    }
    if (last) {
      for (int i = 0; i < 8; i++) {
        bench.set_input(false);
        bench.cycle(false, false);
      }
    }
  }
  bench.finish();
  dut->final();

  Counts &counts = bench.counts();
  std::printf("cycles %ld, pushes %ld, dropped before a block %ld, held cycles %ld, resets %ld\n", counts.cycles,
              counts.pushes, counts.dropped, counts.held, counts.resets);
  std::printf("blocks checked %ld, outputs checked %ld, blocks cut by reset %ld\n", counts.blocks, counts.outputs,
              counts.cut);
  std::printf("blocks by kind:");
  for (int kind = 0; kind < KIND_COUNT; kind++) std::printf(" %s %ld,", KIND_NAMES[kind], counts.kinds[kind]);
  std::printf("\n");
  std::printf("join rotations %ld, saturated %ld, taper entries %ld\n", counts.join_checks, counts.join_saturated,
              counts.taper_checks);

  // The run must have reached every corner it is meant to test
  bool covered = counts.cut > 0 && counts.dropped > 0 && counts.held > 0 && counts.join_saturated > 0 &&
                 counts.join_checks > POINTS * 9 && counts.taper_checks == 3 * POINTS;
  for (long count : counts.kinds) covered = covered && count > 0;
  if (!covered) std::printf("error: a corner of the test was not reached\n");

  if (counts.errors || !covered) {
    std::printf("FAIL: %ld mismatches\n", counts.errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
