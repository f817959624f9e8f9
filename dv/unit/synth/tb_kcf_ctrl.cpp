// =============================================================================
// tb_kcf_ctrl.cpp
// Window control, builds and pulses against the specification
// =============================================================================

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <vector>

#include "Vkcf_ctrl.h"
#include "kcf_ctl_bits.h"
#include "kcf_ctl_ref.h"
#include "verilated.h"

using ctlbits::get;
using ctlbits::put;
using ctlbits::sext;

namespace {

// -----------------------------------------------------------------------------
// Build parameters and packed layouts
// -----------------------------------------------------------------------------

#ifdef KCF_BUILD_SMALL
constexpr int kCarriers = 4;
constexpr int kSlots = 8;
constexpr int kIterations = 2;
constexpr int kNormCycles = 152;
#else
constexpr int kCarriers = 8;
constexpr int kSlots = 16;
constexpr int kIterations = 3;
constexpr int kNormCycles = 260;
#endif

constexpr int kPassTail = 9;
constexpr uint64_t kCycleLimit = 2000000;
constexpr int kWindowMin = 8192;
constexpr int kCtxW = 26;
constexpr int kCarrierW = 53;

struct CarrierCfg {
  bool enable = false;
  int slot = 0;
  uint32_t budget = 0x1000;
  int32_t offset = 0;
};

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

int failures = 0;

void fail(uint64_t cycle, const char* what) {
  failures++;
  if (failures < 20) std::printf("cycle %llu: %s\n", (unsigned long long)cycle, what);
  std::fflush(stdout);
}

// -----------------------------------------------------------------------------
// Bench with the register file played by the testbench
// -----------------------------------------------------------------------------

struct Bench {
  Vkcf_ctrl top;
  std::mt19937 rng;
  uint64_t cycle = 0;

  // register file state
  std::vector<CarrierCfg> shadow = std::vector<CarrierCfg>(kCarriers);
  std::vector<CarrierCfg> active = std::vector<CarrierCfg>(kCarriers);
  Control ctl_shadow;
  Control ctl_active;
  bool commit_pending = false;
  bool commit_request = false;
  bool commit_open = false;
  uint64_t commit_cycle = 0;
  std::vector<std::vector<uint32_t>> proto =
      std::vector<std::vector<uint32_t>>(kSlots, std::vector<uint32_t>(128, 0));

  // stream and pipeline
  double en_rate = 0.8;
  bool marker_next = false;
  int beats_since_start = kWindowMin;
  bool win = false;
  WinCtx ctx[2];
  bool active_bank = false;
  uint32_t busy[kIterations] = {};
  uint32_t busy_prev = 0;

  // build model
  Build build = Build::kIdle;
  uint64_t bank_from = 0;
  uint64_t ready_at = 0;
  int build_carriers = 0;
  std::vector<uint32_t> weight = std::vector<uint32_t>(kCarriers, 0);
  std::vector<uint32_t> pending_weight = std::vector<uint32_t>(kCarriers, 0);
  uint64_t weight_at = 0;
  std::vector<ctlref::Carrier> pass_carriers;

  // pulse memories of the generators
  int32_t mem[2][2][256][2] = {};
  int writes = 0;

  // counters
  int overruns = 0;
  int applies = 0;
  int shorts = 0;
  int swaps = 0;
  int max_wait = 0;

  explicit Bench(uint32_t seed) : rng(seed) {}

  bool coin(double p) { return std::uniform_real_distribution<double>(0.0, 1.0)(rng) < p; }

