# =============================================================================
# Makefile
# Unit test of the band FFT and join rotator, both builds
# =============================================================================

HERE      := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT      := $(abspath $(HERE)/../../..)
RTL       := $(ROOT)/rtl
MODEL     := $(ROOT)/dv/model
BUILD ?= $(ROOT)/build/unit-fft
SOURCES   := $(RTL)/kcf_band_twiddle_pkg.sv \
             $(RTL)/kcf_band_taper_pkg.sv \
             $(RTL)/kcf_band_fft_pkg.sv \
             $(RTL)/kcf_ram_1r1w.sv \
             $(RTL)/kcf_band_rotate.sv \
             $(RTL)/kcf_band_fft_delay.sv \
             $(RTL)/kcf_band_fft_stage.sv \
             $(RTL)/kcf_band_fft.sv \
             $(HERE)/kcf_band_fft_tb.sv
TB        := $(HERE)/tb_kcf_band_fft.cpp
REFERENCE := $(MODEL)/kcf_model_numerics.cpp
HEADERS   := $(MODEL)/kcf_model_numerics.h $(MODEL)/kcf_model.h
ARGS      ?=

# The FFT has no build dependence. Both builds run it, each on its own seed.
VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_band_fft_tb \
                   -CFLAGS "-O2 -std=c++17 -I$(MODEL)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(BUILD)/large/Vkcf_band_fft_tb
	$< +seed=1 +verilator+rand+reset+2 +verilator+seed+1 $(ARGS)

test_small: $(BUILD)/small/Vkcf_band_fft_tb
	$< +seed=2 +verilator+rand+reset+2 +verilator+seed+2 $(ARGS)

$(BUILD)/large/Vkcf_band_fft_tb: $(SOURCES) $(TB) $(REFERENCE) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --Mdir $(@D) $(SOURCES) $(TB) $(REFERENCE)

$(BUILD)/small/Vkcf_band_fft_tb: $(SOURCES) $(TB) $(REFERENCE) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL --Mdir $(@D) $(SOURCES) $(TB) $(REFERENCE)
