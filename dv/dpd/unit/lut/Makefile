# =============================================================================
# Makefile
# Unit test of the gain tables and interpolation, both builds
# =============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT      := $(abspath $(HERE)/../../../..)
RTL       := $(ROOT)/rtl
FORMAL    := $(ROOT)/dv/dpd/formal
BUILD_DIR ?= $(ROOT)/build/dpd-lut-unit
SOURCES   := $(RTL)/kcf_dpd_pkg.sv \
             $(RTL)/kcf_ram_1p.sv \
             $(RTL)/kcf_dpd_lut_branch.sv \
             $(RTL)/kcf_dpd_lut.sv \
             $(FORMAL)/kcf_dpd_lut_props_fv.sv \
             $(FORMAL)/kcf_dpd_lut_branch_props_fv.sv \
             $(FORMAL)/kcf_dpd_lut_bind.sv \
             $(HERE)/kcf_dpd_lut_tb.sv
TB        := $(HERE)/tb_kcf_dpd_lut.cpp
HEADERS   := $(HERE)/lut_ref.h
ARGS      ?=

# The bank rule checkers are bound in, so their properties run here as well
VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_dpd_lut_tb \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(BUILD_DIR)/large/Vkcf_dpd_lut_tb
	$< +seed=1 $(ARGS)

test_small: $(BUILD_DIR)/small/Vkcf_dpd_lut_tb
	$< +seed=2 $(ARGS)

$(BUILD_DIR)/large/Vkcf_dpd_lut_tb: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE) -DTB_LANES=2 -DTB_BRANCHES=12" \
	  --Mdir $(@D) $(SOURCES) $(TB)

$(BUILD_DIR)/small/Vkcf_dpd_lut_tb: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE) -DTB_LANES=1 -DTB_BRANCHES=8" \
	  -DKCF_DPD_BUILD_SMALL --Mdir $(@D) $(SOURCES) $(TB)
