# =============================================================================
# Makefile
# Unit test of the correction pipeline, both builds
# =============================================================================

HERE    := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT    := $(abspath $(HERE)/../../..)
RTL     := $(ROOT)/rtl
PKG     ?= $(RTL)/kcf_pkg.sv
SOURCES := $(PKG) \
           $(RTL)/kcf_excess_seed_pkg.sv \
           $(RTL)/kcf_excess_mul.sv \
           $(RTL)/kcf_rsqrt.sv \
           $(RTL)/kcf_recip.sv \
           $(RTL)/kcf_excess.sv
TB      := $(HERE)/tb_kcf_excess.cpp
HEADERS := $(HERE)/excess_algo.h
ARGS    ?=

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_excess \
                   -CFLAGS "-O2 -I$(HERE)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(ROOT)/build/exc-unit-large/Vkcf_excess
	$< +seed=1 $(ARGS)

test_small: $(ROOT)/build/exc-unit-small/Vkcf_excess
	$< +seed=2 $(ARGS)

$(ROOT)/build/exc-unit-large/Vkcf_excess: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --Mdir $(@D) $(SOURCES) $(TB)

$(ROOT)/build/exc-unit-small/Vkcf_excess: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL --Mdir $(@D) $(SOURCES) $(TB)
