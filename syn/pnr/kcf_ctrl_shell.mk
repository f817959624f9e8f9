# =============================================================================
# kcf_ctrl_shell.mk
# Layout run of the bank hold register of the control unit
# =============================================================================

PNR_UNIT  = kcf_ctrl
PNR_SCOPE = shell
PNR_TOP   = kcf_ctrl

# The window sequencer, the pulse synthesis and the fairness loop have runs
# of their own and are cut out here
export PNR_SHELL_CELLS        = u_window u_synth u_fair
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Only the ports of the bank hold register and the free bank test are kept.
# Every other port of the unit passes straight between its submodules and the
# top. The list names the ports that stay, and its last terms select every
# other port of the top instead.
export PNR_SHELL_DROP = i:clk i:rst_n i:bank_busy i:u_synth_pass_bank o:u_synth_bank_free \
                        %% %n o:* i:* %u %i
