# =============================================================================
# kcf_fair_math.mk
# Layout run of the fairness weight normalization
# =============================================================================

PNR_UNIT  = kcf_fair
PNR_SCOPE = submodule
