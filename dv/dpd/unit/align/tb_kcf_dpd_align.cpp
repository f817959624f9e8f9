// =============================================================================
// tb_kcf_dpd_align.cpp
// Unit test of the capture alignment engine
// =============================================================================

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_dpd_align.h"
#include "align_ref.h"
#include "align_signal.h"
#include "verilated.h"

using align_ref::Result;
using align_ref::Sample;
using align_ref::Settings;

#ifdef KCF_DPD_BUILD_SMALL
static const int LANES = 1;
static const char *BUILD_NAME = "small";
#else
static const int LANES = 2;
static const char *BUILD_NAME = "large";
#endif

static const int ADDR_W = LANES == 2 ? 11 : 12;
static const int RD_LAT = 2;

// -----------------------------------------------------------------------------
// Packed fields
// -----------------------------------------------------------------------------

template <std::size_t N>
static uint64_t get_bits(const VlWide<N> &sig, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    value |= (uint64_t)((sig[bit / 32] >> (bit % 32)) & 1u) << b;
  }
  return value;
}

template <std::size_t N>
static void set_bits(VlWide<N> &sig, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; ++b) {
    int bit = lsb + b;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1u)
      sig[bit / 32] |= mask;
    else
      sig[bit / 32] &= ~mask;
  }
}

template <std::size_t N>
static void clear_bits(VlWide<N> &sig) {
  for (std::size_t i = 0; i < N; ++i) sig[i] = 0;
}

static uint64_t get_bits(uint64_t sig, int lsb, int width) {
  return (sig >> lsb) & ((width == 64) ? ~0ull : ((1ull << width) - 1));
}

static void set_bits(uint64_t &sig, int lsb, int width, uint64_t value) {
  uint64_t mask = ((1ull << width) - 1) << lsb;
  sig = (sig & ~mask) | ((value << lsb) & mask);
}

static int64_t sign_extend(uint64_t value, int width) {
  uint64_t sign = 1ull << (width - 1);
  return (int64_t)((value ^ sign) - sign);
}

// -----------------------------------------------------------------------------
// Harness
// -----------------------------------------------------------------------------

struct Observed {
  bool done;
  bool busy;
  int lag;
  int frac;
  int gain_i;
  int gain_q;
  int metric;
  bool not_found;
  bool wb_valid;
  int wb_delay;
  int wb_fraction;
  int wb_gain_i;
  int wb_gain_q;
  bool clear_valid;
  bool req_valid;
  int req_addr;
};

class Harness {
 public:
  explicit Harness(VerilatedContext *context)
      : dut(new Vkcf_dpd_align(context)), tx(4096), obs(4096) {
    dut->clk = 0;
    dut->rst_n = 0;
    dut->start = 0;
    dut->cfg = 0;
    clear_bits(dut->cap_cfg);
    clear_bits(dut->rd_rsp);
    dut->eval();
  }

  ~Harness() { dut->final(); }

  std::unique_ptr<Vkcf_dpd_align> dut;
  std::vector<Sample> tx;
  std::vector<Sample> obs;
  long cycle = 0;
  int errors = 0;
  int runs = 0;
  bool verbose = false;
  std::deque<std::pair<long, int>> pending;

  void fail(const std::string &what) {
    if (errors < 20) std::printf("error (cycle %ld): %s\n", cycle, what.c_str());
    ++errors;
  }

  void set_settings(const Settings &set) {
    uint64_t cfg = 0;
    set_bits(cfg, 0, 16, (uint64_t)set.floor);
    set_bits(cfg, 16, 10, (uint64_t)set.lag_count);
    set_bits(cfg, 26, 11, (uint64_t)(set.first_lag & 0x7ff));
    set_bits(cfg, 37, 1, set.write_back ? 1 : 0);
    dut->cfg = cfg;
    set_bits(dut->cap_cfg, 0, 18, (uint64_t)(set.gain_i & 0x3ffff));
    set_bits(dut->cap_cfg, 18, 18, (uint64_t)(set.gain_q & 0x3ffff));
    set_bits(dut->cap_cfg, 36, 6, (uint64_t)set.fraction);
    set_bits(dut->cap_cfg, 42, 10, (uint64_t)set.delay);
    // Fields the unit does not use get values of their own
    set_bits(dut->cap_cfg, 52, 16, 0xa5c3);
    set_bits(dut->cap_cfg, 68, 3, 0x5);
  }

