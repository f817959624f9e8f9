# =============================================================================
# kcf_detect.mk
# Layout run of the peak detector, small build
# =============================================================================

# The large build is about 123,000 cells, too many for one run
PNR_BUILD = small
