// =============================================================================
// obs_model.h
// Capture reference model, cycle by cycle
// =============================================================================

#pragma once

#include <cmath>
#include <cstdint>
#include <deque>
#include <vector>

#ifdef KCF_DPD_BUILD_SMALL
static const int LANES = 1;
#else
static const int LANES = 2;
#endif

static const int CAP_WORDS = 4096;
static const int CAP_BEATS = CAP_WORDS / LANES;
static const int PIPE_DELAY = LANES == 2 ? 11 : 12;
static const int FILTER_TAPS = 8;
static const int FILTER_AHEAD = 3;
static const int PHASES = 64;
static const int FILL_MARGIN = 8;
static const int RD_LAT = 2;

enum TriggerSource { TRIG_SOFTWARE = 0, TRIG_EXTERNAL = 1, TRIG_MARKER = 2, TRIG_LEVEL = 3 };

struct Iq {
  int i = 0;
  int q = 0;
  bool operator==(const Iq& other) const { return i == other.i && q == other.q; }
  bool operator!=(const Iq& other) const { return !(*this == other); }
};

struct CapCfg {
  int tap = 0;
  int trigger = TRIG_SOFTWARE;
  int level = 0xFFFF;
  int idelay = 0;
  int fdelay = 0;
  int gain_i = 0x10000;
  int gain_q = 0;
};

// Everything the unit sees in one cycle
struct CycleIn {
  bool step = false;
  bool tap_valid = false;
  Iq tap_in[LANES];
  Iq tap_out[LANES];
  int amp[LANES] = {};
  bool tap_user = false;
  bool orx_valid = false;
  Iq orx[LANES];
  bool ext_trigger = false;
  CapCfg cfg;
  bool arm = false;
  bool trigger = false;
  bool clear_valid = false;
  bool rd_valid = false;
  int rd_addr = 0;
};

struct Status {
  bool armed = false;
  bool capturing = false;
  bool valid = false;
  bool aborted = false;
  bool done = false;
  bool aborting = false;
  bool operator==(const Status& o) const {
    return armed == o.armed && capturing == o.capturing && valid == o.valid &&
           aborted == o.aborted && done == o.done && aborting == o.aborting;
  }
};

// -----------------------------------------------------------------------------
// Numerics of the capture document
// -----------------------------------------------------------------------------

static inline int sat16(int64_t v) {
  if (v > 32767) return 32767;
  if (v < -32768) return -32768;
  return int(v);
}

static inline int64_t floor_shift(int64_t v, int shift) {
  // Arithmetic shift of a signed value is a floor division by a power of two
  return v >> shift;
}

// Kaiser-windowed sinc, beta 6, half width 4, scaled to a sum of one
static inline std::vector<std::vector<int>> frac_table() {
  const double pi = 3.14159265358979323846;
  std::vector<std::vector<int>> table(PHASES, std::vector<int>(FILTER_TAPS));
  for (int f = 0; f < PHASES; f++) {
    double r[FILTER_TAPS];
    double total = 0.0;
    for (int k = 0; k < FILTER_TAPS; k++) {
      const double d = k - FILTER_AHEAD - f / 64.0;
      const double arg = 1.0 - (d / 4.0) * (d / 4.0);
      const double w = std::cyl_bessel_i(0.0, 6.0 * std::sqrt(arg > 0.0 ? arg : 0.0)) /
                       std::cyl_bessel_i(0.0, 6.0);
      const double sinc = (d == 0.0) ? 1.0 : std::sin(pi * d) / (pi * d);
      r[k] = sinc * w;
      total += r[k];
    }
    for (int k = 0; k < FILTER_TAPS; k++) {
      table[f][k] = int(std::floor(65536.0 * r[k] / total + 0.5));
    }
  }
  return table;
}

static inline Iq apply_gain(const Iq& o, int gi, int gq) {
  const int64_t pi = int64_t(o.i) * gi - int64_t(o.q) * gq;
  const int64_t pq = int64_t(o.i) * gq + int64_t(o.q) * gi;
  Iq y;
  y.i = sat16(floor_shift(pi + (1 << 15), 16));
  y.q = sat16(floor_shift(pq + (1 << 15), 16));
  return y;
}

static inline int amplitude(const Iq& x) {
  const uint64_t s = uint64_t(int64_t(x.i) * x.i + int64_t(x.q) * x.q);
  const uint64_t four = 4 * s;
  uint64_t a = 65536;
  if (four < (uint64_t(1) << 32)) {
    a = uint64_t(std::sqrt(double(four)));
    while (a * a > four) a--;
    while ((a + 1) * (a + 1) <= four) a++;
  }
  return int(a > 65535 ? 65535 : a);
}

// -----------------------------------------------------------------------------
// Capture model
// -----------------------------------------------------------------------------

class ObsModel {
 public:
  enum State { IDLE, ARMED, CAPTURE };

  ObsModel() : table_(frac_table()) { reset(); }

  void reset() {
    if (state_ == CAPTURE) ram_known_ = false;
    state_ = IDLE;
    valid_ = aborted_ = pending_ = done_ = aborting_ = false;
    settings_ = CapCfg{};
    fill_ = 0;
    responses_.clear();
  }

  State state() const { return state_; }

  bool ram_known() const { return ram_known_; }

  // The start of a capture in this cycle, given its inputs
  bool would_start(const CycleIn& in, int* lane = nullptr) const {
    const bool tap_move = in.step && in.tap_valid;
    if (state_ != ARMED || in.arm || !tap_move) return false;
    if (fill_ < int64_t(settings_.idelay) + FILL_MARGIN) return false;
    int first = 0;
    bool event = pending_ || pulse(in);
    if (settings_.trigger == TRIG_MARKER) event = event || in.tap_user;
    if (settings_.trigger == TRIG_LEVEL) {
      bool hit = false;
      for (int l = LANES - 1; l >= 0; l--) {
        if (in.amp[l] > settings_.level) {
          hit = true;
          first = l;
        }
      }
      event = event || hit;
    }
    if (lane) *lane = first;
    return event;
  }

