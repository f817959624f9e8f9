# =============================================================================
# kcf_dpd_lut_branch.mk
# Layout run of one DPD table branch
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_lut
PNR_SCOPE = submodule
