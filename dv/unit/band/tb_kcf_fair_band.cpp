// =============================================================================
// tb_kcf_fair_band.cpp
// Band sums against the recipes of the reference model
// =============================================================================

#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_fair_band.h"
#include "kcf_model_numerics.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Build constants and timing
// -----------------------------------------------------------------------------

#ifdef KCF_BUILD_SMALL
constexpr int kLanes = 1;
constexpr int kCarriers = 4;
#else
constexpr int kLanes = 2;
constexpr int kCarriers = 8;
#endif

// K_B and C_B of the specification. band_diff shows a beat two cycles after
// its output push, so a done is due C_B - 2 cycles after the band_diff push.
constexpr int64_t kPushes = 304;
constexpr int64_t kCycles = 32;
constexpr int64_t kTapLag = 2;

constexpr int kBlock = 256;
constexpr double kPi = 3.14159265358979323846;
constexpr int kDiffBits = 17;
constexpr int kEdgeBits = 18;
constexpr int kSumBits = 52;
constexpr uint64_t kSumMask = (uint64_t(1) << kSumBits) - 1;

// band_diff, from the least significant field
constexpr int kDiffWin = 2 * kDiffBits * kLanes;
constexpr int kDiffStart = kDiffWin + 1;
constexpr int kDiffPush = kDiffStart + 1;

// One band, from the least significant field
constexpr int kBandBits = 2 * kEdgeBits + 1;

// sums, from the least significant field
constexpr int kSumsBand = kCarriers;
constexpr int kSumsTotal = kSumsBand + kSumBits * kCarriers;
constexpr int kSumsWin = kSumsTotal + kSumBits;
constexpr int kSumsDone = kSumsWin + 1;

// -----------------------------------------------------------------------------
// Packed port access
// -----------------------------------------------------------------------------

template <class T>
void put(T& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const T bit = T(1) << (lsb + b);
    port = ((value >> b) & 1) ? (port | bit) : (port & ~bit);
  }
}

template <std::size_t N>
void put(VlWide<N>& port, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    const uint32_t bit = 1u << (pos % 32);
    port[pos / 32] = ((value >> b) & 1) ? (port[pos / 32] | bit) : (port[pos / 32] & ~bit);
  }
}

template <class T>
uint64_t get(const T& port, int lsb, int width) {
  return (uint64_t(port) >> lsb) & ((width == 64) ? ~uint64_t(0) : ((uint64_t(1) << width) - 1));
}

template <std::size_t N>
uint64_t get(const VlWide<N>& port, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    const int pos = lsb + b;
    value |= uint64_t((port[pos / 32] >> (pos % 32)) & 1) << b;
  }
  return value;
}

// -----------------------------------------------------------------------------
// Reference windows and expected done pulses
// -----------------------------------------------------------------------------

using Diff = std::array<std::array<int32_t, 2>, kLanes>;

struct Window {
  int parity = 0;
  std::vector<kcf::BandEdges> edges;
  kcf::BandSums sums;
  bool has_block = false;
};

struct Expect {
  int window;
  int64_t range;        // h of the window's last block range
  int64_t target_beat;  // 256 h + 255 + K_B
  int order;            // windows that ended in the range before this one
  int64_t due = -1;     // cycle of the done pulse, known once the target is pushed
};

struct Published {
  bool win = false;
  uint64_t total = 0;
  std::vector<uint64_t> band = std::vector<uint64_t>(kCarriers, 0);
  std::vector<bool> empty = std::vector<bool>(kCarriers, false);

  bool operator==(const Published& other) const {
    return win == other.win && total == other.total && band == other.band &&
           empty == other.empty;
  }
};

enum class Amplitude { Zero, Small, Full, Saturating, Tone };

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------

struct Bench {
  Vkcf_fair_band top;
  std::mt19937_64 rng;
  int64_t cycle = 0;
  int failures = 0;

  // Stream since the last reset
  int64_t beat = 0;
  int parity = 0;
  int current = -1;  // window of the latest beat, -1 before the first start
  std::vector<kcf::BandFold> folds;
  std::vector<int> block_window;
  std::vector<Window> windows;
  std::deque<Expect> expects;
  std::vector<int64_t> range_ends;  // range of each window end, in order

  // Bands driven now
  std::vector<kcf::BandEdges> bands;

