# =============================================================================
# kcf_excess_front.mk
# Layout run of the correction unit logic ahead of its cut
# =============================================================================

PNR_UNIT  = kcf_excess
PNR_SCOPE = shell
PNR_TOP   = kcf_excess

# The submodules have runs of their own and are cut out here
export PNR_SHELL_CELLS        = u_rsqrt u_recip u_x_mul u_x2_mul u_q_mul u_thr_mul
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# The rest is over the cell limit of one run, so it is cut at the registers
# of the zero test and the leading zero count into two runs
export PNR_SHELL_CUTS = u_zero_q a_zeros_q

# Only the logic that feeds the submodules and the cut is kept
export PNR_SHELL_DROP = o:start
