# =============================================================================
# kcf_cpg.sby
# Pulse ownership and bank invariants of kcf_cpg
# =============================================================================

[tasks]
large prove
small prove
cover_large cover
cover_small cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover_large: depth 134
cover_large: skip 132
cover_small: depth 260
cover_small: skip 258
timeout 600

[engines]
smtbmc yices

# SYNTHESIS hides the RTL's own assertions, whose implications Yosys does
# not read. The properties come from the bound checkers instead.
[script]
large: read_slang -D SYNTHESIS -D FORMAL --top kcf_cpg_fv kcf_pkg.sv kcf_ram_1p.sv kcf_cpg_gen.sv kcf_cpg_sum.sv kcf_cpg.sv kcf_cpg_gen_props_fv.sv kcf_cpg_bind.sv kcf_cpg_fv.sv
small: read_slang -D SYNTHESIS -D FORMAL -D KCF_BUILD_SMALL --top kcf_cpg_fv kcf_pkg.sv kcf_ram_1p.sv kcf_cpg_gen.sv kcf_cpg_sum.sv kcf_cpg.sv kcf_cpg_gen_props_fv.sv kcf_cpg_bind.sv kcf_cpg_fv.sv
cover_large: read_slang -D SYNTHESIS -D FORMAL -D KCF_COVER_STEADY --top kcf_cpg_fv -G GENERATORS=2 kcf_pkg.sv kcf_ram_1p.sv kcf_cpg_gen.sv kcf_cpg_sum.sv kcf_cpg.sv kcf_cpg_gen_props_fv.sv kcf_cpg_bind.sv kcf_cpg_fv.sv
cover_small: read_slang -D SYNTHESIS -D FORMAL -D KCF_COVER_STEADY -D KCF_BUILD_SMALL --top kcf_cpg_fv -G GENERATORS=2 kcf_pkg.sv kcf_ram_1p.sv kcf_cpg_gen.sv kcf_cpg_sum.sv kcf_cpg.sv kcf_cpg_gen_props_fv.sv kcf_cpg_bind.sv kcf_cpg_fv.sv
prep -top kcf_cpg_fv

[files]
../../rtl/kcf_pkg.sv
../../rtl/kcf_ram_1p.sv
../../rtl/kcf_cpg_gen.sv
../../rtl/kcf_cpg_sum.sv
../../rtl/kcf_cpg.sv
kcf_cpg_gen_props_fv.sv
kcf_cpg_bind.sv
kcf_cpg_fv.sv
