// =============================================================================
// tb_kcf_dpd_lut.cpp
// Table, swap and interpolation test against the cycle reference
// =============================================================================

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <memory>
#include <random>
#include <string>

#include "Vkcf_dpd_lut_tb.h"
#include "lut_ref.h"
#include "verilated.h"

// -----------------------------------------------------------------------------
// Constants
// -----------------------------------------------------------------------------

static const int LANES = TB_LANES;
static const int BRANCHES = TB_BRANCHES;
static const int ENTRIES = lut_ref::ENTRIES;
static const int LAST = lut_ref::LAST;
static const int POS_W = 17;
static const int FRAC_W = 10;
static const int COEF_W = 18;
static const int BRANCH_W = 7;
static const int GAIN_W = 2 * COEF_W;
static const int SETTINGS_LSB = BRANCHES * LANES * GAIN_W;
static const int TAG_LSB = SETTINGS_LSB + BRANCHES * BRANCH_W;
static const int COEF_MAX = (1 << (COEF_W - 1)) - 1;
static const int COEF_MIN = -(1 << (COEF_W - 1));
static const long CYCLES = 300000;

using Model = lut_ref::Model<LANES, BRANCHES>;
using lut_ref::Request;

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

static uint64_t pack_request(const Request &r) {
  return uint64_t(r.valid) << 47 | uint64_t(r.op & 7) << 44 | uint64_t(r.branch & 15) << 40 |
         uint64_t(r.entry & 127) << 33 | uint64_t(r.comp & 1) << 32 | r.wdata;
}

// -----------------------------------------------------------------------------
// Stimulus
// -----------------------------------------------------------------------------

enum Pattern { PATTERN_RANDOM, PATTERN_EXTREME, PATTERN_SMOOTH, PATTERN_FLAT, PATTERN_COUNT };

class Stimulus {
 public:
  explicit Stimulus(uint32_t seed) : rng_(seed) {}

  int uniform(int low, int high) { return std::uniform_int_distribution<int>(low, high)(rng_); }
  bool chance(double p) { return std::bernoulli_distribution(p)(rng_); }

  // Table contents of one branch, both components
  void table(Pattern pattern, int (&values)[ENTRIES][2]) {
    for (int comp = 0; comp < 2; comp++) {
      int value = uniform(COEF_MIN, COEF_MAX);
      const int flat = value;
      for (int entry = 0; entry < ENTRIES; entry++) {
        switch (pattern) {
          case PATTERN_EXTREME:
            value = ((entry + comp) % 2) ? COEF_MAX : COEF_MIN;
            if (chance(0.2)) value = chance(0.5) ? COEF_MAX : COEF_MIN;
            break;
          case PATTERN_SMOOTH:
            value = std::min(COEF_MAX, std::max(COEF_MIN, value + uniform(-3, 3)));
            break;
          case PATTERN_FLAT:
            value = flat;
            break;
          default:
            value = uniform(COEF_MIN, COEF_MAX);
            break;
        }
        values[entry][comp] = value;
      }
    }
  }

  Model::Position position() {
    Model::Position p;
    const int kind = uniform(0, 9);
    if (kind == 0) {
      p.index = LAST;
    } else if (kind == 1) {
      p.index = chance(0.5) ? 0 : LAST - 1;
    } else {
      p.index = uniform(0, LAST);
    }
    static const int fracs[8] = {0, 1, 511, 512, 513, 1022, 1023, 256};
    p.frac = chance(0.3) ? fracs[uniform(0, 7)] : uniform(0, (1 << FRAC_W) - 1);
    if (p.index == LAST) p.frac = 0;
    return p;
  }

 private:
  std::mt19937 rng_;
};

// -----------------------------------------------------------------------------
// Coverage of the run
// -----------------------------------------------------------------------------

struct Coverage {
  long checks = 0;
  long gains_checked = 0;
  long gains_unknown = 0;
  long steps = 0;
  long held = 0;
  long resets = 0;
  long mixed_flight = 0;
  long last_entry = 0;
  long reads_checked = 0;
  long access_after_reset = 0;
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
  auto dut = std::make_unique<Vkcf_dpd_lut_tb>(context.get());
  Stimulus stim(seed);
  Model model;
  Coverage cov;

  // Scripted requests go first, random ones fill the gaps
  std::deque<Request> script;

