// =============================================================================
// tb_kcf_excess.cpp
// Correction pipeline test against the integer and exact models
// =============================================================================

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_excess.h"
#include "excess_algo.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

static const int EXCESS_LAT = 40;
static const int DET_W = 18;
static const int THR_W = 16;
static const int LEVEL_W = 16;
static const int CORR_W = 19;
static const int DET_MAX = (1 << (DET_W - 1)) - 1;
static const int DET_MIN = -(1 << (DET_W - 1));

// Error bound in units of 2^-15
static const double ERROR_BOUND = 1.0;

enum Kind {
  KIND_FULL_RANGE,
  KIND_INTERP_RANGE,
  KIND_FULL_SCALE,
  KIND_QUALIFIED,
  KIND_FLAT,
  KIND_EQUAL,
  KIND_NEAR_THRESHOLD,
  KIND_ZERO_THRESHOLD,
  KIND_TINY,
  KIND_COUNT
};

static const char *const KIND_NAMES[KIND_COUNT] = {
    "full 18-bit range",       "interpolated range +-2.54", "full scale on both components",
    "qualified peaks",         "flat peaks (D tiny)",       "neighbours equal to center",
    "e just above T^2",        "T = 0",                     "tiny energies",
};

struct Request {
  bool valid;
  int win;
  int pos;
  int gen;
  int bank;
  excess_algo::Request data;
  Kind kind;
};

struct Stats {
  uint64_t count = 0;
  double max_error = 0.0;
};

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------

// Packed structs put their first member in the most significant bits
static void put_bits(VlWide<5> &word, int lsb, int width, uint64_t value) {
  for (int bit = 0; bit < width; bit++) {
    const int pos = lsb + bit;
    const uint32_t mask = 1u << (pos % 32);
    if ((value >> bit) & 1)
      word[pos / 32] |= mask;
    else
      word[pos / 32] &= ~mask;
  }
}

static void drive_request(Vkcf_excess &dut, const Request &r) {
  VlWide<5> &w = dut.req;
  for (int k = 0; k < 5; k++) w[k] = 0;
  const int iq = 2 * DET_W;
  const excess_algo::Request &d = r.data;
  put_bits(w, 0 * iq + DET_W, DET_W, uint32_t(d.after_i));
  put_bits(w, 0 * iq, DET_W, uint32_t(d.after_q));
  put_bits(w, 1 * iq + DET_W, DET_W, uint32_t(d.center_i));
  put_bits(w, 1 * iq, DET_W, uint32_t(d.center_q));
  put_bits(w, 2 * iq + DET_W, DET_W, uint32_t(d.before_i));
  put_bits(w, 2 * iq, DET_W, uint32_t(d.before_q));
  int lsb = 3 * iq;
  put_bits(w, lsb, LEVEL_W, d.level);
  lsb += LEVEL_W;
  put_bits(w, lsb, THR_W, d.threshold);
  lsb += THR_W;
  put_bits(w, lsb, 1, r.bank);
  lsb += 1;
  put_bits(w, lsb, 3, r.gen);
  lsb += 3;
  put_bits(w, lsb, 2, r.pos);
  lsb += 2;
  put_bits(w, lsb, 1, r.win);
  lsb += 1;
  put_bits(w, lsb, 1, r.valid);
}

static int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  value &= (sign << 1) - 1;
  return int64_t(value ^ sign) - int64_t(sign);
}

struct Output {
  bool valid;
  int win;
  int pos;
  int gen;
  int bank;
  int c_i;
  int c_q;
};

static Output sample_output(const Vkcf_excess &dut) {
  Output o;
  const uint64_t s = dut.start;
  o.c_q = int(sign_extend(s, CORR_W));
  o.c_i = int(sign_extend(s >> CORR_W, CORR_W));
  int lsb = 2 * CORR_W;
  o.bank = int((s >> lsb) & 1);
  lsb += 1;
  o.gen = int((s >> lsb) & 7);
  lsb += 3;
  o.pos = int((s >> lsb) & 3);
  lsb += 2;
  o.win = int((s >> lsb) & 1);
  lsb += 1;
  o.valid = (s >> lsb) & 1;
  return o;
}

