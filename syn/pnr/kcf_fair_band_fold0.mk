# =============================================================================
# kcf_fair_band_fold0.mk
# Layout run of the tapered fold of the first lane
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = submodule
PNR_TOP   = kcf_band_fold

# Lane 0 reads its own taper entries, so each lane has a run
export VERILOG_TOP_PARAMS = LANE 0

# The taper is read as two constant memories of 512 x 17 bits. They have no
# write port and are built from logic, as in the synthesis flow, so the memory
# check of the flow is raised above them.
export SYNTH_MEMORY_MAX_BITS = 8704