  void drive_tables() {
    for (int k = 0; k < kCarriers; k++) {
      const CarrierCfg* sets[2] = {&active[k], &shadow[k]};
      for (int t = 0; t < 2; t++) {
        const CarrierCfg& c = *sets[t];
        const int lsb = k * kCarrierW;
        auto& port = t ? top.table_shadow : top.table_active;
        put(port, lsb + 52, 1, c.enable);
        put(port, lsb + 48, 4, c.slot);
        put(port, lsb + 32, 16, c.budget);
        put(port, lsb, 32, static_cast<uint32_t>(c.offset));
      }
    }
    const Control* ctls[2] = {&ctl_active, &ctl_shadow};
    for (int t = 0; t < 2; t++) {
      uint32_t value = (ctls[t]->enable << 23) | (ctls[t]->threshold << 7) | ctls[t]->guard;
      (t ? top.ctl_shadow : top.ctl_active) = value;
    }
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

  bool shadow_empty() const {
    for (const auto& c : shadow) {
      if (c.enable) return false;
    }
    return true;
  }

  bool building() const { return build == Build::kWeights || build == Build::kBank || build == Build::kRun; }

  // One clock cycle: inputs, checks of this cycle's outputs, edge, register updates
  bool tick(uint64_t proto_req = 0) {
    if (cycle > kCycleLimit) {
      std::printf("cycle limit reached, build state %d\n", static_cast<int>(build));
      std::printf("FAIL ctrl\n");
      std::exit(1);
    }
    // inputs
    const bool en = coin(en_rate);
    const bool marker = en && marker_next;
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
    top.clk = 0;
    top.eval();
    const bool served = (top.proto_rsp >> 32) & 1;
    if (served != ((proto_req >> 44) & 1) && served) fail(cycle, "prototype ready without a request");

    // build model, start of cycle
    if (build == Build::kWeights && cycle == bank_from) build = Build::kBank;
    if (build == Build::kRun && cycle == ready_at) build = Build::kReady;
    if (cycle == weight_at) weight = pending_weight;

    // window start and context
    const bool allowed = beats_since_start >= kWindowMin;
    const bool start = marker && allowed;
    if (top.in_win != (win ^ start)) fail(cycle, "in_win");
    if (top.evt_short_window != (marker && !allowed)) fail(cycle, "evt_short_window");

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
    if (top.commit_apply != apply) fail(cycle, "commit_apply");
    if (top.evt_overrun != overrun) fail(cycle, "evt_overrun");

    // status
    if (top.pulse_ready != ready) fail(cycle, "pulse_ready");
    if (top.building != building()) fail(cycle, "building");
    if (top.active_bank != active_bank) fail(cycle, "active_bank");
    if (top.bank_valid != ctx[win].bank_valid) fail(cycle, "bank_valid");
    for (int k = 0; k < kCarriers; k++) {
      if (get(top.car_weight, 18 * k, 18) != weight[k]) fail(cycle, "car_weight");
      if (get(top.car_logw, 16 * k, 16) != 0) fail(cycle, "car_logw");
      if (get(top.car_evm, 16 * k, 16) != 0) fail(cycle, "car_evm");
    }
    if (top.evt_missing_report || top.evt_zero_power || top.evt_quiet_window) fail(cycle, "event");

    // pulse memory writes
    const uint64_t wr = top.pulse_wr;
    if ((wr >> 42) & 1) {
      const int bank = (wr >> 41) & 1;
      const int odd = (wr >> 40) & 1;
      const int addr = (wr >> 32) & 0xFF;
      if (bank == active_bank) fail(cycle, "write to the active bank");
      mem[bank][odd][addr][0] = static_cast<int16_t>((wr >> 16) & 0xFFFF);
      mem[bank][odd][addr][1] = static_cast<int16_t>(wr & 0xFFFF);
      writes++;
      if (build != Build::kRun) fail(cycle, "write outside a pass");
    }

    // build model, transitions at the edge
    if (commit_request) {
      build = shadow_empty() ? Build::kIdle : Build::kWeights;
      bank_from = cycle + kNormCycles + 1;
      weight_at = bank_from;
      std::vector<int32_t> zero(kCarriers, 0);
      std::vector<bool> use(kCarriers);
      std::vector<bool> old(kCarriers);
      for (int k = 0; k < kCarriers; k++) {
        use[k] = shadow[k].enable;
        old[k] = active[k].enable;
      }
      pending_weight = ctlref::normalize(zero, use, old).weight;
    } else if (take) {
      build = Build::kIdle;
    } else if (start && (build == Build::kBank || build == Build::kRun)) {
      build = Build::kBank;
    } else if (build == Build::kBank && !((busy_prev >> !active_bank) & 1)) {
      build = Build::kRun;
      pass_carriers.clear();
      const auto& table = commit_open ? shadow : active;
      for (int k = 0; k < kCarriers; k++) {
        if (table[k].enable) pass_carriers.push_back({table[k].offset, table[k].slot, weight[k]});
      }
      build_carriers = static_cast<int>(pass_carriers.size());
      ready_at = cycle + 1 + 510 * build_carriers + kPassTail;
    }
    if (overrun) overruns++;

    // edge
    top.clk = 1;
    top.eval();
    cycle++;

    // register and pipeline state after the edge
    busy_prev = busy_bits;
    if (start) {
      ctx[!win] = next;
      win = !win;
      beats_since_start = 1;
      marker_next = false;
      if (!(read_ctx(win) == next)) fail(cycle, "new window context");
    } else if (en && beats_since_start < kWindowMin) {
      beats_since_start++;
    }
    if (marker) {
      marker_next = false;
      if (!start) shorts++;
    }
    if (take) {
      active_bank = !active_bank;
      swaps++;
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
      if (!(read_ctx(p) == ctx[p])) fail(cycle, "context changed");
    }
    return served;
  }

  // Prototype access through the shared port, returns the read data
  uint32_t proto_access(bool write, int slot, int word, uint32_t data) {
    const uint64_t req = (uint64_t(1) << 44) | (uint64_t(write) << 43) | (uint64_t(slot) << 39) |
                         (uint64_t(word) << 32) | data;
    int wait = 0;
    while (!tick(req)) wait++;
    if (wait > max_wait) max_wait = wait;
    if (wait > 1) fail(cycle, "prototype access waited more than one cycle");
    top.clk = 0;
    top.eval();
    const uint32_t rdata = static_cast<uint32_t>(top.proto_rsp & 0xFFFFFFFFu);
    if (write) {
      proto[slot][word] = data;
    } else if (rdata != proto[slot][word]) {
      fail(cycle, "prototype read data");
    }
    return rdata;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; i++) tick();
  }

