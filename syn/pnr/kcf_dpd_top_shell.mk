# =============================================================================
# kcf_dpd_top_shell.mk
# Layout run of the DPD slices, reset, stage 0 and read port
# =============================================================================

PNR_BLOCK = dpd
PNR_UNIT  = kcf_dpd_top
PNR_SCOPE = shell
PNR_TOP   = kcf_dpd_top

# Every unit below the top has runs of its own and is cut out here
export PNR_SHELL_CELLS        = u_regs u_env u_lut u_act u_obs u_align
export SYNTH_CANONICALIZE_TCL = $(PNR_HOME)/syn/pnr/shell.tcl

# Only the ports of the slices, the reset, stage 0, the marker line, the fill
# counter and the capture read port are kept, and the nets that pass from one
# unit to another are dropped. The step, the released reset and the stage 0
# beat leave the run once, although several units read them. The list names
# the ports that stay, and its last terms select every other port of the top
# instead.
export PNR_SHELL_DROP = o:s_axis_tready o:m_axis_* o:s_orx_tready o:pready o:irq \
                        o:u_env_in_beat o:u_env_step o:u_env_rst_n \
                        o:u_obs_tap_user o:u_obs_tap_valid o:u_obs_orx_valid \
                        o:u_obs_rd_req o:u_align_rd_rsp o:u_regs_cap_rd_rsp \
                        o:u_regs_sat_valid \
                        i:clk i:rst_n i:s_axis_* i:m_axis_tready i:s_orx_tvalid \
                        i:u_act_out_beat i:u_align_rd_req i:u_regs_cap_rd_req \
                        i:u_align_status i:u_obs_rd_rsp i:u_regs_irq i:u_regs_pready \
                        %% %n o:* i:* %u %i
