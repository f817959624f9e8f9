// =============================================================================
// kcf_cpg_gen_props_fv.sv
// Pulse ownership and bank properties of one generator
// =============================================================================

module kcf_cpg_gen_props_fv #(
    parameter kcf_pkg::kcf_cfg_t CFG = kcf_pkg::KCF_CFG
) (
    input logic            clk,
    input logic            rst_n,
    input logic            en,
    input logic            start_hit,
    input logic            start_bank,
    input logic            busy,
    input logic [1:0][1:0] read_hit,
    input logic [1:0][1:0] write_hit
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned BUSY_BEATS = gen_busy_beats(CFG);
  localparam int unsigned SINCE_W = $clog2(BUSY_BEATS);

  // ---------------------------------------------------------------------------
  // Pulse seen from the starts
  // ---------------------------------------------------------------------------

  // Enables since the last start, saturated where the pulse has ended. The
  // start enable reads beat 0, and the count is 0 in the step after it.
  logic [SINCE_W-1:0] run_since;
  logic               run_bank;
  logic               running;
  logic               read_bank;
  logic [        1:0] bank_read;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_since <= SINCE_W'(BUSY_BEATS - 1);
      run_bank  <= 1'b0;
    end else if (en) begin
      if (start_hit) begin
        run_since <= '0;
        run_bank  <= start_bank;
      end else if (run_since < SINCE_W'(BUSY_BEATS - 1)) begin
        run_since <= run_since + SINCE_W'(1);
      end
    end
  end

  always_comb begin
    running   = (run_since < SINCE_W'(BUSY_BEATS - 1));
    read_bank = start_hit ? start_bank : run_bank;
    for (int b = 0; b < 2; b++) begin
      bank_read[b] = |read_hit[b];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  // Exclusive ownership
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(en && start_hit) || !busy);

  // Busy for exactly the pulse, so the generator is free again in time
  a_busy_window :
  assert property (@(posedge clk) disable iff (!rst_n) busy == running);

  // Reads only during a pulse, and only from the bank given at its start
  a_read_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bank_read == '0 || start_hit || running);

  a_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n) !bank_read[!read_bank]);

  // A write never takes the port from a read
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < 2; p++) begin : g_parity
      a_write_read :
      assert property (@(posedge clk) disable iff (!rst_n) !(write_hit[b][p] && read_hit[b][p]));
    end
  end

endmodule
