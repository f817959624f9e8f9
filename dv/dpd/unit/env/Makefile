# =============================================================================
# Makefile
# Unit test of the amplitude and envelope unit, both builds
# =============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT      := $(abspath $(HERE)/../../../..)
RTL       := $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build/dpd-env-unit
SOURCES   := $(RTL)/kcf_dpd_pkg.sv \
             $(RTL)/kcf_dpd_isqrt.sv \
             $(RTL)/kcf_dpd_env.sv
TB        := $(HERE)/tb_kcf_dpd_env.cpp
HEADERS   := $(HERE)/env_ref.h
ARGS      ?=

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_dpd_env \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(BUILD_DIR)/large/Vkcf_dpd_env
	$< +seed=1 $(ARGS)

test_small: $(BUILD_DIR)/small/Vkcf_dpd_env
	$< +seed=2 $(ARGS)

$(BUILD_DIR)/large/Vkcf_dpd_env: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE) -DTB_LANES=2 -DTB_BRANCHES=12" \
	  --Mdir $(@D) $(SOURCES) $(TB)

$(BUILD_DIR)/small/Vkcf_dpd_env: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(HERE) -DTB_LANES=1 -DTB_BRANCHES=8" \
	  -DKCF_DPD_BUILD_SMALL --Mdir $(@D) $(SOURCES) $(TB)
