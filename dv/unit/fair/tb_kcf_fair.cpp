// =============================================================================
// tb_kcf_fair.cpp
// Weight loop against a cycle model of its specification
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_fair.h"
#include "fair_model.h"
#include "fair_ref.h"
#include "verilated.h"

namespace {

// -----------------------------------------------------------------------------
// Build constants and stimulus timing
// -----------------------------------------------------------------------------

using fairmodel::CarrierEntry;
using fairmodel::Context;
using fairmodel::Inputs;
using fairmodel::Model;
using fairmodel::kCarriers;
using fairmodel::kDeadline;
using fairmodel::kEnergyDelay;
using fairmodel::kInjectDelay;
using fairmodel::kSlots;

constexpr int kEnergyBits = 34;
constexpr int kCtxBits = 26;
constexpr int kCarrierBits = 53;
constexpr int kBandSumBits = 52;

// The update reads F_k of the last carrier up to this many cycles after its start
constexpr int kLastBandRead = 62 + 61 * (kCarriers - 1);

// Band sums port, from the least significant field
constexpr int kSumsBand = kCarriers;
constexpr int kSumsTotal = kSumsBand + kBandSumBits * kCarriers;
constexpr int kSumsWin = kSumsTotal + kBandSumBits;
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
// Stimulus
// -----------------------------------------------------------------------------

struct Report {
  int64_t at;
  std::vector<std::pair<int, uint32_t>> beats;
};

// Energy of one output beat on its way to the unit
struct Inject {
  int64_t at;
  bool start;
  uint64_t energy;
};

struct Bench {
  Vkcf_fair top;
  Model model;
  Inputs in;
  std::mt19937_64 rng;
  int64_t cycle = 0;
  int failures = 0;

  // Window and pulse state seen by the unit
  int64_t beat = 0;
  int64_t next_marker = 0;
  int win = 0;
  bool active_bank = false;
  bool ctl_enable = true;
  bool silent = false;
  std::vector<int> beat_win;  // window parity of every beat
  std::vector<bool> beat_live;
  std::deque<Inject> injects;

  // Band sums of the ended window, due when the beat count reaches sums_beat
  int64_t start_beat = 0;
  int64_t sums_beat = -1;
  int sums_parity = 0;
  bool next_sums_early = false;
  int64_t last_start = -1;
  int64_t last_update = -1;
  int64_t last_commit = -1;
  int64_t sums_in_update = 0;

  // Pulse build emulation
  enum class Build { Idle, Weights, Bank, Run, Ready } build = Build::Idle;
  int64_t build_at = 0;
  bool commit_pending = false;
  std::deque<Report> reports;
  std::vector<std::pair<int, uint32_t>> report_beats;
  int64_t window_count = 0;

