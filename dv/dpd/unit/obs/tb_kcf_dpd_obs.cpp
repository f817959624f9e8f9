// =============================================================================
// tb_kcf_dpd_obs.cpp
// Capture unit test against an independent model
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vkcf_dpd_obs.h"
#include "obs_model.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Port packing
// -----------------------------------------------------------------------------

static const int BEAT_W = 32 * LANES;
static const int ADDR_W = LANES == 2 ? 11 : 12;

// The model's build must be the one Verilator elaborated
static_assert(sizeof(Vkcf_dpd_obs::tap_in_beat) == 4 * LANES,
              "testbench and RTL built for different lane counts");

struct Bits {
  std::vector<uint32_t> words = std::vector<uint32_t>(8, 0);

  void set(int lo, int width, uint64_t value) {
    for (int b = 0; b < width; b++) {
      const int bit = lo + b;
      const uint32_t mask = 1u << (bit % 32);
      if ((value >> b) & 1u) {
        words[bit / 32] |= mask;
      } else {
        words[bit / 32] &= ~mask;
      }
    }
  }

  uint64_t get(int lo, int width) const {
    uint64_t value = 0;
    for (int b = 0; b < width; b++) {
      const int bit = lo + b;
      value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << b;
    }
    return value;
  }
};

template <typename Port>
static void drive(Port& port, const Bits& bits) {
  if constexpr (std::is_integral<Port>::value) {
    port = Port(uint64_t(bits.words[0]) | (uint64_t(bits.words[1]) << 32));
  } else {
    for (size_t k = 0; k < sizeof(port) / 4; k++) port[k] = bits.words[k];
  }
}

template <typename Port>
static Bits sample(const Port& port) {
  Bits bits;
  if constexpr (std::is_integral<Port>::value) {
    bits.words[0] = uint32_t(uint64_t(port));
    bits.words[1] = uint32_t(uint64_t(port) >> 32);
  } else {
    for (size_t k = 0; k < sizeof(port) / 4; k++) bits.words[k] = port[k];
  }
  return bits;
}

static int sext(uint64_t value, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int(int64_t(value ^ sign) - int64_t(sign));
}

static Bits pack_beat(const Iq* beat) {
  Bits bits;
  for (int l = 0; l < LANES; l++) {
    bits.set(32 * l, 16, uint64_t(beat[l].i) & 0xFFFF);
    bits.set(32 * l + 16, 16, uint64_t(beat[l].q) & 0xFFFF);
  }
  return bits;
}

static Iq unpack_lane(const Bits& bits, int lo) {
  Iq x;
  x.i = sext(bits.get(lo, 16), 16);
  x.q = sext(bits.get(lo + 16, 16), 16);
  return x;
}

static Bits pack_cfg(const CapCfg& c) {
  Bits bits;
  bits.set(0, 18, uint64_t(c.gain_i) & 0x3FFFF);
  bits.set(18, 18, uint64_t(c.gain_q) & 0x3FFFF);
  bits.set(36, 6, uint64_t(c.fdelay));
  bits.set(42, 10, uint64_t(c.idelay));
  bits.set(52, 16, uint64_t(c.level));
  bits.set(68, 2, uint64_t(c.trigger));
  bits.set(70, 1, uint64_t(c.tap));
  return bits;
}

// -----------------------------------------------------------------------------
// Bench
// -----------------------------------------------------------------------------

struct Bench {
  VerilatedContext* context;
  std::unique_ptr<Vkcf_dpd_obs> dut;
  ObsModel model;
  std::mt19937_64 rng;
  int errors = 0;
  int64_t words_checked = 0;
  int64_t zero_reads = 0;
  int captures = 0;
  int aborts = 0;

  // Register values the unit reads
  CapCfg cfg;

  // Moves outside a capture, as probabilities
  double p_step = 1.0;
  double p_tap_valid = 1.0;
  double p_orx = 1.0;

  // Capture cycle at which one stream misses a move, or -1
  int64_t miss_at = -1;
  bool miss_tap = true;
  bool keep_start = true;

  // Cycle at which one stream misses a move in any state, or -1
  int64_t gap_at = -1;

  // Inputs of the last cycle
  CycleIn last;

  // Per-cycle extras set by a test
  std::function<void(CycleIn&)> shape;
  std::function<Iq()> tx_source;

