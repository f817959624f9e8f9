// =============================================================================
// tb_kcf_ctrl.cpp
// Window control, builds, pulses and weights against the specification
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vkcf_ctrl.h"
#include "fair_model.h"
#include "fair_ref.h"
#include "kcf_ctl_bits.h"
#include "kcf_ctl_ref.h"
#include "verilated.h"

using ctlbits::get;
using ctlbits::put;

namespace {

// -----------------------------------------------------------------------------
// Build parameters and timing
// -----------------------------------------------------------------------------

using fairmodel::CarrierEntry;
using fairmodel::kCarriers;
using fairmodel::kEnergyDelay;
using fairmodel::kInjectDelay;
using fairmodel::kIterations;
using fairmodel::kSlots;

// Pass timing from its first cycle p
constexpr int kPassPerCarrier = 510;
constexpr int kLastWrite = 8;
constexpr int kReady = 9;

constexpr int kWindowMin = 8192;
constexpr uint64_t kCycleLimit = 3000000;

// Packed layouts
constexpr int kCtxW = 26;
constexpr int kCarrierW = 53;
constexpr int kEnergyW = 34;
constexpr int kBandSumW = 52;
constexpr int kSumsBand = kCarriers;
constexpr int kSumsTotal = kSumsBand + kBandSumW * kCarriers;
constexpr int kSumsWin = kSumsTotal + kBandSumW;
constexpr int kSumsDone = kSumsWin + 1;

struct Control {
  bool enable = false;
  uint32_t threshold = 0x8000;
  uint32_t guard = 16;
};

struct WinCtx {
  bool enable = false;
  uint32_t threshold = 0;
  uint32_t guard = 0;
  bool bank = false;
  bool bank_valid = false;
  bool operator==(const WinCtx& o) const {
    return enable == o.enable && threshold == o.threshold && guard == o.guard && bank == o.bank &&
           bank_valid == o.bank_valid;
  }
};

enum class Build { kIdle, kWeights, kBank, kRun, kReady };

struct Report {
  uint64_t at;
  std::vector<std::pair<int, uint32_t>> beats;
};

// -----------------------------------------------------------------------------
// Bench with the register file played by the testbench
// -----------------------------------------------------------------------------

struct Bench {
  Vkcf_ctrl top;
  std::mt19937 rng;
  uint64_t cycle = 0;
  int failures = 0;

  // Register file
  std::vector<CarrierEntry> shadow = std::vector<CarrierEntry>(kCarriers);
  std::vector<CarrierEntry> active = std::vector<CarrierEntry>(kCarriers);
  Control ctl_shadow;
  Control ctl_active;
  bool commit_pending = false;
  bool commit_request = false;
  bool commit_open = false;
  std::vector<uint32_t> energy = std::vector<uint32_t>(kSlots, 0);
  fairref::Controls controls;
  std::vector<std::vector<uint32_t>> proto =
      std::vector<std::vector<uint32_t>>(kSlots, std::vector<uint32_t>(128, 0));

  // Stream and windows
  double en_rate = 0.8;
  bool marker_next = false;
  int beats_since_start = kWindowMin;
  bool win = false;
  WinCtx ctx[2];
  bool active_bank = false;
  uint32_t busy[kIterations] = {};
  uint32_t busy_prev = 0;
  std::vector<int> beat_win;

  // Injected energy of output beats, due at the unit in the given cycle
  struct Inject {
    uint64_t at;
    bool start;
    uint64_t energy;
  };
  std::deque<Inject> injects;

  // Energies and reports
  double energy_rate = 0.0;
  bool reports_on = true;
  double missing_rate = 0.05;
  std::vector<uint32_t> carrier_power = std::vector<uint32_t>(kCarriers, 1u << 24);
  std::deque<Report> reports;
  std::vector<std::pair<int, uint32_t>> report_beats;

  // Band sums of the ended window, due on enable sums_at of the new window
  int sums_at = 0;
  int sums_win = 0;
  double sums_zero_rate = 0.05;
  uint64_t sums_total = 0;
  std::vector<uint64_t> sums_band = std::vector<uint64_t>(kCarriers, 0);
  std::vector<bool> sums_empty = std::vector<bool>(kCarriers, false);

  // Builds
  Build build = Build::kIdle;
  uint64_t pass_first = 0;
  uint64_t ready_at = 0;
  uint64_t last_write = 0;
  int pass_writes = 0;
  std::vector<ctlref::Carrier> pass_carriers;

