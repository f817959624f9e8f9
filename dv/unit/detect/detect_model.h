// =============================================================================
// detect_model.h
// Reference implementation of the peak rule
// =============================================================================

#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <vector>

// -----------------------------------------------------------------------------
// Half-band coefficients h_0 to h_14, LSB 2^-17
// -----------------------------------------------------------------------------

static const int HB_TAPS = 15;
static const int64_t HB_COEF[HB_TAPS] = {83263, -27277, 15806, -10711, 7759,
                                         -5800, 4393,   -3335, 2516,   -1876,
                                         1372,  -977,   672,   -440,   403};

struct Sample {
  int i = 0;
  int q = 0;
};

struct WindowCtx {
  int threshold = 0;  // Q0.16
  int guard = 16;
};

struct ModelPeak {
  int pos = 0;
  int win = 0;
  bool guarded = false;
  Sample d[3];  // d[m-1], d[m], d[m+1]
};

// How a position fared against the three conditions
struct Verdict {
  bool level = false;     // condition 1
  bool rise = false;      // condition 2
  bool guard = false;     // condition 3, the four positions after m
  bool guarded = false;   // a larger power 5 to G positions after m
  bool above = false;     // e[m] > T2 alone
  int64_t blocker = -1;   // first m + j that broke condition 3 or the guard
  bool tie = false;       // some e[m + j] equal to e[m] inside the guard
  bool qualified() const { return level && rise && guard; }
};

class DetectModel {
 public:
  explicit DetectModel(int lanes) : lanes_(lanes) {}

  void clear() {
    samples_.clear();
    beat_window_.clear();
    windows.clear();
    det_cache_.clear();
    power_cache_.clear();
  }

  std::vector<WindowCtx> windows;
  int first_parity = 0;  // window parity of the first window

  int lanes() const { return lanes_; }

  int64_t beats() const { return int64_t(beat_window_.size()); }

  void add_beat(const Sample* lane_samples, int window) {
    for (int l = 0; l < lanes_; l++) samples_.push_back(lane_samples[l]);
    beat_window_.push_back(window);
  }

  int window_of_beat(int64_t b) const { return beat_window_.at(size_t(b)); }

  static int64_t sat18(int64_t v) {
    const int64_t hi = (int64_t(1) << 17) - 1;
    const int64_t lo = -(int64_t(1) << 17);
    return v > hi ? hi : (v < lo ? lo : v);
  }

  // Sample n, zero before the first beat
  Sample x(int64_t n) const {
    if (n < 0) return Sample{};
    if (n >= int64_t(samples_.size())) {
      fprintf(stderr, "model: sample %lld not yet known\n", (long long)n);
      abort();
    }
    return samples_[size_t(n)];
  }

  // Detection sample m, with m counting half samples
  Sample det(int64_t m) {
    if (m < 0) return det_uncached(m);
    if (m >= int64_t(det_cache_.size())) det_cache_.resize(size_t(m) + 1024, Pending{});
    Pending& slot = det_cache_[size_t(m)];
    if (!slot.known) {
      slot.value = det_uncached(m);
      slot.known = true;
    }
    return slot.value;
  }

  int64_t power(int64_t m) {
    if (m < 0) return power_of(det(m));
    if (m >= int64_t(power_cache_.size())) power_cache_.resize(size_t(m) + 1024, -1);
    int64_t& slot = power_cache_[size_t(m)];
    if (slot < 0) slot = power_of(det(m));
    return slot;
  }

  static int64_t power_of(const Sample& d) {
    return (int64_t(d.i) * d.i + int64_t(d.q) * d.q) >> 14;
  }

  static int64_t square_threshold(int t) { return (int64_t(t) * t) >> 16; }

  Verdict judge(int64_t m) {
    const int64_t beat = m / (2 * lanes_);
    return judge_with(m, windows.at(size_t(window_of_beat(beat))));
  }

  // The verdict on position m under a given window context
  Verdict judge_with(int64_t m, const WindowCtx& ctx) {
    const int64_t t2 = square_threshold(ctx.threshold);
    const int64_t e0 = power(m - 1);
    const int64_t e1 = power(m);
    const int64_t e2 = power(m + 1);

    Verdict v;
    const __int128 d = 2 * e1 - e0 - e2;
    const __int128 lhs = 4 * d * (t2 - e1);
    const __int128 rhs = __int128(e2 - e0) * (e2 - e0);
    v.above = e1 > t2;
    v.level = v.above || lhs < rhs;
    v.rise = e1 > e0;
    v.guard = true;
    for (int j = 1; j <= ctx.guard; j++) {
      const int64_t ej = power(m + j);
      if (ej == e1) v.tie = true;
      if (e1 >= ej || v.blocker >= 0) continue;
      v.blocker = m + j;
      if (j <= 4) {
        v.guard = false;
      } else {
        v.guarded = true;
      }
    }
    return v;
  }

  // Qualified peaks of beat b in position order
  std::vector<ModelPeak> beat_peaks(int64_t b) {
    std::vector<ModelPeak> out;
    for (int p = 0; p < 2 * lanes_; p++) {
      const int64_t m = 2 * lanes_ * b + p;
      if (!judge(m).qualified()) continue;
      ModelPeak peak;
      peak.pos = p;
      peak.win = (window_of_beat(b) + first_parity) & 1;
      peak.guarded = judge(m).guarded;
      peak.d[0] = det(m - 1);
      peak.d[1] = det(m);
      peak.d[2] = det(m + 1);
      out.push_back(peak);
    }
    return out;
  }

 private:
  struct Pending {
    bool known = false;
    Sample value;
  };

  Sample det_uncached(int64_t m) const {
    // Floor division, so that m = -1 is the odd sample after x[-1]
    const int64_t n = (m >= 0) ? m / 2 : -((-m + 1) / 2);
    if (m - 2 * n == 0) return x(n);
    int64_t acc_i = 0;
    int64_t acc_q = 0;
    for (int k = 0; k < HB_TAPS; k++) {
      const Sample a = x(n - k);
      const Sample b = x(n + 1 + k);
      acc_i += HB_COEF[k] * (int64_t(a.i) + b.i);
      acc_q += HB_COEF[k] * (int64_t(a.q) + b.q);
    }
    Sample d;
    d.i = int(sat18((acc_i + (int64_t(1) << 16)) >> 17));
    d.q = int(sat18((acc_q + (int64_t(1) << 16)) >> 17));
    return d;
  }

  int lanes_;
  std::vector<Sample> samples_;
  std::vector<int> beat_window_;
  std::vector<Pending> det_cache_;
  std::vector<int64_t> power_cache_;
};
