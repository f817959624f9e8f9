// =============================================================================
// kcf_ctl_ref.h
// Reference arithmetic of normalization and pulse synthesis
// =============================================================================

#ifndef KCF_CTL_REF_H
#define KCF_CTL_REF_H

#include <cmath>
#include <cstdint>
#include <vector>

namespace ctlref {

// -----------------------------------------------------------------------------
// Normalization
// -----------------------------------------------------------------------------

struct Weights {
  std::vector<int32_t> logw;
  std::vector<uint32_t> weight;
};

inline Weights normalize(const std::vector<int32_t>& logw_in, const std::vector<bool>& use,
                         const std::vector<bool>& old) {
  static const int64_t kFactor[11] = {131028, 130983, 130895, 130718, 130364, 129660,
                                      128263, 125515, 120194, 110218, 92682};
  const size_t carriers = logw_in.size();
  Weights out;
  out.logw = logw_in;
  out.weight.assign(carriers, 0);

  // new carriers
  int64_t sum = 0;
  int64_t count = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (old[k]) {
      sum += logw_in[k];
      count++;
    }
  }
  const int32_t mean = count ? static_cast<int32_t>(sum / count) : 0;
  for (size_t k = 0; k < carriers; k++) {
    if (use[k] && !old[k]) out.logw[k] = mean;
  }

  // largest log weight
  bool any = false;
  int32_t top = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (use[k] && (!any || out.logw[k] > top)) {
      top = out.logw[k];
      any = true;
    }
  }
  if (!any) return out;

  // shares
  std::vector<int64_t> share(carriers, 0);
  int64_t total = 0;
  int reference = -1;
  for (size_t k = 0; k < carriers; k++) {
    if (!use[k]) continue;
    const int64_t d = top - out.logw[k];
    if (d == 0 && reference < 0) reference = static_cast<int>(k);
    const int64_t n = d >> 11;
    const int64_t f = d & 2047;
    int64_t x = 131072;
    for (int i = 10; i >= 0; i--) {
      if ((f >> i) & 1) x = (x * kFactor[i] + 65536) >> 17;
    }
    share[k] = n >= 18 ? 0 : (x >> n);
    total += share[k];
  }

  // weights
  const int64_t recip = (int64_t(1) << 34) / total;
  int64_t others = 0;
  for (size_t k = 0; k < carriers; k++) {
    if (!use[k] || static_cast<int>(k) == reference) continue;
    out.weight[k] = static_cast<uint32_t>((share[k] * recip + 65536) >> 17);
    others += out.weight[k];
  }
  out.weight[reference] = static_cast<uint32_t>(131072 - others);
  return out;
}

// -----------------------------------------------------------------------------
// Pulse synthesis
// -----------------------------------------------------------------------------

inline const std::vector<int64_t>& sine_table() {
  static std::vector<int64_t> table;
  if (table.empty()) {
    table.resize(4096);
    for (int i = 0; i <= 1024; i++) {
      const double v = 65536.0 * std::sin(2.0 * M_PI * i / 4096.0);
      table[i] = static_cast<int64_t>(std::floor(std::fabs(v) + 0.5)) * (v < 0 ? -1 : 1);
    }
    for (int i = 1025; i <= 2048; i++) table[i] = table[2048 - i];
    for (int i = 2049; i < 4096; i++) table[i] = -table[i - 2048];
  }
  return table;
}

struct Carrier {
  int32_t offset;
  int slot;
  uint32_t weight;
};

inline int32_t sat16(int64_t v) {
  return v > 32767 ? 32767 : (v < -32768 ? -32768 : static_cast<int32_t>(v));
}

// proto[slot][word] holds offsets 2w+1 (low half) and 2w+2 (high half)
inline void pulse(const std::vector<Carrier>& carriers,
                  const std::vector<std::vector<uint32_t>>& proto, int u, int32_t& pi,
                  int32_t& pq) {
  const auto& sine = sine_table();
  const int v = u < 0 ? -u : u;
  int64_t acc_i = 0;
  int64_t acc_q = 0;
  for (const auto& c : carriers) {
    int64_t p = 32768;
    if (v > 0) {
      const uint32_t word = proto[c.slot][(v - 1) / 2];
      p = static_cast<int16_t>(((v - 1) % 2) ? (word >> 16) : (word & 0xFFFF));
    }
    const int64_t b = (static_cast<int64_t>(c.weight) * p + 16384) >> 15;
    const uint64_t theta =
        (static_cast<uint64_t>(static_cast<int64_t>(c.offset) * v) + (1u << 20)) &
        ((uint64_t(1) << 33) - 1);
    const int i = static_cast<int>(theta >> 21);
    acc_i += b * sine[(i + 1024) % 4096];
    acc_q += (u < 0 ? -1 : 1) * b * sine[i];
  }
  pi = sat16((acc_i + (1 << 18)) >> 19);
  pq = sat16((acc_q + (1 << 18)) >> 19);
}

}  // namespace ctlref

#endif
