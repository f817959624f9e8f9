# =============================================================================
# kcf_dpd_lut_shell.mk
# Layout run of the DPD table control around its branches
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_lut
PNR_SCOPE = shell
PNR_TOP   = kcf_dpd_lut

# The branches have a run of their own and are cut out here
export PNR_SHELL_CELLS        = g_branch*.u_branch
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl
