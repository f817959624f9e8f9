# =============================================================================
# Makefile
# Unit tests of window control, synthesis and normalization
# =============================================================================

ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
PKG     ?= $(RTL)/kcf_pkg.sv
CTRL    := $(PKG) \
           $(RTL)/kcf_nco_pkg.sv \
           $(RTL)/kcf_ram_1p.sv \
           $(RTL)/kcf_window.sv \
           $(RTL)/kcf_synth_dp.sv \
           $(RTL)/kcf_synth.sv \
           $(RTL)/kcf_fair_math.sv \
           $(RTL)/kcf_fair.sv \
           $(RTL)/kcf_ctrl.sv
MATH    := $(PKG) $(RTL)/kcf_fair_math.sv
HEADERS := kcf_ctl_bits.h kcf_ctl_ref.h
ARGS    ?=

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
                   --x-assign unique --x-initial unique \
                   -CFLAGS "-O2 -I$(CURDIR)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-synth

.PHONY: test test_large test_small

test: test_large test_small

test_large: $(BUILD)/math-large/Vkcf_fair_math $(BUILD)/ctrl-large/Vkcf_ctrl
	$(BUILD)/math-large/Vkcf_fair_math +seed=1 +verilator+rand+reset+2 +verilator+seed+1 $(ARGS)
	$(BUILD)/ctrl-large/Vkcf_ctrl +seed=1 +verilator+rand+reset+2 +verilator+seed+1 $(ARGS)

test_small: $(BUILD)/math-small/Vkcf_fair_math $(BUILD)/ctrl-small/Vkcf_ctrl
	$(BUILD)/math-small/Vkcf_fair_math +seed=2 +verilator+rand+reset+2 +verilator+seed+2 $(ARGS)
	$(BUILD)/ctrl-small/Vkcf_ctrl +seed=2 +verilator+rand+reset+2 +verilator+seed+2 $(ARGS)

$(BUILD)/math-large/Vkcf_fair_math: $(MATH) tb_kcf_fair_math.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_fair_math --Mdir $(@D) $(MATH) $(CURDIR)/tb_kcf_fair_math.cpp

$(BUILD)/math-small/Vkcf_fair_math: $(MATH) tb_kcf_fair_math.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL --top-module kcf_fair_math --Mdir $(@D) $(MATH) $(CURDIR)/tb_kcf_fair_math.cpp

$(BUILD)/ctrl-large/Vkcf_ctrl: $(CTRL) tb_kcf_ctrl.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_ctrl --Mdir $(@D) $(CTRL) $(CURDIR)/tb_kcf_ctrl.cpp

$(BUILD)/ctrl-small/Vkcf_ctrl: $(CTRL) tb_kcf_ctrl.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL --top-module kcf_ctrl --Mdir $(@D) $(CTRL) $(CURDIR)/tb_kcf_ctrl.cpp
