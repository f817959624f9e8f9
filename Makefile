# =============================================================================
# Makefile
# Lint, elaboration, tests and synthesis of the block
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

BUILDS    := large small
BUILD_DIR := build

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Yosys and abc stall on a long temporary path
export TMPDIR := /tmp

need_tool = @command -v $(1) > /dev/null || { echo "error: $(1) is not installed" >&2; exit 1; }

.PHONY: lint elab $(BUILDS:%=lint-%) $(BUILDS:%=elab-%)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint: $(BUILDS:%=lint-%)

$(BUILDS:%=lint-%): lint-%: rtl/kcf_%.f
	$(call need_tool,$(VERILATOR))
	$(call need_tool,$(SLANG))
	$(VERILATOR) --lint-only -Wall --top-module kcf_top -f $<
	$(SLANG) --quiet -Werror --top kcf_top -f $<

# -----------------------------------------------------------------------------
# Elaboration
# -----------------------------------------------------------------------------

elab: $(BUILDS:%=elab-%)

$(BUILDS:%=elab-%): elab-%: rtl/kcf_%.f scripts/elab.ys
	$(call need_tool,$(YOSYS))
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang --top kcf_top -f $<; script scripts/elab.ys"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------
