# =============================================================================
# coverage.mk
# Line, branch and cover point coverage of the RTL
# =============================================================================

COVER_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
COVER_MK    := $(COVER_ROOT)/dv/coverage.mk
COVER_HOOK  := $(COVER_ROOT)/dv/kcf_cover.sv $(COVER_ROOT)/dv/kcf_cover_dump.cpp
COVER_FLAGS := --coverage-line --coverage-user $(COVER_HOOK)

# This file is also read after a testbench makefile in a sub-make, where it
# only adds the coverage flags and the cover points to that makefile's build.
ifeq ($(COVER_STAGE),top)

TB_VERILATOR += $(COVER_FLAGS)
$(TB_LARGE_BIN) $(TB_SMALL_BIN): $(COVER_HOOK) $(COVER_MK)

else ifeq ($(COVER_STAGE),unit)

VERILATOR_FLAGS += $(COVER_FLAGS)
.EXTRA_PREREQS  := $(COVER_HOOK) $(COVER_MK)

else

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# Output goes under BUILD_DIR, taken from the repository root when relative
COVER_OUT        := $(if $(filter /%,$(BUILD_DIR)),$(BUILD_DIR),$(COVER_ROOT)/$(or $(BUILD_DIR),build))
COVER_BUILD      := $(COVER_OUT)/cov-bin
COVER_DATA       := $(COVER_OUT)/cov-data
COVER_REPORT     := $(COVER_OUT)/cov-report
COVER_UNITS      ?= $(or $(UNIT_DIRS),dv/unit/detect dv/unit/excess dv/unit/synth dv/unit/fair \
                      dv/unit/fft dv/unit/band)
COVER_JOBS       ?= $(shell n=$$(nproc); echo $$(( n > 2 ? n / 2 : 2 )))
COVER_BUILD_JOBS ?= 2

SHELL := /bin/bash

# Data of the top-level tests that passed, read from the runner logs
cover_passed = $(foreach build,large small,$(addprefix $(COVER_DATA)/top/kcf_top-$(build)-,\
  $(addsuffix .dat,$(shell sed -n 's/^PASS \([A-Za-z0-9_]*\) ($(build))$$/\1/p' \
  $(COVER_DATA)/top/$(build).log))))

cover_runs = $(call cover_passed) $(wildcard $(COVER_DATA)/unit/*/*.dat)

.PHONY: coverage coverage-top coverage-unit coverage-report coverage-clean

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

# A failing test stops the target. A known failure does not, but its data is
# left out, because the model stops checking at the failure.
coverage-top:
	@rm -rf $(COVER_DATA)/top
	@mkdir -p $(COVER_DATA)/top
	@$(MAKE) --no-print-directory -f $(COVER_ROOT)/dv/tests.mk -f $(COVER_MK) \
	  COVER_STAGE=top TB_BUILD_DIR=$(COVER_BUILD) TB_BUILD_JOBS=$(COVER_BUILD_JOBS) \
	  tb_large tb_small
	@set -eo pipefail; \
	for build in large small; do \
	  KCF_COVER_DIR=$(COVER_DATA)/top JOBS=$(COVER_JOBS) TESTS= \
	    bash $(COVER_ROOT)/dv/tb/run_tests.sh $$build $(COVER_BUILD)/tb-$$build/kcf_tb \
	    | tee $(COVER_DATA)/top/$$build.log; \
	done

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------

# Each unit makefile builds under ROOT or BUILD and reads the sources from
# RTL and MODEL, so those are pointed at the coverage build and the real
# tree. The units build one after the other, because each unit makefile
# already compiles with two jobs. A unit must leave at least one data file,
# or its top carries no dump hook.
coverage-unit:
	@rm -rf $(COVER_DATA)/unit
	@mkdir -p $(COVER_DATA)/unit
	@failed=0; \
	for unit in $(COVER_UNITS); do \
	  name=$$(basename $$unit); \
	  mkdir -p $(COVER_BUILD)/$$name/build $(COVER_DATA)/unit/$$name; \
	  if KCF_COVER_DIR=$(COVER_DATA)/unit/$$name $(MAKE) --no-print-directory \
	      -C $(COVER_ROOT)/$$unit -f Makefile -f $(COVER_MK) COVER_STAGE=unit \
	      ROOT=$(COVER_BUILD)/$$name RTL=$(COVER_ROOT)/rtl MODEL=$(COVER_ROOT)/dv/model \
	      BUILD=$(COVER_BUILD)/$$name TESTS= ARGS= test_large test_small \
	      > $(COVER_BUILD)/$$name.log 2>&1; then \
	    echo "PASS $$unit"; \
	  else \
	    tail -n 30 $(COVER_BUILD)/$$name.log; \
	    echo "FAIL $$unit, log $(COVER_BUILD)/$$name.log"; \
	    failed=1; \
	  fi; \
	  if [[ -z "$$(ls $(COVER_DATA)/unit/$$name)" ]]; then \
	    echo "$$unit wrote no coverage data"; \
	    failed=1; \
	  fi; \
	done; \
	[[ $$failed -eq 0 ]]

# -----------------------------------------------------------------------------
# Merge, annotation and figures
# -----------------------------------------------------------------------------

# Unit builds name the sources by absolute path, so every file is rewritten
# to paths from the repository root before the merge.
coverage-report:
	@rm -rf $(COVER_REPORT)
	@mkdir -p $(COVER_REPORT)
	@sed -i 's|\x01f\x02$(COVER_ROOT)/|\x01f\x02|' $(COVER_DATA)/top/*.dat $(COVER_DATA)/unit/*/*.dat
	@verilator_coverage --write $(COVER_REPORT)/merged.dat $(cover_runs)
	@cd $(COVER_ROOT) && verilator_coverage --annotate $(COVER_REPORT)/annotated \
	  --annotate-min 1 $(COVER_REPORT)/merged.dat > /dev/null
	@set -o pipefail; \
	python3 $(COVER_ROOT)/scripts/coverage_report.py --root $(COVER_ROOT) \
	  --plan $(COVER_ROOT)/doc/verification.rst \
	  --waivers $(COVER_ROOT)/dv/coverage_waivers.txt \
	  --runs $(cover_runs) -- $(COVER_REPORT)/merged.dat | tee $(COVER_REPORT)/summary.txt

# The top-level and unit runs go one after the other, so that their builds
# never compile at the same time, and the merge follows once both have passed
coverage:
	@start=$$(date +%s); \
	mkdir -p $(COVER_BUILD); \
	top_status=0; unit_status=0; \
	$(MAKE) --no-print-directory -f $(COVER_MK) BUILD_DIR=$(COVER_OUT) coverage-top \
	  > $(COVER_BUILD)/top.log 2>&1 || top_status=$$?; \
	$(MAKE) --no-print-directory -f $(COVER_MK) BUILD_DIR=$(COVER_OUT) \
	  COVER_UNITS="$(COVER_UNITS)" coverage-unit > $(COVER_BUILD)/unit.log 2>&1 || \
	  unit_status=$$?; \
	cat $(COVER_BUILD)/top.log $(COVER_BUILD)/unit.log; \
	[[ $$top_status -eq 0 && $$unit_status -eq 0 ]] && \
	$(MAKE) --no-print-directory -f $(COVER_MK) BUILD_DIR=$(COVER_OUT) coverage-report && \
	echo "coverage took $$(( $$(date +%s) - start )) s"

coverage-clean:
	rm -rf $(COVER_BUILD) $(COVER_DATA) $(COVER_REPORT)

endif
