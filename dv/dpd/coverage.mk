# =============================================================================
# coverage.mk
# Line and branch coverage of the DPD actuator RTL
# =============================================================================

DPD_COVER_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
DPD_COVER_MK    := $(DPD_COVER_ROOT)/dv/dpd/coverage.mk
DPD_COVER_HOOK  := $(DPD_COVER_ROOT)/dv/dpd/kcf_dpd_cover.sv \
                   $(DPD_COVER_ROOT)/dv/dpd/kcf_dpd_cover_dump.cpp
DPD_COVER_FLAGS := --coverage-line --coverage-user -DKCF_DPD_COVER_TOP=$(DPD_COVER_TOP) \
                   $(DPD_COVER_HOOK)

# This file is also read after a testbench makefile in a sub-make, where it
# only adds the coverage flags and the dump hook to that makefile's build.
ifeq ($(DPD_COVER_STAGE),top)

DPD_VERILATOR += $(DPD_COVER_FLAGS) -DKCF_DPD_COVER_TESTS
$(DPD_TB_LARGE) $(DPD_TB_SMALL): $(DPD_COVER_HOOK) $(DPD_COVER_MK)

else ifeq ($(DPD_COVER_STAGE),unit)

VERILATOR_FLAGS += $(DPD_COVER_FLAGS)
.EXTRA_PREREQS  := $(DPD_COVER_HOOK) $(DPD_COVER_MK)

else

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

DPD_COVER_BUILD  := $(DPD_COVER_ROOT)/build/dpd-cov-bin
DPD_COVER_DATA   := $(DPD_COVER_ROOT)/build/dpd-cov-data
DPD_COVER_REPORT := $(DPD_COVER_ROOT)/build/dpd-cov-report
DPD_COVER_JOBS   ?= 2

# Unit testbenches, each as directory:top module
DPD_COVER_UNITS ?= act:kcf_dpd_act align:kcf_dpd_align env:kcf_dpd_env \
                   lut:kcf_dpd_lut_tb obs:kcf_dpd_obs

SHELL := /bin/bash

# Data of the top-level tests that passed, read from the runner log
dpd_cover_passed = $(foreach build,large small,$(addprefix $(DPD_COVER_DATA)/top/kcf_dpd_top-$(build)-,\
  $(addsuffix .dat,$(shell sed -n 's/^PASS \([A-Za-z0-9_]*\) ($(build))$$/\1/p' \
  $(DPD_COVER_DATA)/top/tests.log))))

