# =============================================================================
# formal.mk
# SymbiYosys proofs of the DPD bank rule
# =============================================================================

SHELL := /bin/bash

DPD_FV_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
DPD_FV_DIR       := $(DPD_FV_ROOT)/dv/dpd/formal
DPD_FV_BUILD_DIR ?= $(DPD_FV_ROOT)/build/dpd-formal
DPD_FV_JOBS      ?= 2

# One run per proof file and task, named file.task
DPD_FV_RUNS := kcf_dpd_lut.lanes2 kcf_dpd_lut.lanes1 kcf_dpd_lut.cover

DPD_FV_TOOLS := sby yosys yosys-smtbmc bitwuzla verilator slang

DPD_FV_SOURCES := rtl/kcf_dpd_pkg.sv rtl/kcf_ram_1p.sv rtl/kcf_dpd_lut_branch.sv \
                  rtl/kcf_dpd_lut.sv dv/dpd/formal/kcf_dpd_lut_props_fv.sv \
                  dv/dpd/formal/kcf_dpd_lut_branch_props_fv.sv \
                  dv/dpd/formal/kcf_dpd_lut_bind.sv dv/dpd/formal/kcf_dpd_lut_fv.sv

.PHONY: dpd_formal dpd_formal-tools dpd_formal-sva dpd_formal-runs $(DPD_FV_RUNS:%=dpd_formal-run-%)

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

# Every run records its verdict, so one failure does not hide the others
dpd_formal: dpd_formal-tools dpd_formal-sva
	@mkdir -p $(DPD_FV_BUILD_DIR)
	@rm -f $(DPD_FV_BUILD_DIR)/*.status
	-$(MAKE) --no-print-directory -k -j$(DPD_FV_JOBS) -f $(DPD_FV_DIR)/formal.mk \
	  DPD_FV_BUILD_DIR=$(DPD_FV_BUILD_DIR) dpd_formal-runs
	@passed=0; failed=0; \
	for run in $(DPD_FV_RUNS); do \
	  status=$$(cat $(DPD_FV_BUILD_DIR)/$$run.status 2> /dev/null || echo MISSING); \
	  echo "dpd_formal $$run: $$status"; \
	  if [[ $$status == PASS ]]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "dpd_formal: $$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

dpd_formal-tools:
	@for tool in $(DPD_FV_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not installed" >&2; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Harness and checker under Verilator and slang
# -----------------------------------------------------------------------------

# The checker also runs in the unit testbench, so the proof sources must
# build there too, at both proof sizes
dpd_formal-sva: dpd_formal-tools
	cd $(DPD_FV_ROOT) && for lanes in 1 2; do \
	  verilator --lint-only -Wall -Wno-UNUSEDPARAM -GLANES=$$lanes --top-module kcf_dpd_lut_fv \
	    $(DPD_FV_SOURCES) || exit 1; \
	  slang --quiet -Werror -GLANES=$$lanes --top kcf_dpd_lut_fv $(DPD_FV_SOURCES) || exit 1; \
	done

# -----------------------------------------------------------------------------
# Proof runs
# -----------------------------------------------------------------------------

dpd_formal-runs: $(DPD_FV_RUNS:%=dpd_formal-run-%)

# SymbiYosys returns non-zero for a failed, undecided, timed-out or broken run
$(DPD_FV_RUNS:%=dpd_formal-run-%): dpd_formal-run-%:
	@mkdir -p $(DPD_FV_BUILD_DIR)
	@file=$(basename $*); task=$(subst .,,$(suffix $*)); \
	cd $(DPD_FV_DIR) && \
	if TMPDIR=/tmp sby -f --prefix $(DPD_FV_BUILD_DIR)/$* $$file.sby $$task \
	     > $(DPD_FV_BUILD_DIR)/$*.log 2>&1; then \
	  echo PASS > $(DPD_FV_BUILD_DIR)/$*.status; \
	else \
	  echo FAIL > $(DPD_FV_BUILD_DIR)/$*.status; \
	fi; \
	echo "$*: $$(grep -E 'DONE|Elapsed clock' $(DPD_FV_BUILD_DIR)/$*.log | sed 's/^.*summary: //;s/^.*DONE/DONE/' | tr '\n' ' ')"
