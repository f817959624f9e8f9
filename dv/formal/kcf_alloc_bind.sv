// =============================================================================
// kcf_alloc_bind.sv
// Allocation property checker bound into every kcf_alloc
// =============================================================================

bind kcf_alloc kcf_alloc_props_fv #(
    .CFG      (CFG),
    .ITERATION(ITERATION)
) u_alloc_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .en       (en),
    .peak     (peak),
    .peak_win (peak_win),
    .ctx      (ctx),
    .level_ctx(level_ctx),
    .req      (req),
    .evt      (evt),
    .bank_busy(bank_busy)
);