  // Inputs for this cycle, outputs of this cycle, then the rising edge
  Observed step(bool start) {
    dut->start = start;
    clear_bits(dut->rd_rsp);
    if (!pending.empty() && pending.front().first == cycle) {
      int addr = pending.front().second;
      pending.pop_front();
      const int obs_lsb = 0;
      const int tx_lsb = 32 * LANES;
      for (int l = 0; l < LANES; ++l) {
        const Sample &t = tx[addr * LANES + l];
        const Sample &o = obs[addr * LANES + l];
        set_bits(dut->rd_rsp, tx_lsb + 32 * l, 16, (uint64_t)(t.i & 0xffff));
        set_bits(dut->rd_rsp, tx_lsb + 32 * l + 16, 16, (uint64_t)(t.q & 0xffff));
        set_bits(dut->rd_rsp, obs_lsb + 32 * l, 16, (uint64_t)(o.i & 0xffff));
        set_bits(dut->rd_rsp, obs_lsb + 32 * l + 16, 16, (uint64_t)(o.q & 0xffff));
      }
      set_bits(dut->rd_rsp, 64 * LANES, 1, 1);
    }
    dut->clk = 0;
    dut->eval();

    Observed seen;
    const auto &status = dut->status;
    seen.not_found = get_bits(status, 0, 1);
    seen.metric = (int)get_bits(status, 1, 16);
    seen.gain_i = (int)sign_extend(get_bits(status, 17, 18), 18);
    seen.gain_q = (int)sign_extend(get_bits(status, 35, 18), 18);
    seen.frac = (int)get_bits(status, 53, 6);
    seen.lag = (int)sign_extend(get_bits(status, 59, 11), 11);
    seen.done = get_bits(status, 70, 1);
    seen.busy = get_bits(status, 71, 1);
    uint64_t wb = dut->write_back;
    seen.wb_gain_i = (int)sign_extend(get_bits(wb, 0, 18), 18);
    seen.wb_gain_q = (int)sign_extend(get_bits(wb, 18, 18), 18);
    seen.wb_fraction = (int)get_bits(wb, 36, 6);
    seen.wb_delay = (int)get_bits(wb, 42, 10);
    seen.wb_valid = get_bits(wb, 52, 1);
    seen.clear_valid = dut->clear_valid;
    seen.req_valid = (dut->rd_req >> ADDR_W) & 1;
    seen.req_addr = dut->rd_req & ((1 << ADDR_W) - 1);
    if (seen.req_valid) {
      if (!seen.busy) fail("read request while idle");
      pending.push_back({cycle + RD_LAT, seen.req_addr});
    }

    dut->clk = 1;
    dut->eval();
    ++cycle;
    return seen;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    dut->eval();
    pending.clear();
    for (int c = 0; c < cycles; ++c) step(false);
    dut->rst_n = 1;
  }

  // One alignment from the start cycle to the completion cycle
  Result run(const Settings &set, bool start_while_busy = false) {
    Result expected = align_ref::align(tx, obs, set);
    set_settings(set);
    Observed first = step(true);
    if (first.busy) fail("start while busy");
    long start_cycle = cycle - 1;
    Observed seen;
    long limit = expected.cycles + 10;
    for (long c = 1; c <= limit; ++c) {
      bool extra = start_while_busy && c == 100;
      seen = step(extra);
      bool last = (c == expected.cycles);
      if (!seen.busy) fail("busy low at cycle s + " + std::to_string(c));
      if (seen.done != last) fail("done at cycle s + " + std::to_string(c));
      if (seen.wb_valid != (last && expected.write_back))
        fail("write_back.valid at cycle s + " + std::to_string(c));
      if (seen.clear_valid != (last && expected.write_back))
        fail("clear_valid at cycle s + " + std::to_string(c));
      if (seen.done) break;
    }
    if (cycle - 1 - start_cycle != expected.cycles)
      fail("run took " + std::to_string(cycle - 1 - start_cycle) + " cycles, expected " +
           std::to_string(expected.cycles));
    compare(seen, expected);
    ++runs;
    if (verbose)
      std::printf("run %d: range %d+%d peak %d lag %d frac %d gain %d %d metric %d nf %d wb %d "
                  "cycles %ld\n",
                  runs, set.first_lag, set.lag_count, expected.peak, seen.lag, seen.frac,
                  seen.gain_i, seen.gain_q, seen.metric, seen.not_found, seen.wb_valid,
                  expected.cycles);
    Observed after = step(false);
    if (after.busy || after.done) fail("busy or done after the completion cycle");
    compare(after, expected, false);
    return expected;
  }

