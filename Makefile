# =============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of the block
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS     := large small
DPD_BUILDS := dpd-large dpd-small
BUILD_DIR  := build

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Yosys and abc stall on a long temporary path
export TMPDIR := /tmp

need_tool = @command -v $(1) > /dev/null || { echo "error: $(1) is not installed" >&2; exit 1; }

.PHONY: lint elab $(BUILDS:%=lint-%) $(BUILDS:%=elab-%) $(DPD_BUILDS:%=lint-%) \
        $(DPD_BUILDS:%=elab-%)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(BUILDS:%=lint-%) $(DPD_BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%: rtl/kcf_%.f
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(SLANG))
	$(VERILATOR) --lint-only -Wall --top-module kcf_top -f $<
	$(SLANG) --quiet -Werror --top kcf_top -f $<

$(DPD_BUILDS:%=lint-%): lint-dpd-%: rtl/kcf_dpd_%.f
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(SLANG))
	$(VERILATOR) --lint-only -Wall --top-module kcf_dpd_top -f $<
	$(SLANG) --quiet -Werror --top kcf_dpd_top -f $<

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab: $(BUILDS:%=elab-%) $(DPD_BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%: rtl/kcf_%.f scripts/elab.ys
	$(call need_tool,$(YOSYS))
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang --top kcf_top -f $<; script scripts/elab.ys"

$(DPD_BUILDS:%=elab-%): elab-dpd-%: rtl/kcf_dpd_%.f scripts/elab.ys
	$(call need_tool,$(YOSYS))
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/dpd-$*.log \
	  -p "read_slang --top kcf_dpd_top -f $<; script scripts/elab.ys"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

UNIT_DIRS     := dv/unit/detect dv/unit/excess dv/unit/synth dv/unit/fair dv/unit/fft \
                 dv/unit/band
DPD_UNIT_DIRS := dv/dpd/unit/env dv/dpd/unit/lut dv/dpd/unit/act dv/dpd/unit/obs \
                 dv/dpd/unit/align

include dv/tests.mk
include dv/dpd/tests.mk

.PHONY: unit model_check $(UNIT_DIRS:%=unit-%) $(DPD_UNIT_DIRS:%=unit-%)

# Unit tests and the models' own tests first, then the top-level tests of
# both builds of both blocks
test: unit model_check dpd_test

unit: $(UNIT_DIRS:%=unit-%) $(DPD_UNIT_DIRS:%=unit-%)

model_check: dpd_model_check
	$(MAKE) --no-print-directory -C dv/model check

$(UNIT_DIRS:%=unit-%) $(DPD_UNIT_DIRS:%=unit-%): unit-%:
	$(MAKE) --no-print-directory -C $* test_large test_small

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

include syn/synth.mk
include syn/pnr.mk
include dv/gate/gate.mk
include dv/dpd/gate/gate.mk

# -----------------------------------------------------------------------------
# Formal proofs and coverage
# -----------------------------------------------------------------------------

include dv/formal/formal.mk
include dv/dpd/formal/formal.mk
include dv/coverage.mk
include dv/dpd/coverage.mk

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

include dv/dpd/mutants.mk

.PHONY: mutants mutants-eqy mutant_test

MUTANT_EQY_ROWS := 17 40 41 44 50

MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 4 ? n / 2 : 2 )))

# Planted faults, each applied to a copy of the tree by scripts/mutants.py
mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS)

# Rows proved equivalent to the RTL, in both builds
mutants-eqy: $(MUTANT_EQY_ROWS:%=mutants-eqy-%)

mutants-eqy-%: dv/mutants/eqy/m%.eqy dv/mutants/mutants.tsv
	$(call need_tool,eqy)
	@mkdir -p $(BUILD_DIR)/mutants/eqy/m$*
	python3 scripts/mutants.py copy --ids $* --out $(BUILD_DIR)/mutants/eqy/m$*
	sed 's|build/mutants/eqy/|$(BUILD_DIR)/mutants/eqy/|' $< > $(BUILD_DIR)/mutants/eqy/m$*-large.eqy
	sed 's/^read_slang /read_slang -DKCF_BUILD_SMALL /' $(BUILD_DIR)/mutants/eqy/m$*-large.eqy \
	  > $(BUILD_DIR)/mutants/eqy/m$*-small.eqy
	status=0; \
	eqy -f -j 2 -d $(BUILD_DIR)/mutants/eqy/m$*-large $(BUILD_DIR)/mutants/eqy/m$*-large.eqy \
	  > $(BUILD_DIR)/mutants/eqy/m$*-large.log & \
	large=$$!; \
	eqy -f -j 2 -d $(BUILD_DIR)/mutants/eqy/m$*-small $(BUILD_DIR)/mutants/eqy/m$*-small.eqy \
	  > $(BUILD_DIR)/mutants/eqy/m$*-small.log & \
	small=$$!; \
	wait $$large || { status=1; tail -n 20 $(BUILD_DIR)/mutants/eqy/m$*-large.log; }; \
	wait $$small || { status=1; tail -n 20 $(BUILD_DIR)/mutants/eqy/m$*-small.log; }; \
	exit $$status
	@echo "row $*: equivalent to the RTL in both builds"

# The test that a mutant row names, run inside the mutant's copy
mutant_test:
	@case "$(MUTANT_TEST)" in \
	  unit_detect) $(MAKE) --no-print-directory -C dv/unit/detect test_large test_small ;; \
	  unit_excess) $(MAKE) --no-print-directory -C dv/unit/excess test_large test_small ;; \
	  unit_synth)  $(MAKE) --no-print-directory -C dv/unit/synth test_large test_small ;; \
	  unit_fair)   $(MAKE) --no-print-directory -C dv/unit/fair test_large test_small ;; \
	  unit_fft)    $(MAKE) --no-print-directory -C dv/unit/fft test_large test_small ;; \
	  unit_band)   $(MAKE) --no-print-directory -C dv/unit/band test_large test_small ;; \
	  top_*)       $(MAKE) --no-print-directory test_small TB_JOBS=1 TESTS=$(MUTANT_TEST:top_%=%) && \
	               $(MAKE) --no-print-directory test_large TESTS=$(MUTANT_TEST:top_%=%) ;; \
	  unit_dpd_*|dpd_*) \
	               $(MAKE) --no-print-directory dpd_mutant_test MUTANT_TEST=$(MUTANT_TEST) ;; \
	  *) echo "unknown mutant test $(MUTANT_TEST)" >&2; exit 2 ;; \
	esac