  // One clock edge
  void clock(const CycleIn& in) {
    const bool tap_move = in.step && in.tap_valid;
    const bool obs_move = in.orx_valid;
    int lane = 0;
    const bool start = would_start(in, &lane);

    // Read responses, taken with the state at the request
    Response r;
    r.valid = in.rd_valid;
    r.zero = state_ == CAPTURE;
    r.known = ram_known_;
    r.addr = in.rd_addr;
    responses_.push_back(r);
    while (int(responses_.size()) > RD_LAT) responses_.pop_front();

    done_ = aborting_ = false;
    if (in.arm) {
      state_ = ARMED;
      valid_ = aborted_ = pending_ = false;
      settings_ = in.cfg;
      fill_ = 0;
    } else {
      if (in.clear_valid) valid_ = false;
      if (state_ == ARMED) {
        if (tap_move) fill_ += LANES;
        if (start) {
          pending_ = false;
          start_cycle_ = cycle_;
          start_lane_ = lane;
          tap_start_ = int64_t(tap_in_.size()) + lane;
          obs_start_ = int64_t(orx_.size()) + lane;
          ram_known_ = false;
          if (obs_move) {
            state_ = CAPTURE;
          } else {
            state_ = IDLE;
            aborted_ = aborting_ = true;
          }
        } else if (pulse(in)) {
          pending_ = true;
        }
      } else if (state_ == CAPTURE) {
        const int64_t last = start_cycle_ + PIPE_DELAY + start_lane_ + CAP_BEATS - 1;
        if (!(tap_move && obs_move)) {
          state_ = IDLE;
          aborted_ = aborting_ = true;
        } else if (cycle_ == last) {
          state_ = IDLE;
          valid_ = done_ = true;
          pending_completion_ = true;
        }
      }
    }

    if (tap_move) {
      for (int l = 0; l < LANES; l++) {
        tap_in_.push_back(in.tap_in[l]);
        tap_out_.push_back(in.tap_out[l]);
      }
    }
    if (obs_move) {
      for (int l = 0; l < LANES; l++) orx_.push_back(in.orx[l]);
    }
    if (pending_completion_) {
      pending_completion_ = false;
      compute_capture();
    }
    cycle_++;
  }

  Status status() const {
    Status s;
    s.armed = state_ == ARMED;
    s.capturing = state_ == CAPTURE;
    s.valid = valid_;
    s.aborted = aborted_;
    s.done = done_;
    s.aborting = aborting_;
    return s;
  }

  struct Response {
    bool valid = false;
    bool zero = false;
    bool known = false;
    int addr = 0;
  };

  // The response due after this edge, if RD_LAT edges have passed
  bool response_due(Response& r) const {
    if (int(responses_.size()) < RD_LAT) return false;
    r = responses_.front();
    return true;
  }

  const std::vector<Iq>& tx_words() const { return tx_words_; }
  const std::vector<Iq>& obs_words() const { return obs_words_; }
  int start_lane() const { return start_lane_; }
  int64_t start_cycle() const { return start_cycle_; }
  int64_t cycle() const { return cycle_; }
  const CapCfg& settings() const { return settings_; }

 private:
  bool pulse(const CycleIn& in) const {
    if (settings_.trigger == TRIG_SOFTWARE) return in.trigger;
    if (settings_.trigger == TRIG_EXTERNAL) return in.ext_trigger;
    return false;
  }

  void compute_capture() {
    const std::vector<Iq>& tap = settings_.tap ? tap_out_ : tap_in_;
    const std::vector<int>& h = table_[settings_.fdelay];
    tx_words_.assign(CAP_WORDS, Iq{});
    obs_words_.assign(CAP_WORDS, Iq{});
    for (int k = 0; k < CAP_WORDS; k++) {
      const int64_t s = tap_start_ + k;
      int64_t sum_i = 0;
      int64_t sum_q = 0;
      for (int t = 0; t < FILTER_TAPS; t++) {
        const int64_t m = s + FILTER_AHEAD - t - settings_.idelay;
        sum_i += int64_t(h[t]) * tap.at(size_t(m)).i;
        sum_q += int64_t(h[t]) * tap.at(size_t(m)).q;
      }
      tx_words_[k].i = sat16(floor_shift(sum_i + (1 << 15), 16));
      tx_words_[k].q = sat16(floor_shift(sum_q + (1 << 15), 16));
      obs_words_[k] = apply_gain(orx_.at(size_t(obs_start_ + k)), settings_.gain_i,
                                 settings_.gain_q);
    }
    ram_known_ = true;
  }

  std::vector<std::vector<int>> table_;
  State state_ = IDLE;
  bool valid_ = false;
  bool aborted_ = false;
  bool pending_ = false;
  bool done_ = false;
  bool aborting_ = false;
  bool pending_completion_ = false;
  bool ram_known_ = false;
  CapCfg settings_;
  int64_t fill_ = 0;
  int64_t cycle_ = 0;
  int64_t start_cycle_ = 0;
  int start_lane_ = 0;
  int64_t tap_start_ = 0;
  int64_t obs_start_ = 0;
  std::vector<Iq> tap_in_;
  std::vector<Iq> tap_out_;
  std::vector<Iq> orx_;
  std::vector<Iq> tx_words_;
  std::vector<Iq> obs_words_;
  std::deque<Response> responses_;
};
