rtl/kcf_dpd_pkg.sv
rtl/kcf_dpd_frac_coef_pkg.sv
rtl/kcf_ram_1p.sv
rtl/kcf_ram_1r1w.sv
rtl/kcf_rst_sync.sv
rtl/kcf_axis_slice.sv
rtl/kcf_dpd_isqrt.sv
rtl/kcf_dpd_env.sv
rtl/kcf_dpd_lut_branch.sv
rtl/kcf_dpd_lut.sv
rtl/kcf_dpd_act_branch.sv
rtl/kcf_dpd_act.sv
rtl/kcf_dpd_frac.sv
rtl/kcf_dpd_obs_gain.sv
rtl/kcf_dpd_capture.sv
rtl/kcf_dpd_obs.sv
rtl/kcf_dpd_div.sv
rtl/kcf_dpd_corr.sv
rtl/kcf_dpd_align_post.sv
rtl/kcf_dpd_align.sv
rtl/kcf_dpd_stats.sv
rtl/kcf_dpd_regs.sv
rtl/kcf_dpd_top.sv