  auto fill_shadow = [&](bool all_enabled) {
    for (int branch = 0; branch < BRANCHES; branch++) {
      int values[ENTRIES][2];
      stim.table(Pattern(stim.uniform(0, PATTERN_COUNT - 1)), values);
      for (int entry = 0; entry < ENTRIES; entry++) {
        for (int comp = 0; comp < 2; comp++) {
          script.push_back(Request{true, lut_ref::OP_TABLE_WRITE, branch, entry, comp,
                                   uint32_t(values[entry][comp]) & 0x3FFFF});
        }
      }
      const uint32_t enable = all_enabled ? 1 : uint32_t(stim.uniform(0, 1));
      script.push_back(Request{true, lut_ref::OP_SETTING_WRITE, branch, 0, 0,
                               enable | uint32_t(stim.uniform(0, 7)) << 4 |
                                   uint32_t(stim.uniform(0, 7)) << 8 | (stim.chance(0.1) ? 0xFFFFF000u : 0)});
    }
    script.push_back(Request{true, lut_ref::OP_SWAP, 0, 0, 0, 1});
  };

  auto random_request = [&]() {
    Request r;
    r.valid = true;
    r.branch = stim.uniform(0, BRANCHES - 1);
    r.entry = stim.uniform(0, ENTRIES - 1);
    r.comp = stim.uniform(0, 1);
    const int pick = stim.uniform(0, 99);
    if (pick < 40) {
      r.op = lut_ref::OP_TABLE_WRITE;
      r.wdata = uint32_t(stim.uniform(COEF_MIN, COEF_MAX)) & 0x3FFFF;
      if (stim.chance(0.1)) r.wdata |= 0xFFFC0000u;
    } else if (pick < 65) {
      r.op = lut_ref::OP_TABLE_READ;
    } else if (pick < 75) {
      r.op = lut_ref::OP_SETTING_WRITE;
      r.wdata = uint32_t(stim.uniform(0, 0x7FF));
    } else if (pick < 85) {
      r.op = lut_ref::OP_SETTING_READ;
    } else {
      r.op = lut_ref::OP_SWAP;
    }
    return r;
  };

  // Both banks full and every branch enabled, then the other bank again
  fill_shadow(true);
  fill_shadow(true);

  Model::Positions positions{};
  double step_rate = 1.0;
  double request_rate = 0.5;
  int reset_left = 2;
  bool last_request = false;
  bool after_reset = false;
  long errors = 0;

  auto report = [&](long cycle, const char *what, long got, long want) {
    if (errors < 12) std::printf("cycle %ld: %s 0x%lx, expected 0x%lx\n", cycle, what, got, want);
    errors++;
  };

  dut->clk = 0;
  dut->rst_n = 0;
  dut->eval();