  void commit() {
    commit_pending = true;
    commit_request = true;
    commit_cycle = cycle;
    tick();
  }

  // Starts a window as soon as the minimum length allows
  void window() {
    while (beats_since_start < kWindowMin) tick();
    marker_next = true;
    while (marker_next) tick();
  }

  void check_bank(int bank) {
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
        fail(cycle, text);
      }
    }
    int32_t ci = 0;
    int32_t cq = 0;
    ctlref::pulse(pass_carriers, proto, 0, ci, cq);
    if (static_cast<int16_t>(top.center_i) != ci || static_cast<int16_t>(top.center_q) != cq) {
      fail(cycle, "pulse center");
    }
    if (ci != 16384 || cq != 0) fail(cycle, "center is not 1.0");
  }
};

}  // namespace

// -----------------------------------------------------------------------------
// Test sequence
// -----------------------------------------------------------------------------

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  uint32_t seed = 1;
  if (const char* arg = Verilated::commandArgsPlusMatch("seed=")) {
    seed = static_cast<uint32_t>(std::atoi(arg + 6));
  }
  std::printf("seed %u\n", seed);

  Bench b(seed);
  Vkcf_ctrl& top = b.top;

  // reset
  top.rst_n = 0;
  top.clk = 0;
  top.pwr_valid = 0;
  top.eval();
  for (int i = 0; i < 3; i++) {
    top.clk = 1;
    top.eval();
    top.clk = 0;
    top.eval();
  }
  top.rst_n = 1;
  top.eval();
  b.tick();
  if (!top.pwr_ready) fail(b.cycle, "pwr_ready after reset");
  if (top.in_win || top.slots_in_use || top.building || top.pulse_ready) fail(b.cycle, "reset state");

  // prototypes, including full-scale words
  for (int s = 0; s < kSlots; s++) {
    for (int w = 0; w < 128; w++) {
      uint32_t data = b.rng();
      if (s == 0) data = (w % 2) ? 0x7FFF7FFFu : 0x80008000u;
      b.proto_access(true, s, w, data);
    }
  }

  // power reports
  std::vector<uint32_t> power(kCarriers, 0);
  for (int i = 0; i < 40; i++) {
    const int tid = b.rng() % 8;
    const uint32_t value = b.rng();
    top.pwr_valid = 1;
    top.pwr = (uint64_t(i % 4 == 3) << 35) | (uint64_t(tid) << 32) | value;
    b.tick();
    top.pwr_valid = 0;
    top.eval();
    if (tid < kCarriers) power[tid] = value;
    if (top.evt_sideband_index != (tid >= kCarriers)) fail(b.cycle, "evt_sideband_index");
    for (int k = 0; k < kCarriers; k++) {
      if (get(top.car_power, 32 * k, 32) != power[k]) fail(b.cycle, "car_power");
    }
  }

  // first window after reset, with nothing committed
  b.idle(100);
  b.window();
  if (b.ctx[b.win].bank_valid) fail(b.cycle, "first window has a bank");

  // rounds of commits
  const int rounds = 14;
  for (int r = 0; r < rounds; r++) {
    int count = 1 + static_cast<int>(b.rng() % kCarriers);
    if (r == 1) count = kCarriers;
    if (r == 4) count = 0;
    std::vector<int> order(kCarriers);
    for (int k = 0; k < kCarriers; k++) order[k] = k;
    std::shuffle(order.begin(), order.end(), b.rng);
    for (int k = 0; k < kCarriers; k++) {
      CarrierCfg& c = b.shadow[k];
      c.enable = false;
      for (int j = 0; j < count; j++) c.enable |= (order[j] == k);
      c.slot = static_cast<int>(b.rng() % kSlots);
      c.offset = static_cast<int32_t>(b.rng());
      if (r == 2) c.offset = (k % 2) ? INT32_MIN : INT32_MAX;
    }
    b.ctl_shadow.enable = b.coin(0.7);
    b.ctl_shadow.threshold = b.rng() & 0xFFFF;
    b.ctl_shadow.guard = 4 + b.rng() % 61;
    b.en_rate = (r % 3 == 0) ? 1.0 : 0.6;

    const bool abandon = (r % 5 == 2 && count > 0);
    if (abandon) {
      while (b.beats_since_start < kWindowMin) b.tick();
    }
    b.commit();

    // holds on the target bank delay the pass
    if (r % 4 == 3) {
      for (int i = 0; i < kIterations; i++) b.busy[i] = (i == r % kIterations) ? 3 : 0;
      b.idle(kNormCycles + 200);
      for (int i = 0; i < kIterations; i++) b.busy[i] = 0;
    }

    // prototype reads and writes to free slots during the build
    for (int i = 0; i < (abandon ? 20 : 300) && b.build != Build::kReady; i++) {
      const int slot = static_cast<int>(b.rng() % kSlots);
      const int word = static_cast<int>(b.rng() % 128);
      bool used = false;
      for (int k = 0; k < kCarriers; k++) {
        used |= (b.shadow[k].enable && b.shadow[k].slot == slot) ||
                (b.active[k].enable && b.active[k].slot == slot);
      }
      if (used && !((top.slots_in_use >> slot) & 1)) fail(b.cycle, "slots_in_use");
      b.proto_access(!used && b.coin(0.5), slot, word, b.rng());
      b.idle(static_cast<int>(b.rng() % 8));
    }

    // a window start in the middle of the pass abandons it
    if (abandon) {
      while (b.build != Build::kRun) b.tick();
      b.idle(300);
      b.window();
    }

    // a marker too early in the window
    if (r % 3 == 1) {
      b.idle(10);
      b.marker_next = true;
      while (b.marker_next) b.tick();
    }

    if (count > 0) {
      while (b.build != Build::kReady) b.tick();
      b.tick();
      b.check_bank(!b.active_bank);
    } else if (b.building() || top.building) {
      fail(b.cycle, "empty commit builds");
    }

    b.window();
    if (b.commit_open) fail(b.cycle, "commit not applied");
    if (b.ctx[b.win].bank_valid != (count > 0)) fail(b.cycle, "bank_valid after the commit");
    b.idle(static_cast<int>(b.rng() % 2000));
  }

  std::printf("%d applies, %d swaps, %d overruns, %d short markers, %d writes, longest wait %d\n",
              b.applies, b.swaps, b.overruns, b.shorts, b.writes, b.max_wait);
  if (b.applies != rounds || b.overruns == 0 || b.shorts == 0) fail(b.cycle, "scenario coverage");
  std::printf("%s ctrl (%d failures)\n", failures ? "FAIL" : "PASS", failures);
  top.final();
  return failures ? 1 : 0;
}