  // Weight loop
  fairmodel::Model model;

  // Pulse memories of the generators
  int32_t mem[2][2][256][2] = {};

  // Counters
  int overruns = 0;
  int abandons = 0;
  int applies = 0;
  int takes = 0;
  int shorts = 0;
  int passes = 0;
  int max_wait = 0;

  explicit Bench(uint32_t seed) : rng(seed) {}

  bool coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }
  uint32_t range(uint32_t low, uint32_t high) {
    return std::uniform_int_distribution<uint32_t>(low, high)(rng);
  }

  void fail(const std::string& what) {
    failures++;
    if (failures < 20) std::printf("cycle %llu: %s\n", (unsigned long long)cycle, what.c_str());
  }

  bool shadow_empty() const {
    for (const auto& c : shadow) {
      if (c.enable) return false;
    }
    return true;
  }

  bool building() const {
    return build == Build::kWeights || build == Build::kBank || build == Build::kRun;
  }

  // ---------------------------------------------------------------------------
  // Reset of the unit and of every model
  // ---------------------------------------------------------------------------

  void reset() {
    top.rst_n = 0;
    top.clk = 0;
    top.en = 0;
    top.in_marker = 0;
    top.commit_request = 0;
    top.pwr_valid = 0;
    top.proto_req = 0;
    top.eval();
    for (int i = 0; i < 3; i++) {
      top.clk = 1;
      top.eval();
      top.clk = 0;
      top.eval();
    }
    top.rst_n = 1;
    top.eval();

    active = std::vector<CarrierEntry>(kCarriers);
    ctl_active = Control{};
    commit_pending = commit_request = commit_open = false;
    marker_next = false;
    beats_since_start = kWindowMin;
    win = false;
    ctx[0] = ctx[1] = WinCtx{};
    active_bank = false;
    busy_prev = 0;
    beat_win.clear();
    injects.clear();
    reports.clear();
    report_beats.clear();
    build = Build::kIdle;
    model = fairmodel::Model{};
    sums_at = 0;
    sums_win = 0;
    sums_total = 0;
    sums_band.assign(kCarriers, 0);
    sums_empty.assign(kCarriers, false);
  }

  // ---------------------------------------------------------------------------
  // Port drive
  // ---------------------------------------------------------------------------

  void drive_tables() {
    for (int k = 0; k < kCarriers; k++) {
      const CarrierEntry* sets[2] = {&active[k], &shadow[k]};
      for (int t = 0; t < 2; t++) {
        const CarrierEntry& c = *sets[t];
        const int lsb = k * kCarrierW;
        auto& port = t ? top.table_shadow : top.table_active;
        put(port, lsb + 52, 1, c.enable);
        put(port, lsb + 48, 4, c.slot);
        put(port, lsb + 32, 16, c.budget);
        put(port, lsb, 32, c.offset);
      }
    }
    const Control* ctls[2] = {&ctl_active, &ctl_shadow};
    for (int t = 0; t < 2; t++) {
      const uint32_t value = (ctls[t]->enable << 23) | (ctls[t]->threshold << 7) | ctls[t]->guard;
      (t ? top.ctl_shadow : top.ctl_active) = value;
    }
    for (int s = 0; s < kSlots; s++) put(top.slot_energy, 24 * s, 24, energy[s]);
    put(top.fairctl, 0, 16, controls.step);
    put(top.fairctl, 16, 16, uint64_t(controls.ceiling_lw) & 0xFFFF);
    put(top.fairctl, 32, 16, uint64_t(controls.floor_lw) & 0xFFFF);
  }

  WinCtx read_ctx(int parity) {
    const uint64_t raw = get(top.ctx, parity * kCtxW, kCtxW);
    WinCtx c;
    c.enable = (raw >> 25) & 1;
    c.threshold = (raw >> 9) & 0xFFFF;
    c.guard = (raw >> 2) & 0x7F;
    c.bank = (raw >> 1) & 1;
    c.bank_valid = raw & 1;
    return c;
  }

  // Sums of the window that just ended, mostly N to N + 700 enables into the
  // new window, some before D is known and some just before the next start
  void plan_sums(int ended) {
    sums_win = ended;
    const uint32_t kind = range(0, 9);
    if (kind < 7) {
      sums_at = kEnergyDelay + static_cast<int>(range(0, 700));
    } else if (kind < 8) {
      sums_at = static_cast<int>(range(2, kEnergyDelay));
    } else {
      sums_at = static_cast<int>(range(kEnergyDelay, kWindowMin - 1));
    }
  }

