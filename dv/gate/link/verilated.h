// =============================================================================
// verilated.h
// Simulation context for the Icarus netlist link
// =============================================================================

#ifndef KCF_GATE_VERILATED_H
#define KCF_GATE_VERILATED_H

#include <cstdint>
#include <string>
#include <vector>

class VerilatedContext {
 public:
  void commandArgs(int argc, char** argv) { arguments_.assign(argv, argv + argc); }
  void fatalOnError(bool) {}
  void timeInc(uint64_t add) { time_ += add; }
  uint64_t time() const { return time_; }

  // Value of +name=value, empty when absent
  std::string plusarg(const std::string& name) const;

 private:
  std::vector<std::string> arguments_;
  uint64_t time_ = 0;
};

#endif
