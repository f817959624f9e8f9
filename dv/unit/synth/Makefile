# =============================================================================
# Makefile
# Unit tests of window control, synthesis and normalization
# =============================================================================

ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
HERE    := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
FAIR    := $(abspath $(HERE)/../fair)
PKG     ?= $(RTL)/kcf_pkg.sv
CTRL    := $(PKG) \
           $(RTL)/kcf_nco_pkg.sv \
           $(RTL)/kcf_fair_loop_pkg.sv \
           $(RTL)/kcf_ram_1p.sv \
           $(RTL)/kcf_window.sv \
           $(RTL)/kcf_synth_dp.sv \
           $(RTL)/kcf_synth.sv \
           $(RTL)/kcf_fair_log.sv \
           $(RTL)/kcf_fair_div.sv \
           $(RTL)/kcf_fair_acc.sv \
           $(RTL)/kcf_fair_operand.sv \
           $(RTL)/kcf_fair_loop_dp.sv \
           $(RTL)/kcf_fair_loop.sv \
           $(RTL)/kcf_fair_math.sv \
           $(RTL)/kcf_fair.sv \
           $(RTL)/kcf_ctrl.sv
MATH    := $(PKG) $(RTL)/kcf_fair_math.sv
HEADERS := $(HERE)/kcf_ctl_bits.h $(HERE)/kcf_ctl_ref.h $(FAIR)/fair_ref.h $(FAIR)/fair_model.h
TESTS   ?=
ARGS    ?=

CTRL_TESTS := $(or $(TESTS),reset commits updates)

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
                   --x-assign unique --x-initial unique \
                   -CFLAGS "-O2 -std=c++17 -I$(HERE) -I$(FAIR)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-synth

SHELL   := /bin/bash

.PHONY: test test_large test_small

test: test_large test_small

# Every test runs even after a failure, and the closing line counts them
define run_tests
	@passed=0; failed=0; \
	if $(BUILD)/math-$(1)/Vkcf_fair_math +seed=$(2) +verilator+rand+reset+2 \
	    +verilator+seed+$(2) $(ARGS); then \
	  passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	for test in $(CTRL_TESTS); do \
	  if $(BUILD)/ctrl-$(1)/Vkcf_ctrl +test=$$test +seed=$(2) +verilator+rand+reset+2 \
	      +verilator+seed+$(2) $(ARGS); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]
endef

test_large: $(BUILD)/math-large/Vkcf_fair_math $(BUILD)/ctrl-large/Vkcf_ctrl
	$(call run_tests,large,1)

test_small: $(BUILD)/math-small/Vkcf_fair_math $(BUILD)/ctrl-small/Vkcf_ctrl
	$(call run_tests,small,2)

$(BUILD)/math-large/Vkcf_fair_math: $(MATH) $(HERE)/tb_kcf_fair_math.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_fair_math --Mdir $(@D) $(MATH) \
	  $(HERE)/tb_kcf_fair_math.cpp

$(BUILD)/math-small/Vkcf_fair_math: $(MATH) $(HERE)/tb_kcf_fair_math.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL \
	  --top-module kcf_fair_math --Mdir $(@D) $(MATH) $(HERE)/tb_kcf_fair_math.cpp

$(BUILD)/ctrl-large/Vkcf_ctrl: $(CTRL) $(HERE)/tb_kcf_ctrl.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_ctrl --Mdir $(@D) $(CTRL) $(HERE)/tb_kcf_ctrl.cpp

$(BUILD)/ctrl-small/Vkcf_ctrl: $(CTRL) $(HERE)/tb_kcf_ctrl.cpp $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS -DKCF_BUILD_SMALL \
	  --top-module kcf_ctrl --Mdir $(@D) $(CTRL) $(HERE)/tb_kcf_ctrl.cpp