  // Stimulus
  Amplitude amplitude = Amplitude::Small;
  double tone_step = 0.0;
  double tone_level = 0.0;

  // Coverage
  int64_t dones = 0;
  int64_t blockless = 0;
  int64_t stacked = 0;
  int64_t empty_seen = 0;
  int64_t saturated = 0;
  int64_t resets_in_drain = 0;
  int64_t blocks = 0;

  Published last;

  explicit Bench(uint64_t seed) : rng(seed) {
    for (int lane = 0; lane < kLanes; lane++) folds.emplace_back(kLanes, lane);
    bands.assign(kCarriers, kcf::BandEdges{false, 0, 0});
    // Reset starts high, so that the first reset is an edge
    top.rst_n = 1;
    top.clk = 0;
    top.eval();
  }

  int64_t uniform(int64_t low, int64_t high) {
    return std::uniform_int_distribution<int64_t>(low, high)(rng);
  }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void fail(const std::string& what) {
    if (failures < 20) {
      std::printf("cycle %lld beat %lld: %s\n", (long long)cycle, (long long)beat, what.c_str());
    }
    failures++;
  }

  // ---------------------------------------------------------------------------
  // Bands
  // ---------------------------------------------------------------------------

  void drive_bands() {
    for (int k = 0; k < kCarriers; k++) {
      const int lsb = k * kBandBits;
      put(top.bands, lsb, kEdgeBits, uint64_t(bands[k].high) & ((1u << kEdgeBits) - 1));
      put(top.bands, lsb + kEdgeBits, kEdgeBits, uint64_t(bands[k].low) & ((1u << kEdgeBits) - 1));
      put(top.bands, lsb + 2 * kEdgeBits, 1, bands[k].enable);
    }
  }

  kcf::BandEdges edges_of(bool enable, int64_t centre, int64_t width) {
    const int32_t offset = static_cast<int32_t>(uint32_t(centre << 16) | uint32_t(uniform(0, 65535)));
    return kcf::band_edges(enable, offset, static_cast<uint16_t>(width));
  }

  // A band set of one of several kinds, always through band_edges() except
  // for the raw kind, which tries edges that no register setting gives
  void new_bands() {
    const int spacing = 65536 / (kBlock * kLanes);
    const int kind = static_cast<int>(uniform(0, 6));
    int64_t edge = uniform(-32768, 16384);
    for (int k = 0; k < kCarriers; k++) {
      const bool enable = chance(0.85);
      switch (kind) {
        case 0: {  // typical carriers anywhere
          bands[k] = edges_of(enable, uniform(-32768, 32767), uniform(1300, 6700));
          break;
        }
        case 1: {  // touching bands, edges on bin centres now and then
          const int64_t width = chance(0.5) ? spacing * uniform(2, 30) : uniform(1, 4000);
          const int64_t centre = edge + (width >> 1);
          bands[k] = edges_of(enable, std::clamp<int64_t>(centre, -32768, 32767), width);
          edge = bands[k].high;
          break;
        }
        case 2: {  // at and beyond both ends of the band
          const int64_t width = uniform(0, 12000);
          const int64_t centre = chance(0.5) ? uniform(30000, 32767) : uniform(-32768, -30000);
          bands[k] = edges_of(enable, centre, width);
          break;
        }
        case 3: {  // narrow bands between bin centres, often empty
          const int64_t centre = spacing * uniform(-kBlock * kLanes / 2, kBlock * kLanes / 2 - 1) +
                                 uniform(0, spacing - 1);
          bands[k] = edges_of(enable, std::clamp<int64_t>(centre, -32768, 32767),
                              uniform(0, spacing + 1));
          break;
        }
        case 4: {  // wide and overlapping
          bands[k] = edges_of(enable, uniform(-32768, 32767), uniform(0, 65535));
          break;
        }
        case 5: {  // raw edges
          bands[k] = kcf::BandEdges{enable, static_cast<int32_t>(uniform(-131072, 131071)),
                                    static_cast<int32_t>(uniform(-131072, 131071))};
          break;
        }
        default: {  // few carriers, the rest disabled
          bands[k] = edges_of(enable && k < 2, uniform(-32768, 32767), uniform(1300, 6700));
          break;
        }
      }
    }
    drive_bands();
  }

  // ---------------------------------------------------------------------------
  // Differences
  // ---------------------------------------------------------------------------

