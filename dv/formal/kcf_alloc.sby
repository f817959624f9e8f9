# =============================================================================
# kcf_alloc.sby
# Allocation invariants of kcf_alloc
# =============================================================================

[tasks]
large prove
small prove
large_second prove
small_second prove
cover
cover_second

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 58
cover: skip 55
cover_second: mode cover
cover_second: depth 16
timeout 600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_second: smtbmc yices

# SYNTHESIS hides the RTL's own assertions, whose implications Yosys does
# not read. The properties come from the bound checkers instead.
[script]
large: read_slang -D SYNTHESIS -D FORMAL --top kcf_alloc_fv kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
small: read_slang -D SYNTHESIS -D FORMAL -D KCF_BUILD_SMALL --top kcf_alloc_fv kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
large_second: read_slang -D SYNTHESIS -D FORMAL --top kcf_alloc_fv -G ITERATION=1 kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
small_second: read_slang -D SYNTHESIS -D FORMAL -D KCF_BUILD_SMALL --top kcf_alloc_fv -G ITERATION=1 kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D KCF_COVER_STEADY --top kcf_alloc_fv -G GENERATORS=3 -G PULSE_BEATS=50 kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
cover_second: read_slang -D SYNTHESIS -D FORMAL -D KCF_COVER_STEADY --top kcf_alloc_fv -G GENERATORS=4 -G PULSE_BEATS=50 -G ITERATION=1 -G SECONDARY_COVERS=1 kcf_pkg.sv kcf_alloc.sv kcf_alloc_props_fv.sv kcf_alloc_bind.sv kcf_alloc_fv.sv
prep -top kcf_alloc_fv

[files]
../../rtl/kcf_pkg.sv
../../rtl/kcf_alloc.sv
kcf_alloc_props_fv.sv
kcf_alloc_bind.sv
kcf_alloc_fv.sv
