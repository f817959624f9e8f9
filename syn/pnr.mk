# =============================================================================
# pnr.mk
# OpenROAD layout of each unit, run outside CI
# =============================================================================

PNR_RUNS  := kcf_alloc kcf_cancel kcf_regs kcf_cpg_gen kcf_cpg_sum \
             kcf_synth kcf_fair_math kcf_fair_shell kcf_fair_loop \
             kcf_excess_mul kcf_excess_recip kcf_excess_rsqrt \
             kcf_excess_front kcf_excess_back \
             kcf_detect_guard kcf_detect_halfband kcf_detect_front kcf_detect_back \
             kcf_fair_tap kcf_window \
             kcf_fair_band_fold0 kcf_fair_band_fold1 kcf_fair_band_fft_first \
             kcf_fair_band_fft kcf_fair_band_join kcf_fair_band_sum kcf_fair_band_shell \
             kcf_alloc_next kcf_cancel_mid kcf_cpg_shell kcf_excess_mul_root \
             kcf_excess_mul_thr kcf_ctrl_shell kcf_top_shell
PNR_OUT   ?= $(BUILD_DIR)/pnr

# Two runs at a time fit the memory of a 24 GB machine, and the cores are
# shared between them
PNR_JOBS  ?= 2
ifeq ($(filter-out 0,$(PNR_JOBS)),)
$(error PNR_JOBS must be 1 or more)
endif
PNR_CORES ?= $(shell echo $$(( ($$(nproc) + $(PNR_JOBS) - 1) / $(PNR_JOBS) )))

# DPD actuator runs, whose run files read the DPD file list
PNR_DPD_RUNS := kcf_dpd_env kcf_dpd_lut_branch kcf_dpd_lut_shell \
                kcf_dpd_act_branch kcf_dpd_act_shell \
                kcf_dpd_obs_frac kcf_dpd_obs_gain kcf_dpd_obs_shell \
                kcf_dpd_align_corr_front kcf_dpd_align_corr_back \
                kcf_dpd_align_post kcf_dpd_align_shell kcf_dpd_regs kcf_dpd_top_shell
PNR_RUNS     += $(PNR_DPD_RUNS)

# A larger run needs more memory than a shared machine can give
PNR_MAX_CELLS ?= 40000

# A run of 40,000 cells takes about 12 GB in detailed routing, so runs above
# this size take a lock and never overlap
PNR_LARGE_CELLS ?= 30000
PNR_FLOW  ?= $(MAKE) --no-print-directory -j1 -C $(FLOW_HOME)

.PHONY: pnr pnr-report $(PNR_RUNS:%=pnr-unit-%) $(PNR_RUNS:%=pnr-corners-%) \
        $(PNR_RUNS:%=pnr-latency-%)

# Every run is taken through the flow even after a failure, and the table
# then names each run that failed or is missing
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_RUNS:%=pnr-unit-%) || status=1; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	$(call need_tool,python3)
	python3 scripts/pnr_report.py --out $(PNR_OUT) $(PNR_RUNS)

# -----------------------------------------------------------------------------
# Unit runs
# -----------------------------------------------------------------------------

# A run file may set its own top and build. Its unit and scope are read by
# the report only.
pnr_setting = $(or $(shell sed -n 's/^PNR_$(2) *[:?]*= *//p' syn/pnr/$(1).mk),$(3))

# A run starts from an empty folder, because the flow's steps do not depend on
# the settings. The commit, top and build are written before the run, so that
# the table can name them. A plus sign marks sources or layout settings that
# differ from the commit.
$(PNR_RUNS:%=pnr-unit-%): pnr-unit-%: syn/pnr/config.mk syn/pnr/%.mk syn/pnr/kcf.sdc \
                                      syn/pnr/boundary.tcl syn/pnr/boundary_cts.tcl
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set" >&2; exit 1; }
	$(call need_tool,openroad)
	$(call need_tool,$(YOSYS))
	$(call need_tool,python3)
	$(call need_tool,flock)
	@rm -rf $(PNR_OUT)/$*
	@mkdir -p $(PNR_OUT)/$*
	@commit=$$(git rev-parse --short=7 HEAD); \
	git diff --quiet HEAD -- rtl syn/kcf_ram_1p.sv syn/kcf_ram_1r1w.sv syn/pnr || commit=$$commit+; \
	echo "$$commit $(call pnr_setting,$*,TOP,$*) $(call pnr_setting,$*,BUILD,large)" \
	  > $(PNR_OUT)/$*/run.txt
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$*) PNR_RUN=$* NUM_CORES=$(PNR_CORES) \
	  synth 2>&1 | tee $(PNR_OUT)/$*/flow.log
	@cells=$$(sed -nE 's/^ *([0-9]+) +[0-9.E+]+ +cells$$/\1/p' \
	  $(PNR_OUT)/$*/reports/asap7/$*/base/synth_stat.txt | head -1); \
	test -n "$$cells" || { echo "error: no cell count in the synthesis of $*" >&2; exit 1; }; \
	test $$cells -le $(PNR_MAX_CELLS) || \
	  { echo "error: $* has $$cells cells, over the $(PNR_MAX_CELLS) of one run" >&2; exit 1; }; \
	lock=; \
	if [ $$cells -gt $(PNR_LARGE_CELLS) ]; then lock="flock $(abspath $(PNR_OUT))/large.lock"; fi; \
	$$lock $(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$*) PNR_RUN=$* NUM_CORES=$(PNR_CORES) \
	  finish 2>&1 | tee -a $(PNR_OUT)/$*/flow.log
	$(MAKE) --no-print-directory pnr-corners-$*
	$(MAKE) --no-print-directory pnr-latency-$*

# Slack of each corner from the routed design and its extracted parasitics
$(PNR_RUNS:%=pnr-corners-%): pnr-corners-%:
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$*) PNR_RUN=$* NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) RUN_LOG_NAME_STEM=6_corners \
	  run 2>&1 | tee $(PNR_OUT)/$*/corners.log
	@! grep -E "^(\[ERROR|Error)" $(PNR_OUT)/$*/corners.log

# Clock insertion delay and clock-to-output of a routed run, which the report
# prints beside its table
$(PNR_RUNS:%=pnr-latency-%): pnr-latency-%:
	$(PNR_FLOW) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	  WORK_HOME=$(abspath $(PNR_OUT)/$*) PNR_RUN=$* NUM_CORES=$(PNR_CORES) \
	  RUN_SCRIPT=$(abspath syn/pnr/latency.tcl) RUN_LOG_NAME_STEM=6_latency \
	  run 2>&1 | tee $(PNR_OUT)/$*/latency.log
	@! grep -E "^(\[ERROR|Error)" $(PNR_OUT)/$*/latency.log
	@test -s $(PNR_OUT)/$*/reports/asap7/$*/base/6_latency.rpt
