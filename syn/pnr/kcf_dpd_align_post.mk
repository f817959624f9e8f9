# =============================================================================
# kcf_dpd_align_post.mk
# Layout run of the DPD alignment post-processing
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_align
PNR_SCOPE = submodule

# The sum width that kcf_dpd_align gives its post-processing
export VERILOG_TOP_PARAMS = SUM_W 45
