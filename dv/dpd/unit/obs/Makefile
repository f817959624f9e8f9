# =============================================================================
# Makefile
# Unit test of the capture unit, both builds
# =============================================================================

ROOT      := $(abspath ../../../..)
RTL       := $(ROOT)/rtl
BUILD_DIR ?= $(ROOT)/build
SOURCES   := $(RTL)/kcf_dpd_pkg.sv \
             $(RTL)/kcf_dpd_frac_coef_pkg.sv \
             $(RTL)/kcf_ram_1p.sv \
             $(RTL)/kcf_ram_1r1w.sv \
             $(RTL)/kcf_dpd_frac.sv \
             $(RTL)/kcf_dpd_obs_gain.sv \
             $(RTL)/kcf_dpd_capture.sv \
             $(RTL)/kcf_dpd_obs.sv
TB        := tb_kcf_dpd_obs.cpp
HEADERS   := obs_model.h
TESTS     ?=
ARGS      ?=
RUN       := $(ARGS) $(if $(TESTS),+test=$(TESTS))

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_dpd_obs \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(BUILD_DIR)/dpd-obs-unit-large/Vkcf_dpd_obs
	$< +seed=1 $(RUN)

test_small: $(BUILD_DIR)/dpd-obs-unit-small/Vkcf_dpd_obs
	$< +seed=2 $(RUN)

$(BUILD_DIR)/dpd-obs-unit-large/Vkcf_dpd_obs: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -std=c++17 -I$(CURDIR)" \
	  --Mdir $(@D) $(SOURCES) $(CURDIR)/$(TB)

$(BUILD_DIR)/dpd-obs-unit-small/Vkcf_dpd_obs: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_DPD_BUILD_SMALL \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR) -DKCF_DPD_BUILD_SMALL" \
	  --Mdir $(@D) $(SOURCES) $(CURDIR)/$(TB)
