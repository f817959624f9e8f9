# =============================================================================
# kcf_cancel.mk
# Layout run of the last cancellation stage
# =============================================================================

# The last stage also holds the residual counter
export VERILOG_TOP_PARAMS = IS_LAST 1
