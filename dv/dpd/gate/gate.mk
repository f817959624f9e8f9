# =============================================================================
# gate.mk
# Gate-level simulation of the DPD actuator netlist
# =============================================================================

# The cell models, the macro models and the gate-inputs and gate-icarus checks
# come from dv/gate/gate.mk, which must be included first.

GATE_DPD_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
GATE_DPD_DIR       := $(GATE_DPD_ROOT)/dv/dpd/gate
GATE_DPD_BUILD_DIR ?= $(GATE_DPD_ROOT)/build/gate-dpd
GATE_DPD_RTL_ROOT  ?= $(GATE_DPD_ROOT)

GATE_DPD_NETLIST_SMALL ?= $(GATE_DPD_ROOT)/build/syn-dpd-small/kcf_dpd_top.v
GATE_DPD_NETLIST_LARGE ?= $(GATE_DPD_ROOT)/build/syn-dpd/kcf_dpd_top.v

GATE_DPD_BEATS ?= 256
GATE_DPD_TIME  ?= /usr/bin/time

GATE_DPD_SOURCES := $(GATE_DPD_DIR)/kcf_dpd_gate_main.cpp $(GATE_DPD_DIR)/kcf_dpd_gate_link.cpp \
                    $(filter-out %/kcf_dpd_tb_main.cpp,$(wildcard $(GATE_DPD_ROOT)/dv/dpd/tb/*.cpp)) \
                    $(filter-out %_test.cpp,$(wildcard $(GATE_DPD_ROOT)/dv/dpd/model/*.cpp))
GATE_DPD_HEADERS := $(wildcard $(GATE_DPD_DIR)/link/*.h $(GATE_DPD_ROOT)/dv/gate/link/verilated.h \
                      $(GATE_DPD_ROOT)/dv/dpd/tb/*.h $(GATE_DPD_ROOT)/dv/dpd/model/*.h \
                      $(GATE_DPD_ROOT)/sw/kcf_dpd_regs.h)

# The testbench is built against the port headers in link/ in place of
# Verilator's, so every eval() is passed to vvp through two pipes
GATE_DPD_CXX      ?= g++
GATE_DPD_CXXFLAGS := -std=c++17 -O1 -I$(GATE_DPD_DIR)/link -I$(GATE_DPD_ROOT)/dv/gate/link \
                     -I$(GATE_DPD_ROOT)/dv/dpd/tb -I$(GATE_DPD_ROOT)/dv/dpd/model \
                     -I$(GATE_DPD_ROOT)/sw

# Wall time and peak memory from a report of time -v
gate_dpd_usage = sed -n -e 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): /  wall time /p' \
                   -e 's/.*Maximum resident set size (kbytes): \(.*\)/  peak memory \1 kB/p' $(1)

.PHONY: gate-dpd-x-small gate-dpd-x-large gate-dpd-sim-small gate-dpd-sim-large FORCE \
        gate-dpd-sim-rtl-small gate-dpd-sim-rtl-large

# A missing netlist fails the run, because synthesis is never started from here
$(sort $(GATE_DPD_NETLIST_SMALL) $(GATE_DPD_NETLIST_LARGE)):
	@echo "error: netlist $@ is missing" >&2; exit 1

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------

gate-dpd-x-small: GATE_DPD_LANES := 1
gate-dpd-x-small: GATE_DPD_NETLIST = $(GATE_DPD_NETLIST_SMALL)
gate-dpd-x-large: GATE_DPD_LANES := 2
gate-dpd-x-large: GATE_DPD_NETLIST = $(GATE_DPD_NETLIST_LARGE)

gate-dpd-x-small: $(GATE_DPD_NETLIST_SMALL)
gate-dpd-x-large: $(GATE_DPD_NETLIST_LARGE)

# The flops with a reset are listed from the netlist, for the checks in reset
gate-dpd-x-small gate-dpd-x-large: gate-dpd-x-%: gate-inputs gate-icarus
	$(call need_tool,$(GATE_DPD_TIME))
	@mkdir -p $(GATE_DPD_BUILD_DIR)/x-$*
	@echo "gate-dpd-x: $(GATE_DPD_NETLIST)"
	@awk -f $(GATE_DPD_DIR)/kcf_dpd_gate_flops.awk $(GATE_DPD_NETLIST) \
	  > $(GATE_DPD_BUILD_DIR)/x-$*/kcf_dpd_gate_flops.vh
	@echo "$$(wc -l < $(GATE_DPD_BUILD_DIR)/x-$*/kcf_dpd_gate_flops.vh) flops with a reset"
	@$(GATE_DPD_TIME) -v -o $(GATE_DPD_BUILD_DIR)/x-$*/build.time \
	  $(IVERILOG) -g2012 -s kcf_dpd_gate_x_tb -P kcf_dpd_gate_x_tb.LANES=$(GATE_DPD_LANES) \
	  -I $(GATE_DPD_BUILD_DIR)/x-$* -o $(GATE_DPD_BUILD_DIR)/x-$*/kcf_dpd_gate_x.vvp \
	  $(GATE_DPD_DIR)/kcf_dpd_gate_x_tb.sv $(GATE_DPD_NETLIST) $(GATE_MACROS) $(GATE_CELLS) \
	  > $(GATE_DPD_BUILD_DIR)/x-$*/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $(GATE_DPD_BUILD_DIR)/x-$*/build.log | tail -n 20; exit 1; }
	@echo "compiled"; $(call gate_dpd_usage,$(GATE_DPD_BUILD_DIR)/x-$*/build.time)
	@status=0; \
	$(GATE_DPD_TIME) -v -o $(GATE_DPD_BUILD_DIR)/x-$*/run.time \
	  $(VVP) -n $(GATE_DPD_BUILD_DIR)/x-$*/kcf_dpd_gate_x.vvp \
	  > $(GATE_DPD_BUILD_DIR)/x-$*/run.log 2>&1 || status=$$?; \
	echo "run, log $(GATE_DPD_BUILD_DIR)/x-$*/run.log"; \
	$(call gate_dpd_usage,$(GATE_DPD_BUILD_DIR)/x-$*/run.time); \
	grep -E "^(PASS|FAIL|cycle)" $(GATE_DPD_BUILD_DIR)/x-$*/run.log | tail -n 42 || true; \
	[ $$status -eq 0 ] && grep -q "^PASS gate_x" $(GATE_DPD_BUILD_DIR)/x-$*/run.log

# -----------------------------------------------------------------------------
# Short scenario against the reference model
# -----------------------------------------------------------------------------

$(GATE_DPD_BUILD_DIR)/bin-small/kcf_dpd_gate: GATE_DPD_DEFINES := -DKCF_DPD_BUILD_SMALL
$(GATE_DPD_BUILD_DIR)/bin-large/kcf_dpd_gate: GATE_DPD_DEFINES :=

$(GATE_DPD_BUILD_DIR)/bin-%/kcf_dpd_gate: $(GATE_DPD_SOURCES) $(GATE_DPD_HEADERS)
	@mkdir -p $(@D)
	@echo "gate-dpd-sim: building the $* testbench and model"
	@$(GATE_DPD_CXX) $(GATE_DPD_CXXFLAGS) $(GATE_DPD_DEFINES) -o $@ $(GATE_DPD_SOURCES)

# The RTL elaborated by Yosys into plain Verilog, with the behavioural RAM
# wrappers, because Icarus does not read the RTL itself. It checks the
# testbench and the link without a netlist.
$(GATE_DPD_BUILD_DIR)/rtl-%/kcf_dpd_top.v: $(GATE_DPD_RTL_ROOT)/rtl/kcf_dpd_%.f \
                                           $(wildcard $(GATE_DPD_RTL_ROOT)/rtl/*.sv)
	$(call need_tool,$(YOSYS))
	@mkdir -p $(@D)
	@echo "gate-dpd-sim: elaborating $(GATE_DPD_RTL_ROOT)/rtl/kcf_dpd_$*.f"
	@cd $(GATE_DPD_RTL_ROOT) && $(YOSYS) -q -l $(@D)/yosys.log -p \
	  "read_slang -D SYNTHESIS --ignore-assertions --top kcf_dpd_top -f rtl/kcf_dpd_$*.f; \
	   hierarchy -check -top kcf_dpd_top; proc; flatten; opt_clean; \
	   simplemap t:\$$bwmux; opt_clean; write_verilog -noattr $@"

FORCE:

# $(1) run name, $(2) build, $(3) netlist, $(4) lanes
define gate_dpd_sim
gate-dpd-sim-$(1): gate-inputs gate-icarus $(GATE_DPD_BUILD_DIR)/sim-$(1)/kcf_dpd_gate_sim.vvp \
                   $(GATE_DPD_BUILD_DIR)/bin-$(2)/kcf_dpd_gate
	$$(call need_tool,$$(GATE_DPD_TIME))
	@mkdir -p $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs
	@echo "gate-dpd-sim: $(3), gate_smoke with $(GATE_DPD_BEATS) beats"
	@status=0; \
	$$(GATE_DPD_TIME) -v -o $(GATE_DPD_BUILD_DIR)/sim-$(1)/run.time \
	  $(GATE_DPD_BUILD_DIR)/bin-$(2)/kcf_dpd_gate \
	  +image=$(GATE_DPD_BUILD_DIR)/sim-$(1)/kcf_dpd_gate_sim.vvp +vvp=$$(VVP) \
	  +beats=$(GATE_DPD_BEATS) > $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs/gate_smoke.log 2>&1 || \
	  status=$$$$?; \
	echo "log $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs/gate_smoke.log"; \
	$$(call gate_dpd_usage,$(GATE_DPD_BUILD_DIR)/sim-$(1)/run.time); \
	if [ $$$$status -eq 0 ] && grep -qx "PASS gate_smoke" \
	     $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs/gate_smoke.log; then \
	  grep -E "^  [a-z0-9]" $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs/gate_smoke.log | \
	    grep -v "^  cycle " || true; \
	  echo "PASS gate_smoke ($(1))"; \
	else \
	  tail -n 5 $(GATE_DPD_BUILD_DIR)/sim-$(1)/logs/gate_smoke.log; \
	  echo "FAIL gate_smoke ($(1))"; exit 1; \
	fi

# The image is rebuilt when the netlist path changes, not only its date
$(GATE_DPD_BUILD_DIR)/sim-$(1)/netlist.txt: FORCE
	@mkdir -p $$(@D)
	@echo "$(3)" | cmp -s - $$@ || echo "$(3)" > $$@

$(GATE_DPD_BUILD_DIR)/sim-$(1)/kcf_dpd_gate_sim.vvp: $(3) $(GATE_DPD_BUILD_DIR)/sim-$(1)/netlist.txt \
    $(GATE_MACROS) $(GATE_DPD_DIR)/kcf_dpd_gate_sim_tb.sv | gate-inputs gate-icarus
	$$(call need_tool,$$(GATE_DPD_TIME))
	@mkdir -p $$(@D)
	@echo "gate-dpd-sim: compiling $(3), log $$(@D)/build.log"
	@$$(GATE_DPD_TIME) -v -o $$(@D)/build.time \
	  $$(IVERILOG) -g2012 -s kcf_dpd_gate_sim_tb -P kcf_dpd_gate_sim_tb.LANES=$(4) -o $$@ \
	  $(GATE_DPD_DIR)/kcf_dpd_gate_sim_tb.sv $(3) $$(GATE_MACROS) $$(GATE_CELLS) \
	  > $$(@D)/build.log 2>&1 || \
	  { grep -v "sorry: ifnone" $$(@D)/build.log | tail -n 20; rm -f $$@; exit 1; }
	@$$(call gate_dpd_usage,$$(@D)/build.time)
endef

$(eval $(call gate_dpd_sim,small,small,$(GATE_DPD_NETLIST_SMALL),1))
$(eval $(call gate_dpd_sim,large,large,$(GATE_DPD_NETLIST_LARGE),2))
$(eval $(call gate_dpd_sim,rtl-small,small,$(GATE_DPD_BUILD_DIR)/rtl-small/kcf_dpd_top.v,1))
$(eval $(call gate_dpd_sim,rtl-large,large,$(GATE_DPD_BUILD_DIR)/rtl-large/kcf_dpd_top.v,2))
