# =============================================================================
# kcf_detect_halfband.mk
# Layout run of the detection interpolator, small build
# =============================================================================

PNR_UNIT  = kcf_detect
PNR_SCOPE = reduced
PNR_TOP   = kcf_halfband

# The large build holds two such interpolator lanes, about 73,000 cells
PNR_BUILD = small

# The latency that kcf_detect gives its interpolator in the small build
export VERILOG_TOP_PARAMS = LATENCY 21
