# =============================================================================
# kcf_cpg_sum.mk
# Layout run of one lane sum of the generators
# =============================================================================

PNR_UNIT  = kcf_cpg
PNR_SCOPE = submodule
