// =============================================================================
// fair_ref.h
// Reference arithmetic of the carrier weight loop
// =============================================================================

#ifndef FAIR_REF_H
#define FAIR_REF_H

#include <algorithm>
#include <cstdint>
#include <vector>

namespace fairref {

// -----------------------------------------------------------------------------
// Logarithm, LSB 2^-16
// -----------------------------------------------------------------------------

inline int64_t log2_fixed(uint64_t x) {
  if (x == 0) return 0;
  int lead = 63;
  while (((x >> lead) & 1) == 0) lead--;
  uint64_t m = lead <= 17 ? (x << (17 - lead)) : (x >> (lead - 17));
  int64_t fraction = 0;
  for (int j = 1; j <= 16; j++) {
    const uint64_t p = m * m;
    if (p >> 35) {
      fraction |= int64_t(1) << (16 - j);
      m = p >> 18;
    } else {
      m = p >> 17;
    }
  }
  return (int64_t(lead) << 16) + fraction;
}

// Division truncated toward zero, as the sequential divider does it
inline int64_t mean(int64_t sum, int64_t count) { return count ? sum / count : 0; }

inline int64_t clamp_logw(int64_t x, int64_t floor_lw, int64_t ceiling_lw) {
  return std::min(std::max(x, floor_lw), ceiling_lw);
}

inline int64_t saturate(int64_t x, int bits) {
  const int64_t top = (int64_t(1) << (bits - 1)) - 1;
  return std::min(std::max(x, -top - 1), top);
}

inline int64_t to_signed16(uint32_t v) { return int16_t(uint16_t(v)); }

// -----------------------------------------------------------------------------
// Normalization, with new carriers at the mean of the old ones
// -----------------------------------------------------------------------------

struct Weights {
  std::vector<int64_t> logw;
  std::vector<uint32_t> weight;
};

inline Weights normalize(const std::vector<int64_t>& logw_in, const std::vector<bool>& use,
                         const std::vector<bool>& old) {
  static const int64_t kFactor[11] = {131028, 130983, 130895, 130718, 130364, 129660,
                                      128263, 125515, 120194, 110218, 92682};
  const size_t carriers = logw_in.size();
  Weights out;
  out.logw = logw_in;
  out.weight.assign(carriers, 0);

  int64_t sum = 0;
  int64_t count = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (old[k]) {
      sum += logw_in[k];
      count++;
    }
  }
  for (size_t k = 0; k < carriers; k++) {
    if (use[k] && !old[k]) out.logw[k] = mean(sum, count);
  }

  bool any = false;
  int64_t top = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (use[k] && (!any || out.logw[k] > top)) {
      top = out.logw[k];
      any = true;
    }
  }
  if (!any) return out;

  std::vector<int64_t> share(carriers, 0);
  int64_t total = 0;
  int reference = -1;
  for (size_t k = 0; k < carriers; k++) {
    if (!use[k]) continue;
    const int64_t d = top - out.logw[k];
    if (d == 0 && reference < 0) reference = int(k);
    const int64_t n = d >> 11;
    const int64_t f = d & 2047;
    int64_t x = 131072;
    for (int i = 10; i >= 0; i--) {
      if ((f >> i) & 1) x = (x * kFactor[i] + 65536) >> 17;
    }
    share[k] = n >= 18 ? 0 : (x >> n);
    total += share[k];
  }

  const int64_t recip = (int64_t(1) << 34) / total;
  int64_t others = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (!use[k] || int(k) == reference) continue;
    out.weight[k] = uint32_t((share[k] * recip + 65536) >> 17);
    others += out.weight[k];
  }
  out.weight[reference] = uint32_t((int64_t(1) << 17) - others);
  return out;
}

// -----------------------------------------------------------------------------
// Per-window update
// -----------------------------------------------------------------------------

// Carrier record of a pulse bank
struct BankCarrier {
  bool enable = false;
  uint32_t budget = 0;  // LSB 2^-16
};

