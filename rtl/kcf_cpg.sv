// =============================================================================
// kcf_cpg.sv
// Pulse generator bank and lane sums
// =============================================================================

module kcf_cpg #(
    parameter kcf_pkg::kcf_cfg_t CFG        = kcf_pkg::KCF_CFG,
    parameter type               start_t    = kcf_pkg::kcf_start_t,
    parameter type               pulse_wr_t = kcf_pkg::kcf_pulse_wr_t
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    input  logic                                                  en,
    input  start_t                                                start,
    input  pulse_wr_t                                             pulse_wr,
    output logic signed [     CFG.lanes-1:0][kcf_pkg::PSUM_W-1:0] psum_i,
    output logic signed [     CFG.lanes-1:0][kcf_pkg::PSUM_W-1:0] psum_q,
    output logic        [CFG.generators-1:0]                      gen_busy
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned LANES = CFG.lanes;
  localparam int unsigned GENS = CFG.generators;
  // Start to generator output register, then the lane adder tree
  localparam int unsigned GEN_LAT = 5;
  localparam int unsigned SUM_LAT = CPG_LAT - GEN_LAT;

  // ---------------------------------------------------------------------------
  // Generators
  // ---------------------------------------------------------------------------

  logic [LANES-1:0][GENS-1:0][GEN_SUM_W-1:0] term_i;
  logic [LANES-1:0][GENS-1:0][GEN_SUM_W-1:0] term_q;

  for (genvar gen = 0; gen < GENS; gen++) begin : g_gen
    logic signed [LANES-1:0][GEN_SUM_W-1:0] g_i;
    logic signed [LANES-1:0][GEN_SUM_W-1:0] g_q;
    logic                                   write_valid_q;
    /* verilator lint_off UNUSEDSIGNAL */  // the valid bit comes from its own flop
    pulse_wr_t                              write_fields_q;
    /* verilator lint_on UNUSEDSIGNAL */
    pulse_wr_t                              write;

    // Every generator registers its own copy of the write, so that one flop
    // drives only the four memories behind it. The copies hold equal values,
    // and the keep attribute stops synthesis from merging them back into one
    // flop that drives every pulse memory of the block.
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_valid_q <= 1'b0;
      end else begin
        write_valid_q <= pulse_wr.valid;
      end
    end

    // The fields count only with a valid write, so they take no reset and no
    // enable. An enable would load the valid net with every field flop.
    (* keep *)
    always_ff @(posedge clk) begin
      write_fields_q <= pulse_wr;
    end

    always_comb begin
      write       = write_fields_q;
      write.valid = write_valid_q;
    end

    kcf_cpg_gen #(
        .CFG       (CFG),
        .INDEX     (gen),
        .start_t   (start_t),
        .pulse_wr_t(pulse_wr_t)
    ) u_gen (
        .clk     (clk),
        .rst_n   (rst_n),
        .en      (en),
        .start   (start),
        .pulse_wr(write),
        .g_i     (g_i),
        .g_q     (g_q),
        .busy    (gen_busy[gen])
    );

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      assign term_i[lane][gen] = g_i[lane];
      assign term_q[lane][gen] = g_q[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Lane sums
  // ---------------------------------------------------------------------------

  for (genvar lane = 0; lane < LANES; lane++) begin : g_sum
    kcf_cpg_sum #(
        .CFG    (CFG),
        .TERMS  (GENS),
        .LATENCY(SUM_LAT)
    ) u_sum_i (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .term (term_i[lane]),
        .sum  (psum_i[lane])
    );

    kcf_cpg_sum #(
        .CFG    (CFG),
        .TERMS  (GENS),
        .LATENCY(SUM_LAT)
    ) u_sum_q (
        .clk  (clk),
        .rst_n(rst_n),
        .en   (en),
        .term (term_q[lane]),
        .sum  (psum_q[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // reset also disables the assertions

  if (GENS < 2 ** GEN_IDX_W) begin : g_index_assert
    a_start_index :
    assert property (@(posedge clk) disable iff (!rst_n)
      en && start.valid |-> start.gen < GEN_IDX_W'(GENS));
  end

  if (LANES == 1) begin : g_lane_assert
    a_start_lane :
    assert property (@(posedge clk) disable iff (!rst_n) en && start.valid |-> !start.pos[1]);
  end

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
