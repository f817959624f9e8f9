# =============================================================================
# kcf_excess_rsqrt.mk
# Layout run of the correction reciprocal square root
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = submodule
PNR_TOP   = kcf_rsqrt
