# =============================================================================
# kcf_dpd_obs_frac.mk
# Layout run of the DPD fractional delay filter, small build
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_obs
PNR_SCOPE = reduced
PNR_TOP   = kcf_dpd_frac

# The large build filters two lanes, about 58,000 cells
PNR_BUILD = small

# The coefficients are read as a constant memory of 64 x 144 bits. It has no
# write port and is built from logic, as in the synthesis flow, so the memory
# check of the flow is raised above it.
export SYNTH_MEMORY_MAX_BITS = 9216
