// =============================================================================
// kcf_dpd_model_regs.h
// Register map, banks and statistics of the model
// =============================================================================

#ifndef KCF_DPD_MODEL_REGS_H
#define KCF_DPD_MODEL_REGS_H

#include <array>
#include <cstdint>

#include "kcf_dpd_model.h"

namespace kcf_dpd {

// Address classes of the map
enum class Area {
  kUnmapped,
  kReadOnly,
  kControl,
  kCommand,
  kIrqMask,
  kIrqClear,
  kBranch,
  kTable,
  kObs,
};

class Registers {
 public:
  Registers(const Config& config, ObsUnit& obs);

  void reset();

  // The APB port in one cycle: fills pready, prdata and pslverr of the
  // cycle, and an access acts at the edge that ends it. A transfer already in
  // its access phase in the first open cycle takes that cycle as its setup.
  void apb_cycle(const PortIn& in, uint64_t cycle, bool first_open, PortOut& out);

  // Decode and the single access, for the port and for the model's tests
  Area area(uint32_t addr) const;
  ApbResult access(uint32_t addr, bool write, uint32_t wdata, uint32_t strb,
                   uint64_t cycle);

  // State that the transmit pipeline reads
  bool bypass() const { return (ctrl_ & reg::kCtrlBypass) != 0; }
  bool tx_tap() const { return (ctrl_ & reg::kCtrlTxTap) != 0; }
  int active_bank() const { return active_bank_; }
  bool pending() const { return pending_steps_ > 0; }
  int pending_steps() const { return pending_steps_; }
  const Bank& bank(int index) const { return banks_[index]; }
  const Bank& shadow() const { return banks_[1 - active_bank_]; }
  const Bank& in_force() const { return banks_[active_bank_]; }

  // Events of the edge that ends a cycle, after the APB access of the cycle
  void step(uint64_t cycle);
  void saturated(int samples);
  void obs_events(const ObsEvents& events);
  void end_cycle(uint64_t cycle);

  bool irq() const { return irq_; }
  uint32_t status() const;
  uint32_t irq_status() const { return irq_status_; }
  uint32_t irq_mask() const { return irq_mask_; }
  uint32_t stat_saturated() const { return stat_saturated_; }
  uint32_t stat_captures() const { return stat_captures_; }
  uint32_t stat_aborts() const { return stat_aborts_; }
  uint32_t stat_swaps() const { return stat_swaps_; }
  bool swap_refused() const { return swap_refused_; }
  uint32_t build_word() const;

 private:
  struct Pending {
    bool active = false;
    bool write = false;
    int waits_left = 0;
    ApbResult result;
  };

  // A swap's verdict reaches STATUS and IRQ_STATUS at the end of the
  // response cycle, one cycle after the swap acts on the banks
  enum class Verdict { kNone, kAccepted, kRefused };

  ApbResult write_command(uint32_t wdata, uint64_t cycle);
  ApbResult shadow_access(uint32_t addr, bool write, uint32_t wdata);
  static void count(uint32_t& counter, uint64_t events);

  Config config_;
  ObsUnit& obs_;
  Pending apb_;

  uint32_t ctrl_ = 0;
  std::array<Bank, 2> banks_;
  int active_bank_ = 0;
  int pending_steps_ = 0;
  uint64_t swap_cycle_ = 0;
  bool swap_refused_ = false;
  Verdict verdict_ = Verdict::kNone;
  uint64_t verdict_cycle_ = 0;
  bool stats_clear_ = false;
  uint32_t irq_status_ = 0;
  uint32_t irq_mask_ = 0;
  bool irq_ = false;
  uint32_t stat_saturated_ = 0;
  uint32_t stat_captures_ = 0;
  uint32_t stat_aborts_ = 0;
  uint32_t stat_swaps_ = 0;
};

}  // namespace kcf_dpd

#endif
