# =============================================================================
# gate.mk
# Gate-level simulation of the synthesized netlist
# =============================================================================

GATE_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
GATE_DIR       := $(GATE_ROOT)/dv/gate
GATE_BUILD_DIR ?= $(GATE_ROOT)/build/gate

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_NETLIST_SMALL ?= $(GATE_ROOT)/build/syn-small/kcf_top.v
GATE_NETLIST_LARGE ?= $(GATE_ROOT)/build/syn/kcf_top.v
GATE_TEST          ?= smoke

GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS  := $(GATE_DIR)/fakeram7_256x32.v $(GATE_DIR)/fakeregfile_128x64.v

GATE_SIM_BIN := $(GATE_BUILD_DIR)/sim-small/kcf_tb

# The generated code of a netlist is large, so it is compiled at -O1 to keep
# the build time and memory of the compiler down. The cells are inlined as
# usual, because code with one function per cell instance compiles far slower.
GATE_VERILATOR := verilator --cc --exe --build -j 2 -Wno-fatal -Wno-lint -Wno-style \
                  -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
                  --top-module kcf_top \
                  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1 OPT_GLOBAL=-O1" \
                  -CFLAGS "-std=c++17 -I$(GATE_ROOT)/dv/tb -I$(GATE_ROOT)/dv/model" \
                  -CFLAGS '-DKCF_TB_CASES_DIR=\"$(GATE_ROOT)/dv/tests/cases\"' \
                  -CFLAGS -DKCF_TB_BUILD_SMALL

.PHONY: gate-sim gate-x gate-x-small gate-x-large gate-inputs

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "error: $(GATE_CELL_DIR)/empty.v is missing" >&2; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || \
	  { echo "error: no RVT cell models in $(GATE_CELL_DIR)" >&2; exit 1; }

# A missing netlist fails the run, because make synth is never started from here
$(sort $(GATE_NETLIST_SMALL) $(GATE_NETLIST_LARGE)):
	@echo "error: netlist $@ is missing" >&2; exit 1

# -----------------------------------------------------------------------------
# Test of the small netlist in the Verilator testbench
# -----------------------------------------------------------------------------

gate-sim: gate-inputs $(GATE_SIM_BIN)
	@mkdir -p $(GATE_BUILD_DIR)/sim-small/logs
	@echo "gate-sim: $(GATE_NETLIST_SMALL), test $(GATE_TEST)"
	@start=$$(date +%s); status=0; \
	$(GATE_SIM_BIN) +test=$(GATE_TEST) > $(GATE_BUILD_DIR)/sim-small/logs/$(GATE_TEST).log 2>&1 || status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, log $(GATE_BUILD_DIR)/sim-small/logs/$(GATE_TEST).log"; \
	if [ $$status -eq 0 ] && grep -qx "PASS $(GATE_TEST)" $(GATE_BUILD_DIR)/sim-small/logs/$(GATE_TEST).log; then \
	  echo "PASS $(GATE_TEST) (small netlist)"; \
	else \
	  tail -n 5 $(GATE_BUILD_DIR)/sim-small/logs/$(GATE_TEST).log; \
	  echo "FAIL $(GATE_TEST) (small netlist)"; exit 1; \
	fi

$(GATE_SIM_BIN): $(GATE_NETLIST_SMALL) $(GATE_MACROS) $(TB_SOURCES) $(TB_MODEL) $(GATE_DIR)/gate.mk
	$(call need_tool,verilator)
	@mkdir -p $(@D)
	@echo "gate-sim: building the testbench on the netlist, log $(@D)/build.log"
	@cd $(GATE_ROOT) && start=$$(date +%s) && \
	{ $(GATE_VERILATOR) $(GATE_NETLIST_SMALL) $(GATE_MACROS) $(GATE_CELLS) \
	    --Mdir $(@D) -o kcf_tb $(TB_SOURCES) $(TB_MODEL) > $(@D)/build.log 2>&1 || \
	  { tail -n 40 $(@D)/build.log; exit 1; }; } && \
	echo "built in $$(( $$(date +%s) - start )) s"

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------

gate-x: gate-x-small

gate-x-small: GATE_LANES := 1
gate-x-small: GATE_NETLIST = $(GATE_NETLIST_SMALL)
gate-x-large: GATE_LANES := 2
gate-x-large: GATE_NETLIST = $(GATE_NETLIST_LARGE)

gate-x-small: $(GATE_NETLIST_SMALL)
gate-x-large: $(GATE_NETLIST_LARGE)

# Icarus 12 never clocks the ASAP7 flop models, so every output stays X there
gate-x-small gate-x-large: gate-x-%: gate-inputs
	$(call need_tool,$(IVERILOG))
	$(call need_tool,$(VVP))
	@version="$$($(IVERILOG) -V 2>&1 || true)"; \
	  [[ "$$version" =~ version\ (1[3-9]|[2-9][0-9])\. ]] || \
	  { echo "error: $(IVERILOG) is older than Icarus Verilog 13" >&2; exit 1; }
	@mkdir -p $(GATE_BUILD_DIR)/x-$*
	@echo "gate-x: $(GATE_NETLIST)"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -s kcf_gate_x_tb -P kcf_gate_x_tb.LANES=$(GATE_LANES) \
	  -o $(GATE_BUILD_DIR)/x-$*/kcf_gate_x.vvp $(GATE_DIR)/kcf_gate_x_tb.sv \
	  $(GATE_NETLIST) $(GATE_MACROS) $(GATE_CELLS) > $(GATE_BUILD_DIR)/x-$*/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATE_BUILD_DIR)/x-$*/build.log | tail -n 20; exit 1; }; \
	echo "compiled in $$(( $$(date +%s) - start )) s"; \
	status=0; \
	$(VVP) -n $(GATE_BUILD_DIR)/x-$*/kcf_gate_x.vvp > $(GATE_BUILD_DIR)/x-$*/run.log 2>&1 || status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s in all, log $(GATE_BUILD_DIR)/x-$*/run.log"; \
	grep -E "^(PASS|FAIL|cycle)" $(GATE_BUILD_DIR)/x-$*/run.log | tail -n 22 || true; \
	[ $$status -eq 0 ] && grep -q "^PASS gate_x" $(GATE_BUILD_DIR)/x-$*/run.log
