# =============================================================================
# kcf_dpd_lut.sby
# Bank rule of kcf_dpd_lut at two branches
# =============================================================================

[tasks]
lanes2 prove two_lanes
lanes1 prove one_lane
cover one_lane

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
timeout 3000
vcd_sim on

# Bitwuzla closes the induction in minutes where Yices takes far longer
[engines]
smtbmc bitwuzla

# SYNTHESIS hides the RTL's own assertions, whose implications Yosys does
# not read. The properties come from the bound checkers and the harness. The
# register read mirror is cut out, because no property depends on its data.
[script]
two_lanes: read_slang -D SYNTHESIS -D FORMAL --top kcf_dpd_lut_fv -G LANES=2 -G BRANCHES=2 kcf_dpd_pkg.sv kcf_ram_1p.sv kcf_dpd_lut_branch.sv kcf_dpd_lut.sv kcf_dpd_lut_props_fv.sv kcf_dpd_lut_branch_props_fv.sv kcf_dpd_lut_bind.sv kcf_dpd_lut_fv.sv
one_lane: read_slang -D SYNTHESIS -D FORMAL --top kcf_dpd_lut_fv -G LANES=1 -G BRANCHES=2 kcf_dpd_pkg.sv kcf_ram_1p.sv kcf_dpd_lut_branch.sv kcf_dpd_lut.sv kcf_dpd_lut_props_fv.sv kcf_dpd_lut_branch_props_fv.sv kcf_dpd_lut_bind.sv kcf_dpd_lut_fv.sv
prep -top kcf_dpd_lut_fv
flatten
cutpoint t:$mem_v2

[files]
../../../rtl/kcf_dpd_pkg.sv
../../../rtl/kcf_ram_1p.sv
../../../rtl/kcf_dpd_lut_branch.sv
../../../rtl/kcf_dpd_lut.sv
kcf_dpd_lut_props_fv.sv
kcf_dpd_lut_branch_props_fv.sv
kcf_dpd_lut_bind.sv
kcf_dpd_lut_fv.sv
