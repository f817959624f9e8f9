# =============================================================================
# pnr.mk
# OpenROAD layout of each unit, run outside CI
# =============================================================================

PNR_RUNS  := kcf_alloc kcf_cancel kcf_regs kcf_cpg_gen kcf_cpg_sum \
             kcf_synth kcf_fair kcf_excess kcf_detect
PNR_OUT   ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 2
PNR_FLOW  ?= $(MAKE) --no-print-directory -C $(FLOW_HOME)

.PHONY: pnr pnr-report $(PNR_RUNS:%=pnr-unit-%)

pnr: $(PNR_RUNS:%=pnr-unit-%)
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	python3 scripts/pnr_report.py --out $(PNR_OUT) $(PNR_RUNS)

# -----------------------------------------------------------------------------
# Unit runs
# -----------------------------------------------------------------------------

# The commit is written before the run, so that the table can name it
$(PNR_RUNS:%=pnr-unit-%): pnr-unit-%: syn/pnr/config.mk syn/pnr/%.mk syn/pnr/kcf.sdc
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	$(call need_tool,openroad)
	$(call need_tool,$(YOSYS))
	@mkdir -p $(PNR_OUT)/$*
	@{ git rev-parse --short=12 HEAD; git status --porcelain -- rtl syn | wc -l; } \
	  | paste -sd ' ' > $(PNR_OUT)/$*/commit.txt
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$*) PNR_RUN=$* NUM_CORES=$(PNR_CORES) \
	  finish 2>&1 | tee $(PNR_OUT)/$*/flow.log
