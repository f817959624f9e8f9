# =============================================================================
# Makefile
# Unit test of the capture alignment engine
# =============================================================================

ROOT    := $(abspath ../../../..)
RTL     := $(ROOT)/rtl
HERE    := $(abspath $(dir $(firstword $(MAKEFILE_LIST))))
ALIGN   := $(RTL)/kcf_dpd_pkg.sv \
           $(RTL)/kcf_dpd_div.sv \
           $(RTL)/kcf_dpd_corr.sv \
           $(RTL)/kcf_dpd_align_post.sv \
           $(RTL)/kcf_dpd_align.sv
SOURCES := $(HERE)/tb_kcf_dpd_align.cpp $(HERE)/align_ref.h $(HERE)/align_signal.h
TESTS   ?=
ARGS    ?=

# Each seed is one test
SEEDS_LARGE := $(or $(TESTS),11 12)
SEEDS_SMALL := $(or $(TESTS),21 22)

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert -Wno-fatal \
                   --x-assign unique --x-initial unique \
                   -CFLAGS "-O2 -std=c++17 -I$(HERE)" \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

BUILD   ?= $(ROOT)/build/unit-align

SHELL   := /bin/bash

.PHONY: test test_large test_small

test: test_large test_small

# Every seed runs even after a failure, and the closing line counts them
define run_seeds
	@passed=0; failed=0; \
	for seed in $(2); do \
	  if $(BUILD)/$(1)/Vkcf_dpd_align +seed=$$seed +verilator+rand+reset+2 \
	      +verilator+seed+$$seed $(ARGS); then \
	    passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]
endef

test_large: $(BUILD)/large/Vkcf_dpd_align
	$(call run_seeds,large,$(SEEDS_LARGE))

test_small: $(BUILD)/small/Vkcf_dpd_align
	$(call run_seeds,small,$(SEEDS_SMALL))

$(BUILD)/large/Vkcf_dpd_align: $(ALIGN) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) --top-module kcf_dpd_align --Mdir $(@D) $(ALIGN) \
	  $(HERE)/tb_kcf_dpd_align.cpp

$(BUILD)/small/Vkcf_dpd_align: $(ALIGN) $(SOURCES)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_DPD_BUILD_SMALL -CFLAGS -DKCF_DPD_BUILD_SMALL \
	  --top-module kcf_dpd_align --Mdir $(@D) $(ALIGN) $(HERE)/tb_kcf_dpd_align.cpp