  void new_sums() {
    sums_total = 0;
    for (int k = 0; k < kCarriers; k++) {
      sums_band[k] = 0;
      sums_empty[k] = coin(sums_zero_rate / 2);
    }
    if (coin(sums_zero_rate)) return;
    sums_total = (uint64_t(range(1, 0xFFFFF)) << 32) | rng();
    uint64_t left = sums_total;
    for (int k = 0; k < kCarriers; k++) {
      if (sums_empty[k] || coin(sums_zero_rate)) continue;
      sums_band[k] = left / range(3, 9);
      left -= sums_band[k];
    }
  }

  void plan_report() {
    if (!reports_on || coin(missing_rate)) return;
    Report r;
    r.at = cycle + range(5, 900);
    std::vector<int> order;
    for (int k = 0; k < kCarriers; k++) order.push_back(k);
    if (coin(0.3)) std::shuffle(order.begin(), order.end(), rng);
    for (int k : order) r.beats.push_back({k, carrier_power[k]});
    if (kCarriers < 8 && coin(0.2)) r.beats.insert(r.beats.begin(), {7, 12345});
    reports.push_back(r);
  }

  // ---------------------------------------------------------------------------
  // One clock cycle: inputs, checks of this cycle, clock edge, new state
  // ---------------------------------------------------------------------------