// -----------------------------------------------------------------------------
// Exact reference
// -----------------------------------------------------------------------------

// Error magnitude in units of 2^-15 against the real-arithmetic correction,
// saturated per component to the output range
static double exact_error(const excess_algo::Request &r, int c_i, int c_q) {
  typedef long double real;
  const real e0 = real(r.before_i) * r.before_i + real(r.before_q) * r.before_q;
  const real e1 = real(r.center_i) * r.center_i + real(r.center_q) * r.center_q;
  const real e2 = real(r.after_i) * r.after_i + real(r.after_q) * r.after_q;
  real ci = 0, cq = 0;
  if (e1 > 0) {
    const real a = e2 - e0;
    const real d = 2 * e1 - e0 - e2;
    real eh = (d > 0) ? e1 + a * a / (4 * d) : e1;
    eh = std::min(eh, real(1.25) * e1);
    const real height = std::sqrt(eh) / 32768;
    const real thr = real(excess_algo::target(r)) / 65536;
    if (height > thr) {
      const real mag = std::sqrt(e1);
      ci = r.center_i / mag * (height - thr);
      cq = r.center_q / mag * (height - thr);
    }
  }
  const real limit = real((1 << 18) - 1) / 65536;
  ci = std::max(-limit, std::min(limit, ci));
  cq = std::max(-limit, std::min(limit, cq));
  const real di = real(c_i) / 65536 - ci;
  const real dq = real(c_q) / 65536 - cq;
  return double(std::sqrt(di * di + dq * dq) * 32768);
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

class Stimulus {
 public:
  explicit Stimulus(uint64_t seed) : rng_(seed) {}

  int64_t uniform(int64_t lo, int64_t hi) { return std::uniform_int_distribution<int64_t>(lo, hi)(rng_); }
  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  static int clamp_det(int64_t v) { return int(std::max<int64_t>(DET_MIN, std::min<int64_t>(DET_MAX, v))); }

  // Neighbour of the center, rotated by angle and scaled by gain
  static void neighbour(int ci, int cq, double angle, double gain, int32_t &ni, int32_t &nq) {
    const double c = std::cos(angle), s = std::sin(angle);
    ni = clamp_det(std::llround(gain * (c * ci - s * cq)));
    nq = clamp_det(std::llround(gain * (s * ci + c * cq)));
  }

  uint32_t threshold() { return uint32_t(uniform(0, 65535)); }

  // The reset levels half of the time, any allowed level otherwise
  uint32_t level() {
    const int64_t pick = uniform(0, 3);
    if (pick == 0) return 0x8000;
    if (pick == 1) return 0x799A;
    return uint32_t(uniform(0, 0x8000));
  }

  excess_algo::Request make(Kind kind) {
    excess_algo::Request r{};
    r.threshold = threshold();
    r.level = level();
    switch (kind) {
      case KIND_FULL_RANGE:
        fill(r, DET_MIN, DET_MAX);
        break;
      case KIND_INTERP_RANGE:
        fill(r, -83230, 83230);
        break;
      case KIND_FULL_SCALE: {
        static const int levels[] = {32767, -32768, 83230, -83230, DET_MAX, DET_MIN};
        r.center_i = levels[uniform(0, 5)] - int(uniform(0, 3));
        r.center_q = levels[uniform(0, 5)] - int(uniform(0, 3));
        r.center_i = clamp_det(r.center_i);
        r.center_q = clamp_det(r.center_q);
        neighbour(r.center_i, r.center_q, 0.3 * unit(), 1.0 - 0.2 * unit(), r.before_i, r.before_q);
        neighbour(r.center_i, r.center_q, -0.3 * unit(), 1.0 - 0.2 * unit(), r.after_i, r.after_q);
        break;
      }
      case KIND_QUALIFIED:
        random_center(r);
        neighbour(r.center_i, r.center_q, std::ldexp(unit(), -int(uniform(0, 20))),
                  1.0 - std::ldexp(unit(), -int(uniform(1, 30))), r.before_i, r.before_q);
        neighbour(r.center_i, r.center_q, -std::ldexp(unit(), -int(uniform(0, 20))),
                  1.0 - std::ldexp(unit(), -int(uniform(1, 30))), r.after_i, r.after_q);
        break;
      case KIND_FLAT: {
        random_center(r);
        const int step = int(uniform(0, 4));
        r.before_i = clamp_det(r.center_i + uniform(-step, step));
        r.before_q = clamp_det(r.center_q + uniform(-step, step));
        r.after_i = clamp_det(r.center_i + uniform(-step, step));
        r.after_q = clamp_det(r.center_q + uniform(-step, step));
        break;
      }
      case KIND_EQUAL:
        random_center(r);
        r.before_i = r.center_i;
        r.before_q = r.center_q;
        r.after_i = r.center_i;
        r.after_q = r.center_q;
        if (uniform(0, 1)) {
          neighbour(r.center_i, r.center_q, unit(), 1.0 - 0.1 * unit(), r.before_i, r.before_q);
        } else if (uniform(0, 1)) {
          // Same energy as the center, opposite phase
          r.after_i = -r.center_i == DET_MAX + 1 ? DET_MAX : -r.center_i;
          r.after_q = -r.center_q == DET_MAX + 1 ? DET_MAX : -r.center_q;
        }
        break;
      case KIND_NEAR_THRESHOLD: {
        // |d| below 1 so that T can sit just under the peak height
        const int64_t lim = int64_t(1) << uniform(1, 15);
        r.center_i = int(uniform(-lim + 1, lim - 1));
        r.center_q = int(uniform(-lim + 1, lim - 1));
        neighbour(r.center_i, r.center_q, 0.2 * unit(), 1.0 - std::ldexp(unit(), -int(uniform(1, 12))),
                  r.before_i, r.before_q);
        neighbour(r.center_i, r.center_q, -0.2 * unit(), 1.0 - std::ldexp(unit(), -int(uniform(1, 12))),
                  r.after_i, r.after_q);
        const double mag = std::sqrt(double(r.center_i) * r.center_i + double(r.center_q) * r.center_q) / 32768;
        const double target = mag * (1.0 + std::ldexp(unit(), -int(uniform(2, 24))) - 0.01 * unit());
        r.threshold = uint32_t(std::max(0.0, std::min(65535.0, std::floor(target * 65536))));
        r.level = 0x8000;
        break;
      }
      case KIND_ZERO_THRESHOLD:
        if (uniform(0, 1)) {
          fill(r, DET_MIN, DET_MAX);
        } else {
          random_center(r);
          neighbour(r.center_i, r.center_q, 0.5 * unit(), 1.0 - 0.5 * unit(), r.before_i, r.before_q);
          neighbour(r.center_i, r.center_q, -0.5 * unit(), 1.0 - 0.5 * unit(), r.after_i, r.after_q);
        }
        r.threshold = 0;
        break;
      case KIND_TINY:
        fill(r, -4, 4);
        r.threshold = uint32_t(uniform(0, 7));
        break;
      default:
        break;
    }
    return r;
  }

 private:
  std::mt19937_64 rng_;

  void fill(excess_algo::Request &r, int lo, int hi) {
    r.before_i = int(uniform(lo, hi));
    r.before_q = int(uniform(lo, hi));
    r.center_i = int(uniform(lo, hi));
    r.center_q = int(uniform(lo, hi));
    r.after_i = int(uniform(lo, hi));
    r.after_q = int(uniform(lo, hi));
  }

  // Center with a magnitude spread over many octaves
  void random_center(excess_algo::Request &r) {
    const int64_t lim = int64_t(1) << uniform(0, 17);
    r.center_i = clamp_det(uniform(-lim, lim));
    r.center_q = clamp_det(uniform(-lim, lim));
  }
};

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------

class Bench {
 public:
  Bench(VerilatedContext *context, uint64_t seed) : dut_(new Vkcf_excess(context)), stim_(seed), rng_(seed + 1) {
    dut_->clk = 0;
    dut_->rst_n = 0;
    dut_->en = 0;
    drive_request(*dut_, idle());
    dut_->eval();
  }

  ~Bench() { dut_->final(); }

  uint64_t passed = 0;
  uint64_t failed = 0;
  Stats stats[KIND_COUNT];

  static Request idle() {
    Request r{};
    r.kind = KIND_FULL_RANGE;
    return r;
  }

  void tick() {
    dut_->clk = 1;
    dut_->eval();
    dut_->clk = 0;
    dut_->eval();
  }

  // Holds reset for a few cycles and forgets every request in flight
  void reset(int cycles) {
    dut_->rst_n = 0;
    dut_->eval();
    for (int k = 0; k < cycles; k++) {
      drive_request(*dut_, random_request(true));
      dut_->en = uniform_bit();
      tick();
      const Output o = sample_output(*dut_);
      if (o.valid) fail("valid output during reset");
    }
    dut_->rst_n = 1;
    dut_->eval();
    pipe_.clear();
  }

  // One clock cycle with the given enable and request
  void cycle(bool enable, const Request &req) {
    dut_->en = enable;
    drive_request(*dut_, req);
    dut_->eval();
    if (enable) {
      check(sample_output(*dut_));
      pipe_.push_back(req);
    }
    tick();
  }

  Request random_request(bool force_valid = false) {
    Request r;
    r.valid = force_valid || uniform_int(0, 9) != 0;
    r.win = uniform_bit();
    r.pos = uniform_int(0, 3);
    r.gen = uniform_int(0, 7);
    r.bank = uniform_bit();
    r.kind = Kind(uniform_int(0, KIND_COUNT - 1));
    r.data = stim_.make(r.kind);
    return r;
  }

  Request directed(const excess_algo::Request &data) {
    Request r = random_request(true);
    r.data = data;
    return r;
  }

  void run_random(uint64_t requests, double enable_rate) {
    uint64_t sent = 0;
    while (sent < requests) {
      const bool enable = unit() < enable_rate;
      const Request r = random_request();
      cycle(enable, r);
      if (enable && r.valid) sent++;
    }
  }

  void drain() {
    for (int k = 0; k <= EXCESS_LAT; k++) cycle(true, idle());
  }

  bool uniform_bit() { return uniform_int(0, 1) != 0; }
  int uniform_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng_); }
  double unit() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

 private:
  std::unique_ptr<Vkcf_excess> dut_;
  Stimulus stim_;
  std::mt19937_64 rng_;
  std::deque<Request> pipe_;

  void fail(const std::string &what) {
    if (failed < 20) std::printf("FAIL: %s\n", what.c_str());
    failed++;
  }

  void check(const Output &o) {
    if (pipe_.size() < size_t(EXCESS_LAT)) {
      if (o.valid) fail("valid output without a request");
      return;
    }
    const Request req = pipe_.front();
    pipe_.pop_front();
    if (o.valid != req.valid) {
      fail("valid mismatch");
      return;
    }
    if (!req.valid) return;

    const excess_algo::Result expect = excess_algo::compute(req.data);
    const double error = exact_error(req.data, o.c_i, o.c_q);
    Stats &st = stats[req.kind];
    st.count++;
    st.max_error = std::max(st.max_error, error);

    const bool tags_ok = o.win == req.win && o.pos == req.pos && o.gen == req.gen && o.bank == req.bank;
    const bool data_ok = o.c_i == expect.c_i && o.c_q == expect.c_q;
    if (!tags_ok || !data_ok || !(error < ERROR_BOUND)) {
      char text[400];
      const excess_algo::Request &d = req.data;
      std::snprintf(text, sizeof text,
                    "%s: b=(%d,%d) c=(%d,%d) a=(%d,%d) T=%u got c=(%d,%d) expect c=(%d,%d) error %.4f%s",
                    KIND_NAMES[req.kind], d.before_i, d.before_q, d.center_i, d.center_q, d.after_i, d.after_q,
                    d.threshold, o.c_i, o.c_q, expect.c_i, expect.c_q, error,
                    tags_ok ? "" : " (tags differ)");
      fail(text);
      return;
    }
    passed++;
  }
};