  void new_amplitude() {
    amplitude = static_cast<Amplitude>(uniform(0, 4));
    if (chance(0.1)) amplitude = Amplitude::Zero;
    tone_step = std::uniform_real_distribution<double>(-0.5, 0.5)(rng);
    tone_level = std::uniform_real_distribution<double>(1000.0, 70000.0)(rng);
  }

  int32_t component(int64_t sample, int part) {
    switch (amplitude) {
      case Amplitude::Zero:
        return 0;
      case Amplitude::Small:
        return static_cast<int32_t>(uniform(-2000, 2000));
      case Amplitude::Full:
        return static_cast<int32_t>(uniform(-65536, 65535));
      case Amplitude::Saturating: {
        // Alternating and constant full-scale runs drive every stage into its limits
        const bool odd = (sample & 1) != 0;
        const int pattern = static_cast<int>((sample >> 9) & 3);
        const int32_t high = 65535;
        const int32_t low = pattern == 3 ? -65536 : -65535;
        if (pattern == 0) return part == 0 ? high : low;
        if (pattern == 1) return odd ? low : high;
        return chance(0.5) ? high : low;
      }
      case Amplitude::Tone: {
        const double phase = 2.0 * kPi * tone_step * static_cast<double>(sample);
        const double value = tone_level * (part == 0 ? std::cos(phase) : std::sin(phase));
        return static_cast<int32_t>(std::clamp(std::lround(value), -65536L, 65535L));
      }
    }
    return 0;
  }

  Diff new_diff() {
    Diff d{};
    for (int lane = 0; lane < kLanes; lane++) {
      for (int part = 0; part < 2; part++) d[lane][part] = component(beat * kLanes + lane, part);
    }
    return d;
  }

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------

  Published expected(const Expect& e) const {
    Published p;
    const Window& w = windows[e.window];
    p.win = w.parity != 0;
    if (!w.has_block) return p;
    p.total = w.sums.total & kSumMask;
    for (int k = 0; k < kCarriers; k++) {
      p.band[k] = w.sums.band[k] & kSumMask;
      p.empty[k] = w.edges[k].enable && kcf::band_empty(w.edges[k], kLanes);
    }
    return p;
  }

  // The beat of this push, with its start, in the order of the recipes
  void model_push(bool start, int win, const Diff& d) {
    if (start) {
      if (current >= 0) {
        const int64_t range = (beat - 1) >= 0 ? (beat - 1) / kBlock : -1;
        int order = 0;
        for (auto it = range_ends.rbegin(); it != range_ends.rend() && *it == range; ++it) order++;
        range_ends.push_back(range);
        expects.push_back(Expect{current, range, kBlock * range + kBlock - 1 + kPushes, order});
        if (!windows[current].has_block) blockless++;
        if (order > 0) stacked++;
      }
      Window w;
      w.parity = win;
      w.edges = bands;
      w.sums.band.assign(kCarriers, 0);
      windows.push_back(w);
      current = static_cast<int>(windows.size()) - 1;
    }
    if (beat % kBlock == 0) block_window.push_back(current);

    std::vector<kcf::BandValue> block[kLanes];
    bool complete = false;
    for (int lane = 0; lane < kLanes; lane++) {
      complete = folds[lane].push(d[lane][0], d[lane][1], block[lane]);
    }
    if (complete) {
      const int owner = block_window[beat / kBlock];
      if (owner >= 0) {
        for (int lane = 0; lane < kLanes; lane++) {
          for (const kcf::BandValue& v : block[lane]) {
            if (v.re == 131071 || v.re == -131072 || v.im == 131071 || v.im == -131072) {
              saturated++;
            }
          }
        }
        std::vector<kcf::BandValue> spectrum =
            kLanes == 2 ? kcf::band_join(kcf::band_fft(block[0]), kcf::band_fft(block[1]))
                        : kcf::band_fft(block[0]);
        kcf::add_block_power(spectrum, windows[owner].edges, kLanes, windows[owner].sums);
        windows[owner].has_block = true;
        blocks++;
      }
    }

    for (Expect& e : expects) {
      if (e.due < 0 && e.target_beat == beat) e.due = cycle + kCycles - kTapLag + e.order;
    }
    beat++;
  }

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  Published read_sums() {
    Published p;
    p.win = get(top.sums, kSumsWin, 1) != 0;
    p.total = get(top.sums, kSumsTotal, kSumBits);
    for (int k = 0; k < kCarriers; k++) {
      p.band[k] = get(top.sums, kSumsBand + k * kSumBits, kSumBits);
      p.empty[k] = get(top.sums, k, 1) != 0;
    }
    return p;
  }

