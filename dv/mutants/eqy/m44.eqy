# =============================================================================
# m44.eqy
# Row 44 against the RTL: reset value of the operand valid flag
# =============================================================================

# A valid flag set by reset sends one beat down the pipeline with the use,
# first, last and group flags still at their reset values, so it adds zero
# to the accumulators and ends no pass. The pipeline flags and the carries
# of the accumulators are kept out of the matched points, so that each
# partition follows the beat from reset to the accumulators. Induction cannot
# rule out a carry that differs from an arbitrary start, so the partitions
# that it leaves open are proved by PDR from the initial state.

[options]

[gold]
read_slang --single-unit --top kcf_dpd_corr dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_corr.sv
prep -top kcf_dpd_corr
memory_map

[gate]
read_slang --single-unit --top kcf_dpd_corr dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv build/mutants/eqy/m44/kcf_dpd_corr.sv
prep -top kcf_dpd_corr
memory_map

[match *]
gold-nomatch op_valid_q
gate-nomatch op_valid_q
gold-nomatch op_use_q
gate-nomatch op_use_q
gold-nomatch op_first_q
gate-nomatch op_first_q
gold-nomatch op_last_q
gate-nomatch op_last_q
gold-nomatch op_group_q
gate-nomatch op_group_q
gold-nomatch mul_*_q
gate-nomatch mul_*_q
gold-nomatch pair_valid_q
gate-nomatch pair_valid_q
gold-nomatch pair_use_q
gate-nomatch pair_use_q
gold-nomatch pair_first_q
gate-nomatch pair_first_q
gold-nomatch pair_last_q
gate-nomatch pair_last_q
gold-nomatch pair_group_q
gate-nomatch pair_group_q
gold-nomatch acc_*_carry_q
gate-nomatch acc_*_carry_q

[strategy sby]
use sby
depth 8

[strategy pdr]
use sby
engine abc pdr
