# =============================================================================
# m17.eqy
# Row 17 against the RTL: tap index shift
# =============================================================================

[options]

[gold]
read_slang --top kcf_synth_dp rtl/kcf_pkg.sv rtl/kcf_nco_pkg.sv rtl/kcf_synth_dp.sv
prep -top kcf_synth_dp
memory_map

[gate]
read_slang --top kcf_synth_dp rtl/kcf_pkg.sv rtl/kcf_nco_pkg.sv build/mutants/eqy/m17/kcf_synth_dp.sv
prep -top kcf_synth_dp
memory_map

[strategy sby]
use sby
depth 5