  void check_outputs() {
    const bool done = get(top.sums, kSumsDone, 1) != 0;
    const Published now = read_sums();
    if (!expects.empty() && expects.front().due >= 0 && expects.front().due < cycle) {
      fail("done of window " + std::to_string(expects.front().window) + " missed, due at " +
           std::to_string(expects.front().due));
      expects.pop_front();
    }
    if (!done) {
      if (!(now == last)) fail("sums changed without done");
      return;
    }
    dones++;
    if (expects.empty() || expects.front().due != cycle) {
      fail("unexpected done" + (expects.empty() ? std::string()
                                                : ", next due at " +
                                                      std::to_string(expects.front().due)));
      if (!expects.empty() && expects.front().due >= 0 && expects.front().due < cycle + 64) {
        expects.pop_front();
      }
      last = now;
      return;
    }
    const Expect e = expects.front();
    expects.pop_front();
    const Published want = expected(e);
    for (int k = 0; k < kCarriers; k++) empty_seen += want.empty[k];
    if (now.win != want.win) fail("win of window " + std::to_string(e.window));
    if (now.total != want.total) {
      fail("total of window " + std::to_string(e.window) + ": " + std::to_string(now.total) +
           " for " + std::to_string(want.total));
    }
    for (int k = 0; k < kCarriers; k++) {
      if (now.band[k] != want.band[k]) {
        fail("band " + std::to_string(k) + " of window " + std::to_string(e.window) + ": " +
             std::to_string(now.band[k]) + " for " + std::to_string(want.band[k]));
      }
      if (now.empty[k] != want.empty[k]) {
        fail("empty " + std::to_string(k) + " of window " + std::to_string(e.window));
      }
    }
    last = now;
  }

  void clock() {
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
    cycle++;
  }

  // One cycle. A start needs a push, and every start toggles the parity.
  void step(bool push, bool start) {
    Diff d{};
    int win = parity;
    if (push) {
      d = new_diff();
      if (start) {
        win = (current >= 0) ? 1 - parity : static_cast<int>(uniform(0, 1));
        parity = win;
      }
    }
    put(top.band_diff, kDiffPush, 1, push);
    put(top.band_diff, kDiffStart, 1, push && start);
    put(top.band_diff, kDiffWin, 1, win);
    for (int lane = 0; lane < kLanes; lane++) {
      for (int part = 0; part < 2; part++) {
        const uint64_t value = uint64_t(uint32_t(d[lane][part])) & ((1u << kDiffBits) - 1);
        put(top.band_diff, (lane * 2 + part) * kDiffBits, kDiffBits, value);
      }
    }
    top.eval();
    check_outputs();
    if (push) model_push(start, win, d);
    clock();
  }

  // Reset drops every window and every done not yet given
  void reset(int cycles) {
    if (!expects.empty()) resets_in_drain++;
    top.rst_n = 0;
    put(top.band_diff, kDiffPush, 1, 0);
    put(top.band_diff, kDiffStart, 1, 0);
    top.eval();
    for (int i = 0; i < cycles; i++) {
      if (get(top.sums, kSumsDone, 1) != 0 || !(read_sums() == Published())) {
        fail("sums not cleared in reset");
      }
      clock();
    }
    top.rst_n = 1;
    top.eval();
    beat = 0;
    current = -1;
    for (kcf::BandFold& fold : folds) fold.clear();
    block_window.clear();
    windows.clear();
    expects.clear();
    range_ends.clear();
    last = Published();
  }

  // ---------------------------------------------------------------------------
  // Programs
  // ---------------------------------------------------------------------------

  // Pushes until the given beat, which starts a window when start is set
  void run_to(int64_t until, bool start, double rate) {
    while (beat <= until) {
      const bool push = chance(rate);
      step(push, push && start && beat == until);
      if (push && chance(0.001)) rate = std::uniform_real_distribution<double>(0.2, 1.0)(rng);
      if (chance(0.0002)) new_amplitude();
      if (chance(0.0001)) new_bands();
    }
  }

  double new_rate() {
    return chance(0.3) ? 1.0 : std::uniform_real_distribution<double>(0.15, 1.0)(rng);
  }

