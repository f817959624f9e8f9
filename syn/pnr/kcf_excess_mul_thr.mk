# =============================================================================
# kcf_excess_mul_thr.mk
# Layout run of the threshold multiplier
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = submodule
PNR_TOP   = kcf_excess_mul

# The widths of u_thr_mul
export VERILOG_TOP_PARAMS = A_W 16 B_W 25
