+define+KCF_BUILD_SMALL
rtl/kcf_pkg.sv
rtl/kcf_halfband_coef_pkg.sv
rtl/kcf_excess_seed_pkg.sv
rtl/kcf_nco_pkg.sv
rtl/kcf_fair_loop_pkg.sv
rtl/kcf_band_twiddle_pkg.sv
rtl/kcf_band_taper_pkg.sv
rtl/kcf_band_fft_pkg.sv
rtl/kcf_ram_1p.sv
rtl/kcf_ram_1r1w.sv
rtl/kcf_rst_sync.sv
rtl/kcf_axis_slice.sv
rtl/kcf_delay.sv
rtl/kcf_halfband.sv
rtl/kcf_detect_guard.sv
rtl/kcf_detect.sv
rtl/kcf_alloc.sv
rtl/kcf_excess_mul.sv
rtl/kcf_rsqrt.sv
rtl/kcf_recip.sv
rtl/kcf_excess.sv
rtl/kcf_cpg_gen.sv
rtl/kcf_cpg_sum.sv
rtl/kcf_cpg.sv
rtl/kcf_cancel.sv
rtl/kcf_iteration.sv
rtl/kcf_window.sv
rtl/kcf_synth_dp.sv
rtl/kcf_synth.sv
rtl/kcf_fair_log.sv
rtl/kcf_fair_div.sv
rtl/kcf_fair_acc.sv
rtl/kcf_fair_operand.sv
rtl/kcf_fair_loop_dp.sv
rtl/kcf_fair_loop.sv
rtl/kcf_fair_math.sv
rtl/kcf_fair.sv
rtl/kcf_fair_tap.sv
rtl/kcf_band_rotate.sv
rtl/kcf_band_fft_delay.sv
rtl/kcf_band_fft_stage.sv
rtl/kcf_band_fft.sv
rtl/kcf_band_fold.sv
rtl/kcf_band_join.sv
rtl/kcf_band_sum.sv
rtl/kcf_fair_band.sv
rtl/kcf_ctrl.sv
rtl/kcf_stats.sv
rtl/kcf_regs.sv
rtl/kcf_top.sv
