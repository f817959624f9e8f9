# =============================================================================
# m50.eqy
# Row 50 against the RTL: data line length check
# =============================================================================

# The mutated condition only selects an elaboration error that neither
# version raises, so the two netlists are the same. Each signal is proved as
# one partition rather than bit by bit, to keep the number of runs small, and
# the partitions are proved with SymbiYosys, as for row 40. The product
# registers take the products of registered operands, so one step of
# induction proves them, and a deeper one does not finish in the large build.
# A rule names one partition exactly, so the product register of each of the
# twelve branches of the large build has its own line, and the small build
# has the first eight of them.

[options]

[gold]
read_slang --single-unit --top kcf_dpd_act dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_act_branch.sv rtl/kcf_dpd_act.sv
prep -top kcf_dpd_act
memory_map

[gate]
read_slang --single-unit --top kcf_dpd_act dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_act_branch.sv build/mutants/eqy/m50/kcf_dpd_act.sv
prep -top kcf_dpd_act
memory_map

[collect *]
join *

[strategy products]
use sby
depth 1
apply kcf_dpd_act.g_branch.0.u_branch.product_q
apply kcf_dpd_act.g_branch.1.u_branch.product_q
apply kcf_dpd_act.g_branch.2.u_branch.product_q
apply kcf_dpd_act.g_branch.3.u_branch.product_q
apply kcf_dpd_act.g_branch.4.u_branch.product_q
apply kcf_dpd_act.g_branch.5.u_branch.product_q
apply kcf_dpd_act.g_branch.6.u_branch.product_q
apply kcf_dpd_act.g_branch.7.u_branch.product_q
apply kcf_dpd_act.g_branch.8.u_branch.product_q
apply kcf_dpd_act.g_branch.9.u_branch.product_q
apply kcf_dpd_act.g_branch.10.u_branch.product_q
apply kcf_dpd_act.g_branch.11.u_branch.product_q

[strategy sby]
use sby
depth 5
noapply kcf_dpd_act.g_branch.0.u_branch.product_q
noapply kcf_dpd_act.g_branch.1.u_branch.product_q
noapply kcf_dpd_act.g_branch.2.u_branch.product_q
noapply kcf_dpd_act.g_branch.3.u_branch.product_q
noapply kcf_dpd_act.g_branch.4.u_branch.product_q
noapply kcf_dpd_act.g_branch.5.u_branch.product_q
noapply kcf_dpd_act.g_branch.6.u_branch.product_q
noapply kcf_dpd_act.g_branch.7.u_branch.product_q
noapply kcf_dpd_act.g_branch.8.u_branch.product_q
noapply kcf_dpd_act.g_branch.9.u_branch.product_q
noapply kcf_dpd_act.g_branch.10.u_branch.product_q
noapply kcf_dpd_act.g_branch.11.u_branch.product_q
