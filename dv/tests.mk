# =============================================================================
# tests.mk
# Top-level Verilator testbench builds and test runs
# =============================================================================

TB_ROOT       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
TB_BUILD_DIR  ?= $(TB_ROOT)/build
TB_CORES      := $(shell nproc)
TB_JOBS       ?= $(TB_CORES)
TB_BUILD_JOBS ?= $(TB_CORES)
TB_CASES_DIR  ?= $(TB_ROOT)/dv/tests/cases
TESTS         ?=

TB_SOURCES   := $(wildcard $(TB_ROOT)/dv/tb/*.cpp)

# The formal properties also run in simulation, bound into the units. Their
# paths are relative, because Verilator writes them into the generated code.
TB_BINDS     := dv/formal/kcf_alloc_props_fv.sv \
                dv/formal/kcf_alloc_bind.sv \
                dv/formal/kcf_cpg_gen_props_fv.sv \
                dv/formal/kcf_cpg_bind.sv
include $(TB_ROOT)/dv/model/model.mk

TB_MODEL     := $(KCF_MODEL_SOURCES)
TB_DEPENDS   := $(wildcard $(TB_ROOT)/rtl/*.sv $(TB_ROOT)/rtl/*.f \
                  $(TB_ROOT)/dv/tb/*.cpp $(TB_ROOT)/dv/tb/*.h \
                  $(TB_ROOT)/dv/model/*.cpp $(TB_ROOT)/dv/model/*.h \
                  $(TB_ROOT)/dv/formal/*.sv $(TB_ROOT)/sw/*.h)
TB_LARGE_BIN := $(TB_BUILD_DIR)/tb-large/kcf_tb
TB_SMALL_BIN := $(TB_BUILD_DIR)/tb-small/kcf_tb

# Generated code is built with -O2, because Verilator's default is -Os. The
# __Slow files, which run once at start-up, get -O1 to shorten the build.
# Files are split small and never grouped, so the compiler runs in parallel
# and a mutant copy recompiles only the files that its change reaches.
TB_VERILATOR := verilator --cc --exe --build -j $(TB_BUILD_JOBS) --assert -Wno-fatal -O2 \
                --x-assign unique --x-initial unique --top-module kcf_top \
                --output-split 4000 --output-split-cfuncs 4000 --output-groups 0 \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
                -CFLAGS "-std=c++17 -I$(TB_ROOT)/dv/tb -I$(TB_ROOT)/dv/model" \
                -CFLAGS '-DKCF_TB_CASES_DIR=\"$(TB_CASES_DIR)\"'

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# The compiler output goes to a log, shown only when the build fails
tb_build = mkdir -p $(2) && cd $(TB_ROOT) && \
  { $(TB_VERILATOR) -f rtl/kcf_$(1).f $(TB_BINDS) $(3) --Mdir $(2) -o kcf_tb \
    $(TB_SOURCES) $(TB_MODEL) > $(2)/build.log 2>&1 || \
    { tail -n 40 $(2)/build.log; exit 1; }; } && \
  echo "testbench $(1) built in $(2)"

$(TB_LARGE_BIN): $(TB_DEPENDS)
	@$(call tb_build,large,$(TB_BUILD_DIR)/tb-large,)

$(TB_SMALL_BIN): $(TB_DEPENDS)
	@$(call tb_build,small,$(TB_BUILD_DIR)/tb-small,-CFLAGS -DKCF_TB_BUILD_SMALL)

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

.PHONY: tb_large tb_small test_large test_small test papr_study papr_seeds \
        papr_seeds_large papr_seeds_small evm_study evm_study_large evm_study_small \
        evm_loop evm_seeds

tb_large: $(TB_LARGE_BIN)

tb_small: $(TB_SMALL_BIN)

test_large: $(TB_LARGE_BIN)
	@TESTS="$(TESTS)" JOBS=$(TB_JOBS) bash $(TB_ROOT)/dv/tb/run_tests.sh \
	  large $(TB_LARGE_BIN)

test_small: $(TB_SMALL_BIN)
	@TESTS="$(TESTS)" JOBS=$(TB_JOBS) bash $(TB_ROOT)/dv/tb/run_tests.sh \
	  small $(TB_SMALL_BIN)

test:
	@$(MAKE) --no-print-directory -j2 -f $(TB_ROOT)/dv/tests.mk tb_large tb_small
	@TESTS="$(TESTS)" JOBS=$(TB_JOBS) bash $(TB_ROOT)/dv/tb/run_tests.sh \
	  large $(TB_LARGE_BIN) small $(TB_SMALL_BIN)

# Causes of the PAPR residual on band-filling carriers, model alone
papr_study: $(TB_LARGE_BIN) $(TB_SMALL_BIN)
	$(TB_LARGE_BIN) +test=papr_full +estimate=16 +study=causes
	$(TB_SMALL_BIN) +test=papr_full +estimate=16 +study=causes

# PAPR of the model alone on 16 seeds that took no part in choosing the peak
# rule, the levels or the reserve
PAPR_SEEDS_TESTS := papr papr_full papr_mixed papr_edges
PAPR_SEEDS_FIRST := 9000

papr_seeds: papr_seeds_large papr_seeds_small

papr_seeds_large papr_seeds_small: papr_seeds_%: $(TB_BUILD_DIR)/tb-%/kcf_tb
	@mkdir -p $(TB_BUILD_DIR)/tb-$*/papr_seeds
	@printf '%s\n' $(PAPR_SEEDS_TESTS) | xargs -P $(TB_JOBS) -I{} sh -c \
	  '$< +test={} +estimate=16 +seed=$(PAPR_SEEDS_FIRST) \
	    > $(TB_BUILD_DIR)/tb-$*/papr_seeds/{}.log 2>&1 || \
	    { echo "{} ($*) failed, log $(TB_BUILD_DIR)/tb-$*/papr_seeds/{}.log"; exit 1; }'
	@for test in $(PAPR_SEEDS_TESTS); do \
	  echo "$$test ($*), seeds $(PAPR_SEEDS_FIRST) to $$(($(PAPR_SEEDS_FIRST) + 15))"; \
	  grep -E '^  (mean .* drops|[0-9]+ of [0-9]+ runs without a drop)' \
	    $(TB_BUILD_DIR)/tb-$*/papr_seeds/$$test.log; \
	done

# EVM estimators against the measured EVM on the sets of fairness and
# fair_estimate, model alone
EVM_STUDY_TESTS := fairness fair_estimate
EVM_STUDY_SEEDS ?= 8
EVM_STUDY_FIRST ?=

evm_study: evm_study_large evm_study_small

evm_study_large evm_study_small: evm_study_%: $(TB_BUILD_DIR)/tb-%/kcf_tb
	@mkdir -p $(TB_BUILD_DIR)/tb-$*/evm_study
	@printf '%s\n' $(EVM_STUDY_TESTS) | xargs -P $(TB_JOBS) -I{} sh -c \
	  '$< +test={} +estimate=$(EVM_STUDY_SEEDS) +study=evm $(if $(EVM_STUDY_FIRST),+seed=$(EVM_STUDY_FIRST)) \
	    > $(TB_BUILD_DIR)/tb-$*/evm_study/{}.log 2>&1 || \
	    { echo "{} ($*) failed, log $(TB_BUILD_DIR)/tb-$*/evm_study/{}.log"; exit 1; }'
	@for test in $(EVM_STUDY_TESTS); do \
	  log=$(TB_BUILD_DIR)/tb-$*/evm_study/$$test.log; \
	  grep -q '^  D against the sum' $$log || \
	    { echo "$$test ($*) printed no study, log $$log"; exit 1; }; \
	  echo "$$test ($*)"; sed -n '2,$$p' $$log; \
	done

# The band estimate driving the weight loop, model alone: fairness, the
# estimate sets and fair_swap on the sweep seeds
evm_loop: $(TB_LARGE_BIN) $(TB_SMALL_BIN)
	@for binary in $^; do \
	  $$binary +test=fairness +estimate=8 +study=band && \
	  $$binary +test=fair_estimate +estimate=4 +study=band && \
	  for seed in $(SWEEP_SEEDS); do \
	    $$binary +test=fair_swap +estimate=1 +seed=$$seed +study=band || exit 1; \
	  done || exit 1; \
	done

# The EVM estimate and spread targets of fairness and fair_estimate on the
# block, on seeds that took no part in choosing the estimate, outside CI
EVM_SEEDS ?= 6001 6002 6003 6004 6005 6006 6007 6008

evm_seeds: $(TB_LARGE_BIN) $(TB_SMALL_BIN)
	@status=0; TESTS="fairness fair_estimate" SEEDS="$(EVM_SEEDS)" TIME_LIMIT=$(SWEEP_LIMIT) \
	  JOBS=$(SWEEP_JOBS) nice bash $(TB_ROOT)/dv/tb/run_tests.sh \
	  large $(TB_LARGE_BIN) small $(TB_SMALL_BIN) || status=$$?; \
	for build in large small; do for test in fairness fair_estimate; do \
	  for seed in $(EVM_SEEDS); do \
	    printf '%s (%s, seed %s):' $$test $$build $$seed; \
	    sed -n 's/^  largest EVM estimate error/ largest error/p' \
	      $(TB_BUILD_DIR)/tb-$$build/logs/$$test-$$seed.log | tr -d '\n'; echo; \
	  done; \
	done; done; exit $$status

# -----------------------------------------------------------------------------
# Seed sweep
# -----------------------------------------------------------------------------

# Traffic, reset, register, swap and weight-loop tests on further fixed seeds,
# outside CI. The testbench has no overall cycle limit, so each run is stopped
# after SWEEP_LIMIT seconds and then fails as a hang.
SWEEP_SEEDS ?= 3101 3202 3303 3404 3505 3606 3707 3808 3909 4010
SWEEP_TESTS ?= smoke random full_scale burst reset_mid latency window_enable \
               swap_in_flight regs recommit burst_all straddle reuse_stall \
               proto_reads latency_all empty_commit stats_windows edge_cycles \
               fair_backpressure fair_swap fair_corners fair_drift proto_release
SWEEP_JOBS  ?= 2
SWEEP_LIMIT ?= 1800

.PHONY: sweep

sweep: $(TB_LARGE_BIN) $(TB_SMALL_BIN)
	@TESTS="$(SWEEP_TESTS)" SEEDS="$(SWEEP_SEEDS)" TIME_LIMIT=$(SWEEP_LIMIT) \
	  JOBS=$(SWEEP_JOBS) nice bash $(TB_ROOT)/dv/tb/run_tests.sh \
	  large $(TB_LARGE_BIN) small $(TB_SMALL_BIN)
