# =============================================================================
# Makefile
# Unit test of the band sums, both builds
# =============================================================================

HERE    := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../..)
RTL     := $(ROOT)/rtl
MODEL   := $(ROOT)/dv/model
BAND    := $(RTL)/kcf_pkg.sv \
           $(RTL)/kcf_band_twiddle_pkg.sv \
           $(RTL)/kcf_band_taper_pkg.sv \
           $(RTL)/kcf_band_fft_pkg.sv \
           $(RTL)/kcf_ram_1r1w.sv \
           $(RTL)/kcf_fair_acc.sv \
           $(RTL)/kcf_band_rotate.sv \
           $(RTL)/kcf_band_fft_delay.sv \
           $(RTL)/kcf_band_fft_stage.sv \
           $(RTL)/kcf_band_fft.sv \
           $(RTL)/kcf_band_fold.sv \
           $(RTL)/kcf_band_join.sv \
           $(RTL)/kcf_band_sum.sv \
           $(RTL)/kcf_fair_band.sv
TB      := $(HERE)/tb_kcf_fair_band.cpp
MODEL_SOURCES := $(MODEL)/kcf_model_numerics.cpp
MODEL_HEADERS := $(MODEL)/kcf_model_numerics.h $(MODEL)/kcf_model.h
TESTS   ?=
ARGS    ?=

# Each seed is one test
SEEDS_LARGE := $(or $(TESTS),11 12)
SEEDS_SMALL := $(or $(TESTS),21 22)

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_fair_band \
                   -CFLAGS "-O2 -std=c++17 -I$(MODEL)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-band

SHELL   := /bin/bash

.PHONY: test test_large test_small

test: test_large test_small

# Every seed runs even after a failure, and the closing line counts them
define run_seeds
	@passed=0; failed=0; \
	for seed in $(2); do \
	  if $(BUILD)/$(1)/Vkcf_fair_band +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(ARGS); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]
endef

test_large: $(BUILD)/large/Vkcf_fair_band
	$(call run_seeds,large,$(SEEDS_LARGE))

test_small: $(BUILD)/small/Vkcf_fair_band
	$(call run_seeds,small,$(SEEDS_SMALL))

$(BUILD)/large/Vkcf_fair_band: $(BAND) $(TB) $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --Mdir $(@D) $(BAND) $(TB) $(MODEL_SOURCES)

$(BUILD)/small/Vkcf_fair_band: $(BAND) $(TB) $(MODEL_SOURCES) $(MODEL_HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL \
	  --Mdir $(@D) $(BAND) $(TB) $(MODEL_SOURCES)
