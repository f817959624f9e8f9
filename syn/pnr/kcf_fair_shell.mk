# =============================================================================
# kcf_fair_shell.mk
# Layout run of the fairness loop around its submodules
# =============================================================================

PNR_UNIT  = kcf_fair
PNR_SCOPE = shell
PNR_TOP   = kcf_fair

# The weight loop and the normalization have runs of their own
export PNR_SHELL_CELLS        = u_loop u_math
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl
