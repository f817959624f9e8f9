# =============================================================================
# synth.mk
# ASAP7 synthesis and static timing, run outside CI
# =============================================================================

STA       ?= sta
TIME      ?= /usr/bin/time

SYN_BUILD    ?= large
SYN_TOP      ?= kcf_top
# The small build's netlist goes beside the large one, where make gate-x finds it
SYN_OUT      ?= $(BUILD_DIR)/syn$(if $(filter small,$(SYN_BUILD)),-small)
SYN_UNIT_OUT ?= $(BUILD_DIR)/syn/units/$(SYN_BUILD)
SYN_UNITS    := kcf_detect kcf_alloc kcf_excess kcf_cpg kcf_cancel kcf_ctrl kcf_regs kcf_fair_band
SYN_DPD_OUT  ?= $(BUILD_DIR)/syn-dpd$(if $(filter small,$(SYN_BUILD)),-small)
SYN_DPD_UNITS := kcf_dpd_env kcf_dpd_lut kcf_dpd_act kcf_dpd_obs kcf_dpd_align kcf_dpd_regs

# The ABC target leaves room for the clock-to-output and setup time of a flop
SYN_ABC_DELAY       ?= 1900
SYN_MEMORY_MAX_BITS := 4096

# kogge-stone as in the layout flow, or ripple to check the slowest adders
SYN_CARRY ?= kogge-stone
ifeq ($(SYN_CARRY),kogge-stone)
SYN_CARRY_MAP := +/choices/kogge-stone.v
else ifeq ($(SYN_CARRY),ripple)
SYN_CARRY_MAP := syn/kcf_carry_ripple.v
else
$(error SYN_CARRY must be kogge-stone or ripple)
endif

SYN_PDK_LIB_DIR  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LIB_DIR      = $(BUILD_DIR)/syn/lib
SYN_STD_NAMES   := asap7sc7p5t_AO_RVT_SS_nldm_211120 \
                   asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
                   asap7sc7p5t_OA_RVT_SS_nldm_211120 \
                   asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
                   asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYN_MACRO_NAMES := fakeram7_256x32 \
                   fakeregfile_128x64
SYN_STD_LIBS    := $(SYN_STD_NAMES:%=$(SYN_LIB_DIR)/%.lib)
SYN_MACRO_LIBS  := $(SYN_MACRO_NAMES:%=$(SYN_LIB_DIR)/%.lib)
SYN_SECTIONS    := Run Setup "Worst paths" Stages Cells "End of report"

.PHONY: synth synth-cfr synth-units synth-dpd $(SYN_UNITS:%=synth-unit-%) $(SYN_DPD_UNITS:%=synth-unit-%)

# -----------------------------------------------------------------------------
# Liberty files
# -----------------------------------------------------------------------------

# Yosys, ABC and OpenSTA read the PDK's libraries uncompressed, so they are
# expanded under build/ at run time.
$(SYN_LIB_DIR)/%.lib:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	@mkdir -p $(@D)
	@if [ -f $(SYN_PDK_LIB_DIR)/$*.lib.gz ]; then \
	  gzip -dc $(SYN_PDK_LIB_DIR)/$*.lib.gz > $@.tmp; \
	elif [ -f $(SYN_PDK_LIB_DIR)/$*.lib ]; then \
	  cp $(SYN_PDK_LIB_DIR)/$*.lib $@.tmp; \
	else \
	  echo "error: $*.lib is not in $(SYN_PDK_LIB_DIR)" >&2; exit 1; \
	fi
	@mv $@.tmp $@

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------

# $(1) is the top module, $(2) the output directory and $(3) the file list
define syn_run
	$(call need_tool,$(YOSYS))
	$(call need_tool,$(STA))
	$(call need_tool,$(TIME))
	@mkdir -p $(2)
	@rm -f $(2)/$(1).v $(2)/report.txt
	SYN_TOP=$(1) \
	SYN_FILE_LIST=$(3) \
	SYN_NETLIST=$(2)/$(1).v \
	SYN_STD_LIBS="$(SYN_STD_LIBS)" \
	SYN_DFF_LIB=$(SYN_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	SYN_MACRO_DIR=syn \
	SYN_ABC_DELAY=$(SYN_ABC_DELAY) \
	SYN_MEMORY_MAX_BITS=$(SYN_MEMORY_MAX_BITS) \
	SYN_CARRY_MAP=$(SYN_CARRY_MAP) \
	$(TIME) -v -o $(2)/yosys.time \
	  $(YOSYS) -q -l $(2)/yosys.log -c syn/synth.tcl
	SYN_TOP=$(1) \
	SYN_BUILD=$(SYN_BUILD) \
	SYN_NETLIST=$(2)/$(1).v \
	SYN_SDC=syn/kcf.sdc \
	SYN_STD_LIBS="$(SYN_STD_LIBS)" \
	SYN_MACRO_LIBS="$(SYN_MACRO_LIBS)" \
	SYN_TIME=$(2)/yosys.time \
	SYN_REPORT=$(2)/report.txt \
	SYN_PATHS=$(2)/paths.txt \
	$(STA) -no_splash -exit syn/sta.tcl > $(2)/sta.log 2>&1 || \
	  { tail -n 3 $(2)/sta.log >&2; exit 1; }
	@! grep -E "^Error" $(2)/sta.log
	@for section in $(SYN_SECTIONS); do \
	  grep -qx "$$section" $(2)/report.txt || \
	    { echo "error: $(2)/report.txt has no section $$section" >&2; exit 1; }; \
	done
	@sed -n '/^Run$$/,/^Worst paths$$/p' $(2)/report.txt | grep -v -e '^---' -e '^Worst paths$$'
endef

# Both blocks
synth: synth-cfr synth-dpd

synth-cfr: rtl/kcf_$(SYN_BUILD).f $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)
	$(call syn_run,$(SYN_TOP),$(SYN_OUT),rtl/kcf_$(SYN_BUILD).f)

synth-units: $(SYN_UNITS:%=synth-unit-%)

$(SYN_UNITS:%=synth-unit-%): synth-unit-%: rtl/kcf_$(SYN_BUILD).f $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)
	$(call syn_run,$*,$(SYN_UNIT_OUT)/$*,rtl/kcf_$(SYN_BUILD).f)

# -----------------------------------------------------------------------------
# DPD actuator
# -----------------------------------------------------------------------------

synth-dpd: rtl/kcf_dpd_$(SYN_BUILD).f $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)
	$(call syn_run,kcf_dpd_top,$(SYN_DPD_OUT),rtl/kcf_dpd_$(SYN_BUILD).f)

$(SYN_DPD_UNITS:%=synth-unit-%): synth-unit-%: rtl/kcf_dpd_$(SYN_BUILD).f $(SYN_STD_LIBS) $(SYN_MACRO_LIBS)
	$(call syn_run,$*,$(SYN_UNIT_OUT)/$*,rtl/kcf_dpd_$(SYN_BUILD).f)