  bool tick(uint64_t proto_req = 0) {
    if (cycle > kCycleLimit) {
      std::printf("cycle limit reached, build state %d\n", static_cast<int>(build));
      failures++;
      return true;
    }

    // Stream, marker and bank holds
    const bool en = coin(en_rate);
    const bool marker = en && marker_next;
    const bool allowed = beats_since_start >= kWindowMin;
    const bool start = marker && allowed;
    const int in_win = win ^ start;
    top.en = en;
    top.in_marker = marker;
    top.commit_request = commit_request;
    top.commit_pending = commit_pending;
    top.proto_req = proto_req;
    uint32_t busy_bits = 0;
    for (int i = 0; i < kIterations; i++) {
      put(top.bank_busy, 2 * i, 2, busy[i]);
      busy_bits |= busy[i];
    }
    drive_tables();

    // Energy of the output beat pushed N enables after its input beat, with
    // the window start taken from a change of parity
    fairmodel::Inputs in;
    if (en) {
      beat_win.push_back(in_win);
      const int64_t output = int64_t(beat_win.size()) - 1 - kEnergyDelay;
      if (output >= 0) {
        const int previous = output == 0 ? 0 : beat_win[output - 1];
        uint64_t energy = 0;
        if (coin(energy_rate)) {
          energy = coin(0.02) ? (uint64_t(range(0, 0xFFFF)) << 18) | range(0, 0x3FFFF)
                              : range(0, 1u << 22);
        }
        injects.push_back({cycle + kInjectDelay, beat_win[output] != previous, energy});
      }
    }
    if (!injects.empty() && injects.front().at == cycle) {
      in.inject_start = injects.front().start;
      in.inject_energy = injects.front().energy;
      injects.pop_front();
    }
    top.inject = 0;
    put(top.inject, 0, kEnergyW, in.inject_energy);
    put(top.inject, kEnergyW, 1, in.inject_start);

    // Band sums, which hold their values from one done to the next
    in.sums_done = en && !start && beats_since_start + 1 == sums_at;
    if (in.sums_done) new_sums();
    in.sums_win = sums_win;
    in.sums_total = sums_total;
    in.sums_band = sums_band;
    in.sums_empty = sums_empty;
    for (int k = 0; k < kCarriers; k++) {
      put(top.band_sums, k, 1, sums_empty[k]);
      put(top.band_sums, kSumsBand + kBandSumW * k, kBandSumW, sums_band[k]);
    }
    put(top.band_sums, kSumsTotal, kBandSumW, sums_total);
    put(top.band_sums, kSumsWin, 1, uint64_t(sums_win));
    put(top.band_sums, kSumsDone, 1, in.sums_done);

    // Power reports
    if (report_beats.empty() && !reports.empty() && cycle >= reports.front().at) {
      report_beats = reports.front().beats;
      reports.pop_front();
    }
    if (!report_beats.empty() && coin(0.7)) {
      in.pwr_valid = true;
      in.pwr_carrier = report_beats.front().first;
      in.pwr_power = report_beats.front().second;
      report_beats.erase(report_beats.begin());
      in.pwr_last = report_beats.empty();
    }
    top.pwr_valid = in.pwr_valid;
    top.pwr = (uint64_t(in.pwr_last) << 35) | (uint64_t(in.pwr_carrier) << 32) | in.pwr_power;

    top.clk = 0;
    top.eval();

    // Prototype port
    const bool served = (top.proto_rsp >> 32) & 1;
    if (served && !((proto_req >> 44) & 1)) fail("prototype ready without a request");

    // Pass end
    if (build == Build::kRun && cycle == ready_at) {
      build = Build::kReady;
      check_pass();
    }

    // Window start and context
    if (top.in_win != in_win) fail("in_win");
    if (top.evt_short_window != (marker && !allowed)) fail("evt_short_window");
    WinCtx next = ctx[win];
    bool apply = false;
    bool take = false;
    bool overrun = false;
    const bool ready = build == Build::kReady;
    if (start) {
      if (commit_open && ready) {
        next = {ctl_shadow.enable, ctl_shadow.threshold, ctl_shadow.guard, !active_bank, true};
        apply = take = true;
      } else if (commit_open && shadow_empty()) {
        next = {ctl_shadow.enable, ctl_shadow.threshold, ctl_shadow.guard, active_bank, false};
        apply = true;
      } else if (!commit_open && ready) {
        next = {ctl_active.enable, ctl_active.threshold, ctl_active.guard, !active_bank, true};
        take = true;
      } else if (building()) {
        overrun = true;
      }
    }
    if (top.commit_apply != apply) fail("commit_apply");
    if (top.evt_overrun != overrun) fail("evt_overrun");

    // Status and weights
    if (top.pulse_ready != ready) fail("pulse_ready");
    if (top.building != building()) fail("building");
    if (top.active_bank != active_bank) fail("active_bank");
    if (top.bank_valid != ctx[win].bank_valid) fail("bank_valid");
    if (!top.pwr_ready) fail("pwr_ready low");
    compare_loop();

    // Pulse memory writes
    const uint64_t wr = top.pulse_wr;
    if ((wr >> 42) & 1) {
      const int bank = (wr >> 41) & 1;
      const int odd = (wr >> 40) & 1;
      const int addr = (wr >> 32) & 0xFF;
      if (bank == active_bank) fail("write to the active bank");
      if (build != Build::kRun || cycle < pass_first) fail("write outside a pass");
      mem[bank][odd][addr][0] = static_cast<int16_t>((wr >> 16) & 0xFFFF);
      mem[bank][odd][addr][1] = static_cast<int16_t>(wr & 0xFFFF);
      last_write = cycle;
      pass_writes++;
    }

    // Weight loop, then the pass that may start in this cycle
    in.en = en;
    in.window_start = start;
    in.in_win = in_win;
    in.commit_request = commit_request;
    in.commit_open = commit_open;
    for (int p = 0; p < 2; p++) in.ctx[p] = {ctx[p].enable, ctx[p].bank, ctx[p].bank_valid};
    in.active = active;
    in.shadow = shadow;
    in.energy = energy;
    in.controls = controls;
    const fairmodel::Step step = fairmodel::decide(model, in, cycle);
    const bool bank_free = !((busy_prev >> !active_bank) & 1);
    const bool pass_start = build == Build::kBank && bank_free && !commit_request &&
                            !step.update_request && !start;
    in.pass_start = pass_start;
    in.pass_bank = !active_bank;
    if (pass_start) {
      pass_carriers.clear();
      const auto& table = commit_open ? shadow : active;
      for (int k = 0; k < kCarriers; k++) {
        if (table[k].enable) {
          pass_carriers.push_back({static_cast<int32_t>(table[k].offset),
                                   static_cast<int>(table[k].slot % kSlots), model.weight[k]});
        }
      }
    }
    fairmodel::advance(model, in, cycle, step);

    // Build transitions at the edge
    if (commit_request) {
      build = shadow_empty() ? Build::kIdle : Build::kWeights;
    } else if (step.update_request) {
      build = Build::kWeights;
    } else if (take) {
      build = Build::kIdle;
    } else if (start && (build == Build::kBank || build == Build::kRun)) {
      build = Build::kBank;
      abandons++;
    } else if (build == Build::kWeights && step.weights_take) {
      build = Build::kBank;
    } else if (pass_start) {
      build = Build::kRun;
      pass_first = cycle + 1;
      ready_at = pass_first + kPassPerCarrier * pass_carriers.size() + kReady;
      pass_writes = 0;
    }
    if (overrun) overruns++;

    // Edge
    top.clk = 1;
    top.eval();
    cycle++;

    // Register and pipeline state after the edge
    busy_prev = busy_bits;
    if (start) {
      ctx[!win] = next;
      win = !win;
      beats_since_start = 1;
      if (!(read_ctx(win) == next)) fail("new window context");
      plan_report();
      plan_sums(!win);
    } else if (en && beats_since_start < kWindowMin) {
      beats_since_start++;
    }
    if (marker) {
      marker_next = false;
      if (!start) shorts++;
    }
    if (take) {
      active_bank = !active_bank;
      takes++;
    }
    if (apply) {
      active = shadow;
      ctl_active = ctl_shadow;
      commit_pending = false;
      commit_open = false;
      applies++;
    }
    if (commit_request) {
      commit_request = false;
      commit_open = true;
    }
    for (int p = 0; p < 2; p++) {
      if (!(read_ctx(p) == ctx[p])) fail("context changed");
    }
    return served;
  }

