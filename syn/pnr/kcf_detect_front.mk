# =============================================================================
# kcf_detect_front.mk
# Layout run of the peak detector tests ahead of its cut
# =============================================================================

PNR_UNIT  = kcf_detect
PNR_SCOPE = shell
PNR_TOP   = kcf_detect

# The submodules have runs of their own and are cut out here
export PNR_SHELL_CELLS        = u_halfband u_guard
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# The rest is over the cell limit of one run, so it is cut at the register of
# local maxima into two runs
export PNR_SHELL_CUTS = local_q

# Only the logic that feeds the submodules and the cut is kept
export PNR_SHELL_DROP = o:peak o:peak_win
