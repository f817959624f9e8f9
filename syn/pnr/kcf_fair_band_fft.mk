# =============================================================================
# kcf_fair_band_fft.mk
# Layout run of one band FFT lane behind its first stage
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = submodule
PNR_TOP   = kcf_band_fft

# The tag width that kcf_fair_band gives its FFTs
export VERILOG_TOP_PARAMS = TAG_W 4

# The whole lane is over the cell limit of one run, so its first stage has a
# run of its own and is cut out here
export PNR_SHELL_CELLS        = g_stage?0?.u_stage
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl
