# =============================================================================
# kcf_fair_band_shell.mk
# Layout run of the band sum control around its submodules
# =============================================================================

PNR_UNIT  = kcf_fair_band
PNR_SCOPE = shell
PNR_TOP   = kcf_fair_band

# The folds, FFTs, join and sums have runs of their own
export PNR_SHELL_CELLS        = g_fold*.u_fold g_fft*.u_fft g_join.u_join u_sum
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl
