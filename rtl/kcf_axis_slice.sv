// =============================================================================
// kcf_axis_slice.sv
// Two-entry stream register slice
// =============================================================================

module kcf_axis_slice #(
    parameter type data_t = logic [31:0]
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  data_t head_q;
  data_t skid_q;
  logic  valid_q;
  logic  full_q;
  logic  push;
  logic  pop;

  assign push = in_valid && !full_q;
  assign pop  = valid_q && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= '0;
      skid_q  <= '0;
      valid_q <= 1'b0;
      full_q  <= 1'b0;
    end else begin
      if (full_q) begin
        if (pop) begin
          head_q <= skid_q;
          full_q <= 1'b0;
        end
      end else if (valid_q) begin
        if (push && pop) begin
          head_q <= in_data;
        end else if (push) begin
          skid_q <= in_data;
          full_q <= 1'b1;
        end else if (pop) begin
          valid_q <= 1'b0;
        end
      end else if (push) begin
        head_q  <= in_data;
        valid_q <= 1'b1;
      end
    end
  end

  assign in_ready  = !full_q;
  assign out_valid = valid_q;
  assign out_data  = head_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic out_wait;
  logic in_wait;

  assign out_wait = out_valid && !out_ready;
  assign in_wait  = in_valid && !in_ready;

  a_full_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) full_q |-> valid_q);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n) out_wait |=> out_valid);

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n) out_wait |=> $stable(out_data));

  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n) in_wait |=> in_valid);

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n) in_wait |=> $stable(in_data));

  a_push_lands :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> out_valid);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full_q && !pop |=> full_q);
`endif

endmodule
