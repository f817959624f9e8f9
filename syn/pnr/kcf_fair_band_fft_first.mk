# =============================================================================
# kcf_fair_band_fft_first.mk
# Layout run of the first stage of one band FFT lane
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = submodule
PNR_TOP   = kcf_band_fft_stage

# The length and start index of the first stage in kcf_band_fft
export VERILOG_TOP_PARAMS = LENGTH 256 START 255

# The twiddles are read as two constant memories of 256 x 18 bits. They have
# no write port and are built from logic, as in the synthesis flow, so the
# memory check of the flow is raised above them.
export SYNTH_MEMORY_MAX_BITS = 4608
