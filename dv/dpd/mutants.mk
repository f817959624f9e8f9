# =============================================================================
# mutants.mk
# DPD tests that the planted fault rows name
# =============================================================================

DPD_MUTANT_ROOT  := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
DPD_MUTANT_BUILD := $(DPD_MUTANT_ROOT)/build/dpd

.PHONY: dpd_mutant_test

# unit_dpd_<unit> runs that unit testbench, dpd_<test> one top-level test,
# each in both builds. A name that the testbench does not list is refused
# before the run, because the run would fail and read as a kill.
dpd_mutant_test:
	@case "$(MUTANT_TEST)" in \
	  unit_dpd_act|unit_dpd_align|unit_dpd_env|unit_dpd_lut|unit_dpd_obs) \
	    $(MAKE) --no-print-directory -C $(DPD_MUTANT_ROOT)/dv/dpd/unit/$(MUTANT_TEST:unit_dpd_%=%) \
	      test_large test_small ;; \
	  dpd_*) \
	    $(MAKE) --no-print-directory -f $(DPD_MUTANT_ROOT)/dv/dpd/tests.mk \
	      DPD_TB_BUILD_DIR=$(DPD_MUTANT_BUILD) dpd_tb_large dpd_tb_small && \
	    for build in large small; do \
	      $(DPD_MUTANT_BUILD)/tb-$$build/kcf_dpd_tb +list | grep -qx '$(MUTANT_TEST:dpd_%=%)' || \
	        { echo "unknown mutant test $(MUTANT_TEST)" >&2; exit 2; }; \
	    done && \
	    $(MAKE) --no-print-directory -f $(DPD_MUTANT_ROOT)/dv/dpd/tests.mk \
	      DPD_TB_BUILD_DIR=$(DPD_MUTANT_BUILD) dpd_test TESTS=$(MUTANT_TEST:dpd_%=%) ;; \
	  *) echo "unknown mutant test $(MUTANT_TEST)" >&2; exit 2 ;; \
	esac