  for (long cycle = 0; cycle < CYCLES; cycle++) {
    if (cycle % 1009 == 0) {
      static const double rates[5] = {1.0, 1.0, 0.6, 0.2, 0.03};
      step_rate = rates[stim.uniform(0, 4)];
      request_rate = stim.chance(0.5) ? 0.5 : 0.1;
    }
    if (script.empty() && stim.chance(1.0 / 3000)) fill_shadow(stim.chance(0.7));
    if (reset_left == 0 && cycle > 5000 && stim.chance(1.0 / 20000)) {
      reset_left = stim.uniform(1, 3);
      cov.resets++;
    }

    // Inputs of this cycle. No request in a response cycle or in reset.
    const bool in_reset = reset_left > 0;
    const bool step = !in_reset && stim.chance(step_rate);
    Request request;
    if (!in_reset && !last_request && (after_reset || stim.chance(request_rate))) {
      if (!script.empty()) {
        request = script.front();
        script.pop_front();
      } else {
        request = random_request();
      }
      if (after_reset) cov.access_after_reset++;
    }
    for (int branch = 0; branch < BRANCHES; branch++) {
      for (int lane = 0; lane < LANES; lane++) positions[branch][lane] = stim.position();
    }
    const int bypass = stim.uniform(0, 1);

    dut->rst_n = !in_reset;
    dut->step = step;
    dut->bypass = bypass;
    dut->lut_req = pack_request(request);
    for (int branch = 0; branch < BRANCHES; branch++) {
      for (int lane = 0; lane < LANES; lane++) {
        const Model::Position &p = positions[branch][lane];
        put_bits(dut->pos, POS_W * (branch * LANES + lane), POS_W, uint64_t(p.index) << FRAC_W | p.frac);
      }
    }
    dut->eval();

    after_reset = false;
    if (in_reset) {
      model.reset();
      reset_left--;
      after_reset = reset_left == 0;
    } else {
      model.clock(step, request, bypass, positions);
      cov.steps += step;
      cov.held += !step;
    }
    last_request = request.valid;

    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();

    // Bank state and response
    const long status = long(dut->lut_status);
    if ((status >> 1 & 1) != model.active() || long(dut->active_bank) != model.active())
      report(cycle, "active bank", status >> 1 & 1, model.active());
    if ((status & 1) != long(model.pending())) report(cycle, "pending", status & 1, model.pending());
    if (long(dut->swap_done) != long(model.swap_done()))
      report(cycle, "swap done", dut->swap_done, model.swap_done());
    for (int branch = 0; branch < BRANCHES; branch++) {
      const lut_ref::Setting &s = model.setting(model.active(), branch);
      const long want = s.enable | s.data_delay << 1 | s.env_delay << 4;
      const long got = long(get_bits(dut->active_settings, BRANCH_W * branch, BRANCH_W));
      if (got != want) report(cycle, "active settings", got, want);
    }

    const Model::Response &rsp = model.response();
    const uint64_t rsp_word = dut->lut_rsp;
    if (long(rsp_word >> 33 & 1) != long(rsp.valid)) report(cycle, "response valid", rsp_word >> 33 & 1, rsp.valid);
    if (rsp.valid && long(rsp_word >> 32 & 1) != long(rsp.refused))
      report(cycle, "response refused", rsp_word >> 32 & 1, rsp.refused);
    if (rsp.valid && rsp.data_known) {
      cov.reads_checked++;
      if (uint32_t(rsp_word) != rsp.rdata) report(cycle, "read data", uint32_t(rsp_word), rsp.rdata);
    }

    // Output beat
    const Model::Stage &want = model.output();
    if (long(get_bits(dut->lut_out, TAG_LSB + 1, 1)) != want.bank)
      report(cycle, "output bank", get_bits(dut->lut_out, TAG_LSB + 1, 1), want.bank);
    if (long(get_bits(dut->lut_out, TAG_LSB, 1)) != want.bypass)
      report(cycle, "output bypass", get_bits(dut->lut_out, TAG_LSB, 1), want.bypass);
    if (want.bank != model.active()) cov.mixed_flight++;
    for (int branch = 0; branch < BRANCHES; branch++) {
      const lut_ref::Setting &s = want.settings[branch];
      const long setting = s.enable | s.data_delay << 1 | s.env_delay << 4;
      const long got = long(get_bits(dut->lut_out, SETTINGS_LSB + BRANCH_W * branch, BRANCH_W));
      if (got != setting) report(cycle, "output settings", got, setting);
      for (int lane = 0; lane < LANES; lane++) {
        if (!want.known[branch][lane]) {
          cov.gains_unknown++;
          continue;
        }
        cov.gains_checked++;
        for (int comp = 0; comp < 2; comp++) {
          const int got_gain =
              lut_ref::sign_extend(uint32_t(get_bits(dut->lut_out, GAIN_W * (branch * LANES + lane) + COEF_W * comp,
                                                     COEF_W)),
                                   COEF_W);
          if (got_gain != want.gain[branch][lane][comp])
            report(cycle, comp ? "gain Q" : "gain I", got_gain, want.gain[branch][lane][comp]);
        }
      }
    }
    cov.checks++;

    for (int branch = 0; branch < BRANCHES; branch++) {
      for (int lane = 0; lane < LANES; lane++) cov.last_entry += positions[branch][lane].index == LAST;
    }
  }

  dut->final();

  const Model::Counts &counts = model.counts();
  std::printf("checks %ld, steps %ld, held %ld, resets %ld, accesses right after reset %ld\n", cov.checks,
              cov.steps, cov.held, cov.resets, cov.access_after_reset);
  std::printf("gains checked %ld, not yet written %ld, outputs of the old bank after a swap %ld\n",
              cov.gains_checked, cov.gains_unknown, cov.mixed_flight);
  std::printf("swaps %ld, refused while pending %ld, refused unwritten %ld, writes refused %ld, reads checked %ld\n",
              counts.swaps, counts.refused_pending, counts.refused_unwritten, counts.writes_refused,
              cov.reads_checked);
  std::printf("positions at the last entry %ld, rounding ties %ld, differences at full range %ld\n",
              cov.last_entry, counts.rounding_ties, counts.extreme_diffs);

  const bool covered = cov.resets >= 3 && cov.mixed_flight > 0 && counts.swaps >= 4 && counts.refused_pending > 0 &&
                       counts.refused_unwritten > 0 && counts.writes_refused > 0 && cov.reads_checked > 0 &&
                       cov.last_entry > 0 && counts.rounding_ties > 0 && counts.extreme_diffs > 0 &&
                       cov.access_after_reset > 0 && cov.gains_checked > cov.gains_unknown;
  if (!covered) std::printf("error: a corner of the test was not reached\n");

  if (errors || !covered) {
    std::printf("FAIL: %ld mismatches\n", errors);
    return 1;
  }
  std::printf("PASS\n");
  return 0;
}
