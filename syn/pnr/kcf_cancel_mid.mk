# =============================================================================
# kcf_cancel_mid.mk
# Layout run of a cancellation stage before the last
# =============================================================================

PNR_UNIT  = kcf_cancel
PNR_SCOPE = whole
PNR_TOP   = kcf_cancel

# The stages before the last have no residual counter
export VERILOG_TOP_PARAMS = IS_LAST 0
