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

[options]

[gold]
read_slang --single-unit --top kcf_dpd_act dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_act.sv
prep -top kcf_dpd_act
memory_map

[gate]
read_slang --single-unit --top kcf_dpd_act dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv build/mutants/eqy/m50/kcf_dpd_act.sv
prep -top kcf_dpd_act
memory_map

[collect *]
join *

[strategy products]
use sby
depth 1
apply kcf_dpd_act.product_q

[strategy sby]
use sby
depth 5
noapply kcf_dpd_act.product_q
