# =============================================================================
# kcf_dpd_align_corr_back.mk
# Layout run of the DPD correlator sums behind its products
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_align
PNR_SCOPE = submodule
PNR_TOP   = kcf_dpd_corr

# The sum width that kcf_dpd_align gives its correlator
export VERILOG_TOP_PARAMS = SUM_W 45

# The correlator alone is over the cell limit of one run, so it is cut at the
# product register into two runs. It has no submodule to cut out.
export PNR_SHELL_CELLS        =
export PNR_SHELL_CUTS         = mul_q
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Only the logic that feeds the sums is kept
export PNR_SHELL_DROP = o:* o:hold_* %d
