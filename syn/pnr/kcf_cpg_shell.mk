# =============================================================================
# kcf_cpg_shell.mk
# Layout run of the pulse write copies of the generator bank
# =============================================================================

PNR_UNIT  = kcf_cpg
PNR_SCOPE = shell
PNR_TOP   = kcf_cpg

# The generators and the lane sums have runs of their own and are cut out
# here
export PNR_SHELL_CELLS        = g_gen*.u_gen g_sum*.u_sum_i g_sum*.u_sum_q
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Only the pulse write and its registered copies, one per generator, are kept.
# The starts, the generator outputs and the lane sums pass straight through
# the unit. The list names the ports that stay, and its last terms select
# every other port of the top instead.
export PNR_SHELL_DROP = i:clk i:rst_n i:pulse_wr o:g_gen*.u_gen_pulse_wr \
                        %% %n o:* i:* %u %i
