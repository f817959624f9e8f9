# =============================================================================
# kcf_excess_mul_root.mk
# Layout run of the two square root multipliers
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = submodule
PNR_TOP   = kcf_excess_mul

# The widths of u_x_mul and u_x2_mul, which are equal
export VERILOG_TOP_PARAMS = A_W 25 B_W 25
