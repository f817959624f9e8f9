# =============================================================================
# kcf_fair_tap.mk
# Layout run of the injected-energy tap and its delay line
# =============================================================================

PNR_UNIT  = kcf_top
PNR_SCOPE = submodule
