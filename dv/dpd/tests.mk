# =============================================================================
# tests.mk
# DPD actuator testbench builds, test runs and model self-test
# =============================================================================

DPD_ROOT          := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
DPD_TB_BUILD_DIR  ?= $(DPD_ROOT)/build/dpd
DPD_TB_JOBS       ?= 2
DPD_TB_BUILD_JOBS ?= 2
DPD_RTL_LARGE     ?= rtl/kcf_dpd_large.f
DPD_RTL_SMALL     ?= rtl/kcf_dpd_small.f
TESTS             ?=

include $(DPD_ROOT)/dv/dpd/model/model.mk

DPD_TB_SOURCES := $(wildcard $(DPD_ROOT)/dv/dpd/tb/*.cpp)
DPD_TB_DEPENDS := $(wildcard $(DPD_ROOT)/rtl/*.sv $(DPD_ROOT)/rtl/*.f \
                    $(DPD_ROOT)/dv/dpd/tb/*.cpp $(DPD_ROOT)/dv/dpd/tb/*.h \
                    $(DPD_ROOT)/dv/dpd/model/*.cpp $(DPD_ROOT)/dv/dpd/model/*.h \
                    $(DPD_ROOT)/sw/kcf_dpd_regs.h)
DPD_TB_LARGE   := $(DPD_TB_BUILD_DIR)/tb-large/kcf_dpd_tb
DPD_TB_SMALL   := $(DPD_TB_BUILD_DIR)/tb-small/kcf_dpd_tb

# Generated code is built with -O2, because Verilator's default is -Os
DPD_VERILATOR := verilator --cc --exe --build -j $(DPD_TB_BUILD_JOBS) --assert \
                 -Wno-fatal -O2 --x-assign unique --x-initial unique \
                 --top-module kcf_dpd_top \
                 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
                 -CFLAGS "-std=c++17 -I$(DPD_ROOT)/dv/dpd/tb -I$(DPD_ROOT)/dv/dpd/model -I$(DPD_ROOT)/sw"

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

# The compiler output goes to a log, shown only when the build fails
dpd_tb_build = mkdir -p $(2) && cd $(DPD_ROOT) && \
  { $(DPD_VERILATOR) -f $(1) $(3) --Mdir $(2) -o kcf_dpd_tb \
    $(DPD_TB_SOURCES) $(DPD_MODEL_SOURCES) > $(2)/build.log 2>&1 || \
    { tail -n 40 $(2)/build.log; exit 1; }; } && \
  echo "DPD testbench built in $(2)"

$(DPD_TB_LARGE): $(DPD_TB_DEPENDS)
	@$(call dpd_tb_build,$(DPD_RTL_LARGE),$(DPD_TB_BUILD_DIR)/tb-large,)

$(DPD_TB_SMALL): $(DPD_TB_DEPENDS)
	@$(call dpd_tb_build,$(DPD_RTL_SMALL),$(DPD_TB_BUILD_DIR)/tb-small,-CFLAGS -DKCF_DPD_BUILD_SMALL)

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

.PHONY: dpd_tb_large dpd_tb_small dpd_test_large dpd_test_small dpd_test \
        dpd_model_check

dpd_tb_large: $(DPD_TB_LARGE)

dpd_tb_small: $(DPD_TB_SMALL)

dpd_test_large: $(DPD_TB_LARGE)
	@TESTS="$(TESTS)" JOBS=$(DPD_TB_JOBS) bash $(DPD_ROOT)/dv/dpd/tb/run_tests.sh \
	  large $(DPD_TB_LARGE)

dpd_test_small: $(DPD_TB_SMALL)
	@TESTS="$(TESTS)" JOBS=$(DPD_TB_JOBS) bash $(DPD_ROOT)/dv/dpd/tb/run_tests.sh \
	  small $(DPD_TB_SMALL)

dpd_test: $(DPD_TB_LARGE) $(DPD_TB_SMALL)
	@TESTS="$(TESTS)" JOBS=$(DPD_TB_JOBS) bash $(DPD_ROOT)/dv/dpd/tb/run_tests.sh \
	  large $(DPD_TB_LARGE) small $(DPD_TB_SMALL)

dpd_model_check:
	@$(MAKE) --no-print-directory -C $(DPD_ROOT)/dv/dpd/model \
	  DPD_TB_BUILD_DIR=$(DPD_TB_BUILD_DIR) check

# -----------------------------------------------------------------------------
# Held-out seeds
# -----------------------------------------------------------------------------

# Closed loop and alignment accuracy on seeds that took no part in choosing
# the PA, the observation path or the adaptation, outside CI
DPD_LOOP_SEEDS       ?= 7101 7202 7303 7404
DPD_LOOP_TESTS_LARGE ?= loop_one_carrier loop_two_carriers align_accuracy
DPD_LOOP_TESTS_SMALL ?= loop_one_carrier align_accuracy

.PHONY: dpd_loop_seeds

dpd_loop_seeds: $(DPD_TB_LARGE) $(DPD_TB_SMALL)
	@TESTS="$(DPD_LOOP_TESTS_LARGE)" SEEDS="$(DPD_LOOP_SEEDS)" JOBS=$(DPD_TB_JOBS) \
	  bash $(DPD_ROOT)/dv/dpd/tb/run_tests.sh large $(DPD_TB_LARGE)
	@TESTS="$(DPD_LOOP_TESTS_SMALL)" SEEDS="$(DPD_LOOP_SEEDS)" JOBS=$(DPD_TB_JOBS) \
	  bash $(DPD_ROOT)/dv/dpd/tb/run_tests.sh small $(DPD_TB_SMALL)
