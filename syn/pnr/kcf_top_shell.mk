# =============================================================================
# kcf_top_shell.mk
# Layout run of the top-level slices, reset and fill
# =============================================================================

PNR_UNIT  = kcf_top
PNR_SCOPE = shell
PNR_TOP   = kcf_top

# Every unit below the top has runs of its own and is cut out here
export PNR_SHELL_CELLS        = u_ctrl g_iter*.u_iteration u_regs u_fair_tap u_fair_band
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Only the ports of the slices, the reset and the fill counter are kept, and
# the nets that pass from one unit to another are dropped. The enable, the
# released reset and the input beat leave the run once, although several units
# read them. The list names the ports that stay, and its last terms select
# every other port of the top instead.
export PNR_SHELL_DROP = o:s_axis_tready o:s_pwr_tready o:pready o:m_axis_* \
                        o:u_ctrl_en o:u_ctrl_rst_n o:u_fair_tap_out_push \
                        o:g_iter?0?.u_iteration_in_iq o:g_iter?0?.u_iteration_in_marker \
                        i:clk i:rst_n i:s_axis_* i:m_axis_tready \
                        i:u_ctrl_pwr_ready i:u_regs_pready \
                        i:g_iter?2?.u_iteration_out_iq i:g_iter?2?.u_iteration_out_marker \
                        %% %n o:* i:* %u %i
