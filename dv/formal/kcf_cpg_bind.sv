// =============================================================================
// kcf_cpg_bind.sv
// Generator property checker bound into every kcf_cpg_gen
// =============================================================================

bind kcf_cpg_gen kcf_cpg_gen_props_fv #(
    .CFG(CFG)
) u_gen_props (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .start_hit(start_hit),
    .start_bank(start.bank),
    .busy(busy),
    .read_hit({
      g_bank[1].g_parity[1].read_hit,
      g_bank[1].g_parity[0].read_hit,
      g_bank[0].g_parity[1].read_hit,
      g_bank[0].g_parity[0].read_hit
    }),
    .write_hit({
      g_bank[1].g_parity[1].write_hit,
      g_bank[1].g_parity[0].write_hit,
      g_bank[0].g_parity[1].write_hit,
      g_bank[0].g_parity[0].write_hit
    })
);
