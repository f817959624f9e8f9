# =============================================================================
# Makefile
# Unit test of the carrier weight loop
# =============================================================================

ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
HERE    := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
FAIR    := $(RTL)/kcf_pkg.sv \
           $(RTL)/kcf_fair_loop_pkg.sv \
           $(RTL)/kcf_fair_log.sv \
           $(RTL)/kcf_fair_div.sv \
           $(RTL)/kcf_fair_acc.sv \
           $(RTL)/kcf_fair_operand.sv \
           $(RTL)/kcf_fair_loop_dp.sv \
           $(RTL)/kcf_fair_loop.sv \
           $(RTL)/kcf_fair_math.sv \
           $(RTL)/kcf_fair.sv
SOURCES := $(HERE)/tb_kcf_fair.cpp $(HERE)/fair_ref.h $(HERE)/fair_model.h
TESTS   ?=
ARGS    ?=

# Each seed is one test
SEEDS_LARGE := $(or $(TESTS),11 12)
SEEDS_SMALL := $(or $(TESTS),21 22)

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
                   --x-assign unique --x-initial unique \
                   -CFLAGS "-O2 -std=c++17 -I$(HERE)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-fair

SHELL   := /bin/bash

.PHONY: test test_large test_small

test: test_large test_small

# Every seed runs even after a failure, and the closing line counts them
define run_seeds
	@passed=0; failed=0; \
	for seed in $(2); do \
	  if $(BUILD)/$(1)/Vkcf_fair +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	      $(ARGS); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]
endef

test_large: $(BUILD)/large/Vkcf_fair
	$(call run_seeds,large,$(SEEDS_LARGE))

test_small: $(BUILD)/small/Vkcf_fair
	$(call run_seeds,small,$(SEEDS_SMALL))

$(BUILD)/large/Vkcf_fair: $(FAIR) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_fair --Mdir $(@D) $(FAIR) $(HERE)/tb_kcf_fair.cpp

$(BUILD)/small/Vkcf_fair: $(FAIR) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL --top-module kcf_fair \
	  --Mdir $(@D) $(FAIR) $(HERE)/tb_kcf_fair.cpp
