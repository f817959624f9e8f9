# =============================================================================
# kcf_dpd_obs_gain.mk
# Layout run of the DPD observation gain
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_obs
PNR_SCOPE = submodule
