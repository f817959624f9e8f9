# =============================================================================
# Makefile
# Unit test of the actuator datapath, both builds
# =============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT      := $(abspath $(HERE)/../../../..)
RTL       := $(ROOT)/rtl
BUILD_DIR ?= build
SOURCES   := $(RTL)/kcf_dpd_pkg.sv \
             $(RTL)/kcf_dpd_act_branch.sv \
             $(RTL)/kcf_dpd_act.sv
TB        := $(HERE)/tb_kcf_dpd_act.cpp
HEADERS   := $(HERE)/act_model.h
ARGS      ?=

# BUILD_DIR is relative to the repository root, as in the top Makefile
OUT := $(if $(filter /%,$(BUILD_DIR)),$(BUILD_DIR),$(ROOT)/$(BUILD_DIR))/dpd-act-unit

# The unit takes its reset as a plain port here, without the synchronizer
VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   -Wno-SYNCASYNCNET \
                   --top-module kcf_dpd_act \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(OUT)/large/Vkcf_dpd_act
	$< +seed=1 $(ARGS)

test_small: $(OUT)/small/Vkcf_dpd_act
	$< +seed=2 $(ARGS)

$(OUT)/large/Vkcf_dpd_act: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE)" --Mdir $(@D) $(SOURCES) $(TB)

$(OUT)/small/Vkcf_dpd_act: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE) -DACT_SMALL" -DKCF_DPD_BUILD_SMALL \
	  --Mdir $(@D) $(SOURCES) $(TB)
