# =============================================================================
# formal.mk
# SymbiYosys proofs of the allocation invariants
# =============================================================================

SHELL := /bin/bash

FV_ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
FV_DIR       := $(FV_ROOT)/dv/formal
FV_BUILD_DIR ?= $(FV_ROOT)/build/formal
FV_JOBS      ?= $(shell n=$$(nproc); echo $$(( n > 4 ? n / 2 : 2 )))

# One run per proof file and task, named file.task. The two long cover runs
# come first, so that they start at once and the short runs fill the other
# jobs beside them.
FV_RUNS := kcf_alloc.cover kcf_cpg.cover_small \
           kcf_alloc.large kcf_alloc.small kcf_alloc.large_second kcf_alloc.small_second \
           kcf_alloc.cover_second kcf_cpg.large kcf_cpg.small kcf_cpg.cover_large

FV_TOOLS := sby yosys yosys-smtbmc yices-smt2 bitwuzla verilator slang

# The package's shared constants are not all used by one unit alone
FV_LINT  := verilator --lint-only -Wall -Wno-UNUSEDPARAM
FV_SLANG := slang --quiet -Werror

FV_ALLOC_SOURCES := rtl/kcf_pkg.sv rtl/kcf_alloc.sv dv/formal/kcf_alloc_props_fv.sv \
                    dv/formal/kcf_alloc_bind.sv dv/formal/kcf_alloc_fv.sv
FV_CPG_SOURCES   := rtl/kcf_pkg.sv rtl/kcf_ram_1p.sv rtl/kcf_cpg_gen.sv rtl/kcf_cpg_sum.sv \
                    rtl/kcf_cpg.sv dv/formal/kcf_cpg_gen_props_fv.sv dv/formal/kcf_cpg_bind.sv \
                    dv/formal/kcf_cpg_fv.sv

.PHONY: formal formal-tools formal-sva formal-runs $(FV_RUNS:%=formal-run-%)

# -----------------------------------------------------------------------------
# Entry point
# -----------------------------------------------------------------------------

# Every run records its verdict, so one failure does not hide the others
formal: formal-tools formal-sva
	@mkdir -p $(FV_BUILD_DIR)
	@rm -f $(FV_BUILD_DIR)/*.status
	-$(MAKE) --no-print-directory -k -j$(FV_JOBS) -f $(FV_DIR)/formal.mk \
	  FV_BUILD_DIR=$(FV_BUILD_DIR) formal-runs
	@passed=0; failed=0; \
	for run in $(FV_RUNS); do \
	  status=$$(cat $(FV_BUILD_DIR)/$$run.status 2> /dev/null || echo MISSING); \
	  echo "formal $$run: $$status"; \
	  if [[ $$status == PASS ]]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

formal-tools:
	@for tool in $(FV_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "error: $$tool is not installed" >&2; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Property modules under Verilator
# -----------------------------------------------------------------------------

# The bound checkers also run in simulation, so they must build there too
formal-sva: formal-tools
	cd $(FV_ROOT) && for define in "" "-DKCF_BUILD_SMALL" "-DKCF_COVER_STEADY"; do \
	  $(FV_LINT) $$define --top-module kcf_alloc_fv $(FV_ALLOC_SOURCES) || exit 1; \
	  $(FV_LINT) $$define --top-module kcf_cpg_fv $(FV_CPG_SOURCES) || exit 1; \
	  $(FV_SLANG) $$define --top kcf_alloc_fv $(FV_ALLOC_SOURCES) || exit 1; \
	  $(FV_SLANG) $$define --top kcf_cpg_fv $(FV_CPG_SOURCES) || exit 1; \
	done

# -----------------------------------------------------------------------------
# Proof runs
# -----------------------------------------------------------------------------

formal-runs: $(FV_RUNS:%=formal-run-%)

# SymbiYosys returns non-zero for a failed, undecided, timed-out or broken run
$(FV_RUNS:%=formal-run-%): formal-run-%:
	@file=$(basename $*); task=$(subst .,,$(suffix $*)); \
	cd $(FV_DIR) && \
	if TMPDIR=/tmp sby -f --prefix $(FV_BUILD_DIR)/$* $$file.sby $$task \
	     > $(FV_BUILD_DIR)/$*.log 2>&1; then \
	  echo PASS > $(FV_BUILD_DIR)/$*.status; \
	else \
	  echo FAIL > $(FV_BUILD_DIR)/$*.status; \
	fi; \
	echo "$*: $$(grep -E 'DONE|Elapsed clock' $(FV_BUILD_DIR)/$*.log | sed 's/^.*summary: //;s/^.*DONE/DONE/' | tr '\n' ' ')"
