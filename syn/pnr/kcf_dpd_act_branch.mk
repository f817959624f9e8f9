# =============================================================================
# kcf_dpd_act_branch.mk
# Layout run of one DPD branch product
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_act
PNR_SCOPE = submodule