struct Controls {
  uint32_t step = 0x2000;
  int64_t floor_lw = -8192;
  int64_t ceiling_lw = 8192;
};

struct UpdateIn {
  uint64_t injected = 0;    // D, LSB 2^-30
  uint32_t beats = 0;       // window length in beats
  uint64_t total = 0;       // F, LSB 2^-34
  std::vector<uint64_t> band;  // F_k, LSB 2^-34
  int lanes = 2;
  std::vector<BankCarrier> bank;
  std::vector<uint32_t> power;   // report, LSB 2^-30
  std::vector<bool> in_force;    // enables of the table in force
  Controls controls;
  bool commit_pending = false;
  std::vector<int64_t> logw;     // Q5.11
};

struct UpdateOut {
  std::vector<bool> measured;     // CAR_EVM written
  std::vector<int64_t> evm;       // Q8.8, valid where measured
  std::vector<bool> in_use;
  std::vector<int64_t> rho;       // LSB 2^-16, valid where in use
  bool full = false;              // log weights updated and normalized
  std::vector<int64_t> logw;
  std::vector<uint32_t> weight;   // valid when full
};

inline UpdateOut update(const UpdateIn& in) {
  const size_t carriers = in.bank.size();
  UpdateOut out;
  out.measured.assign(carriers, false);
  out.evm.assign(carriers, 0);
  out.in_use.assign(carriers, false);
  out.rho.assign(carriers, 0);
  out.logw = in.logw;

  // Estimates, D F_k / (F L lanes P_k)
  const int64_t lanes_log = in.lanes == 2 ? 1 : 0;
  const int64_t common = log2_fixed(in.injected) - log2_fixed(in.beats) - log2_fixed(in.total) -
                         (lanes_log << 16);
  int used = 0;
  for (size_t k = 0; k < carriers; k++) {
    const BankCarrier& c = in.bank[k];
    out.measured[k] = c.enable && in.power[k] != 0 && in.band[k] != 0;
    out.in_use[k] = out.measured[k] && in.in_force[k] && c.budget != 0;
    const int64_t v = common + log2_fixed(in.band[k]) - log2_fixed(in.power[k]);
    out.evm[k] = saturate((v + 128) >> 8, 16);
    out.rho[k] = v - 2 * log2_fixed(c.budget) + (int64_t(32) << 16);
    if (out.in_use[k]) used++;
  }
  out.full = !in.commit_pending && used >= 2;
  if (!out.full) return out;

  // Moves about the midpoint
  int64_t high = 0;
  int64_t low = 0;
  bool any = false;
  for (size_t k = 0; k < carriers; k++) {
    if (!out.in_use[k]) continue;
    if (!any || out.rho[k] > high) high = out.rho[k];
    if (!any || out.rho[k] < low) low = out.rho[k];
    any = true;
  }
  const int64_t middle = (high + low) >> 1;
  std::vector<int64_t> move(carriers, 0);
  int64_t move_sum = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (!out.in_use[k]) continue;
    const int64_t e = saturate((out.rho[k] - middle) >> 5, 18);
    move[k] = -((int64_t(in.controls.step) * e + 32768) >> 16);
    move_sum += move[k];
  }
  const int64_t move_mean = mean(move_sum, used);

  // Remainder of the mean move, one LSB each from the lowest carrier in use
  const Controls& ctl = in.controls;
  std::vector<int64_t> trial(carriers, 0);
  int64_t before = 0;
  int64_t after = 0;
  int64_t left = move_sum - used * move_mean;
  for (size_t k = 0; k < carriers; k++) {
    if (!out.in_use[k]) continue;
    const int64_t lsb = left > 0 ? 1 : (left < 0 ? -1 : 0);
    left -= lsb;
    trial[k] = clamp_logw(in.logw[k] + move[k] - move_mean - lsb, ctl.floor_lw, ctl.ceiling_lw);
    before += in.logw[k];
    after += trial[k];
  }

  // Recentring shift and its remainder
  const int64_t shift = mean(before - after, used);
  left = before - after - used * shift;
  for (size_t k = 0; k < carriers; k++) {
    if (!out.in_use[k]) continue;
    const int64_t lsb = left > 0 ? 1 : (left < 0 ? -1 : 0);
    left -= lsb;
    out.logw[k] = clamp_logw(trial[k] + shift + lsb, ctl.floor_lw, ctl.ceiling_lw);
  }

  const Weights w = normalize(out.logw, in.in_force, in.in_force);
  out.logw = w.logw;
  out.weight = w.weight;
  return out;
}