  void compare_loop() {
    const fairmodel::Model& m = model;
    for (int k = 0; k < kCarriers; k++) {
      if (get(top.car_power, 32 * k, 32) != m.power[k]) fail("car_power " + std::to_string(k));
      const int64_t evm = int16_t(get(top.car_evm, 16 * k, 16));
      const int64_t logw = int16_t(get(top.car_logw, 16 * k, 16));
      const uint64_t weight = get(top.car_weight, 18 * k, 18);
      if (evm != m.evm[k]) {
        fail("car_evm " + std::to_string(k) + " " + std::to_string(evm) + " expected " +
             std::to_string(m.evm[k]));
      }
      if (logw != m.logw[k]) {
        fail("car_logw " + std::to_string(k) + " " + std::to_string(logw) + " expected " +
             std::to_string(m.logw[k]));
      }
      if (weight != m.weight[k]) {
        fail("car_weight " + std::to_string(k) + " " + std::to_string(weight) + " expected " +
             std::to_string(m.weight[k]));
      }
    }
    if (bool(top.evt_missing_report) != m.missing) fail("evt_missing_report");
    if (bool(top.evt_quiet_window) != m.quiet) fail("evt_quiet_window");
    if (bool(top.evt_zero_power) != m.zero) fail("evt_zero_power");
    if (bool(top.evt_empty_band) != m.empty) fail("evt_empty_band");
    if (bool(top.evt_sideband_index) != m.sideband) fail("evt_sideband_index");
  }

  // Every tap of the finished pulse against the recipe
  void check_pass() {
    passes++;
    const uint64_t last = pass_first + kPassPerCarrier * pass_carriers.size() + kLastWrite;
    if (last_write != last || pass_writes != 510) {
      fail("pass writes " + std::to_string(pass_writes) + ", last in cycle " +
           std::to_string(last_write) + ", expected " + std::to_string(last));
    }
    const int bank = !active_bank;
    for (int u = -255; u <= 254; u++) {
      int32_t pi = 0;
      int32_t pq = 0;
      ctlref::pulse(pass_carriers, proto, u, pi, pq);
      const int f = ((u % 2) + 2) % 2;
      const int t = (u + 254 + f) / 2;
      const int odd = t & 1;
      const int addr = f * 128 + (t >> 1);
      if (mem[bank][odd][addr][0] != pi || mem[bank][odd][addr][1] != pq) {
        char text[160];
        std::snprintf(text, sizeof(text), "tap u=%d: got (%d, %d), expected (%d, %d)", u,
                      mem[bank][odd][addr][0], mem[bank][odd][addr][1], pi, pq);
        fail(text);
      }
    }
    int32_t ci = 0;
    int32_t cq = 0;
    ctlref::pulse(pass_carriers, proto, 0, ci, cq);
    if (static_cast<int16_t>(top.center_i) != ci || static_cast<int16_t>(top.center_q) != cq) {
      fail("pulse center");
    }
    if (ci != 16384 || cq != 0) fail("center is not 1.0");
  }

  // ---------------------------------------------------------------------------
  // Scenario steps
  // ---------------------------------------------------------------------------

