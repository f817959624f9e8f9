# =============================================================================
# kcf_dpd_act_shell.mk
# Layout run of the DPD data line, adder tree and output stage
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_act
PNR_SCOPE = shell
PNR_TOP   = kcf_dpd_act

# The branches have a run of their own and are cut out here
export PNR_SHELL_CELLS        = g_branch*.u_branch
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Every branch reads the same taps, so the taps leave the run once, and the
# settings and table values that only pass through to the branches are
# dropped
export PNR_SHELL_DROP = o:g_branch*.u_branch_taps o:g_branch?0?.u_branch_taps %d \
                        o:g_branch*.u_branch_enable o:g_branch*.u_branch_data_delay \
                        o:g_branch*.u_branch_gain
