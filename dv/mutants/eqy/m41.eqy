# =============================================================================
# m41.eqy
# Row 41 against the RTL: reset value of the response last flag
# =============================================================================

# The flag is read only with the response valid flag, which leaves reset low,
# and both are loaded in the first cycle after reset. The two flags are kept
# out of the matched points, so that one partition holds both registers and
# the induction sees the valid flag's reset value. The partitions are proved
# with SymbiYosys, as for row 40.

[options]

[gold]
read_slang --single-unit --top kcf_dpd_corr dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_corr.sv
prep -top kcf_dpd_corr
memory_map

[gate]
read_slang --single-unit --top kcf_dpd_corr dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv build/mutants/eqy/m41/kcf_dpd_corr.sv
prep -top kcf_dpd_corr
memory_map

[match *]
gold-nomatch resp_valid_q
gate-nomatch resp_valid_q
gold-nomatch resp_last_q
gate-nomatch resp_last_q

[strategy sby]
use sby
depth 5