  // Windows of 8192 beats or more, with a reset in some of them
  void long_windows(int count) {
    for (int i = 0; i < count; i++) {
      new_amplitude();
      if (chance(0.7)) new_bands();
      const int64_t start = beat + (current < 0 ? uniform(0, 700) : uniform(8192, 11000));
      run_to(start, true, new_rate());
    }
  }

  // Short windows, several ending in one block range, and windows of no block
  void short_windows(int count) {
    for (int i = 0; i < count; i++) {
      if (chance(0.3)) new_bands();
      if (chance(0.3)) new_amplitude();
      int64_t until = beat;
      switch (static_cast<int>(uniform(0, 4))) {
        case 0:
          until += uniform(0, 40);
          break;
        case 1:
          until += uniform(250, 262);
          break;
        case 2:
          until += uniform(505, 520);
          break;
        case 3:
          until += kBlock - beat % kBlock + uniform(-1, 1);  // about a block start
          break;
        default:
          until += uniform(0, 3000);
          break;
      }
      run_to(std::max(until, beat), true, new_rate());
    }
  }

  // Pushes until every done has been given
  void drain() {
    const double rate = new_rate();
    int64_t guard = 0;
    while (!expects.empty() && guard < 200000) {
      const bool push = chance(rate);
      step(push, false);
      guard++;
    }
    for (int i = 0; i < 64; i++) step(false, false);
    if (!expects.empty()) fail("done pulses still due at the end");
  }

  // Reset with a window's sums in flight, at a random point of a block
  void reset_in_drain() {
    const int64_t start = beat + uniform(8192, 9000);
    run_to(start, true, new_rate());
    run_to(beat + uniform(0, 560), false, new_rate());
    reset(static_cast<int>(uniform(1, 5)));
  }

  // The last write before the reset is at position 0, and the first push
  // after it reads position 0 again. A write left pending across the reset
  // would meet that read.
  void reset_after_block_start() {
    run_to((beat / kBlock + 2) * kBlock, false, new_rate());
    for (int i = 0; i < 3; i++) step(false, false);
    reset(static_cast<int>(uniform(1, 4)));
    step(true, true);
  }
};

}  // namespace

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int windows = 24;
  // Each match is copied at once, because the next call reuses its buffer
  const std::string seed_arg = Verilated::commandArgsPlusMatch("seed=");
  const std::string windows_arg = Verilated::commandArgsPlusMatch("windows=");
  if (!seed_arg.empty()) seed = std::strtoull(seed_arg.c_str() + 6, nullptr, 10);
  if (!windows_arg.empty()) windows = std::atoi(windows_arg.c_str() + 9);

  Bench bench(seed);
  bench.new_bands();
  bench.reset(3);

  // Directed start on beat 0, then short windows and a flush
  bench.step(true, true);
  bench.short_windows(60);
  bench.long_windows(2);
  bench.drain();

  // Long windows with resets in the middle of windows, blocks and drains
  bench.reset(2);
  bench.long_windows(windows / 2);
  bench.reset_in_drain();
  bench.long_windows(windows / 2);
  bench.reset_in_drain();
  bench.short_windows(30);
  bench.long_windows(3);
  bench.drain();

  // Push in the first cycle after a reset
  bench.reset_after_block_start();
  bench.short_windows(10);
  bench.long_windows(1);
  bench.drain();

  std::printf("seed %llu: %lld cycles, %lld dones, %lld blocks, %lld without a block, "
              "%lld stacked in a range, %lld empty bands, %lld saturated values, "
              "%lld resets in a drain\n",
              (unsigned long long)seed, (long long)bench.cycle, (long long)bench.dones,
              (long long)bench.blocks, (long long)bench.blockless, (long long)bench.stacked,
              (long long)bench.empty_seen, (long long)bench.saturated,
              (long long)bench.resets_in_drain);
  const bool covered = bench.blockless > 0 && bench.stacked > 0 && bench.empty_seen > 0 &&
                       bench.saturated > 0 && bench.resets_in_drain > 0;
  const bool ok = covered && bench.failures == 0;
  std::printf("%s fair_band, seed %llu, %d mismatches%s\n", ok ? "PASS" : "FAIL",
              (unsigned long long)seed, bench.failures, covered ? "" : ", scenario not covered");
  bench.top.final();
  return ok ? 0 : 1;
}