  explicit Bench(uint64_t seed) : rng(seed) {}

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng); }
  int64_t range(int64_t lo, int64_t hi) {
    return std::uniform_int_distribution<int64_t>(lo, hi)(rng);
  }

  void fail(const std::string& what) {
    if (failures < 20) std::printf("cycle %lld: %s\n", (long long)cycle, what.c_str());
    failures++;
  }

  void drive() {
    top.en = in.en;
    top.in_win = in.in_win;
    top.window_start = in.window_start;
    top.ctx = 0;
    for (int p = 0; p < 2; p++) {
      put(top.ctx, p * kCtxBits + 0, 1, in.ctx[p].bank_valid);
      put(top.ctx, p * kCtxBits + 1, 1, in.ctx[p].bank);
      put(top.ctx, p * kCtxBits + 25, 1, in.ctx[p].enable);
    }
    top.commit_request = in.commit_request;
    top.commit_open = in.commit_open;
    for (int k = 0; k < kCarriers; k++) {
      const CarrierEntry* tables[2] = {&in.active[k], &in.shadow[k]};
      for (int t = 0; t < 2; t++) {
        const CarrierEntry& e = *tables[t];
        auto& port = t == 0 ? top.table_active : top.table_shadow;
        put(port, k * kCarrierBits + 0, 32, e.offset);
        put(port, k * kCarrierBits + 32, 16, e.budget);
        put(port, k * kCarrierBits + 48, 4, e.slot);
        put(port, k * kCarrierBits + 52, 1, e.enable);
      }
    }
    top.pass_start = in.pass_start;
    top.pass_bank = in.pass_bank;
    top.inject = 0;
    put(top.inject, 0, kEnergyBits, in.inject_energy);
    put(top.inject, kEnergyBits, 1, in.inject_start);
    for (int k = 0; k < kCarriers; k++) {
      put(top.band_sums, k, 1, in.sums_empty[k]);
      put(top.band_sums, kSumsBand + kBandSumBits * k, kBandSumBits, in.sums_band[k]);
    }
    put(top.band_sums, kSumsTotal, kBandSumBits, in.sums_total);
    put(top.band_sums, kSumsWin, 1, uint64_t(in.sums_win));
    put(top.band_sums, kSumsDone, 1, in.sums_done);
    put(top.fairctl, 0, 16, in.controls.step);
    put(top.fairctl, 16, 16, uint64_t(in.controls.ceiling_lw) & 0xFFFF);
    put(top.fairctl, 32, 16, uint64_t(in.controls.floor_lw) & 0xFFFF);
    for (int s = 0; s < kSlots; s++) put(top.slot_energy, s * 24, 24, in.energy[s]);
    top.pwr_valid = in.pwr_valid;
    top.pwr = 0;
    put(top.pwr, 0, 32, in.pwr_power);
    put(top.pwr, 32, 3, uint64_t(in.pwr_carrier));
    put(top.pwr, 35, 1, in.pwr_last);
  }

  void compare() {
    for (int k = 0; k < kCarriers; k++) {
      if (get(top.car_power, 32 * k, 32) != model.power[k]) fail("car_power " + std::to_string(k));
      const int64_t evm = int16_t(get(top.car_evm, 16 * k, 16));
      if (evm != model.evm[k]) {
        fail("car_evm " + std::to_string(k) + " " + std::to_string(evm) + " expected " +
             std::to_string(model.evm[k]));
      }
      const int64_t logw = int16_t(get(top.car_logw, 16 * k, 16));
      if (logw != model.logw[k]) {
        fail("car_logw " + std::to_string(k) + " " + std::to_string(logw) + " expected " +
             std::to_string(model.logw[k]));
      }
      if (get(top.car_weight, 18 * k, 18) != model.weight[k]) {
        fail("car_weight " + std::to_string(k) + " " +
             std::to_string(get(top.car_weight, 18 * k, 18)) + " expected " +
             std::to_string(model.weight[k]));
      }
    }
    if (bool(top.evt_missing_report) != model.missing) fail("evt_missing_report");
    if (bool(top.evt_quiet_window) != model.quiet) fail("evt_quiet_window");
    if (bool(top.evt_zero_power) != model.zero) fail("evt_zero_power");
    if (bool(top.evt_empty_band) != model.empty) fail("evt_empty_band");
    if (bool(top.evt_sideband_index) != model.sideband) fail("evt_sideband_index");
    if (!top.pwr_ready) fail("pwr_ready low");
  }

  // Random table with a few enabled carriers
  std::vector<CarrierEntry> random_table() {
    std::vector<CarrierEntry> t(kCarriers);
    for (int k = 0; k < kCarriers; k++) {
      t[k].enable = uniform() < 0.7;
      t[k].slot = uint32_t(range(0, 15));
      t[k].budget = uniform() < 0.05 ? 0 : uint32_t(range(1500, 9000));
      t[k].offset = uint32_t(rng());
    }
    return t;
  }

  void plan_report() {
    Report r;
    const double kind = uniform();
    r.at = cycle + (kind < 0.1 ? range(kDeadline - 20, kDeadline + 40) : range(5, 900));
    if (kind > 0.95) return;  // missing
    std::vector<int> order;
    for (int k = 0; k < kCarriers; k++) order.push_back(k);
    if (uniform() < 0.3) std::shuffle(order.begin(), order.end(), rng);
    for (int k : order) {
      uint32_t p = uint32_t(range(1 << 20, 1 << 27));
      if (uniform() < 0.04) p = 0;
      r.beats.push_back({k, p});
    }
    if (kCarriers < 8 && uniform() < 0.1) r.beats.insert(r.beats.begin(), {7, 12345});
    if (uniform() < 0.05) r.beats.resize(size_t(range(1, kCarriers)));
    reports.push_back(r);
    if (uniform() < 0.04) {
      Report extra = r;
      extra.at += range(10, 200);
      reports.push_back(extra);
    }
  }

  // Sums of one window, some without power and some with empty bands
  void new_sums() {
    in.sums_win = sums_parity;
    in.sums_total = 0;
    for (int k = 0; k < kCarriers; k++) {
      in.sums_band[k] = 0;
      in.sums_empty[k] = uniform() < 0.03;
    }
    if (uniform() < 0.05) return;
    const int bits = int(range(12, kBandSumBits));
    in.sums_total = uint64_t(range(1, (int64_t(1) << bits) - 1));
    uint64_t left = in.sums_total;
    for (int k = 0; k < kCarriers; k++) {
      if (in.sums_empty[k] || uniform() < 0.05) continue;
      in.sums_band[k] = uint64_t(double(left) * uniform() * 0.5);
      left -= in.sums_band[k];
    }
  }

  // The sums of the window that just ended arrive before the next window
  // starts. Mostly they come N to N + 700 beats into the new window, some
  // before D, and some just before the next start, which makes the update
  // start late so that the next window's sums arrive while it runs.
  void plan_sums(int64_t window_beats) {
    sums_parity = 1 - win;
    const double kind = uniform();
    int64_t offset = 0;
    if (next_sums_early) {
      offset = range(2, 300);
    } else if (kind < 0.7) {
      offset = kEnergyDelay + range(0, 700);
    } else if (kind < 0.8) {
      offset = range(2, kEnergyDelay);
    } else if (kind < 0.9) {
      offset = window_beats - range(2, 60);
    } else {
      offset = range(kEnergyDelay, window_beats - 2);
    }
    next_sums_early = !next_sums_early && kind >= 0.8 && kind < 0.9;
    sums_beat = start_beat + std::min(offset, window_beats - 2);
  }

  void cycle_inputs() {
    in.commit_request = false;
    in.pass_start = false;
    in.window_start = false;
    in.sums_done = false;

    // Enable with stalls
    const double stall = (window_count % 5 == 3) ? 0.6 : 0.12;
    in.en = uniform() >= stall;

    // Beat, marker and window context
    if (in.en) {
      if (beat == next_marker) {
        in.window_start = true;
        win = 1 - win;
        window_count++;
        start_beat = beat;
        last_start = cycle;
        next_marker = beat + range(8192, 8192 + 2500);
        plan_sums(next_marker - beat);
        Context next = in.ctx[1 - win];
        const bool shadow_empty = std::none_of(in.shadow.begin(), in.shadow.end(),
                                               [](const CarrierEntry& e) { return e.enable; });
        const bool commit_now = commit_pending && (build == Build::Ready || shadow_empty);
        if (commit_now) {
          in.active = in.shadow;
          commit_pending = false;
          ctl_enable = uniform() < 0.9;
        }
        if (build == Build::Ready) {
          active_bank = !active_bank;
          next.bank = active_bank;
          next.bank_valid = true;
          build = Build::Idle;
        } else if (commit_now) {
          next.bank_valid = false;
        } else if (build == Build::Bank || build == Build::Run) {
          build = Build::Bank;
          build_at = cycle + range(1, 30);
        }
        next.enable = ctl_enable;
        in.ctx[win] = next;
        silent = uniform() < 0.06;
        plan_report();
      }
      beat_win.push_back(win);
      beat_live.push_back(in.ctx[win].enable && in.ctx[win].bank_valid && !silent);
      beat++;
      if (beat == sums_beat) {
        in.sums_done = true;
        new_sums();
        const bool reads_band = last_update > last_commit && last_update < last_start &&
                                cycle - last_update < kLastBandRead;
        if (reads_band) sums_in_update++;
      }
    }
    in.in_win = win;

    // Output beat pushed by this enable, whose energy reaches the unit a
    // fixed number of cycles later; a window start at the output is a change
    // of parity from the previous beat, which is 0 after reset
    if (in.en) {
      const int64_t output = beat - 1 - kEnergyDelay;
      if (output >= 0) {
        const int previous = output == 0 ? 0 : beat_win[output - 1];
        uint64_t energy = 0;
        if (beat_live[output]) {
          energy = uniform() < 0.02 ? uint64_t(range(0, (int64_t(1) << kEnergyBits) - 1))
                                    : uint64_t(range(0, 1 << 22));
        }
        injects.push_back({cycle + kInjectDelay, beat_win[output] != previous, energy});
      }
    }
    in.inject_start = false;
    in.inject_energy = 0;
    if (!injects.empty() && injects.front().at == cycle) {
      in.inject_start = injects.front().start;
      in.inject_energy = injects.front().energy;
      injects.pop_front();
    }

    // Power reports
    in.pwr_valid = false;
    if (report_beats.empty() && !reports.empty() && cycle >= reports.front().at) {
      report_beats = reports.front().beats;
      reports.pop_front();
    }
    if (!report_beats.empty() && uniform() < 0.7) {
      in.pwr_valid = true;
      in.pwr_carrier = report_beats.front().first;
      in.pwr_power = report_beats.front().second;
      report_beats.erase(report_beats.begin());
      in.pwr_last = report_beats.empty();
    }

    // Commits now and then
    if (!commit_pending && uniform() < 1.0 / 30000) {
      in.shadow = random_table();
      if (uniform() < 0.05) {
        for (auto& e : in.shadow) e.enable = false;
      }
      for (int s = 0; s < kSlots; s++) {
        if (uniform() < 0.3) in.energy[s] = uniform() < 0.05 ? 0 : uint32_t(range(20000, 4000000));
      }
      if (uniform() < 0.2) {
        in.controls.step = uint32_t(range(0, 0xFFFF));
        in.controls.floor_lw = range(-12000, 0);
        in.controls.ceiling_lw = range(-2000, 12000);
      }
      in.commit_request = true;
      commit_pending = true;
    }
    in.commit_open = commit_pending && !in.commit_request;
  }

  // Pulse build emulation: the pass starts from the state before the cycle,
  // and requests and results move the state at the edge.
  void pass_inputs() {
    in.pass_start = false;
    if (build == Build::Bank && cycle >= build_at && !in.commit_request) {
      in.pass_start = true;
      in.pass_bank = active_bank ? 0 : 1;
    }
  }

  void build_step(bool update_request) {
    if (in.commit_request || update_request) {
      build = Build::Weights;
    } else if (build == Build::Weights && top.weights_done) {
      build = Build::Bank;
      build_at = cycle + range(1, 40);
    } else if (in.pass_start) {
      build = Build::Run;
      build_at = cycle + 510 * 3;
    } else if (build == Build::Run && cycle >= build_at) {
      build = Build::Ready;
    }
  }

  void run(int64_t cycles) {
    top.clk = 0;
    top.rst_n = 1;
    top.eval();
    top.rst_n = 0;
    drive();
    for (int n = 0; n < 4; n++) {
      top.clk = 0;
      top.contextp()->timeInc(1);
      top.eval();
      top.clk = 1;
      top.contextp()->timeInc(1);
      top.eval();
    }
    top.rst_n = 1;
    for (int k = 0; k < kCarriers; k++) {
      in.active[k] = CarrierEntry{};
      in.shadow[k] = CarrierEntry{};
    }
    for (int64_t n = 0; n < cycles; n++) {
      cycle_inputs();
      pass_inputs();
      drive();
      top.clk = 0;
      top.contextp()->timeInc(1);
      top.eval();
      const bool update_request = top.update_request;
      const fairmodel::Step step = fairmodel::decide(model, in, cycle);
      if (update_request != step.update_request) fail("update_request");
      if (step.start_update) last_update = cycle;
      if (in.commit_request) last_commit = cycle;
      fairmodel::advance(model, in, cycle, step);
      build_step(update_request);
      drive();
      top.eval();
      top.clk = 1;
      top.contextp()->timeInc(1);
      top.eval();
      cycle++;
      compare();
      in.commit_open = commit_pending;
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint64_t seed = 1;
  int64_t cycles = 1500000;
  // Each match is copied at once, because the next call reuses its buffer
  const std::string seed_arg = Verilated::commandArgsPlusMatch("seed=");
  const std::string cycles_arg = Verilated::commandArgsPlusMatch("cycles=");
  if (!seed_arg.empty()) seed = std::strtoull(seed_arg.c_str() + 6, nullptr, 10);
  if (!cycles_arg.empty()) cycles = std::strtoll(cycles_arg.c_str() + 8, nullptr, 10);
  Bench bench(seed);
  bench.run(cycles);
  const Model& m = bench.model;
  std::printf("seed %llu: %lld cycles, %lld windows, %llu updates (%llu full), %llu commits, "
              "%llu missing, %llu quiet, %llu zero power, %llu empty band, "
              "%lld sums during a late update\n",
              (unsigned long long)seed, (long long)bench.cycle, (long long)bench.window_count,
              (unsigned long long)m.updates, (unsigned long long)m.full_updates,
              (unsigned long long)m.commits, (unsigned long long)m.missing_count,
              (unsigned long long)m.quiet_count, (unsigned long long)m.zero_count,
              (unsigned long long)m.empty_count, (long long)bench.sums_in_update);
  const bool covered = m.full_updates > 0 && m.commits > 0 && m.missing_count > 0 &&
                       m.quiet_count > 0 && m.zero_count > 0 && m.empty_count > 0 &&
                       bench.sums_in_update > 0;
  const bool ok = covered && bench.failures == 0;
  std::printf("%s fair, seed %llu, %d mismatches%s\n", ok ? "PASS" : "FAIL",
              (unsigned long long)seed, bench.failures, covered ? "" : ", scenario not covered");
  bench.top.final();
  return ok ? 0 : 1;
}