  explicit Bench(VerilatedContext* ctx) : context(ctx), dut(new Vkcf_dpd_obs(ctx)) {
    tx_source = [this]() { return random_iq(32767); };
  }

  int uniform(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
  bool chance(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  Iq random_iq(int scale) {
    Iq x;
    x.i = uniform(-scale - 1, scale);
    x.q = uniform(-scale - 1, scale);
    return x;
  }

  void error(const char* what) {
    if (errors < 10) printf("  mismatch at cycle %lld: %s\n", (long long)model.cycle(), what);
    errors++;
  }

  void reset(int cycles) {
    dut->rst_n = 0;
    dut->clk = 0;
    dut->eval();
    model.reset();
    for (int c = 0; c < cycles; c++) {
      dut->clk = 1;
      dut->eval();
      dut->clk = 0;
      dut->eval();
    }
    dut->rst_n = 1;
    dut->eval();
  }

  CycleIn idle() {
    CycleIn in;
    in.cfg = cfg;
    return in;
  }

  // One cycle with random stream moves and data
  void cycle(CycleIn in) {
    in.cfg = cfg;
    in.step = chance(p_step);
    in.tap_valid = chance(p_tap_valid);
    in.orx_valid = chance(p_orx);
    for (int l = 0; l < LANES; l++) {
      in.tap_in[l] = tx_source();
      in.tap_out[l] = random_iq(32767);
      in.orx[l] = random_iq(32767);
      in.amp[l] = amplitude(in.tap_in[l]);
    }
    in.tap_user = chance(0.01);
    if (shape) shape(in);

    if (model.state() == ObsModel::CAPTURE) {
      in.step = in.tap_valid = in.orx_valid = true;
      if (model.cycle() - model.start_cycle() == miss_at) {
        if (miss_tap) {
          in.step = false;
        } else {
          in.orx_valid = false;
        }
      }
    }
    if (keep_start && model.would_start(in)) in.orx_valid = true;
    if (model.cycle() == gap_at) {
      if (miss_tap) {
        in.step = false;
      } else {
        in.orx_valid = false;
      }
    }
    last = in;
    clock(in);
  }

  void clock(const CycleIn& in) {
    Iq tap_in[LANES];
    Iq tap_out[LANES];
    Iq orx[LANES];
    Bits amp;
    for (int l = 0; l < LANES; l++) {
      tap_in[l] = in.tap_in[l];
      tap_out[l] = in.tap_out[l];
      orx[l] = in.orx[l];
      amp.set(16 * l, 16, uint64_t(in.amp[l]));
    }
    dut->step = in.step;
    dut->tap_valid = in.tap_valid;
    drive(dut->tap_in_beat, pack_beat(tap_in));
    drive(dut->tap_out_beat, pack_beat(tap_out));
    drive(dut->tap_amp, amp);
    dut->tap_user = in.tap_user;
    dut->orx_valid = in.orx_valid;
    drive(dut->orx_beat, pack_beat(orx));
    dut->ext_trigger = in.ext_trigger;
    drive(dut->cfg, pack_cfg(in.cfg));
    dut->cmd = (in.arm ? 4 : 0) | (in.trigger ? 2 : 0);
    dut->clear_valid = in.clear_valid;
    Bits request;
    request.set(0, ADDR_W, uint64_t(in.rd_addr));
    request.set(ADDR_W, 1, in.rd_valid ? 1 : 0);
    drive(dut->rd_req, request);

    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    model.clock(in);
    if (model.status().done) captures++;
    if (model.status().aborting) aborts++;
    check();
  }

  Status dut_status() const {
    const Bits status = sample(dut->status);
    Status got;
    got.aborting = status.get(0, 1);
    got.done = status.get(1, 1);
    got.aborted = status.get(2, 1);
    got.valid = status.get(3, 1);
    got.capturing = status.get(4, 1);
    got.armed = status.get(5, 1);
    return got;
  }

  void check() {
    const Status got = dut_status();
    if (!(got == model.status())) {
      char text[160];
      const Status want = model.status();
      snprintf(text, sizeof(text), "status %d%d%d%d%d%d, model %d%d%d%d%d%d", got.armed,
               got.capturing, got.valid, got.aborted, got.done, got.aborting, want.armed,
               want.capturing, want.valid, want.aborted, want.done, want.aborting);
      error(text);
    }

    // Held settings, which the alignment composes with
    const Bits held = sample(dut->settings);
    const Bits want_held = pack_cfg(model.settings());
    if (held.get(0, 64) != want_held.get(0, 64) || held.get(64, 7) != want_held.get(64, 7)) {
      error("held settings");
    }

    const Bits response = sample(dut->rd_rsp);
    const bool valid = response.get(2 * BEAT_W, 1) != 0;
    ObsModel::Response due;
    const bool expected = model.response_due(due) && due.valid;
    if (valid != expected) {
      error("read response valid");
      return;
    }
    if (!valid) return;
    for (int l = 0; l < LANES; l++) {
      const Iq tx = unpack_lane(response, BEAT_W + 32 * l);
      const Iq obs = unpack_lane(response, 32 * l);
      if (due.zero) {
        if (tx != Iq{} || obs != Iq{}) error("read during a capture is not zero");
        zero_reads++;
      } else if (due.known) {
        const int word = LANES * due.addr + l;
        if (tx != model.tx_words()[word]) {
          char text[160];
          snprintf(text, sizeof(text), "tx word %d: %d %d, model %d %d", word, tx.i, tx.q,
                   model.tx_words()[word].i, model.tx_words()[word].q);
          error(text);
        }
        if (obs != model.obs_words()[word]) {
          char text[160];
          snprintf(text, sizeof(text), "obs word %d: %d %d, model %d %d", word, obs.i, obs.q,
                   model.obs_words()[word].i, model.obs_words()[word].q);
          error(text);
        }
        words_checked++;
      }
    }
  }

  void run(int cycles) {
    for (int c = 0; c < cycles; c++) cycle(idle());
  }

  void arm() {
    CycleIn in = idle();
    in.arm = true;
    cycle(in);
  }

  void software_trigger() {
    CycleIn in = idle();
    in.trigger = true;
    cycle(in);
  }

  // Runs until the capture ends, or gives up after a bound
  bool wait_end(int64_t bound) {
    for (int64_t c = 0; c < bound; c++) {
      const Status s = model.status();
      if (!s.armed && !s.capturing) return true;
      cycle(idle());
    }
    return false;
  }

  // Reads every beat of both RAMs with random gaps
  void read_all() {
    int addr = 0;
    while (addr < CAP_BEATS) {
      CycleIn in = idle();
      if (chance(0.8)) {
        in.rd_valid = true;
        in.rd_addr = addr++;
      }
      cycle(in);
    }
    run(RD_LAT + 1);
  }

  CapCfg random_cfg(int trigger) {
    CapCfg c;
    c.tap = uniform(0, 1);
    c.trigger = trigger;
    c.level = uniform(0, 0xFFFF);
    const int pick = uniform(0, 5);
    c.idelay = pick == 0 ? 0 : pick == 1 ? 1 : pick == 2 ? 1023 : uniform(0, 1023);
    c.fdelay = uniform(0, 63);
    c.gain_i = uniform(-131072, 131071);
    c.gain_q = uniform(-131072, 131071);
    return c;
  }
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

using Test = std::function<bool(Bench&, std::string&)>;

// Fill rule bound: D + 8 samples, plus the capture itself and slack
static const int64_t CAPTURE_BOUND = 4 * 4200 + 4 * 1031;

static bool capture_and_read(Bench& b) {
  if (!b.wait_end(CAPTURE_BOUND)) {
    b.error("capture did not end");
    return false;
  }
  if (!b.model.status().valid) {
    b.error("capture did not complete");
    return false;
  }
  b.read_all();
  return true;
}

static bool test_identity(Bench& b, std::string& note) {
  b.cfg = CapCfg{};
  b.arm();
  b.software_trigger();
  if (!capture_and_read(b)) return false;
  for (int k = 0; k < 16; k++) {
    if (b.model.tx_words()[k] == Iq{} && b.model.obs_words()[k] == Iq{}) {
      b.error("identity capture holds zero words");
      break;
    }
  }
  note = "lane " + std::to_string(b.model.start_lane());
  return b.captures == 1;
}

static bool test_settings(Bench& b, std::string& note) {
  b.p_step = 0.8;
  b.p_tap_valid = 0.9;
  b.p_orx = 0.7;
  const int rounds = 8;
  for (int r = 0; r < rounds; r++) {
    b.cfg = b.random_cfg(TRIG_SOFTWARE);
    if (r == 0) b.cfg.idelay = 1023;
    if (r == 1) b.cfg.idelay = 1;
    if (r == 2) b.cfg.idelay = 0;
    b.arm();
    b.run(b.uniform(0, 1500));
    b.software_trigger();
    if (!capture_and_read(b)) return false;

    // Register writes after the capture wait for the next arm
    b.cfg = b.random_cfg(TRIG_SOFTWARE);
    b.run(b.uniform(1, 200));
  }
  note = "captures " + std::to_string(b.captures);
  return b.captures == rounds;
}

static bool test_external(Bench& b, std::string& note) {
  b.p_step = 0.9;
  b.p_orx = 0.9;
  for (int r = 0; r < 3; r++) {
    b.cfg = b.random_cfg(TRIG_EXTERNAL);
    b.arm();
    b.software_trigger();
    b.run(b.uniform(1200, 2000));
    if (!b.model.status().armed) b.error("a software trigger started an external capture");
    CycleIn in = b.idle();
    in.ext_trigger = true;
    b.cycle(in);
    if (!capture_and_read(b)) return false;
  }
  note = "captures " + std::to_string(b.captures);
  return b.captures == 3;
}

static bool test_marker(Bench& b, std::string& note) {
  int64_t markers = 0;
  b.shape = [&](CycleIn& in) {
    in.tap_user = b.chance(0.002);
    markers += in.tap_user;
  };
  for (int r = 0; r < 3; r++) {
    b.cfg = b.random_cfg(TRIG_MARKER);
    b.arm();
    if (!capture_and_read(b)) return false;
  }
  note = "markers " + std::to_string(markers);
  return b.captures == 3;
}

static bool test_level(Bench& b, std::string& note) {
  // Quiet signal with rare peaks, so a level capture can start at either lane
  int lane_one = 0;
  b.tx_source = [&]() {
    return b.chance(0.003) ? b.random_iq(32767) : b.random_iq(2000);
  };
  for (int r = 0; r < 6; r++) {
    b.cfg = b.random_cfg(TRIG_LEVEL);
    b.cfg.level = b.uniform(9000, 40000);
    b.arm();
    if (!capture_and_read(b)) return false;
    lane_one += b.model.start_lane();
  }
  note = "lane 1 starts " + std::to_string(lane_one);
  return b.captures == 6 && (LANES == 1 || lane_one > 0);
}

static bool test_abort(Bench& b, std::string& note) {
  const int64_t last = PIPE_DELAY + CAP_BEATS - 1;
  const int64_t points[] = {1, 2, PIPE_DELAY, 700, last - 1, last};
  int expected = 0;
  for (int64_t at : points) {
    for (int kind = 0; kind < 2; kind++) {
      b.cfg = b.random_cfg(TRIG_SOFTWARE);
      b.cfg.trigger = TRIG_SOFTWARE;
      b.miss_at = at;
      b.miss_tap = kind == 0;
      b.arm();
      b.software_trigger();
      if (!b.wait_end(CAPTURE_BOUND)) b.error("aborted capture did not end");
      expected++;
      if (!b.model.status().aborted) b.error("capture not aborted");
      b.run(20);
    }
  }

  // Observation missing in the start cycle
  b.miss_at = -1;
  b.keep_start = false;
  b.p_orx = 0.0;
  b.cfg = CapCfg{};
  b.arm();
  b.software_trigger();
  b.run(40);
  expected++;
  b.keep_start = true;
  b.p_orx = 1.0;

  // A complete capture afterwards
  b.arm();
  b.software_trigger();
  if (!capture_and_read(b)) return false;
  note = "aborts " + std::to_string(b.aborts);
  return b.aborts == expected && b.captures == 1;
}

static bool test_reset(Bench& b, std::string& note) {
  b.p_step = 0.9;
  b.p_orx = 0.9;
  for (int r = 0; r < 3; r++) {
    b.cfg = b.random_cfg(TRIG_SOFTWARE);
    b.arm();
    b.software_trigger();
    int depth = b.uniform(1, CAP_BEATS + PIPE_DELAY - 2);
    for (int c = 0; c < 12000 && !(b.model.status().capturing && depth-- <= 0); c++) {
      b.cycle(b.idle());
    }
    if (!b.model.status().capturing) b.error("no capture to reset");
    b.reset(b.uniform(1, 4));

    // Arm in the first cycle after reset
    b.cfg = b.random_cfg(TRIG_SOFTWARE);
    b.arm();
    b.software_trigger();
    if (!capture_and_read(b)) return false;
  }
  note = "captures " + std::to_string(b.captures);
  return b.captures == 3 && b.aborts == 0;
}

static bool test_events(Bench& b, std::string& note) {
  // Arm and trigger in one cycle, the trigger is ignored
  b.cfg = CapCfg{};
  {
    CycleIn in = b.idle();
    in.arm = true;
    in.trigger = true;
    b.cycle(in);
  }
  b.run(1200);
  if (!b.model.status().armed) b.error("a trigger in the arm cycle was taken");

  // Reads during a capture return zero, and an arm stops the capture
  b.software_trigger();
  for (int c = 0; c < 600; c++) {
    CycleIn in = b.idle();
    in.rd_valid = b.chance(0.5);
    in.rd_addr = b.uniform(0, CAP_BEATS - 1);
    b.cycle(in);
  }
  b.arm();
  if (b.model.status().capturing) b.error("arm did not stop the capture");

  // A complete capture, then clear_valid and arm in one cycle
  b.software_trigger();
  if (!capture_and_read(b)) return false;
  {
    CycleIn in = b.idle();
    in.arm = true;
    in.clear_valid = true;
    b.cycle(in);
  }

  // Arm in the last write cycle, no done
  b.software_trigger();
  while (!b.model.status().capturing) b.cycle(b.idle());
  const int64_t last = b.model.start_cycle() + PIPE_DELAY + b.model.start_lane() + CAP_BEATS - 1;
  while (b.model.cycle() < last) b.cycle(b.idle());
  b.arm();
  if (b.model.status().done || b.model.status().valid) b.error("capture completed under arm");

  // clear_valid after a completed capture
  b.software_trigger();
  if (!capture_and_read(b)) return false;
  {
    CycleIn in = b.idle();
    in.clear_valid = true;
    b.cycle(in);
  }
  if (b.model.status().valid) b.error("clear_valid left the capture valid");

  // Reads while idle and armed return the RAM words
  b.read_all();
  note = "zero reads " + std::to_string(b.zero_reads);
  return b.captures == 2 && b.zero_reads > 0;
}

static bool test_saturation(Bench& b, std::string& note) {
  // Full-scale words in sign patterns that drive both products past full scale
  b.tx_source = [&]() {
    Iq x;
    x.i = b.chance(0.5) ? 32767 : -32768;
    x.q = b.chance(0.5) ? 32767 : -32768;
    return x;
  };
  for (int r = 0; r < 3; r++) {
    b.cfg = b.random_cfg(TRIG_SOFTWARE);
    b.cfg.fdelay = 32;
    b.cfg.gain_i = r == 0 ? 131071 : -131072;
    b.cfg.gain_q = r == 2 ? 131071 : -131072;
    b.arm();
    b.software_trigger();
    if (!capture_and_read(b)) return false;
  }
  int limited = 0;
  for (const Iq& w : b.model.tx_words()) limited += (w.i == 32767 || w.i == -32768);
  note = "limited tx words " + std::to_string(limited);
  return b.captures == 3 && limited > 0;
}

// Cycle numbers below come from the capture document and are compared with
// the unit's own status outputs, beside the model.
static bool test_fill(Bench& b, std::string& note) {
  struct Case {
    int delay;
    double tap_rate;
  };
  const Case cases[] = {{3, 1.0}, {100, 1.0}, {1023, 1.0}, {100, 0.5}, {3, 0.3}};
  std::string starts;
  for (const Case& c : cases) {
    b.cfg = CapCfg{};
    b.cfg.idelay = c.delay;
    b.p_tap_valid = 1.0;
    const int64_t armed_at = b.model.cycle();
    b.arm();
    b.p_tap_valid = c.tap_rate;

    // Fill count of each cycle, from the tap moves of the cycles before it
    int64_t fill = 0;
    int64_t start = -1;
    for (int64_t guard = 0; guard < 8000 && start < 0; guard++) {
      const int64_t now = b.model.cycle();
      CycleIn in = b.idle();
      in.trigger = now == armed_at + 3;
      b.cycle(in);
      const bool moved = b.last.step && b.last.tap_valid;
      const bool may_start = now >= armed_at + 3 && moved && fill >= c.delay + FILL_MARGIN;
      if (moved) fill += LANES;

      const Status s = b.dut_status();
      if (may_start) start = now;
      if (s.capturing != may_start || s.armed == may_start) {
        b.error("start cycle differs from the fill rule");
        return false;
      }
    }
    if (start < 0) {
      b.error("no start");
      return false;
    }
    if (c.tap_rate == 1.0 && start != armed_at + 1 + (c.delay + FILL_MARGIN + LANES - 1) / LANES) {
      b.error("start cycle with every tap moving");
    }
    starts += (starts.empty() ? "" : " ") + std::to_string(start - armed_at);
    b.p_tap_valid = 1.0;
    if (!capture_and_read(b)) return false;
  }
  note = "starts after arm " + starts;
  return b.captures == 5;
}

static bool test_window(Bench& b, std::string& note) {
  // Last beat cycle c_end - c0 of a lane 0 start, from the build table
  const int64_t last_beat = LANES == 2 ? 2058 : 4107;

  b.cfg = CapCfg{};
  b.cfg.idelay = 3;

  // Complete capture, timed on the status outputs alone
  b.arm();
  b.software_trigger();
  int64_t first = -1;
  int64_t capturing = 0;
  int64_t done_at = -1;
  int dones = 0;
  for (int64_t guard = 0; guard < 6000 && dones == 0; guard++) {
    b.cycle(b.idle());
    const Status s = b.dut_status();
    const int64_t shown = b.model.cycle();
    if (s.capturing) {
      if (first < 0) first = shown;
      capturing++;
    }
    if (s.done) {
      done_at = shown;
      dones++;
      if (!s.valid) b.error("done without valid");
    } else if (s.valid) {
      b.error("valid before done");
    }
  }
  if (capturing != last_beat || done_at != first + last_beat) {
    char text[120];
    snprintf(text, sizeof(text), "capturing %lld cycles, done %lld cycles after the first",
             (long long)capturing, (long long)(done_at - first));
    b.error(text);
  }
  b.read_all();

  // Gaps at the end of the large build's window, at c_end and after it
  const int64_t offsets[] = {2059, last_beat, last_beat + 1};
  int expected_aborts = 0;
  for (int64_t offset : offsets) {
    for (int kind = 0; kind < 2; kind++) {
      b.miss_tap = kind == 0;
      b.arm();
      b.software_trigger();
      while (!b.model.status().capturing) b.cycle(b.idle());
      b.gap_at = b.model.start_cycle() + offset;
      if (!b.wait_end(CAPTURE_BOUND)) b.error("capture did not end");
      const bool abort = offset <= last_beat;
      expected_aborts += abort;
      const Status s = b.dut_status();
      if (s.aborted != abort || s.valid == abort) b.error("gap outcome");
      b.run(4);
      b.gap_at = -1;
    }
  }
  note = "capturing " + std::to_string(capturing) + " cycles";
  return b.captures == 7 - expected_aborts && b.aborts == expected_aborts;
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

  const std::vector<std::pair<std::string, Test>> tests = {
      {"identity", test_identity}, {"settings", test_settings},
      {"external", test_external}, {"marker", test_marker},
      {"level", test_level},       {"abort", test_abort},
      {"reset", test_reset},       {"events", test_events},
      {"saturation", test_saturation},
      {"fill", test_fill},         {"window", test_window},
  };

  printf("kcf_dpd_obs unit test, %d lane%s, seed %llu\n", LANES, LANES > 1 ? "s" : "",
         (unsigned long long)seed);

  int passed = 0;
  int failed = 0;
  for (size_t k = 0; k < tests.size(); k++) {
    const std::string& name = tests[k].first;
    if (!only.empty() && ("," + only + ",").find("," + name + ",") == std::string::npos) continue;
    Bench bench(context.get());
    bench.rng.seed(seed * 1000 + k);
    bench.reset(3);
    std::string note;
    const bool covered = tests[k].second(bench, note);
    const bool ok = covered && bench.errors == 0;
    printf("%-11s %s  cycles %lld, words %lld, mismatches %d%s%s\n", name.c_str(),
           ok ? "pass" : "FAIL", (long long)bench.model.cycle(),
           (long long)bench.words_checked, bench.errors, note.empty() ? "" : ", ",
           note.c_str());
    bench.dut->final();
    if (ok) {
      passed++;
    } else {
      failed++;
    }
  }

  printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
