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

GATE_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS    = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_MACROS  := $(GATE_DIR)/fakeram7_256x32.v $(GATE_DIR)/fakeregfile_128x64.v

GATE_SIM_DIR     := $(GATE_BUILD_DIR)/sim-small
GATE_SIM_IMAGE   := $(GATE_SIM_DIR)/kcf_gate_sim.vvp
GATE_SIM_BIN     := $(GATE_SIM_DIR)/kcf_gate
GATE_SIM_NAME    := $(GATE_SIM_DIR)/netlist.txt
GATE_SIM_SOURCES := $(GATE_DIR)/kcf_gate_main.cpp $(GATE_DIR)/kcf_gate_link.cpp \
                    $(filter-out %/kcf_tb_main.cpp,$(TB_SOURCES)) $(TB_MODEL)
GATE_SIM_HEADERS := $(wildcard $(GATE_DIR)/link/*.h $(GATE_ROOT)/dv/tb/*.h $(GATE_ROOT)/dv/model/*.h)
GATE_BEATS       ?= 1024

# The testbench is built against the port headers in link/ in place of
# Verilator's, so every eval() is passed to vvp through two pipes
GATE_CXX      ?= g++
GATE_CXXFLAGS := -std=c++17 -O1 -DKCF_TB_BUILD_SMALL \
                 -DKCF_TB_CASES_DIR='"$(GATE_ROOT)/dv/tests/cases"' \
                 -I$(GATE_DIR)/link -I$(GATE_ROOT)/dv/tb -I$(GATE_ROOT)/dv/model

.PHONY: gate-sim gate-x gate-x-small gate-x-large gate-inputs gate-icarus

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@test -f $(GATE_CELL_DIR)/empty.v || { echo "error: $(GATE_CELL_DIR)/empty.v is missing" >&2; exit 1; }
	@test -n "$(wildcard $(GATE_CELL_DIR)/*RVT*.v)" || \
	  { echo "error: no RVT cell models in $(GATE_CELL_DIR)" >&2; exit 1; }

# Icarus 12 never clocks the ASAP7 flop models, so every output stays X there
gate-icarus:
	$(call need_tool,$(IVERILOG))
	$(call need_tool,$(VVP))
	@version="$$($(IVERILOG) -V 2>&1 || true)"; \
	  [[ "$$version" =~ version\ (1[3-9]|[2-9][0-9])\. ]] || \
	  { echo "error: $(IVERILOG) is older than Icarus Verilog 13" >&2; exit 1; }

# A missing netlist fails the run, because make synth is never started from here
$(sort $(GATE_NETLIST_SMALL) $(GATE_NETLIST_LARGE)):
	@echo "error: netlist $@ is missing" >&2; exit 1

# -----------------------------------------------------------------------------
# Short smoke test of the small netlist
# -----------------------------------------------------------------------------

gate-sim: gate-inputs gate-icarus $(GATE_SIM_IMAGE) $(GATE_SIM_BIN)
	@mkdir -p $(GATE_SIM_DIR)/logs
	@echo "gate-sim: $(GATE_NETLIST_SMALL), smoke_short with $(GATE_BEATS) beats"
	@start=$$(date +%s); status=0; \
	$(GATE_SIM_BIN) +image=$(GATE_SIM_IMAGE) +vvp=$(VVP) +beats=$(GATE_BEATS) \
	  > $(GATE_SIM_DIR)/logs/smoke_short.log 2>&1 || status=$$?; \
	echo "run time $$(( $$(date +%s) - start )) s, log $(GATE_SIM_DIR)/logs/smoke_short.log"; \
	if [ $$status -eq 0 ] && grep -qx "PASS smoke_short" $(GATE_SIM_DIR)/logs/smoke_short.log; then \
	  echo "PASS smoke_short (small netlist)"; \
	else \
	  tail -n 5 $(GATE_SIM_DIR)/logs/smoke_short.log; \
	  echo "FAIL smoke_short (small netlist)"; exit 1; \
	fi

# The image is rebuilt when the netlist path changes, not only its date
$(GATE_SIM_NAME): FORCE
	@mkdir -p $(@D)
	@echo "$(GATE_NETLIST_SMALL)" | cmp -s - $@ || echo "$(GATE_NETLIST_SMALL)" > $@

$(GATE_SIM_IMAGE): $(GATE_NETLIST_SMALL) $(GATE_SIM_NAME) $(GATE_MACROS) $(GATE_DIR)/kcf_gate_sim_tb.sv | gate-inputs gate-icarus
	@mkdir -p $(@D)
	@echo "gate-sim: compiling the netlist, log $(@D)/build.log"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -s kcf_gate_sim_tb -P kcf_gate_sim_tb.LANES=1 -o $@ \
	  $(GATE_DIR)/kcf_gate_sim_tb.sv $(GATE_NETLIST_SMALL) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(@D)/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(@D)/build.log | tail -n 20; rm -f $@; exit 1; }; \
	echo "compiled in $$(( $$(date +%s) - start )) s"

$(GATE_SIM_BIN): $(GATE_SIM_SOURCES) $(GATE_SIM_HEADERS)
	@mkdir -p $(@D)
	@echo "gate-sim: building the testbench and model"
	@$(GATE_CXX) $(GATE_CXXFLAGS) -o $@ $(GATE_SIM_SOURCES)

FORCE:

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

gate-x-small gate-x-large: gate-x-%: gate-inputs gate-icarus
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
