# =============================================================================
# config.mk
# OpenROAD flow settings for one unit run
# =============================================================================

PNR_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

# PNR_RUN names a file of run settings beside this one. It sets PNR_TOP,
# PNR_BUILD and PNR_BLOCK where they differ from the run name, the large build
# and the CFR block.
PNR_RUN ?= kcf_alloc

include $(PNR_HOME)/syn/pnr/$(PNR_RUN).mk

PNR_TOP   ?= $(PNR_RUN)
PNR_BUILD ?= large
PNR_BLOCK ?= cfr

ifeq ($(PNR_BLOCK),cfr)
PNR_PREFIX := kcf
PNR_SMALL  := KCF_BUILD_SMALL
else ifeq ($(PNR_BLOCK),dpd)
PNR_PREFIX := kcf_dpd
PNR_SMALL  := KCF_DPD_BUILD_SMALL
else
$(error PNR_BLOCK must be cfr or dpd)
endif

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# The RAM wrappers are swapped for their macro views, as in the synthesis flow
PNR_FILE_LIST := $(PNR_HOME)/rtl/$(PNR_PREFIX)_$(PNR_BUILD).f
PNR_SOURCES   := $(shell sed -e '/^+/d' -e '/^\/\//d' -e '/^\s*$$/d' $(PNR_FILE_LIST))

export VERILOG_FILES   = $(addprefix $(PNR_HOME)/,$(patsubst rtl/kcf_ram_%,syn/kcf_ram_%,$(PNR_SOURCES)))
export VERILOG_DEFINES = $(if $(filter small,$(PNR_BUILD)),-D $(PNR_SMALL))
export SDC_FILE        = $(PNR_HOME)/syn/pnr/kcf.sdc

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# No mapping to the PDK's full-adder cells
export ADDER_MAP_FILE :=

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

PNR_MACROS := fakeram7_256x32 fakeregfile_128x64

export ADDITIONAL_LEFS  = $(PNR_MACROS:%=$(FLOW_HOME)/platforms/asap7/lef/%.lef)
export ADDITIONAL_LIBS  = $(PNR_MACROS:%=$(FLOW_HOME)/platforms/asap7/lib/NLDM/%.lib)
export MACRO_PLACE_HALO = 2 2

# The fake macros have an abstract view only
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_MARGIN = 2

# The die grows past the utilization target where its edge cannot hold every
# pin. The pin placer spaces pins two tracks of M4 or M5 apart (0.096 um) and
# keeps positions free at each corner. A quarter more edge is left for the
# routing into the pins, and 2 um more on each side for the corners. The core
# is at least two pitches of the M5 and M6 power straps wide.
PNR_UTILIZATION ?= 40
PNR_SYNTH_STAT  := $(WORK_HOME)/reports/$(PLATFORM)/$(DESIGN_NICKNAME)/base/synth_stat.txt

ifneq ($(wildcard $(PNR_SYNTH_STAT)),)
PNR_CORE_UTILIZATION := $(shell python3 $(PNR_HOME)/syn/pnr/utilization.py \
                          --stat $(PNR_SYNTH_STAT) --target $(PNR_UTILIZATION) \
                          --margin $(CORE_MARGIN) --pin-pitch 0.096 --spare 1.25 \
                          --corner 2 --min-core 10.8)
ifeq ($(PNR_CORE_UTILIZATION),)
$(error no core utilization from $(PNR_SYNTH_STAT))
endif
else
PNR_CORE_UTILIZATION := $(PNR_UTILIZATION)
endif

export CORE_UTILIZATION  = $(PNR_CORE_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY    ?= 0.55

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Repair aims a little past zero slack, because the routed parasitics are only
# known after the last repair step
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN  ?= 15

# Boundary hold delays move onto the run's clock tree once it exists. The
# flow's own repair after clock tree synthesis would still see them on the
# ideal edge, so it is skipped and the hook repairs instead.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_HOME)/syn/pnr/boundary_cts.tcl
