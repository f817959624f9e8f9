# =============================================================================
# m19.eqy
# Row 19 against the RTL: narrowed peak distance cast
# =============================================================================

[options]

[gold]
read_slang --top kcf_alloc rtl/kcf_pkg.sv rtl/kcf_alloc.sv
prep -top kcf_alloc
memory_map

[gate]
read_slang --top kcf_alloc rtl/kcf_pkg.sv build/mutants/eqy/m19/kcf_alloc.sv
prep -top kcf_alloc
memory_map

[strategy sat]
use sat
depth 5