// -----------------------------------------------------------------------------
// Directed cases
// -----------------------------------------------------------------------------

static std::vector<excess_algo::Request> directed_cases() {
  std::vector<excess_algo::Request> list;
  const int extremes[] = {0, 1, -1, 32767, -32768, 83230, -83230, DET_MAX, DET_MIN};
  const uint32_t thresholds[] = {0, 1, 32768, 65535};
  const uint32_t levels[] = {0, 0x799A, 0x8000};
  for (int ci : extremes)
    for (int cq : extremes)
      for (uint32_t t : thresholds)
        for (uint32_t l : levels) {
          list.push_back({ci, cq, ci, cq, ci, cq, t, l});
          list.push_back({ci / 2, cq / 2, ci, cq, ci / 2, cq / 2, t, l});
          list.push_back({0, 0, ci, cq, 0, 0, t, l});
          list.push_back({ci, cq, ci, cq, 0, 0, t, l});
          list.push_back({DET_MIN, DET_MIN, ci, cq, DET_MAX, DET_MAX, t, l});
        }
  return list;
}

// -----------------------------------------------------------------------------
// Main
// -----------------------------------------------------------------------------

int main(int argc, char **argv) {
  const std::unique_ptr<VerilatedContext> context(new VerilatedContext);
  context->commandArgs(argc, argv);
  context->randReset(2);

  uint64_t requests = 4000000;
  uint64_t seed = 1;
  for (int k = 1; k < argc; k++) {
    const std::string arg = argv[k];
    if (arg.rfind("+requests=", 0) == 0) requests = std::strtoull(arg.c_str() + 10, nullptr, 10);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 10);
  }

  Bench bench(context.get(), seed);

  // Reset from random state, then a request in the first cycle after it
  bench.reset(3);
  for (const excess_algo::Request &d : directed_cases()) bench.cycle(true, bench.directed(d));
  bench.drain();

  // Random traffic with enable gaps
  bench.run_random(requests / 2, 0.7);

  // Reset in mid-traffic, then back-to-back requests at full rate
  bench.reset(2);
  bench.cycle(true, bench.random_request(true));
  bench.run_random(requests / 2, 1.0);

  // Reset alone, with the pipeline drained
  bench.drain();
  bench.reset(1);
  bench.cycle(true, bench.random_request(true));
  bench.run_random(1000, 0.3);
  bench.drain();

  std::printf("Maximum error magnitude against the exact correction, units of 2^-15:\n");
  double worst = 0.0;
  for (int k = 0; k < KIND_COUNT; k++) {
    std::printf("  %-32s %9llu cases  %.4f\n", KIND_NAMES[k], (unsigned long long)bench.stats[k].count,
                bench.stats[k].max_error);
    worst = std::max(worst, bench.stats[k].max_error);
  }
  std::printf("  %-32s %9s        %.4f (bound %.1f)\n", "all", "", worst, ERROR_BOUND);
  std::printf("correction cases checked: %llu, mismatches: %llu\n", (unsigned long long)bench.passed,
              (unsigned long long)bench.failed);
  std::printf("%d passed, %d failed\n", bench.failed == 0 ? 1 : 0, bench.failed == 0 ? 0 : 1);
  return bench.failed == 0 ? 0 : 1;
}