  // Prototype access through the shared port
  uint32_t proto_access(bool write, int slot, int word, uint32_t data) {
    const uint64_t req = (uint64_t(1) << 44) | (uint64_t(write) << 43) | (uint64_t(slot) << 39) |
                         (uint64_t(word) << 32) | data;
    int wait = 0;
    while (!tick(req) && cycle <= kCycleLimit) wait++;
    if (wait > max_wait) max_wait = wait;
    if (wait > 1) fail("prototype access waited more than one cycle");
    top.clk = 0;
    top.eval();
    const uint32_t rdata = static_cast<uint32_t>(top.proto_rsp & 0xFFFFFFFFu);
    if (write) {
      proto[slot][word] = data;
    } else if (rdata != proto[slot][word]) {
      fail("prototype read data");
    }
    return rdata;
  }

  void load_prototypes() {
    for (int s = 0; s < kSlots; s++) {
      for (int w = 0; w < 128; w++) {
        uint32_t data = rng();
        if (s == 0) data = (w % 2) ? 0x7FFF7FFFu : 0x80008000u;
        proto_access(true, s, w, data);
      }
    }
  }

  bool slot_used(int slot) const {
    for (int k = 0; k < kCarriers; k++) {
      if ((shadow[k].enable && int(shadow[k].slot) == slot) ||
          (active[k].enable && int(active[k].slot) == slot)) {
        return true;
      }
    }
    for (const auto& c : pass_carriers) {
      if (build == Build::kRun && c.slot == slot) return true;
    }
    return false;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void commit() {
    commit_pending = true;
    commit_request = true;
    tick();
  }

  // Starts a window as soon as the minimum length allows
  void window() {
    while (beats_since_start < kWindowMin && cycle <= kCycleLimit) tick();
    marker_next = true;
    while (marker_next && cycle <= kCycleLimit) tick();
  }

  // Starts a window in the given cycle, which the minimum length must allow
  void start_at(uint64_t when) {
    const double rate = en_rate;
    en_rate = 1.0;
    while (cycle + 1 < when) tick();
    if (beats_since_start < kWindowMin) fail("window start not allowed");
    marker_next = true;
    tick();
    en_rate = rate;
  }

  void wait_ready() {
    while (build != Build::kReady && cycle <= kCycleLimit) tick();
  }

  // Random shadow table with the given number of enabled carriers
  void random_table(int count) {
    std::vector<int> order(kCarriers);
    for (int k = 0; k < kCarriers; k++) order[k] = k;
    std::shuffle(order.begin(), order.end(), rng);
    for (int k = 0; k < kCarriers; k++) {
      CarrierEntry& c = shadow[k];
      c.enable = false;
      for (int j = 0; j < count; j++) c.enable |= (order[j] == k);
      c.slot = range(0, kSlots - 1);
      c.offset = rng();
      c.budget = coin(0.05) ? 0 : range(1500, 9000);
    }
  }

  // New energies for slots that no table and no build uses
  void random_energies() {
    for (int s = 0; s < kSlots; s++) {
      if (!slot_used(s) && coin(0.5)) energy[s] = coin(0.05) ? 0 : range(20000, 4000000);
    }
  }
};

// -----------------------------------------------------------------------------
// Tests
// -----------------------------------------------------------------------------

// Reset state, a reset in the middle of a pass and an access right after it
bool test_reset(Bench& b, std::string& note) {
  Vkcf_ctrl& top = b.top;
  b.reset();
  if (top.in_win || top.slots_in_use || top.building || top.pulse_ready || top.active_bank ||
      top.bank_valid) {
    b.fail("reset state");
  }
  b.load_prototypes();
  for (int s = 0; s < kSlots; s++) b.energy[s] = b.range(20000, 4000000);

  // Reset while a pass writes
  b.random_table(kCarriers);
  b.commit();
  while (b.build != Build::kRun) b.tick();
  b.idle(700);
  b.reset();
  if (top.building || top.pulse_ready || top.slots_in_use) b.fail("state after a reset in a pass");

  // A prototype access in the first cycle after reset, then a full build
  b.proto_access(false, 3, 5, 0);
  b.commit();
  b.wait_ready();
  b.window();
  if (!b.ctx[b.win].bank_valid || b.takes != 1) b.fail("commit after reset");
  b.idle(500);
  note = std::to_string(b.passes) + " passes";
  return b.passes == 1;
}

// Commits of random tables with abandoned passes, bank holds and port traffic
bool test_commits(Bench& b, std::string& note) {
  Vkcf_ctrl& top = b.top;
  b.reset();
  b.load_prototypes();
  for (int s = 0; s < kSlots; s++) b.energy[s] = b.range(20000, 4000000);
  for (int k = 0; k < kCarriers; k++) b.carrier_power[k] = b.range(1u << 20, 1u << 27);

  // Reports of random beats before the first window, some beyond the build
  for (int r = 0; r < 10; r++) {
    Report report{b.cycle, {}};
    for (int i = 0; i < 4; i++) report.beats.push_back({static_cast<int>(b.rng() % 8), b.rng()});
    b.reports.push_back(report);
  }
  b.idle(200);

  // First window after reset, with nothing committed
  b.window();
  if (b.ctx[b.win].bank_valid) b.fail("first window has a bank");

  const int rounds = 14;
  for (int r = 0; r < rounds; r++) {
    int count = 1 + static_cast<int>(b.rng() % kCarriers);
    if (r == 1) count = kCarriers;
    if (r == 4) count = 0;
    b.random_table(count);
    if (r == 2) {
      for (int k = 0; k < kCarriers; k++) b.shadow[k].offset = (k % 2) ? 0x80000000u : 0x7FFFFFFFu;
    }
    b.random_energies();
    if (r % 5 == 3) {
      b.controls.step = b.range(0, 0xFFFF);
      b.controls.floor_lw = -int64_t(b.range(0, 12000));
      b.controls.ceiling_lw = int64_t(b.range(0, 14000)) - 2000;
    }
    // Zero power for a carrier that the committed table enables
    if (r % 4 == 1) {
      int k = static_cast<int>(b.rng() % kCarriers);
      for (int j = 0; j < kCarriers && !b.shadow[k].enable; j++) k = (k + 1) % kCarriers;
      b.carrier_power[k] = 0;
    }
    if (r % 4 == 2) {
      for (int k = 0; k < kCarriers; k++) b.carrier_power[k] = b.range(1u << 20, 1u << 27);
    }
    b.ctl_shadow.enable = (r == 5) || b.coin(0.7);
    b.ctl_shadow.threshold = b.rng() & 0xFFFF;
    b.ctl_shadow.guard = 4 + b.rng() % 61;
    b.en_rate = (r % 3 == 0) ? 1.0 : 0.6;

    // A commit just as a window may start, so the start overruns the build
    const bool abandon = (r % 5 == 2 && count > 0);
    if (abandon) {
      while (b.beats_since_start < kWindowMin) b.tick();
    }
    b.commit();

    // Holds on the target bank delay the pass
    if (r % 4 == 3) {
      for (int i = 0; i < kIterations; i++) b.busy[i] = (i == r % kIterations) ? 3 : 0;
      b.idle(fairmodel::kCommit + 200);
      for (int i = 0; i < kIterations; i++) b.busy[i] = 0;
    }

    // Prototype reads and writes to free slots during the build
    for (int i = 0; i < (abandon ? 20 : 300) && b.build != Build::kReady; i++) {
      const int slot = static_cast<int>(b.rng() % kSlots);
      const int word = static_cast<int>(b.rng() % 128);
      const bool used = b.slot_used(slot);
      if (used && !((top.slots_in_use >> slot) & 1)) b.fail("slots_in_use");
      b.proto_access(!used && b.coin(0.5), slot, word, b.rng());
      b.idle(static_cast<int>(b.rng() % 8));
    }

    // A window start in the middle of the pass abandons it, and so does one
    // after the last pass cycle while the last taps are still being written
    if (abandon) {
      while (b.build != Build::kRun && b.build != Build::kReady) b.tick();
      if (r == 7 && b.build == Build::kRun) {
        b.start_at(b.ready_at - 3);
      } else {
        b.idle(300);
        b.window();
      }
    }

    // A marker too early in the window
    if (r % 3 == 1) {
      b.idle(10);
      b.marker_next = true;
      while (b.marker_next) b.tick();
    }

    if (count > 0) {
      b.wait_ready();
    } else if (b.building() || top.building) {
      b.fail("empty commit builds");
    }

    // The window of the previous round gets no report
    b.reports_on = (r != 6);
    b.window();
    b.reports_on = true;
    if (b.commit_open) b.fail("commit not applied");
    if (b.ctx[b.win].bank_valid != (count > 0)) b.fail("bank_valid after the commit");
    b.idle(static_cast<int>(b.rng() % 2000));
  }
  b.idle(3000);

  char text[200];
  std::snprintf(text, sizeof(text),
                "%d applies, %d takes, %d overruns, %d abandons, %d short markers, %d passes, "
                "%llu quiet, %llu missing, %llu zero power, %llu empty band, longest wait %d",
                b.applies, b.takes, b.overruns, b.abandons, b.shorts, b.passes,
                (unsigned long long)b.model.quiet_count, (unsigned long long)b.model.missing_count,
                (unsigned long long)b.model.zero_count, (unsigned long long)b.model.empty_count,
                b.max_wait);
  note = text;
  return b.applies == rounds && b.overruns > 0 && b.abandons > 0 && b.shorts > 0 &&
         b.model.quiet_count > 0 && b.model.missing_count > 0 && b.model.zero_count > 0;
}

// Measured windows whose updates move the weights and rebuild the pulse
bool test_updates(Bench& b, std::string& note) {
  b.reset();
  b.load_prototypes();
  for (int s = 0; s < kSlots; s++) b.energy[s] = b.range(200000, 4000000);
  const int count = std::min(kCarriers, 4);
  for (int k = 0; k < kCarriers; k++) {
    b.shadow[k] = CarrierEntry{};
    b.shadow[k].enable = k < count;
    b.shadow[k].slot = k + 1;
    b.shadow[k].offset = 0x08000000u * k;
    b.shadow[k].budget = 0x1000 + 0x400 * k;
    b.carrier_power[k] = (1u << 21) << (k % 4);
  }
  b.ctl_shadow = {true, 0x4000, 16};
  b.energy_rate = 0.5;
  b.missing_rate = 0.0;
  b.sums_zero_rate = 0.0;
  b.en_rate = 0.9;
  b.commit();
  b.wait_ready();

  const int windows = 16;
  for (int w = 0; w < windows; w++) {
    b.en_rate = (w % 4 == 2) ? 0.6 : 0.95;

    // A commit in the middle of the run changes one budget. Its request
    // comes in the cycle in which an update would start, so the update waits.
    if (w == 6) {
      while (!(b.model.pending && b.model.busy_until < int64_t(b.cycle))) b.tick();
      b.shadow[0].budget = 0x2400;
      b.commit();
    }

    // A hold on the target bank makes the next start overrun the pass
    if (w == 10) {
      b.window();
      while (b.build != Build::kWeights) b.tick();
      for (int i = 0; i < kIterations; i++) b.busy[i] = b.active_bank ? 1 : 2;
      b.window();
      for (int i = 0; i < kIterations; i++) b.busy[i] = 0;
      continue;
    }
    b.window();
  }
  b.idle(8000);

  char text[200];
  std::snprintf(text, sizeof(text),
                "%llu updates (%llu full), %d takes, %d applies, %d overruns, %d abandons, "
                "%d passes",
                (unsigned long long)b.model.updates, (unsigned long long)b.model.full_updates,
                b.takes, b.applies, b.overruns, b.abandons, b.passes);
  note = text;
  return b.model.full_updates >= 10 && b.takes >= 10 && b.applies == 2 && b.overruns > 0 &&
         b.abandons > 0;
}

}  // namespace

