# =============================================================================
# kcf_excess.mk
# Layout run of the correction unit, small build
# =============================================================================

# The large build is about 65,000 cells, too many for one run
PNR_BUILD = small
