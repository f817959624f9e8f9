# =============================================================================
# kcf_fair_band_join.mk
# Layout run of the join of the two lane spectra
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = submodule
PNR_TOP   = kcf_band_join

# The bin flag and block tag that kcf_fair_band passes through the join
export VERILOG_TOP_PARAMS = META_W 5

# The join twiddles are read as two constant memories of 256 x 18 bits. They
# have no write port and are built from logic, as in the synthesis flow, so
# the memory check of the flow is raised above them.
export SYNTH_MEMORY_MAX_BITS = 4608
