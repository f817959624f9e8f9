# =============================================================================
# kcf_alloc_next.mk
# Layout run of the peak allocator of a later iteration
# =============================================================================

PNR_UNIT  = kcf_alloc
PNR_SCOPE = whole
PNR_TOP   = kcf_alloc

# The allocators after the first also start spare peaks
export VERILOG_TOP_PARAMS = ITERATION 1
