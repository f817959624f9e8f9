# =============================================================================
# kcf_fair_loop.mk
# Layout run of the fairness weight loop
# =============================================================================

PNR_UNIT  = kcf_fair
PNR_SCOPE = submodule

# The widths that kcf_fair gives its loop
export VERILOG_TOP_PARAMS = D_W 58 LEN_W 24
