// =============================================================================
// Vkcf_dpd_top.h
// Ports of the DPD netlist simulated in Icarus
// =============================================================================

#ifndef KCF_DPD_GATE_VKCF_DPD_TOP_H
#define KCF_DPD_GATE_VKCF_DPD_TOP_H

#include <cstdint>
#include <cstdio>
#include <string>
#include <sys/types.h>

#include "verilated.h"

// The ports keep the types that Verilator gives them, so the testbench
// compiles unchanged. Each eval() hands the inputs to vvp and waits for the
// settled outputs.
class Vkcf_dpd_top {
 public:
#ifdef KCF_DPD_BUILD_SMALL
  using Beat = uint32_t;
#else
  using Beat = uint64_t;
#endif

  Vkcf_dpd_top(VerilatedContext* context, const char* name);
  ~Vkcf_dpd_top();

  // Inputs
  uint8_t  clk           = 0;
  uint8_t  rst_n         = 1;
  uint8_t  s_axis_tvalid = 0;
  Beat     s_axis_tdata  = 0;
  uint8_t  s_axis_tuser  = 0;
  uint8_t  m_axis_tready = 0;
  uint8_t  s_orx_tvalid  = 0;
  Beat     s_orx_tdata   = 0;
  uint8_t  trigger       = 0;
  uint8_t  psel          = 0;
  uint8_t  penable       = 0;
  uint8_t  pwrite        = 0;
  uint16_t paddr         = 0;
  uint32_t pwdata        = 0;
  uint8_t  pstrb         = 0;
  uint8_t  pprot         = 0;

  // Outputs
  uint8_t  s_axis_tready = 0;
  uint8_t  m_axis_tvalid = 0;
  Beat     m_axis_tdata  = 0;
  uint8_t  m_axis_tuser  = 0;
  uint8_t  s_orx_tready  = 0;
  uint8_t  pready        = 0;
  uint32_t prdata        = 0;
  uint8_t  pslverr       = 0;
  uint8_t  irq           = 0;

  void eval();
  void final();

 private:
  VerilatedContext* context_;
  pid_t simulator_ = -1;
  FILE* to_simulator_ = nullptr;
  FILE* from_simulator_ = nullptr;
  bool reset_seen_ = false;
  uint8_t clk_last_ = 0;
  uint64_t cycles_ = 0;
  uint64_t start_seconds_ = 0;
};

#endif
