// =============================================================================
// fair_model.h
// Cycle model of the carrier weight loop
// =============================================================================

#ifndef FAIR_MODEL_H
#define FAIR_MODEL_H

#include <algorithm>
#include <cstdint>
#include <vector>

#include "fair_ref.h"

namespace fairmodel {

// -----------------------------------------------------------------------------
// Build constants and loop timing
// -----------------------------------------------------------------------------

#ifdef KCF_BUILD_SMALL
constexpr int kCarriers = 4;
constexpr int kIterations = 2;
constexpr int kLanes = 1;
constexpr int kSlots = 8;
constexpr int kEnergyDelay = 478;
#else
constexpr int kCarriers = 8;
constexpr int kIterations = 3;
constexpr int kLanes = 2;
constexpr int kSlots = 16;
constexpr int kEnergyDelay = 480;
#endif

// C_E, C_U and C_N of the timing table
constexpr int kEstimate = 62 + 61 * kCarriers;
constexpr int kUpdate = 180 + 99 * kCarriers;
constexpr int kCommit = 155 + 136 * kCarriers;

// An output beat's energy reaches the unit this many cycles after its push,
// and D of a window is captured one cycle after the next window's first beat
constexpr int kInjectDelay = 5;
constexpr int kDeadline = 1024;

// -----------------------------------------------------------------------------
// Inputs of one cycle
// -----------------------------------------------------------------------------

struct CarrierEntry {
  bool enable = false;
  uint32_t slot = 0;
  uint32_t budget = 0;
  uint32_t offset = 0;
};

struct Context {
  bool enable = false;
  bool bank = false;
  bool bank_valid = false;
};

struct Inputs {
  bool en = false;
  bool window_start = false;
  int in_win = 0;
  bool inject_start = false;
  uint64_t inject_energy = 0;
  bool sums_done = false;
  int sums_win = 0;
  uint64_t sums_total = 0;
  std::vector<uint64_t> sums_band = std::vector<uint64_t>(kCarriers, 0);
  std::vector<bool> sums_empty = std::vector<bool>(kCarriers, false);
  bool pwr_valid = false;
  bool pwr_last = false;
  int pwr_carrier = 0;
  uint32_t pwr_power = 0;
  bool commit_request = false;
  bool commit_open = false;
  bool pass_start = false;
  int pass_bank = 0;
  Context ctx[2];
  std::vector<CarrierEntry> active = std::vector<CarrierEntry>(kCarriers);
  std::vector<CarrierEntry> shadow = std::vector<CarrierEntry>(kCarriers);
  std::vector<uint32_t> energy = std::vector<uint32_t>(kSlots, 0);
  fairref::Controls controls;
};

// -----------------------------------------------------------------------------
// State
// -----------------------------------------------------------------------------

struct Record {
  std::vector<fairref::BankCarrier> carrier = std::vector<fairref::BankCarrier>(kCarriers);
};

struct Model {
  // Visible results
  std::vector<uint32_t> power = std::vector<uint32_t>(kCarriers, 0);
  std::vector<int64_t> evm = std::vector<int64_t>(kCarriers, 0);
  std::vector<int64_t> logw = std::vector<int64_t>(kCarriers, 0);
  std::vector<uint32_t> weight = std::vector<uint32_t>(kCarriers, 0);
  bool missing = false;
  bool quiet = false;
  bool zero = false;
  bool empty = false;
  bool sideband = false;

  // Window tracking
  uint64_t injected = 0;
  uint64_t closed_energy = 0;
  uint32_t length[2] = {0, 0};
  int track = kEnergyDelay + 1;
  int ended = 0;
  int64_t capture_at = -1;
  Record copy;

  // Measured window
  bool measured = false;
  uint64_t hold_injected = 0;
  uint32_t hold_length = 0;
  Record hold;
  bool sum_ready = false;
  bool band_known = false;
  Record bank[2];

  // Reports
  std::vector<uint32_t> snapshot = std::vector<uint32_t>(kCarriers, 0);
  int since = kDeadline + 1;
  bool after = true;
  bool got = false;
  bool closed = false;

