# =============================================================================
# kcf_fair_band_sum.mk
# Layout run of the bin powers and band sums
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = submodule
PNR_TOP   = kcf_band_sum

# The widths that kcf_fair_band gives its sums
export VERILOG_TOP_PARAMS = POINT_W 19 INDEX_W 10 LIMIT_W 12