  void compare(const Observed &seen, const Result &exp, bool with_write_back = true) {
    char line[400];
    bool same = seen.lag == exp.lag && seen.frac == exp.frac && seen.gain_i == exp.gain_i &&
                seen.gain_q == exp.gain_q && seen.metric == exp.metric &&
                seen.not_found == exp.not_found;
    if (!same) {
      std::snprintf(line, sizeof line,
                    "result lag %d frac %d gain %d %d metric %d nf %d, expected lag %d frac %d "
                    "gain %d %d metric %d nf %d (peak %d, u %d)",
                    seen.lag, seen.frac, seen.gain_i, seen.gain_q, seen.metric, seen.not_found,
                    exp.lag, exp.frac, exp.gain_i, exp.gain_q, exp.metric, exp.not_found,
                    exp.peak, exp.u);
      fail(line);
    }
    if (with_write_back && exp.write_back) {
      if (seen.wb_delay != exp.new_delay || seen.wb_fraction != exp.new_fraction ||
          seen.wb_gain_i != exp.new_gain_i || seen.wb_gain_q != exp.new_gain_q) {
        std::snprintf(line, sizeof line,
                      "write-back %d %d gain %d %d, expected %d %d gain %d %d", seen.wb_delay,
                      seen.wb_fraction, seen.wb_gain_i, seen.wb_gain_q, exp.new_delay,
                      exp.new_fraction, exp.new_gain_i, exp.new_gain_q);
        fail(line);
      }
    }
  }
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

static Settings default_settings() {
  Settings set = {};
  set.lanes = LANES;
  set.first_lag = -16;
  set.lag_count = 33;
  set.write_back = true;
  set.floor = 0x1000;
  set.delay = 0;
  set.fraction = 0;
  set.gain_i = 65536;
  set.gain_q = 0;
  return set;
}

static Settings range_around(Settings set, int centre, int count) {
  int first = centre - count / 2;
  first = std::max(-1024, std::min(first, 1024 - count));
  set.first_lag = first;
  set.lag_count = count;
  return set;
}

struct Targets {
  double delay = 0;
  double gain_db = 0;
  double phase_deg = 0;
  int integer_misses = 0;
  int runs = 0;
};

// Two runs with write-back per path, with the ranges software would use
static void accuracy(Harness &h, std::mt19937 &rng, int trials, Targets &worst) {
  using namespace align_signal;
  const double rate = LANES == 2 ? 983.04e6 : 491.52e6;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (int trial = 0; trial < trials; ++trial) {
    std::vector<Carrier> carriers;
    if (trial % 2 == 0 || LANES == 1)
      carriers = {{0.0, 100e6}};
    else
      carriers = {{-50e6, 100e6}, {50e6, 100e6}};
    auto spectrum = ofdm_spectrum(rate, carriers, rng);
    Path path;
    path.delay = 1.0 + 990.0 * uniform(rng);
    path.gain_db = -6.0 + 12.0 * uniform(rng);
    path.phase_deg = 360.0 * uniform(rng) - 180.0;
    path.snr_db = 45.0;
    path.rms = 0.12;
    Settings set = default_settings();
    for (int run = 0; run < 2; ++run) {
      captures(spectrum, path, set.delay, set.fraction, set.gain_i, set.gain_q, rng, h.tx,
               h.obs);
      Settings now = run == 0 ? range_around(set, (int)path.delay - set.delay, 512)
                              : range_around(set, 0, 16);
      Result res = h.run(now);
      if (res.not_found || !res.write_back) {
        h.fail("accuracy trial not found");
        break;
      }
      set.delay = res.new_delay;
      set.fraction = res.new_fraction;
      set.gain_i = res.new_gain_i;
      set.gain_q = res.new_gain_q;
    }
    double composed = set.delay + set.fraction / 64.0;
    std::complex<double> total = std::complex<double>(set.gain_i, set.gain_q) / 65536.0 *
                                 std::polar(std::pow(10.0, path.gain_db / 20),
                                            path.phase_deg * M_PI / 180);
    worst.delay = std::max(worst.delay, std::fabs(composed - path.delay));
    worst.gain_db = std::max(worst.gain_db, std::fabs(20 * std::log10(std::abs(total))));
    worst.phase_deg = std::max(worst.phase_deg, std::fabs(std::arg(total) * 180 / M_PI));
    if ((int)std::floor(composed + 1.0 / 128) != (int)std::floor(path.delay + 1.0 / 128) &&
        std::fabs(composed - path.delay) > 1.0 / 32)
      ++worst.integer_misses;
    ++worst.runs;
  }
}

static void fill_random(Harness &h, std::mt19937 &rng, int amplitude) {
  std::uniform_int_distribution<int> value(-amplitude, amplitude - 1);
  for (int n = 0; n < 4096; ++n) {
    h.tx[n] = {value(rng), value(rng)};
    h.obs[n] = {value(rng), value(rng)};
  }
}

// Paths at random delays with random ranges, floors and settings
static void random_runs(Harness &h, std::mt19937 &rng, int runs) {
  using namespace align_signal;
  const double rate = LANES == 2 ? 983.04e6 : 491.52e6;
  std::uniform_real_distribution<double> uniform(0.0, 1.0);
  for (int r = 0; r < runs; ++r) {
    Settings set = default_settings();
    int kind = (int)(rng() % 4);
    double delay = -1000.0 + 2000.0 * uniform(rng);
    set.delay = (int)(rng() % 1024);
    set.fraction = (int)(rng() % 64);
    set.gain_i = (int)(rng() % 262144) - 131072;
    set.gain_q = (int)(rng() % 262144) - 131072;
    set.write_back = rng() % 4 != 0;
    set.floor = (int)(rng() % 65536);
    if (rng() % 2) set.floor = (int)(rng() % 8192);
    if (kind == 3) {
      fill_random(h, rng, 1 << (rng() % 16));
    } else {
      std::vector<Carrier> carriers = {{(uniform(rng) - 0.5) * 0.3 * rate, 100e6}};
      auto spectrum = ofdm_spectrum(rate, carriers, rng);
      Path path;
      path.delay = std::fabs(delay);
      path.gain_db = -20.0 + 26.0 * uniform(rng);
      path.phase_deg = 360.0 * uniform(rng);
      path.snr_db = 20.0 + 40.0 * uniform(rng);
      path.rms = 0.02 + 0.2 * uniform(rng);
      captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
      if (delay < 0) std::swap(h.tx, h.obs);
    }
    int count = 3 + (int)(rng() % 510);
    int centre = (int)std::lround(delay) + (int)(rng() % 41) - 20;
    if (kind == 2) centre += (int)(rng() % 1000) - 500;
    set = range_around(set, centre, count);
    h.run(set);
  }
}

static void directed(Harness &h, std::mt19937 &rng) {
  Settings set = default_settings();

  // Full scale, largest sums of both signs, lag 0 unique
  for (int sign = 0; sign < 2; ++sign) {
    for (int n = 0; n < 4096; ++n) {
      h.obs[n] = {-32768, -32768};
      h.tx[n] = sign ? Sample{32767, 32767} : Sample{-32768, -32768};
    }
    h.tx[2560] = {0, 0};
    h.tx[1535] = {0, 0};
    set = default_settings();
    set.first_lag = -1;
    set.lag_count = 3;
    h.run(set);
  }

  // No transmit energy
  fill_random(h, rng, 4096);
  for (auto &s : h.tx) s = {0, 0};
  set = default_settings();
  h.run(set);

  // No observation energy
  fill_random(h, rng, 4096);
  for (auto &s : h.obs) s = {0, 0};
  h.run(set);

  // Noise alone, metric below the floor
  fill_random(h, rng, 8192);
  set = default_settings();
  set.floor = 0x1000;
  h.run(set);

  // Peak below and above the range
  using namespace align_signal;
  const double rate = LANES == 2 ? 983.04e6 : 491.52e6;
  auto spectrum = ofdm_spectrum(rate, {{0.0, 100e6}}, rng);
  Path path = {300.25, 0.0, 30.0, 45.0, 0.12};
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  set = range_around(default_settings(), 600, 100);
  h.run(set);
  set = range_around(default_settings(), 100, 100);
  h.run(set);

  // Write-back out of range, below zero and above 1023 63/64
  set = range_around(default_settings(), 300, 64);
  set.delay = 1000;
  h.run(set);
  path.delay = 1.0;
  path.phase_deg = -120.0;
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  std::swap(h.tx, h.obs);
  set = range_around(default_settings(), -1, 16);
  set.delay = 0;
  set.fraction = 0;
  h.run(set);

  // Widest ranges at both ends
  path.delay = 1010.5;
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  set = default_settings();
  set.first_lag = 512;
  set.lag_count = 512;
  h.run(set);
  std::swap(h.tx, h.obs);
  set.first_lag = -1024;
  set.lag_count = 512;
  set.write_back = false;
  h.run(set);

  // Largest observation gain, saturated write-back
  path = {20.3, -20.0, 75.0, 45.0, 0.1};
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  set = range_around(default_settings(), 20, 33);
  set.gain_i = 131071;
  set.gain_q = -131072;
  set.floor = 0;
  h.run(set);

  // A start while busy is ignored
  path = {7.7, 3.0, 10.0, 45.0, 0.1};
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  set = range_around(default_settings(), 8, 40);
  h.run(set, true);
}

// Reset in the middle of a run, then a start in the first cycle after it
static void reset_runs(Harness &h, std::mt19937 &rng) {
  using namespace align_signal;
  const double rate = LANES == 2 ? 983.04e6 : 491.52e6;
  auto spectrum = ofdm_spectrum(rate, {{0.0, 100e6}}, rng);
  Path path = {42.6, -2.0, 100.0, 45.0, 0.12};
  captures(spectrum, path, 0, 0, 65536, 0, rng, h.tx, h.obs);
  Settings set = range_around(default_settings(), 40, 64);
  long points[] = {5, 3000, 0};
  for (long stop : points) {
    h.set_settings(set);
    h.step(true);
    Result expected = align_ref::align(h.tx, h.obs, set);
    if (stop == 0) stop = expected.cycles - 300;  // inside the post-processing
    for (long c = 1; c < stop; ++c) h.step(false);
    h.dut->rst_n = 0;
    h.dut->eval();
    h.pending.clear();
    Observed seen = h.step(false);
    if (seen.busy || seen.done || seen.wb_valid || seen.clear_valid || seen.req_valid)
      h.fail("outputs during reset");
    if (seen.lag != 0 || seen.gain_i != 0 || seen.metric != 0 || seen.not_found)
      h.fail("result not cleared by reset");
    h.dut->rst_n = 1;
    h.run(set);
  }
}

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  int seed = 1;
  const char *arg = context->commandArgsPlusMatch("seed=");
  if (arg && *arg) seed = std::atoi(arg + 6);
  std::mt19937 rng(seed);

  Harness h(context.get());
  h.verbose = context->commandArgsPlusMatch("verbose")[0] != 0;
  h.reset(4);

  Targets worst;
  accuracy(h, rng, 6, worst);
  directed(h, rng);
  random_runs(h, rng, 12);
  reset_runs(h, rng);

  std::printf("%s seed %d: %d runs, %d accuracy paths, worst delay %.4f sample, gain %.4f dB, "
              "phase %.3f deg, integer misses %d\n",
              BUILD_NAME, seed, h.runs, worst.runs, worst.delay, worst.gain_db, worst.phase_deg,
              worst.integer_misses);
  if (worst.delay > 1.0 / 32 || worst.gain_db > 0.05 || worst.phase_deg > 0.5 ||
      worst.integer_misses > 0)
    h.fail("accuracy target missed");
  if (h.errors) {
    std::printf("FAIL %s seed %d: %d errors\n", BUILD_NAME, seed, h.errors);
    return 1;
  }
  std::printf("PASS %s seed %d\n", BUILD_NAME, seed);
  return 0;
}
