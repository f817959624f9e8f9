# =============================================================================
# m40.eqy
# Row 40 against the RTL: phase mask of the full search
# =============================================================================

# The correlator and the post-processing are the same in both designs, so
# they are kept as black boxes and only the search control is compared. The
# partitions are proved with SymbiYosys, because the sat strategy passed a
# copy of this row that masked the phase to zero.

[options]

[gold]
read_slang --single-unit --best-effort-hierarchy --top kcf_dpd_align dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_div.sv rtl/kcf_dpd_corr.sv rtl/kcf_dpd_align_post.sv rtl/kcf_dpd_align.sv
blackbox kcf_dpd_corr* kcf_dpd_align_post*
prep -top kcf_dpd_align
memory_map

[gate]
read_slang --single-unit --best-effort-hierarchy --top kcf_dpd_align dv/mutants/eqy/kcf_dpd_build.svh rtl/kcf_dpd_pkg.sv rtl/kcf_dpd_div.sv rtl/kcf_dpd_corr.sv rtl/kcf_dpd_align_post.sv build/mutants/eqy/m40/kcf_dpd_align.sv
blackbox kcf_dpd_corr* kcf_dpd_align_post*
prep -top kcf_dpd_align
memory_map

[strategy sby]
use sby
depth 5