  // Programs. Each cycle below is the one whose edge writes the result, so
  // the result shows from the cycle after it.
  bool pending = false;
  int64_t busy_until = -1;
  int64_t evm_at = -1;
  int64_t weights_at = -1;
  std::vector<bool> evm_mask;
  std::vector<int64_t> evm_next;
  std::vector<int64_t> logw_next;
  std::vector<uint32_t> weight_next;

  // Counts
  uint64_t updates = 0;
  uint64_t full_updates = 0;
  uint64_t commits = 0;
  uint64_t missing_count = 0;
  uint64_t quiet_count = 0;
  uint64_t zero_count = 0;
  uint64_t empty_count = 0;
};

// Decisions made from the state before a clock edge
struct Step {
  bool start_update = false;
  bool update_request = false;
  bool weights_take = false;
  bool evm_take = false;
  fairref::UpdateOut update;
};

inline fairref::BankCarrier bank_entry(const CarrierEntry& entry) {
  return {entry.enable, entry.budget};
}

// -----------------------------------------------------------------------------
// Decisions of a cycle
// -----------------------------------------------------------------------------

inline Step decide(const Model& m, const Inputs& in, int64_t cycle) {
  Step s;
  s.weights_take = (m.weights_at == cycle) && !in.commit_request;
  s.evm_take = (m.evm_at == cycle) && !in.commit_request;

  const bool busy = m.busy_until >= cycle;
  s.start_update = m.pending && !busy && !in.commit_request;
  if (s.start_update) {
    fairref::UpdateIn u;
    u.injected = m.hold_injected;
    u.beats = m.hold_length;
    u.total = in.sums_total;
    u.band = in.sums_band;
    u.lanes = kLanes;
    u.bank = m.hold.carrier;
    u.power = m.snapshot;
    u.in_force.resize(kCarriers);
    for (int k = 0; k < kCarriers; k++) u.in_force[k] = in.active[k].enable;
    u.controls = in.controls;
    u.commit_pending = in.commit_open;
    u.logw = m.logw;
    s.update = fairref::update(u);
    s.update_request = s.update.full;
  }
  return s;
}

// -----------------------------------------------------------------------------
// State after the clock edge
// -----------------------------------------------------------------------------

inline void advance(Model& m, const Inputs& in, int64_t cycle, const Step& s) {
  // A commit request abandons every program in progress
  if (in.commit_request) {
    m.evm_at = -1;
    m.weights_at = -1;
  }

  // Injected energy, closed by the first beat of the next window
  const bool capture = (m.capture_at == cycle);
  if (in.inject_start) {
    m.closed_energy = m.injected;
    m.injected = in.inject_energy;
  } else {
    m.injected += in.inject_energy;
  }

  // Report beats
  const bool take_index = in.pwr_valid && in.pwr_carrier < kCarriers;
  std::vector<uint32_t> power_next = m.power;
  if (take_index) power_next[in.pwr_carrier] = in.pwr_power;
  const bool report_end = in.pwr_valid && in.pwr_last;
  const bool deadline = (m.since == kDeadline);

  // Update decision
  const bool decided = m.after || m.got;
  const bool present = m.after ? m.closed : m.got;
  const bool band_done = in.sums_done && in.sums_win == m.ended;
  const bool pair = m.sum_ready && (m.band_known || band_done) && decided;
  const bool quiet = m.hold_injected == 0 || in.sums_total == 0;
  bool empty_band = false;
  for (int k = 0; k < kCarriers; k++) empty_band = empty_band || in.sums_empty[k];
  bool zero_power = false;
  for (int k = 0; k < kCarriers; k++) {
    if (in.active[k].enable && m.snapshot[k] == 0) zero_power = true;
  }
  const bool new_missing = pair && m.measured && !present;
  const bool new_quiet = pair && m.measured && present && quiet;
  const bool new_zero = pair && m.measured && present && zero_power;
  const bool new_empty = pair && m.measured && present && empty_band;

  // Programs
  if (s.start_update) {
    m.evm_mask = s.update.measured;
    m.evm_next = s.update.evm;
    m.evm_at = cycle + kEstimate - 1;
    m.updates++;
    if (s.update.full) {
      m.full_updates++;
      m.busy_until = cycle + kUpdate - 1;
      m.weights_at = m.busy_until;
      m.logw_next = s.update.logw;
      m.weight_next = s.update.weight;
    } else {
      m.busy_until = cycle + kEstimate;
    }
  }
  if (in.commit_request) {
    fairref::CommitIn c;
    c.in_force.resize(kCarriers);
    c.committed.resize(kCarriers);
    for (int k = 0; k < kCarriers; k++) {
      c.in_force[k] = {in.active[k].enable, in.active[k].budget,
                       in.energy[in.active[k].slot % kSlots]};
      c.committed[k] = {in.shadow[k].enable, in.shadow[k].budget,
                        in.energy[in.shadow[k].slot % kSlots]};
    }
    c.power = m.snapshot;
    c.controls = in.controls;
    c.logw = m.logw;
    const fairref::CommitOut out = fairref::commit(c);
    m.busy_until = cycle + kCommit - 1;
    m.weights_at = m.busy_until;
    m.logw_next = out.logw;
    m.weight_next = out.weight;
    m.commits++;
  }

  // Record of the ended window's bank, copied at the window start before any
  // pass writes the other bank in the same cycle
  if (in.en && in.window_start) m.copy = m.bank[in.ctx[1 - in.in_win].bank];

  // Bank records, with the weights before the edge
  if (in.pass_start) {
    for (int k = 0; k < kCarriers; k++) {
      const CarrierEntry& entry = in.commit_open ? in.shadow[k] : in.active[k];
      m.bank[in.pass_bank].carrier[k] = bank_entry(entry);
    }
  }

  // Visible results
  if (s.evm_take) {
    for (int k = 0; k < kCarriers; k++) {
      if (m.evm_mask[k]) m.evm[k] = m.evm_next[k];
    }
  }
  if (s.weights_take) {
    m.logw = m.logw_next;
    m.weight = m.weight_next;
  }

  m.missing = new_missing;
  m.quiet = new_quiet;
  m.zero = new_zero;
  m.empty = new_empty;
  m.missing_count += new_missing;
  m.quiet_count += new_quiet;
  m.zero_count += new_zero;
  m.empty_count += new_empty;
  m.sideband = in.pwr_valid && !take_index;

  // Reports of windows
  if (report_end && !m.got) m.snapshot = power_next;
  m.power = power_next;
  if (deadline) {
    m.closed = m.got || report_end;
    m.got = false;
  } else if (report_end) {
    m.got = true;
  }

  // Measured window and pending update
  if (capture) {
    const Context& ctx = in.ctx[m.ended];
    m.measured = ctx.bank_valid && ctx.enable;
    m.hold_injected = m.closed_energy;
    m.hold_length = m.length[m.ended];
    m.hold = m.copy;
  }
  if (in.en && in.window_start) {
    m.sum_ready = false;
  } else if (capture) {
    m.sum_ready = true;
  } else if (pair) {
    m.sum_ready = false;
  }
  if (in.en && in.window_start) {
    m.band_known = false;
  } else if (band_done) {
    m.band_known = true;
  }
  if (in.en && in.window_start) {
    m.pending = false;
  } else if (pair && m.measured && present && !quiet) {
    m.pending = true;
  } else if (s.start_update) {
    m.pending = false;
  }

  // Report deadline
  if (in.en && in.window_start) {
    m.since = 1;
    m.after = false;
  } else {
    if (m.since <= kDeadline) m.since++;
    if (deadline) m.after = true;
  }

  // Window ends and lengths, counted in enables
  if (in.en) {
    if (in.window_start) {
      m.track = 1;
      m.ended = 1 - in.in_win;
      m.length[in.in_win] = 1;
    } else {
      if (m.track == kEnergyDelay) m.capture_at = cycle + kInjectDelay + 1;
      if (m.track <= kEnergyDelay) m.track++;
      if (m.length[in.in_win] != 0xFFFFFF) m.length[in.in_win]++;
    }
  }
}

}  // namespace fairmodel

#endif
