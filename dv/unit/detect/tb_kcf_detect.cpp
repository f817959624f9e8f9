// =============================================================================
// tb_kcf_detect.cpp
// Peak detection test against an independent model
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_detect.h"
#include "detect_model.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Build constants
// -----------------------------------------------------------------------------

#ifdef KCF_BUILD_SMALL
static const int LANES = 1;
#else
static const int LANES = 2;
#endif

static const int POSITIONS = 2 * LANES;
static const int GUARD_MIN = 4;
static const int GUARD_MAX = 64;
static const int LATENCY = 24 + GUARD_MAX / POSITIONS + 1;

static const int DET_W = 18;
static const int PEAK_W = 5 + 6 * DET_W;
static const int CTX_W = 26;

static const double PI = 3.14159265358979323846;

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------

static uint64_t field(const uint32_t* words, int lo, int width) {
  uint64_t v = 0;
  for (int b = 0; b < width; b++) {
    const int bit = lo + b;
    v |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return v;
}

static int sext(uint64_t v, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int(int64_t((v ^ sign)) - int64_t(sign));
}

struct DutPeak {
  bool valid = false;
  int win = 0;
  int pos = 0;
  bool guarded = false;
  Sample d[3];
};

static DutPeak read_peak(const uint32_t* words, int slot) {
  const int base = slot * PEAK_W;
  DutPeak p;
  p.valid = field(words, base + PEAK_W - 1, 1) != 0;
  p.win = int(field(words, base + PEAK_W - 2, 1));
  p.pos = int(field(words, base + PEAK_W - 4, 2));
  p.guarded = field(words, base + PEAK_W - 5, 1) != 0;
  for (int s = 0; s < 3; s++) {
    const int lo = base + (2 - s) * 2 * DET_W;
    p.d[s].q = sext(field(words, lo, DET_W), DET_W);
    p.d[s].i = sext(field(words, lo + DET_W, DET_W), DET_W);
  }
  return p;
}

// enable, threshold, guard, bank, bank valid
static uint64_t pack_ctx(const WindowCtx& c, int extra) {
  uint64_t v = 0;
  v |= uint64_t(extra & 1) << 25;
  v |= uint64_t(c.threshold & 0xffff) << 9;
  v |= uint64_t(c.guard & 0x7f) << 2;
  v |= uint64_t((extra >> 1) & 3);
  return v;
}

static uint64_t pack_sample(const Sample& s) {
  return (uint64_t(uint16_t(s.q)) << 16) | uint64_t(uint16_t(s.i));
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

struct Window {
  int64_t first_beat = 0;
  WindowCtx ctx;
};

struct Segment {
  std::vector<Sample> samples;  // LANES per beat
  std::vector<Window> windows;
  int first_parity = 0;
  double en_rate = 0.7;
  int64_t stop_beat = -1;  // reset arrives once this many beats are in
};

static int quantize(double v) {
  const double scaled = std::floor(v * 32768.0 + 0.5);
  return int(std::max(-32768.0, std::min(32767.0, scaled)));
}

static Sample to_sample(double i, double q) { return Sample{quantize(i), quantize(q)}; }

class Signal {
 public:
  explicit Signal(size_t n) : i_(n, 0.0), q_(n, 0.0) {}

  size_t size() const { return i_.size(); }

  void noise(std::mt19937_64& rng, double rms) {
    std::normal_distribution<double> g(0.0, rms / std::sqrt(2.0));
    for (size_t n = 0; n < size(); n++) {
      i_[n] += g(rng);
      q_[n] += g(rng);
    }
  }

  void tone(double freq, double amp, double phase) {
    for (size_t n = 0; n < size(); n++) {
      i_[n] += amp * std::cos(2 * PI * freq * double(n) + phase);
      q_[n] += amp * std::sin(2 * PI * freq * double(n) + phase);
    }
  }

  // Windowed sinc of bandwidth 0.85 Fs centred on sample time t0
  void pulse(double t0, double amp, double phase) {
    const int reach = 12;
    const long first = long(std::floor(t0)) - reach;
    for (long n = first; n <= first + 2 * reach + 1; n++) {
      if (n < 0 || n >= long(size())) continue;
      const double t = double(n) - t0;
      if (std::fabs(t) >= reach) continue;
      const double arg = 0.85 * PI * t;
      const double sinc = (std::fabs(arg) < 1e-12) ? 1.0 : std::sin(arg) / arg;
      const double hann = 0.5 + 0.5 * std::cos(PI * t / reach);
      i_[size_t(n)] += amp * sinc * hann * std::cos(phase);
      q_[size_t(n)] += amp * sinc * hann * std::sin(phase);
    }
  }

  void set(size_t n, double i, double q) {
    i_[n] = i;
    q_[n] = q;
  }

  std::vector<Sample> quantized() const {
    std::vector<Sample> out(size());
    for (size_t n = 0; n < size(); n++) out[n] = to_sample(i_[n], q_[n]);
    return out;
  }

 private:
  std::vector<double> i_;
  std::vector<double> q_;
};

static int threshold_of(double t) { return std::max(0, std::min(65535, int(t * 65536.0))); }

// Windows of random length from the first beat, with contexts from a callback
static std::vector<Window> make_windows(std::mt19937_64& rng, int64_t beats, int min_len,
                                        int max_len,
                                        const std::function<WindowCtx(size_t)>& ctx_of) {
  std::vector<Window> windows;
  std::uniform_int_distribution<int> len(min_len, max_len);
  for (int64_t b = 0; b < beats; b += len(rng)) {
    Window w;
    w.first_beat = b;
    w.ctx = ctx_of(windows.size());
    windows.push_back(w);
  }
  return windows;
}

// -----------------------------------------------------------------------------
// Cover counts
// -----------------------------------------------------------------------------

struct Cover {
  int64_t peaks = 0;
  int64_t by_position[4] = {0, 0, 0, 0};
  int64_t parabola_only = 0;
  int64_t parabola_miss = 0;
  int64_t lane_edge_block = 0;
  int64_t beat_edge_block = 0;
  int64_t lane_edge_pair = 0;
  int64_t beat_edge_pair = 0;
  int64_t ties = 0;
  int64_t cross_window = 0;
  int64_t guarded = 0;
  int64_t guard4 = 0;
  int64_t guard64 = 0;
  int64_t full_scale = 0;
  int64_t beats = 0;
  int64_t resets = 0;
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------

class Bench {
 public:
  explicit Bench(VerilatedContext* context) : dut_(new Vkcf_detect(context)), model_(LANES) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->en = 0;
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  std::mt19937_64 rng;
  Cover cover;
  int errors = 0;
  std::function<void(const DutPeak&, int64_t)> on_peak;

  // Runs one segment from a reset, checking every output of it
  void run(const Segment& seg) {
    model_.clear();
    last_peak_ = -1000;
    last_guard_ = 0;
    for (const Window& w : seg.windows) model_.windows.push_back(w.ctx);
    model_.first_parity = seg.first_parity;

    const int64_t total = int64_t(seg.samples.size()) / LANES;
    const int64_t stop = (seg.stop_beat >= 0) ? seg.stop_beat : total;
    std::vector<int> beat_window(static_cast<size_t>(total), 0);
    for (size_t w = 0; w < seg.windows.size(); w++) {
      const int64_t end = (w + 1 < seg.windows.size()) ? seg.windows[w + 1].first_beat : total;
      for (int64_t b = seg.windows[w].first_beat; b < end; b++) beat_window[size_t(b)] = int(w);
    }
    for (int64_t b = 0; b < total; b++) {
      model_.add_beat(&seg.samples[size_t(b * LANES)], beat_window[size_t(b)]);
    }

    // Reset for a few cycles with garbage on every input
    std::uniform_int_distribution<int> cycles(1, 3);
    dut_->rst_n = 0;
    for (int c = cycles(rng); c > 0; c--) {
      scramble_inputs();
      tick();
    }
    dut_->rst_n = 1;
    cover.resets++;

    std::bernoulli_distribution take(seg.en_rate);
    int64_t entered = 0;
    while (entered < stop) {
      const bool en = take(rng);
      drive_ctx(seg, beat_window, entered);
      if (en) {
        const int64_t b = entered;
        uint64_t word = 0;
        for (int l = 0; l < LANES; l++) {
          word |= pack_sample(seg.samples[size_t(b * LANES + l)]) << (32 * l);
        }
        dut_->in_iq = word;
        dut_->in_win = uint8_t((beat_window[size_t(b)] + seg.first_parity) & 1);
        dut_->en = 1;
        dut_->eval();
        check(entered - LATENCY);
        entered++;
      } else {
        dut_->in_iq = rng();
        dut_->in_win = uint8_t(rng() & 1);
        dut_->en = 0;
      }
      tick();
    }
    cover.beats += std::max<int64_t>(0, stop - LATENCY);
  }

  DetectModel& model() { return model_; }

 private:
  void scramble_inputs() {
    dut_->in_iq = rng();
    dut_->in_win = uint8_t(rng() & 1);
    dut_->en = uint8_t(rng() & 1);
    dut_->ctx = rng() & ((uint64_t(1) << (2 * CTX_W)) - 1);
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  // A parity shows its window's context from the window's first beat until
  // its last beat has left, and garbage otherwise
  void drive_ctx(const Segment& seg, const std::vector<int>& beat_window, int64_t entered) {
    uint64_t ctx = 0;
    for (int parity = 0; parity < 2; parity++) {
      int current = -1;
      for (size_t w = 0; w < seg.windows.size(); w++) {
        if (((int(w) + seg.first_parity) & 1) != parity) continue;
        if (seg.windows[w].first_beat <= entered) current = int(w);
      }
      bool inside = false;
      if (current >= 0) {
        const int64_t last = (size_t(current) + 1 < seg.windows.size())
                                 ? seg.windows[size_t(current) + 1].first_beat - 1
                                 : int64_t(beat_window.size()) - 1;
        inside = entered <= last + LATENCY;
      }
      WindowCtx c;
      int extra = int(rng() & 7);
      if (inside) {
        c = seg.windows[size_t(current)].ctx;
      } else {
        c.threshold = int(rng() & 0xffff);
        c.guard = int(rng() & 0x7f);
      }
      ctx |= pack_ctx(c, extra) << (CTX_W * parity);
    }
    dut_->ctx = ctx;
  }

  void check(int64_t beat) {
    const uint32_t* words = dut_->peak.data();
    DutPeak got[LANES];
    for (int k = 0; k < LANES; k++) got[k] = read_peak(words, k);

    if (beat < 0) {
      for (int k = 0; k < LANES; k++) {
        if (got[k].valid) report(beat, "peak reported before the first beat reached the output");
      }
      if (dut_->peak_win != 0) report(beat, "peak_win not zero before the first beat");
      return;
    }

    const std::vector<ModelPeak> want = model_.beat_peaks(beat);
    const int parity = (model_.window_of_beat(beat) + model_.first_parity) & 1;
    if (int(dut_->peak_win) != parity) report(beat, "peak_win differs");
    if (int(want.size()) > LANES) report(beat, "model found more peaks than slots");

    for (int k = 0; k < LANES; k++) {
      if (k >= int(want.size())) {
        if (got[k].valid) report(beat, "unexpected peak in slot " + std::to_string(k));
        continue;
      }
      const ModelPeak& w = want[size_t(k)];
      bool same = got[k].valid && got[k].pos == w.pos && got[k].win == w.win &&
                  got[k].guarded == w.guarded;
      for (int s = 0; s < 3; s++) same = same && got[k].d[s].i == w.d[s].i && got[k].d[s].q == w.d[s].q;
      if (!same) {
        char text[256];
        snprintf(text, sizeof(text),
                 "slot %d: got valid %d pos %d win %d guarded %d center (%d, %d), want pos %d "
                 "win %d guarded %d center (%d, %d)",
                 k, int(got[k].valid), got[k].pos, got[k].win, int(got[k].guarded),
                 got[k].d[1].i, got[k].d[1].q, w.pos, w.win, int(w.guarded), w.d[1].i,
                 w.d[1].q);
        report(beat, text);
      }
    }
    observe(beat);
    if (on_peak) {
      for (int k = 0; k < LANES; k++) {
        if (got[k].valid) on_peak(got[k], POSITIONS * beat + got[k].pos);
      }
    }
  }

  // Cover counts from the model's verdicts on every position of the beat
  void observe(int64_t beat) {
    for (int p = 0; p < POSITIONS; p++) {
      const int64_t m = POSITIONS * beat + p;
      const Verdict v = model_.judge(m);
      const WindowCtx& ctx = model_.windows.at(size_t(model_.window_of_beat(beat)));
      if (v.qualified()) {
        cover.peaks++;
        cover.by_position[p]++;
        if (!v.above) cover.parabola_only++;
        if (v.tie) cover.ties++;
        if (v.guarded) cover.guarded++;
        if (ctx.guard == GUARD_MIN) cover.guard4++;
        if (ctx.guard == GUARD_MAX) cover.guard64++;
        const int64_t last_beat = (m + ctx.guard) / POSITIONS;
        if (last_beat < model_.beats() &&
            model_.window_of_beat(last_beat) != model_.window_of_beat(beat)) {
          cover.cross_window++;
        }
        const Sample c = model_.det(m);
        if (std::abs(c.i) >= 32767 && std::abs(c.q) >= 32767) cover.full_scale++;

        // A lower peak inside the guard of a higher one still qualifies
        if (m - last_peak_ <= last_guard_) {
          if (last_peak_ / POSITIONS != beat) cover.beat_edge_pair++;
          if ((last_peak_ % POSITIONS) / 2 != p / 2) cover.lane_edge_pair++;
        }
        last_peak_ = m;
        last_guard_ = ctx.guard;
      } else if (v.rise && v.guard && !v.level) {
        cover.parabola_miss++;
      }
      if (v.level && v.rise && !v.guard) {
        const int64_t other = v.blocker;
        if (other / POSITIONS != beat) cover.beat_edge_block++;
        if ((other % POSITIONS) / 2 != p / 2) cover.lane_edge_block++;
      }
    }
  }

  void report(int64_t beat, const std::string& what) {
    if (errors < 20) fprintf(stderr, "  beat %lld: %s\n", (long long)beat, what.c_str());
    errors++;
  }

  std::unique_ptr<Vkcf_detect> dut_;
  DetectModel model_;
  int64_t last_peak_ = -1000;
  int last_guard_ = 0;
};

// -----------------------------------------------------------------------------
// Scenarios
// -----------------------------------------------------------------------------

static WindowCtx random_ctx(std::mt19937_64& rng, double t_lo, double t_hi) {
  std::uniform_real_distribution<double> t(t_lo, t_hi);
  std::uniform_int_distribution<int> g(GUARD_MIN, GUARD_MAX);
  WindowCtx c;
  c.threshold = threshold_of(t(rng));
  c.guard = g(rng);
  return c;
}

static Segment noise_segment(std::mt19937_64& rng, int64_t beats, double rms, double en_rate) {
  Segment seg;
  Signal s(size_t(beats * LANES));
  s.noise(rng, rms);
  seg.samples = s.quantized();
  seg.windows = make_windows(rng, beats, LATENCY + 1, 600,
                             [&](size_t) { return random_ctx(rng, 0.2, 0.7); });
  seg.first_parity = int(rng() & 1);
  seg.en_rate = en_rate;
  return seg;
}

struct Result {
  std::string name;
  bool pass = false;
  std::string note;
};

using Scenario = std::function<bool(Bench&, std::string&)>;

static bool need(bool ok, const char* what, std::string& note) {
  if (!ok) note += std::string(note.empty() ? "" : ", ") + "missed " + what;
  return ok;
}

static bool scenario_random(Bench& bench, std::string& note) {
  bench.run(noise_segment(bench.rng, 24000, 0.22, 0.6));
  bool ok = need(bench.cover.peaks > 500, "peaks", note);
  for (int p = 0; p < POSITIONS; p++) ok &= need(bench.cover.by_position[p] > 50, "a position", note);
  return ok;
}

static bool scenario_multitone(Bench& bench, std::string& note) {
  const int64_t beats = 32000 / LANES;
  Signal s(size_t(beats * LANES));
  std::uniform_real_distribution<double> f(-0.44, 0.44);
  std::uniform_real_distribution<double> ph(0.0, 2 * PI);
  const int tones = 8;
  for (int t = 0; t < tones; t++) s.tone(f(bench.rng), 0.2 / std::sqrt(double(tones)), ph(bench.rng));
  Segment seg;
  seg.samples = s.quantized();
  seg.windows = make_windows(bench.rng, beats, LATENCY + 1, 2000,
                             [&](size_t) { return random_ctx(bench.rng, 0.4, 0.5); });
  seg.en_rate = 0.8;
  bench.run(seg);
  return need(bench.cover.peaks > 200, "peaks", note);
}

// Isolated pulses centred on every detection position in turn
static bool scenario_positions(Bench& bench, std::string& note) {
  const int spacing = 96;  // detection positions between pulses
  const int per_position = 8;
  const int64_t pulses = int64_t(POSITIONS) * per_position;
  const int64_t beats = (pulses * spacing + 400) / POSITIONS;
  Signal s(size_t(beats * LANES));
  s.noise(bench.rng, 0.002);
  std::uniform_real_distribution<double> amp(0.5, 0.9);
  std::uniform_real_distribution<double> ph(0.0, 2 * PI);
  for (int64_t k = 0; k < pulses; k++) {
    const int64_t m = 100 + k * spacing + (k % POSITIONS) - (100 + k * spacing) % POSITIONS;
    s.pulse(double(m) / 2.0, amp(bench.rng), ph(bench.rng));
  }
  Segment seg;
  seg.samples = s.quantized();
  WindowCtx ctx;
  ctx.threshold = threshold_of(0.3);
  ctx.guard = GUARD_MAX;
  seg.windows = {Window{0, ctx}};
  seg.en_rate = 0.5;
  bench.run(seg);
  bool ok = true;
  for (int p = 0; p < POSITIONS; p++) {
    ok &= need(bench.cover.by_position[p] >= per_position, "an isolated peak position", note);
  }
  return ok;
}

// Two pulses closer than the guard, across a lane edge and a beat edge, in
// both orders of height
static bool scenario_guard_pairs(Bench& bench, std::string& note) {
  const int64_t beats = 40000 / POSITIONS;
  Signal s(size_t(beats * LANES));
  s.noise(bench.rng, 0.002);
  std::uniform_int_distribution<int> gap(2, 40);
  std::uniform_real_distribution<double> ph(0.0, 2 * PI);
  int64_t m = 200;
  int k = 0;
  while (m + 300 < beats * POSITIONS) {
    // The first pulse sits on the last position before a lane or beat edge
    const int edge = (LANES == 2 && (k & 2)) ? 1 : POSITIONS - 1;
    const int64_t first = m - (m % POSITIONS) + edge;
    const int64_t second = first + gap(bench.rng);
    const bool rising = k & 1;
    s.pulse(double(first) / 2.0, rising ? 0.5 : 0.7, ph(bench.rng));
    s.pulse(double(second) / 2.0, rising ? 0.7 : 0.5, ph(bench.rng));
    m += 160;
    k++;
  }
  Segment seg;
  seg.samples = s.quantized();
  seg.windows = make_windows(bench.rng, beats, LATENCY + 1, 400,
                             [&](size_t) { return random_ctx(bench.rng, 0.25, 0.3); });
  seg.en_rate = 0.7;
  bench.run(seg);
  bool ok = need(bench.cover.beat_edge_block > 20, "a block across a beat edge", note);
  ok &= need(bench.cover.guarded > 20, "a guarded peak", note);
  ok &= need(bench.cover.beat_edge_pair > 20, "a pair across a beat edge", note);
  if (LANES == 2) {
    ok &= need(bench.cover.lane_edge_block > 20, "a block across a lane edge", note);
    ok &= need(bench.cover.lane_edge_pair > 20, "a pair across a lane edge", note);
  }
  char text[96];
  snprintf(text, sizeof(text), "blocked and paired across lanes %lld/%lld, across beats %lld/%lld",
           (long long)bench.cover.lane_edge_block, (long long)bench.cover.lane_edge_pair,
           (long long)bench.cover.beat_edge_block, (long long)bench.cover.beat_edge_pair);
  note += std::string(note.empty() ? "" : ", ") + text;
  return ok;
}

// Runs of equal power: constant-envelope bursts, DC runs and rotated pairs
static bool scenario_plateau(Bench& bench, std::string& note) {
  const int64_t beats = 30000 / LANES;
  Signal s(size_t(beats * LANES));
  std::uniform_int_distribution<int> kind(0, 2);
  std::uniform_int_distribution<int> run(2, 40);
  std::uniform_real_distribution<double> amp(0.3, 0.9);
  std::uniform_real_distribution<double> ph(0.0, 2 * PI);
  size_t n = 50;
  while (n + 200 < s.size()) {
    const int len = run(bench.rng);
    const double a = amp(bench.rng);
    const double phase = ph(bench.rng);
    const int what = kind(bench.rng);
    for (int t = 0; t < len; t++) {
      double angle = phase;
      if (what == 0) angle += 2 * PI * 0.1 * t;
      if (what == 2) angle += (PI / 2) * (t & 1);
      s.set(n + size_t(t), a * std::cos(angle), a * std::sin(angle));
    }
    n += size_t(len) + 60;
  }
  Segment seg;
  seg.samples = s.quantized();
  seg.windows = make_windows(bench.rng, beats, LATENCY + 1, 500,
                             [&](size_t) { return random_ctx(bench.rng, 0.1, 0.3); });
  seg.en_rate = 0.6;
  bench.run(seg);
  return need(bench.cover.ties > 100, "equal-height peaks", note);
}

// Pulses between detection samples with the threshold set one step either
// side of the parabola's height
static bool scenario_parabola(Bench& bench, std::string& note) {
  const int window_len = LATENCY + 20;
  const int windows = 120;
  const int64_t beats = int64_t(window_len) * windows;
  Signal s(size_t(beats * LANES));
  s.noise(bench.rng, 0.001);
  std::uniform_real_distribution<double> frac(0.2, 0.45);
  std::uniform_real_distribution<double> amp(0.4, 0.8);
  std::uniform_real_distribution<double> ph(0.0, 2 * PI);
  std::vector<int64_t> centre(windows);
  for (int w = 0; w < windows; w++) {
    const int64_t m = int64_t(w) * window_len * POSITIONS + 40 + (w % POSITIONS);
    centre[size_t(w)] = m;
    s.pulse((double(m) + frac(bench.rng)) / 2.0, amp(bench.rng), ph(bench.rng));
  }
  Segment seg;
  seg.samples = s.quantized();

  // Find each boundary threshold with the model, which only needs the samples
  DetectModel& probe = bench.model();
  probe.clear();
  for (int64_t b = 0; b < beats; b++) probe.add_beat(&seg.samples[size_t(b * LANES)], 0);
  for (int w = 0; w < windows; w++) {
    Window win;
    win.first_beat = int64_t(w) * window_len;
    win.ctx.guard = GUARD_MAX;
    const int64_t m = centre[size_t(w)];
    const int64_t e0 = probe.power(m - 1);
    const int64_t e1 = probe.power(m);
    const int64_t e2 = probe.power(m + 1);
    auto level = [&](int t) {
      const int64_t t2 = DetectModel::square_threshold(t);
      const __int128 d = 2 * e1 - e0 - e2;
      return e1 > t2 || 8 * d * (t2 - e1) < __int128(e2 - e0) * (e2 - e0);
    };
    int t = 0;
    while (t < 65535 && level(t + 1)) t++;
    win.ctx.threshold = (w & 1) ? std::min(65535, t + 1) : t;
    seg.windows.push_back(win);
  }
  seg.en_rate = 0.7;
  bench.run(seg);
  bool ok = need(bench.cover.parabola_only >= windows / 4, "peaks qualified by the parabola", note);
  ok &= need(bench.cover.parabola_miss >= windows / 4, "peaks missed by one threshold step", note);
  return ok;
}

// Full scale on both components, including the sign pattern that drives the
// interpolator to its largest overshoot
static bool scenario_full_scale(Bench& bench, std::string& note) {
  const int64_t beats = 12000 / LANES;
  Signal s(size_t(beats * LANES));
  std::uniform_int_distribution<int> coin(0, 1);
  const double fs = 1.0;
  for (size_t n = 0; n < s.size(); n++) {
    s.set(n, coin(bench.rng) ? fs : -fs, coin(bench.rng) ? fs : -fs);
  }
  std::uniform_int_distribution<size_t> where(40, s.size() - 40);
  for (int k = 0; k < 200; k++) {
    const size_t n = where(bench.rng);
    const double sign_i = coin(bench.rng) ? 1.0 : -1.0;
    const double sign_q = coin(bench.rng) ? 1.0 : -1.0;
    for (int t = 0; t < HB_TAPS; t++) {
      const double h = (HB_COEF[t] > 0) ? 1.0 : -1.0;
      s.set(n - size_t(t), sign_i * h, sign_q * h);
      s.set(n + 1 + size_t(t), sign_i * h, sign_q * h);
    }
  }
  Segment seg;
  seg.samples = s.quantized();
  seg.windows = make_windows(bench.rng, beats, LATENCY + 1, 400,
                             [&](size_t) { return random_ctx(bench.rng, 0.9, 0.999); });
  seg.en_rate = 0.75;
  bench.run(seg);
  return need(bench.cover.full_scale > 100, "full-scale peaks", note);
}

static bool scenario_guard_limits(Bench& bench, std::string& note) {
  Segment seg = noise_segment(bench.rng, 20000, 0.22, 0.65);
  for (size_t w = 0; w < seg.windows.size(); w++) {
    seg.windows[w].ctx.guard = (w % 3 == 0) ? GUARD_MIN : (w % 3 == 1) ? GUARD_MAX : seg.windows[w].ctx.guard;
  }
  bench.run(seg);
  bool ok = need(bench.cover.guard4 > 100, "peaks with G = 4", note);
  ok &= need(bench.cover.guard64 > 100, "peaks with G = 64", note);
  return ok;
}

// Short windows whose threshold and guard alternate, with peaks whose guard
// reaches into the next window
static bool scenario_window_change(Bench& bench, std::string& note) {
  Segment seg = noise_segment(bench.rng, 20000, 0.25, 0.7);
  seg.windows = make_windows(bench.rng, 20000, LATENCY + 1, LATENCY + 8, [&](size_t w) {
    WindowCtx c;
    c.threshold = threshold_of((w & 1) ? 0.15 : 0.6);
    c.guard = (w & 1) ? GUARD_MIN : GUARD_MAX;
    if (w % 4 == 3) c = random_ctx(bench.rng, 0.1, 0.8);
    return c;
  });
  bench.run(seg);
  return need(bench.cover.cross_window > 100, "peaks whose guard crosses a window edge", note);
}

// Resets in mid-traffic; each segment restarts from a zero history
static bool scenario_reset(Bench& bench, std::string& note) {
  std::uniform_int_distribution<int64_t> stop(LATENCY / 2, 3000);
  for (int k = 0; k < 12; k++) {
    Segment seg = noise_segment(bench.rng, 3200, 0.3, (k % 3 == 0) ? 1.0 : 0.6);
    seg.stop_beat = stop(bench.rng);
    bench.run(seg);
  }
  return need(bench.cover.resets >= 12, "resets", note);
}

// The first beats after a reset. A sign pattern makes position -1, just
// before the first beat, a peak that must not be reported, and a pulse on
// the first sample makes position 0 one that must be.
static bool scenario_stream_start(Bench& bench, std::string& note) {
  int hidden = 0;
  int first = 0;
  for (int k = 0; k < 8; k++) {
    const int64_t beats = 400 / LANES;
    Signal s(size_t(beats * LANES));
    s.noise(bench.rng, 0.001);
    if (k & 1) {
      s.pulse(0.0, 0.8, 0.5 * k);
    } else {
      const double a = 0.9;
      s.set(0, 0.7 * a, 0.0);
      s.set(1, -0.7 * a, 0.0);
      for (int t = 2; t < HB_TAPS; t++) s.set(size_t(t), (t & 1) ? -a : a, 0.0);
    }
    Segment seg;
    seg.samples = s.quantized();
    WindowCtx ctx;
    ctx.threshold = threshold_of(0.5);
    ctx.guard = GUARD_MIN;
    seg.windows = {Window{0, ctx}};
    seg.en_rate = (k < 4) ? 1.0 : 0.5;
    bench.run(seg);
    if (bench.model().judge_with(-1, ctx).qualified()) hidden++;
    if (bench.model().judge(0).qualified()) first++;
  }
  bool ok = need(hidden >= 4, "a peak just before the first beat", note);
  ok &= need(first >= 4, "a peak on the first position", note);
  return ok;
}

// Amplitude-modulated tones across the band; every reported detection
// sample is compared with the exact band-limited value
static bool scenario_band(Bench& bench, std::string& note) {
  const double amp = 0.6;
  const double depth = 0.3;
  const double period = 64.0;
  const double freqs[] = {-0.43, -0.3, -0.15, 0.0, 0.1, 0.25, 0.37, 0.43};
  double worst_db = -200.0;
  bool ok = true;
  for (double f : freqs) {
    const int64_t beats = 4000 / LANES;
    Signal s(size_t(beats * LANES));
    auto exact = [&](double t, double& i, double& q) {
      const double a = amp * (1.0 + depth * std::cos(2 * PI * t / period));
      i = a * std::cos(2 * PI * f * t + 0.3);
      q = a * std::sin(2 * PI * f * t + 0.3);
    };
    for (size_t n = 0; n < s.size(); n++) {
      double i, q;
      exact(double(n), i, q);
      s.set(n, i, q);
    }
    Segment seg;
    seg.samples = s.quantized();
    WindowCtx ctx;
    ctx.threshold = 0;
    ctx.guard = 16;
    seg.windows = {Window{0, ctx}};
    seg.en_rate = 0.8;

    double worst = 0.0;
    int64_t seen = 0;
    bench.on_peak = [&](const DutPeak& p, int64_t m) {
      // Skip the start, where the stream begins from zeros
      if (m < 64) return;
      for (int k = 0; k < 3; k++) {
        double i, q;
        exact(double(m - 1 + k) / 2.0, i, q);
        const double ei = p.d[k].i / 32768.0 - i;
        const double eq = p.d[k].q / 32768.0 - q;
        worst = std::max(worst, std::sqrt(ei * ei + eq * eq) / amp);
      }
      seen++;
    };
    bench.run(seg);
    bench.on_peak = nullptr;
    const double db = 20.0 * std::log10(std::max(worst, 1e-12));
    worst_db = std::max(worst_db, db);
    ok &= need(seen > 20, "peaks on a tone", note);
    ok &= need(db < -45.0, "the interpolation error bound", note);
  }
  char text[64];
  snprintf(text, sizeof(text), "worst error %.1f dB", worst_db);
  note += std::string(note.empty() ? "" : ", ") + text;
  return ok;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->randReset(2);
  context->commandArgs(argc, argv);

  uint64_t seed = 1;
  std::string only;
  for (int a = 1; a < argc; a++) {
    const std::string arg = argv[a];
    if (arg.rfind("+seed=", 0) == 0) seed = std::stoull(arg.substr(6));
    if (arg.rfind("+test=", 0) == 0) only = arg.substr(6);
  }

  const std::vector<std::pair<std::string, Scenario>> scenarios = {
      {"random", scenario_random},
      {"multitone", scenario_multitone},
      {"positions", scenario_positions},
      {"guard_pairs", scenario_guard_pairs},
      {"plateau", scenario_plateau},
      {"parabola", scenario_parabola},
      {"full_scale", scenario_full_scale},
      {"guard_limits", scenario_guard_limits},
      {"window_change", scenario_window_change},
      {"reset", scenario_reset},
      {"stream_start", scenario_stream_start},
      {"band", scenario_band},
  };

  printf("kcf_detect unit test, %d lane%s, latency %d, seed %llu\n", LANES, LANES > 1 ? "s" : "",
         LATENCY, (unsigned long long)seed);

  Bench bench(context.get());
  int passed = 0;
  int failed = 0;
  for (size_t k = 0; k < scenarios.size(); k++) {
    const std::string& name = scenarios[k].first;
    if (!only.empty() && ("," + only + ",").find("," + name + ",") == std::string::npos) continue;
    bench.rng.seed(seed * 1000 + k);
    bench.cover = Cover{};
    bench.errors = 0;
    std::string note;
    const bool covered = scenarios[k].second(bench, note);
    const bool ok = covered && bench.errors == 0;
    printf("%-14s %s  beats %lld, peaks %lld, mismatches %d%s%s\n", name.c_str(),
           ok ? "pass" : "FAIL", (long long)bench.cover.beats, (long long)bench.cover.peaks,
           bench.errors, note.empty() ? "" : ", ", note.c_str());
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
