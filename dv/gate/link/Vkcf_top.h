// =============================================================================
// Vkcf_top.h
// Ports of the netlist simulated in Icarus
// =============================================================================

#ifndef KCF_GATE_VKCF_TOP_H
#define KCF_GATE_VKCF_TOP_H

#include <cstdint>
#include <cstdio>
#include <string>
#include <sys/types.h>

#include "verilated.h"

// The ports keep the types that Verilator gives them, so the testbench
// compiles unchanged. Each eval() hands the inputs to vvp and waits for the
// settled outputs.
class Vkcf_top {
 public:
  Vkcf_top(VerilatedContext* context, const char* name);
  ~Vkcf_top();

  // Inputs
  uint8_t  clk = 0;
  uint8_t  rst_n = 1;
  uint8_t  s_axis_tvalid = 0;
#ifdef KCF_TB_BUILD_SMALL
  uint32_t s_axis_tdata = 0;
#else
  uint64_t s_axis_tdata = 0;
#endif
  uint8_t  s_axis_tuser = 0;
  uint8_t  m_axis_tready = 0;
  uint8_t  s_pwr_tvalid = 0;
  uint32_t s_pwr_tdata = 0;
  uint8_t  s_pwr_tid = 0;
  uint8_t  s_pwr_tlast = 0;
  uint8_t  psel = 0;
  uint8_t  penable = 0;
  uint8_t  pwrite = 0;
  uint16_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t  pstrb = 0;
  uint8_t  pprot = 0;

  // Outputs
  uint8_t  s_axis_tready = 0;
  uint8_t  m_axis_tvalid = 0;
#ifdef KCF_TB_BUILD_SMALL
  uint32_t m_axis_tdata = 0;
#else
  uint64_t m_axis_tdata = 0;
#endif
  uint8_t  m_axis_tuser = 0;
  uint8_t  s_pwr_tready = 0;
  uint8_t  pready = 0;
  uint32_t prdata = 0;
  uint8_t  pslverr = 0;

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
