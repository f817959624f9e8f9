# =============================================================================
# kcf_dpd_align_shell.mk
# Layout run of the DPD lag search around its submodules
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_align
PNR_SCOPE = shell
PNR_TOP   = kcf_dpd_align

# The correlator and the post-processing have runs of their own
export PNR_SHELL_CELLS        = u_corr u_post
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl
