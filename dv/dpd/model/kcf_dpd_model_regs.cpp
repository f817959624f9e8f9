// =============================================================================
// kcf_dpd_model_regs.cpp
// Register map, banks and statistics of the model
// =============================================================================

#include "kcf_dpd_model_regs.h"

#include <stdexcept>

namespace kcf_dpd {

namespace {

constexpr uint32_t kCountMax = 0xFFFFFFFFu;
constexpr uint32_t kCtrlMask = reg::kCtrlBypass | reg::kCtrlTxTap;
constexpr uint32_t kCmdMask  = 0x3F;

// Table window of one branch, entries 0 to 64, I at +0 and Q at +4
constexpr uint32_t kTableBase   = 0x4000;
constexpr uint32_t kTableEnd    = 0x8000;
constexpr uint32_t kTableStride = 0x400;

bool single_bit(uint32_t value) { return value != 0 && (value & (value - 1)) == 0; }

}  // namespace

// =============================================================================
// Capture stand-in
// =============================================================================

namespace {

// Keeps the capture and alignment settings as plain storage. It cannot
// capture or align, so a command that would start either stops the model.
class PlainObs : public ObsUnit {
 public:
  void reset() override {
    cap_ctrl_ = 0;
    cap_level_ = 0xFFFF;
    cap_delay_ = 0;
    cap_gain_i_ = 0x10000;
    cap_gain_q_ = 0;
    align_ctrl_ = 0;
    align_range_ = 0x00400000;
    align_floor_ = 0x1000;
  }

  bool maps(uint32_t addr) const override {
    if (addr >= 0x8000) return true;
    switch (addr) {
      case reg::kCapCtrl:
      case reg::kCapLevel:
      case reg::kCapDelay:
      case reg::kCapGainI:
      case reg::kCapGainQ:
      case reg::kAlignCtrl:
      case reg::kAlignRange:
      case reg::kAlignFloor:
      case reg::kAlignLag:
      case reg::kAlignGainI:
      case reg::kAlignGainQ:
      case reg::kAlignMetric:
        return true;
      default:
        return false;
    }
  }

  ApbResult access(uint32_t addr, bool write, uint32_t wdata,
                   uint64_t) override {
    ApbResult result;
    if (addr >= 0x8000) {
      result.error = write;
      result.known = write;
      result.waits = write ? 0 : 2;
      return result;
    }
    uint32_t* target = nullptr;
    uint32_t mask = 0;
    switch (addr) {
      case reg::kCapCtrl:     target = &cap_ctrl_;    mask = 0x3;        break;
      case reg::kCapLevel:    target = &cap_level_;   mask = 0xFFFF;     break;
      case reg::kCapDelay:    target = &cap_delay_;   mask = 0x3F03FF;   break;
      case reg::kCapGainI:    target = &cap_gain_i_;  mask = 0x3FFFF;    break;
      case reg::kCapGainQ:    target = &cap_gain_q_;  mask = 0x3FFFF;    break;
      case reg::kAlignCtrl:   target = &align_ctrl_;  mask = 0x1;        break;
      case reg::kAlignRange:  target = &align_range_; mask = 0x03FF07FF; break;
      case reg::kAlignFloor:  target = &align_floor_; mask = 0xFFFF;     break;
      default:
        // Alignment results, read only and zero without an alignment
        result.error = write;
        return result;
    }
    if (!write) {
      result.rdata = *target;
      return result;
    }
    if (addr == reg::kAlignRange) {
      const int32_t lags = static_cast<int32_t>((wdata >> 16) & 0x3FF);
      const int32_t first = static_cast<int32_t>(wdata << 21) >> 21;
      if (lags < 3 || lags > 512 || first + lags - 1 > 1023) {
        result.error = true;
        return result;
      }
    }
    *target = wdata & mask;
    return result;
  }

  bool command(uint32_t bit, uint64_t) override {
    // Alignment needs a valid capture, and the stand-in never has one. It is
    // never armed either, so a disarm finds it idle.
    if (bit == reg::kCmdAlign) return true;
    if (bit == reg::kCmdDisarm) return false;
    throw std::logic_error(
        "capture command written, but no capture model is linked");
  }

  bool settings_locked() const override { return false; }
  uint32_t status_bits() const override { return 0; }
  void clock(const ObsEdge&, ObsEvents&) override {}

 private:
  uint32_t cap_ctrl_ = 0;
  uint32_t cap_level_ = 0;
  uint32_t cap_delay_ = 0;
  uint32_t cap_gain_i_ = 0;
  uint32_t cap_gain_q_ = 0;
  uint32_t align_ctrl_ = 0;
  uint32_t align_range_ = 0;
  uint32_t align_floor_ = 0;
};

ObsFactory& obs_factory() {
  static ObsFactory factory = nullptr;
  return factory;
}

}  // namespace

void register_obs_unit(ObsFactory factory) { obs_factory() = factory; }

std::unique_ptr<ObsUnit> make_obs_unit(const Config& config) {
  if (obs_factory() != nullptr) return obs_factory()(config);
  return std::make_unique<PlainObs>();
}

// =============================================================================
// Construction and reset
// =============================================================================

Registers::Registers(const Config& config, ObsUnit& obs)
    : config_(config), obs_(obs) {
  for (Bank& bank : banks_) {
    bank.resize(config_.branches);
  }
  reset();
}

// Table contents are data and keep their values through reset
void Registers::reset() {
  apb_ = Pending{};
  ctrl_ = reg::kCtrlBypass;
  for (Bank& bank : banks_) {
    for (BranchSetting& setting : bank.settings) setting = BranchSetting{};
    bank.clear_written();
  }
  active_bank_ = 0;
  pending_steps_ = 0;
  swap_cycle_ = 0;
  swap_refused_ = false;
  verdict_ = Verdict::kNone;
  verdict_cycle_ = 0;
  stats_clear_ = false;
  irq_status_ = 0;
  irq_mask_ = 0;
  irq_ = false;
  stat_saturated_ = 0;
  stat_captures_ = 0;
  stat_aborts_ = 0;
  stat_swaps_ = 0;
  obs_.reset();
}

uint32_t Registers::build_word() const {
  return static_cast<uint32_t>(config_.lanes) |
         (static_cast<uint32_t>(config_.branches) << 4) |
         (static_cast<uint32_t>(kMaxDelay) << 12);
}

uint32_t Registers::status() const {
  return (active_bank_ ? reg::kStatusActiveBank : 0u) |
         (pending() ? reg::kStatusSwapPending : 0u) |
         (swap_refused_ ? reg::kStatusSwapRefused : 0u) |
         (obs_.status_bits() & reg::kStatusObsMask);
}

// =============================================================================
// Decode
// =============================================================================

Area Registers::area(uint32_t addr) const {
  if ((addr & 3) != 0 || addr > 0xFFFF) return Area::kUnmapped;
  if (addr >= kTableBase && addr < kTableEnd) {
    const uint32_t branch = (addr - kTableBase) / kTableStride;
    const uint32_t entry = ((addr - kTableBase) % kTableStride) / 8;
    const bool fits = branch < static_cast<uint32_t>(config_.branches) &&
                      entry < static_cast<uint32_t>(kEntries);
    return fits ? Area::kTable : Area::kUnmapped;
  }
  if (addr >= reg::branch(0) && addr < reg::branch(16)) {
    const uint32_t branch = (addr - reg::branch(0)) / 4;
    return branch < static_cast<uint32_t>(config_.branches) ? Area::kBranch
                                                           : Area::kUnmapped;
  }
  switch (addr) {
    case reg::kId:
    case reg::kBuild:
    case reg::kLatency:
    case reg::kStatus:
    case reg::kIrqStatus:
    case reg::kStatSaturated:
    case reg::kStatCaptures:
    case reg::kStatAborts:
    case reg::kStatSwaps:
      return Area::kReadOnly;
    case reg::kCtrl:
      return Area::kControl;
    case reg::kCmd:
      return Area::kCommand;
    case reg::kIrqMask:
      return Area::kIrqMask;
    case reg::kIrqClear:
      return Area::kIrqClear;
    default:
      break;
  }
  return obs_.maps(addr) ? Area::kObs : Area::kUnmapped;
}

// =============================================================================
// Access
// =============================================================================

ApbResult Registers::access(uint32_t addr, bool write, uint32_t wdata,
                            uint32_t strb, uint64_t cycle) {
  ApbResult result;
  const Area where = area(addr);
  if (where == Area::kUnmapped || (write && (strb & 0xF) != 0xF)) {
    result.error = true;
    return result;
  }

  switch (where) {
    case Area::kReadOnly:
      if (write) {
        result.error = true;
        return result;
      }
      switch (addr) {
        case reg::kId:            result.rdata = reg::kIdValue;   break;
        case reg::kBuild:         result.rdata = build_word();    break;
        case reg::kLatency:       result.rdata = config_.latency; break;
        case reg::kStatus:        result.rdata = status();        break;
        case reg::kIrqStatus:     result.rdata = irq_status_;     break;
        case reg::kStatSaturated: result.rdata = stat_saturated_; break;
        case reg::kStatCaptures:  result.rdata = stat_captures_;  break;
        case reg::kStatAborts:    result.rdata = stat_aborts_;    break;
        case reg::kStatSwaps:     result.rdata = stat_swaps_;     break;
        default:                                                  break;
      }
      return result;

    case Area::kControl:
      if (!write) {
        result.rdata = ctrl_;
        return result;
      }
      if (obs_.settings_locked() &&
          ((wdata ^ ctrl_) & reg::kCtrlTxTap) != 0) {
        result.error = true;
        return result;
      }
      ctrl_ = wdata & kCtrlMask;
      return result;

    case Area::kCommand:
      if (!write) return result;
      return write_command(wdata, cycle);

    case Area::kIrqMask:
      if (write) {
        irq_mask_ = wdata & reg::kIrqMaskAll;
      } else {
        result.rdata = irq_mask_;
      }
      return result;

    case Area::kIrqClear:
      if (write) irq_status_ &= ~(wdata & reg::kIrqMaskAll);
      return result;

    case Area::kBranch:
    case Area::kTable:
      return shadow_access(addr, write, wdata);

    case Area::kObs:
      return obs_.access(addr, write, wdata, cycle);

    case Area::kUnmapped:
      break;
  }
  result.error = true;
  return result;
}

// The table unit answers every shadow access, a refused write included, in
// the cycle after the request
ApbResult Registers::shadow_access(uint32_t addr, bool write, uint32_t wdata) {
  ApbResult result;
  result.waits = 1;
  Bank& shadow = banks_[1 - active_bank_];
  if (write && pending()) {
    result.error = true;
    return result;
  }

  if (area(addr) == Area::kBranch) {
    const int branch = static_cast<int>((addr - reg::branch(0)) / 4);
    if (write) {
      shadow.settings[branch] = BranchSetting::from_word(wdata);
    } else {
      result.rdata = shadow.settings[branch].word();
    }
    return result;
  }

  const int branch = static_cast<int>((addr - kTableBase) / kTableStride);
  const int entry = static_cast<int>(((addr - kTableBase) % kTableStride) / 8);
  const int component = (addr & 4) ? 1 : 0;
  Coef& value = shadow.tables[branch][entry];
  int32_t& field = component ? value.q : value.i;
  if (write) {
    field = coef_from_word(wdata);
    shadow.written[branch][entry][component] = true;
    shadow.defined[branch][entry][component] = true;
  } else {
    result.rdata = static_cast<uint32_t>(field);
    result.known = shadow.defined[branch][entry][component];
  }
  return result;
}

ApbResult Registers::write_command(uint32_t wdata, uint64_t cycle) {
  ApbResult result;
  const uint32_t bits = wdata & kCmdMask;
  if (bits == 0) return result;
  if (!single_bit(bits)) {
    result.error = true;
    return result;
  }

  if (bits == reg::kCmdSwap) {
    result.waits = 1;
    if (pending()) {
      result.error = true;
      return result;
    }
    verdict_cycle_ = cycle + 1;
    if (!shadow().complete()) {
      verdict_ = Verdict::kRefused;
      result.error = true;
      return result;
    }
    active_bank_ = 1 - active_bank_;
    pending_steps_ = kPendSteps;
    swap_cycle_ = cycle;
    verdict_ = Verdict::kAccepted;
    return result;
  }

  if (bits == reg::kCmdStatsClear) {
    stats_clear_ = true;
    return result;
  }

  result.error = obs_.command(bits, cycle);
  return result;
}

// =============================================================================
// APB port
// =============================================================================

void Registers::apb_cycle(const PortIn& in, uint64_t cycle, bool first_open,
                          PortOut& out) {
  out.pready = false;
  out.prdata = 0;
  out.pslverr = false;
  if (!in.psel || !in.penable || first_open) {
    apb_.active = false;
    return;
  }

  // First access cycle: the access acts at the edge that ends it
  if (!apb_.active) {
    apb_.active = true;
    apb_.write = in.pwrite;
    apb_.result = access(in.paddr, in.pwrite, in.pwdata, in.pstrb, cycle);
    apb_.waits_left = apb_.result.waits;
  }

  if (apb_.waits_left > 0) {
    --apb_.waits_left;
    return;
  }
  out.pready = true;
  out.prdata = (apb_.write || apb_.result.error) ? 0 : apb_.result.rdata;
  out.prdata_known = apb_.write || apb_.result.error || apb_.result.known;
  out.pslverr = apb_.result.error;
  apb_.active = false;
}

// =============================================================================
// Edge events
// =============================================================================

void Registers::count(uint32_t& counter, uint64_t events) {
  const uint64_t total = counter + events;
  counter = total > kCountMax ? kCountMax : static_cast<uint32_t>(total);
}

// A step in the cycle of the swap itself used the old bank, so it does not
// count towards the end of the pending state
void Registers::step(uint64_t cycle) {
  if (pending_steps_ > 0 && cycle > swap_cycle_) --pending_steps_;
}

void Registers::saturated(int samples) { count(stat_saturated_, samples); }

void Registers::obs_events(const ObsEvents& events) {
  if (events.capture_done) {
    irq_status_ |= reg::kIrqCaptureDone;
    count(stat_captures_, 1);
  }
  if (events.capture_aborted) {
    irq_status_ |= reg::kIrqError;
    count(stat_aborts_, 1);
  }
  if (events.align_done) irq_status_ |= reg::kIrqAlignDone;
  if (events.align_not_found) irq_status_ |= reg::kIrqError;
}

// A statistics clear wins over an event of its own cycle
void Registers::end_cycle(uint64_t cycle) {
  if (verdict_ != Verdict::kNone && cycle == verdict_cycle_) {
    swap_refused_ = verdict_ == Verdict::kRefused;
    if (swap_refused_) {
      irq_status_ |= reg::kIrqError;
    } else {
      count(stat_swaps_, 1);
    }
    verdict_ = Verdict::kNone;
  }
  if (stats_clear_) {
    stat_saturated_ = 0;
    stat_captures_ = 0;
    stat_aborts_ = 0;
    stat_swaps_ = 0;
    stats_clear_ = false;
  }
  irq_ = (irq_status_ & irq_mask_) != 0;
}

}  // namespace kcf_dpd
