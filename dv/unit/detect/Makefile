# =============================================================================
# Makefile
# Unit test of peak detection, both builds
# =============================================================================

ROOT    := $(abspath ../../..)
RTL     := $(ROOT)/rtl
PKG     ?= $(RTL)/kcf_pkg.sv
SOURCES := $(PKG) \
           $(RTL)/kcf_halfband_coef_pkg.sv \
           $(RTL)/kcf_halfband.sv \
           $(RTL)/kcf_detect_guard.sv \
           $(RTL)/kcf_detect.sv
TB      := tb_kcf_detect.cpp
HEADERS := detect_model.h
TESTS   ?=
ARGS    ?=
RUN     := $(ARGS) $(if $(TESTS),+test=$(TESTS))

VERILATOR_FLAGS := --cc --exe --build -j 2 --assert \
                   --x-assign unique --x-initial unique \
                   --top-module kcf_detect \
                   -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O2 OPT_GLOBAL=-O2"

.PHONY: test_large test_small

test_large: $(ROOT)/build/det-unit-large/Vkcf_detect
	$< +seed=1 $(RUN)

test_small: $(ROOT)/build/det-unit-small/Vkcf_detect
	$< +seed=2 $(RUN)

$(ROOT)/build/det-unit-large/Vkcf_detect: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -CFLAGS "-O2 -I$(CURDIR)" \
	  --Mdir $(@D) $(SOURCES) $(CURDIR)/$(TB)

$(ROOT)/build/det-unit-small/Vkcf_detect: $(SOURCES) $(TB) $(HEADERS)
	mkdir -p $(@D)
	verilator $(VERILATOR_FLAGS) -DKCF_BUILD_SMALL -CFLAGS "-O2 -I$(CURDIR) -DKCF_BUILD_SMALL" \
	  --Mdir $(@D) $(SOURCES) $(CURDIR)/$(TB)