dpd_cover_runs = $(call dpd_cover_passed) $(wildcard $(DPD_COVER_DATA)/unit/*/*.dat)

.PHONY: dpd-coverage dpd-coverage-top dpd-coverage-unit dpd-coverage-report \
        dpd-coverage-clean

# -----------------------------------------------------------------------------
# Top-level tests
# -----------------------------------------------------------------------------

# A failing test stops the target. A known failure does not, but its data is
# left out, because the model stops checking at the failure.
dpd-coverage-top:
	@rm -rf $(DPD_COVER_DATA)/top
	@mkdir -p $(DPD_COVER_DATA)/top
	@$(MAKE) --no-print-directory -f $(DPD_COVER_ROOT)/dv/dpd/tests.mk -f $(DPD_COVER_MK) \
	  DPD_COVER_STAGE=top DPD_COVER_TOP=kcf_dpd_top DPD_TB_BUILD_DIR=$(DPD_COVER_BUILD) \
	  DPD_TB_BUILD_JOBS=2 dpd_tb_large dpd_tb_small
	@set -o pipefail; \
	KCF_COVER_DIR=$(DPD_COVER_DATA)/top JOBS=$(DPD_COVER_JOBS) TESTS= \
	  bash $(DPD_COVER_ROOT)/dv/dpd/tb/run_tests.sh \
	  large $(DPD_COVER_BUILD)/tb-large/kcf_dpd_tb small $(DPD_COVER_BUILD)/tb-small/kcf_dpd_tb \
	  | tee $(DPD_COVER_DATA)/top/tests.log

# -----------------------------------------------------------------------------
# Unit tests
# -----------------------------------------------------------------------------

# Each unit makefile builds under BUILD_DIR or BUILD, which are pointed at the
# coverage build. At most DPD_COVER_JOBS units build and run at once, each
# writing into its own data folder, and a unit must leave at least one data
# file.
dpd-coverage-unit:
	@rm -rf $(DPD_COVER_DATA)/unit
	@mkdir -p $(DPD_COVER_DATA)/unit $(DPD_COVER_BUILD)
	@for entry in $(DPD_COVER_UNITS); do \
	  name=$${entry%%:*}; \
	  while [[ $$(jobs -rp | wc -l) -ge $(DPD_COVER_JOBS) ]]; do wait -n || true; done; \
	  mkdir -p $(DPD_COVER_BUILD)/$$name $(DPD_COVER_DATA)/unit/$$name; \
	  rm -f $(DPD_COVER_BUILD)/$$name.status; \
	  { KCF_COVER_DIR=$(DPD_COVER_DATA)/unit/$$name $(MAKE) --no-print-directory \
	      -C $(DPD_COVER_ROOT)/dv/dpd/unit/$$name -f Makefile -f $(DPD_COVER_MK) \
	      DPD_COVER_STAGE=unit DPD_COVER_TOP=$${entry#*:} \
	      BUILD_DIR=$(DPD_COVER_BUILD)/$$name BUILD=$(DPD_COVER_BUILD)/$$name \
	      TESTS= ARGS= test_large test_small > $(DPD_COVER_BUILD)/$$name.log 2>&1; \
	    echo $$? > $(DPD_COVER_BUILD)/$$name.status; } & \
	done; \
	wait; \
	failed=0; \
	for entry in $(DPD_COVER_UNITS); do \
	  name=$${entry%%:*}; \
	  if [[ "$$(cat $(DPD_COVER_BUILD)/$$name.status 2> /dev/null)" == 0 ]]; then \
	    echo "PASS unit $$name"; \
	  else \
	    tail -n 30 $(DPD_COVER_BUILD)/$$name.log; \
	    echo "FAIL unit $$name, log $(DPD_COVER_BUILD)/$$name.log"; \
	    failed=1; \
	  fi; \
	  if [[ -z "$$(ls $(DPD_COVER_DATA)/unit/$$name)" ]]; then \
	    echo "unit $$name wrote no coverage data"; \
	    failed=1; \
	  fi; \
	done; \
	[[ $$failed -eq 0 ]]

# -----------------------------------------------------------------------------
# Merge, annotation and figures
# -----------------------------------------------------------------------------

# Unit builds name the sources by absolute path, so every file is rewritten
# to paths from the repository root before the merge. Only the DPD files are
# counted, because the shared wrappers are counted with the CFR. The figures
# of each build alone are printed for information, and only the merge of
# both is checked.
dpd-coverage-report:
	@rm -rf $(DPD_COVER_REPORT)
	@mkdir -p $(DPD_COVER_REPORT)
	@sed -i 's|\x01f\x02$(DPD_COVER_ROOT)/|\x01f\x02|' $(DPD_COVER_DATA)/top/*.dat \
	  $(DPD_COVER_DATA)/unit/*/*.dat
	@verilator_coverage --write $(DPD_COVER_REPORT)/merged.dat $(dpd_cover_runs)
	@cd $(DPD_COVER_ROOT) && verilator_coverage --annotate $(DPD_COVER_REPORT)/annotated \
	  --annotate-min 1 $(DPD_COVER_REPORT)/merged.dat > /dev/null
	@for build in large small; do \
	  runs=""; \
	  for run in $(dpd_cover_runs); do \
	    [[ $$(basename $$run) == *-$$build-* ]] && runs="$$runs $$run"; \
	  done; \
	  verilator_coverage --write $(DPD_COVER_REPORT)/merged-$$build.dat $$runs; \
	  python3 $(DPD_COVER_ROOT)/scripts/coverage_report.py --root $(DPD_COVER_ROOT) \
	    --include 'rtl/kcf_dpd_*.sv' --minimum 0 \
	    --waivers $(DPD_COVER_ROOT)/dv/dpd/coverage_waivers.txt \
	    -- $(DPD_COVER_REPORT)/merged-$$build.dat > $(DPD_COVER_REPORT)/summary-$$build.txt || true; \
	  sed -n "s/^all  */$$build build, lines and branches: /p" $(DPD_COVER_REPORT)/summary-$$build.txt; \
	done
	@set -o pipefail; \
	python3 $(DPD_COVER_ROOT)/scripts/coverage_report.py --root $(DPD_COVER_ROOT) \
	  --include 'rtl/kcf_dpd_*.sv' \
	  --waivers $(DPD_COVER_ROOT)/dv/dpd/coverage_waivers.txt \
	  --runs $(dpd_cover_runs) -- $(DPD_COVER_REPORT)/merged.dat \
	  | tee $(DPD_COVER_REPORT)/summary.txt

# The top-level and unit runs go side by side, each in its own make and log,
# and the merge follows once both have passed
dpd-coverage:
	@start=$$(date +%s); \
	mkdir -p $(DPD_COVER_BUILD); \
	$(MAKE) --no-print-directory -f $(DPD_COVER_MK) dpd-coverage-top \
	  > $(DPD_COVER_BUILD)/top.log 2>&1 & \
	top=$$!; \
	$(MAKE) --no-print-directory -f $(DPD_COVER_MK) DPD_COVER_UNITS="$(DPD_COVER_UNITS)" \
	  dpd-coverage-unit > $(DPD_COVER_BUILD)/unit.log 2>&1 & \
	unit=$$!; \
	top_status=0; unit_status=0; \
	wait $$top || top_status=$$?; \
	wait $$unit || unit_status=$$?; \
	cat $(DPD_COVER_BUILD)/top.log $(DPD_COVER_BUILD)/unit.log; \
	[[ $$top_status -eq 0 && $$unit_status -eq 0 ]] && \
	$(MAKE) --no-print-directory -f $(DPD_COVER_MK) dpd-coverage-report && \
	echo "DPD coverage took $$(( $$(date +%s) - start )) s"

dpd-coverage-clean:
	rm -rf $(DPD_COVER_BUILD) $(DPD_COVER_DATA) $(DPD_COVER_REPORT)

endif
