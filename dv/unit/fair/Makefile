# =============================================================================
# Makefile
# Unit test of the carrier weight loop
# =============================================================================

ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
FAIR    := $(RTL)/kcf_pkg.sv \
           $(RTL)/kcf_fair_log.sv \
           $(RTL)/kcf_fair_div.sv \
           $(RTL)/kcf_fair_loop.sv \
           $(RTL)/kcf_fair_math.sv \
           $(RTL)/kcf_fair.sv
SOURCES := tb_kcf_fair.cpp fair_ref.h
ARGS    ?=

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
                   --x-assign unique --x-initial unique \
                   -CFLAGS "-O2 -std=c++17 -I$(CURDIR)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-fair

.PHONY: test test_large test_small

test: test_large test_small

test_large: $(BUILD)/large/Vkcf_fair
	$(BUILD)/large/Vkcf_fair +seed=11 +verilator+rand+reset+2 +verilator+seed+11 $(ARGS)
	$(BUILD)/large/Vkcf_fair +seed=12 +verilator+rand+reset+2 +verilator+seed+12 $(ARGS)

test_small: $(BUILD)/small/Vkcf_fair
	$(BUILD)/small/Vkcf_fair +seed=21 +verilator+rand+reset+2 +verilator+seed+21 $(ARGS)
	$(BUILD)/small/Vkcf_fair +seed=22 +verilator+rand+reset+2 +verilator+seed+22 $(ARGS)

$(BUILD)/large/Vkcf_fair: $(FAIR) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_fair --Mdir $(@D) $(FAIR) $(CURDIR)/tb_kcf_fair.cpp

$(BUILD)/small/Vkcf_fair: $(FAIR) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL --top-module kcf_fair \
	  --Mdir $(@D) $(FAIR) $(CURDIR)/tb_kcf_fair.cpp
