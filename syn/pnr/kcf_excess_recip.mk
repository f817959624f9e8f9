# =============================================================================
# kcf_excess_recip.mk
# Layout run of the correction reciprocal
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = submodule
PNR_TOP   = kcf_recip