// -----------------------------------------------------------------------------
// Commit
// -----------------------------------------------------------------------------

struct TableCarrier {
  bool enable = false;
  uint32_t budget = 0;
  uint32_t energy = 0;  // SLOT_ENERGY of the carrier's slot
};

struct CommitIn {
  std::vector<TableCarrier> in_force;
  std::vector<TableCarrier> committed;
  std::vector<uint32_t> power;  // latest report
  Controls controls;
  std::vector<int64_t> logw;
};

struct CommitOut {
  std::vector<bool> placed;  // shifted or seeded from the report
  std::vector<int64_t> logw;
  std::vector<uint32_t> weight;
};

inline CommitOut commit(const CommitIn& in) {
  const size_t carriers = in.logw.size();
  std::vector<int64_t> target_old(carriers, 0);
  std::vector<int64_t> target_new(carriers, 0);
  std::vector<bool> use(carriers, false);
  int64_t residual_sum = 0;
  int64_t used = 0;
  int64_t old_sum = 0;
  int64_t old_count = 0;
  for (size_t k = 0; k < carriers; k++) {
    const TableCarrier& a = in.in_force[k];
    const TableCarrier& c = in.committed[k];
    const int64_t power_log = log2_fixed(in.power[k]);
    target_old[k] = 2 * log2_fixed(a.budget) + power_log - log2_fixed(a.energy);
    target_new[k] = 2 * log2_fixed(c.budget) + power_log - log2_fixed(c.energy);
    use[k] = a.enable && a.budget != 0 && a.energy != 0 && in.power[k] != 0;
    if (use[k]) {
      residual_sum += 64 * in.logw[k] - target_old[k];
      used++;
    }
    if (a.enable) {
      old_sum += 64 * in.logw[k];
      old_count++;
    }
  }
  const int64_t residual = mean(residual_sum, used);

  CommitOut out;
  out.placed.assign(carriers, false);
  out.logw = in.logw;
  std::vector<int64_t> x(carriers, 0);
  int64_t placed_sum = 0;
  int64_t placed_count = 0;
  for (size_t k = 0; k < carriers; k++) {
    const TableCarrier& a = in.in_force[k];
    const TableCarrier& c = in.committed[k];
    if (a.enable && c.enable) {
      const bool known = a.budget != 0 && a.energy != 0 && c.budget != 0 && c.energy != 0;
      x[k] = 64 * in.logw[k] + (known ? target_new[k] - target_old[k] : 0);
      out.placed[k] = true;
    } else if (c.enable && used != 0 && c.budget != 0 && c.energy != 0 && in.power[k] != 0) {
      x[k] = residual + target_new[k];
      out.placed[k] = true;
    }
    if (out.placed[k]) {
      placed_sum += x[k];
      placed_count++;
    }
  }
  const int64_t recentre = (old_count != 0 && placed_count != 0)
                               ? mean(old_sum, old_count) - mean(placed_sum, placed_count)
                               : 0;
  std::vector<bool> enabled(carriers, false);
  for (size_t k = 0; k < carriers; k++) {
    enabled[k] = in.committed[k].enable;
    if (out.placed[k]) {
      out.logw[k] = clamp_logw((x[k] + recentre + 32) >> 6, in.controls.floor_lw,
                               in.controls.ceiling_lw);
    }
  }
  const Weights w = normalize(out.logw, enabled, out.placed);
  out.logw = w.logw;
  out.weight = w.weight;
  return out;
}

}  // namespace fairref

#endif
