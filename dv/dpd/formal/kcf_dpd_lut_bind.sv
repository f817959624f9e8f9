// =============================================================================
// kcf_dpd_lut_bind.sv
// Bank rule checkers bound into kcf_dpd_lut and its branches
// =============================================================================

bind kcf_dpd_lut kcf_dpd_lut_props_fv #(
    .CFG(CFG)
) u_lut_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .step         (step),
    .env_tag      (env_in.tag),
    .active_bank  (active_bank_q),
    .pending      (pending_q),
    .pend_count   (pend_count_q),
    .table_write  (table_write),
    .write_bank   (write_bank_q),
    .setting_write(setting_write),
    .settings     (settings_q),
    .tag_1        (tag_1_q),
    .tag_2        (tag_2_q),
    .tag_3        (tag_3_q),
    .out_tag      (lut_out.tag),
    .out_settings (lut_out.settings)
);

bind kcf_dpd_lut_branch kcf_dpd_lut_branch_props_fv #(
    .CFG(CFG)
) u_branch_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .step     (step),
    .read_bank(read_bank),
    .pos      (pos),
    .even     (even_q),
    .odd      (odd_q),
    .low_1    (low_1_q),
    .high_1   (high_1_q),
    .frac_1   (frac_1_q),
    .low_2    (low_2_q),
    .diff_2   (diff_2_q),
    .frac_2   (frac_2_q),
    .low_3    (low_3_q),
    .product_3(product_3_q),
    .gain     (gain)
);