// -----------------------------------------------------------------------------
// Test selection
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (const char* arg = Verilated::commandArgsPlusMatch("seed=")) {
    if (arg[0] != '\0') seed = static_cast<uint32_t>(std::atoi(arg + 6));
  }
  std::string name = "commits";
  if (const char* arg = Verilated::commandArgsPlusMatch("test=")) {
    if (arg[0] != '\0') name = arg + 6;
  }

  struct Entry {
    const char* name;
    bool (*run)(Bench&, std::string&);
  };
  const Entry tests[] = {
      {"reset", test_reset},
      {"commits", test_commits},
      {"updates", test_updates},
  };
  if (name == "list") {
    for (const auto& t : tests) std::printf("%s\n", t.name);
    return 0;
  }

  for (const auto& t : tests) {
    if (name != t.name) continue;
    Bench bench(seed);
    std::string note;
    const bool covered = t.run(bench, note);
    const bool ok = covered && bench.failures == 0;
    std::printf("%s %s, seed %u, %llu cycles, %d mismatches, %s\n", ok ? "PASS" : "FAIL", t.name,
                seed, (unsigned long long)bench.cycle, bench.failures, note.c_str());
    bench.top.final();
    return ok ? 0 : 1;
  }
  std::printf("FAIL unknown test %s\n", name.c_str());
  return 1;
}
