# =============================================================================
# kcf_detect_guard.mk
# Layout run of the detection guard tree
# =============================================================================

PNR_UNIT  = kcf_detect
PNR_SCOPE = submodule

# The evaluation delay that kcf_detect gives its guard tree in the large build
export VERILOG_TOP_PARAMS = EVAL_DELAY 1
