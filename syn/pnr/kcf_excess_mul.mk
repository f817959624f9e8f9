# =============================================================================
# kcf_excess_mul.mk
# Layout run of one correction multiplier
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = submodule

# The widest of the four instances (u_q_mul)
export VERILOG_TOP_PARAMS = A_W 26 B_W 25
