# =============================================================================
# kcf_dpd_obs_shell.mk
# Layout run of the DPD capture unit around its submodules
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_obs
PNR_SCOPE = shell
PNR_TOP   = kcf_dpd_obs

# The filter and the gain have runs of their own
export PNR_SHELL_CELLS        = u_frac u_gain
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# The clock tree of the capture RAMs spans the die, so hold repair of the
# ports needs more buffers than the flow's default share of 20%
export PNR_HOLD_BUFFER_PERCENT = 60
