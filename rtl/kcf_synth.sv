// =============================================================================
// kcf_synth.sv
// Composite pulse builds and the prototype memory
// =============================================================================

module kcf_synth #(
    parameter kcf_pkg::kcf_cfg_t CFG         = kcf_pkg::KCF_CFG,
    parameter type               proto_req_t = kcf_pkg::kcf_proto_req_t,
    parameter type               proto_rsp_t = kcf_pkg::kcf_proto_rsp_t,
    parameter type               pulse_wr_t  = kcf_pkg::kcf_pulse_wr_t
) (
    input logic clk,
    input logic rst_n,
    input logic commit_request,
    input logic update_request,
    input logic commit_open,
    input logic shadow_empty,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_active,
    input kcf_pkg::kcf_carrier_t [CFG.carriers-1:0] table_shadow,
    input logic weights_done,
    input logic [1:0][CFG.carriers-1:0][kcf_pkg::WEIGHT_W-1:0] bank_weight,
    output logic pass_start,
    output logic pass_bank,
    input logic window_start,
    input logic window_take,
    input logic active_bank,
    input logic bank_free,
    input proto_req_t proto_req,
    output proto_rsp_t proto_rsp,
    output logic [CFG.slots-1:0] slots_in_use,
    output pulse_wr_t pulse_wr,
    output logic building,
    output logic pulse_ready,
    output logic [kcf_pkg::COEF_W-1:0] center_i,
    output logic [kcf_pkg::COEF_W-1:0] center_q
);

  import kcf_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam int unsigned CARRIERS = CFG.carriers;
  localparam int unsigned CAR_W = $clog2(CARRIERS);
  localparam int unsigned SLOT_BITS = $clog2(CFG.slots);
  localparam int unsigned WORD_BITS = $clog2(PROTO_WORDS);
  localparam int unsigned PROTO_AW = SLOT_BITS + WORD_BITS;
  localparam int unsigned COUNT_W = CAR_W + 1;
  localparam int unsigned CLOSE_WORD = PROTO_WORDS - 1;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_WEIGHTS,
    BUILD_BANK,
    BUILD_RUN,
    BUILD_DRAIN,
    BUILD_READY
  } build_state_e;

  // ---------------------------------------------------------------------------
  // Build state
  // ---------------------------------------------------------------------------

  build_state_e state_q;
  build_state_e state_d;
  logic         abandon;
  logic         pass_done;
  logic         dp_busy;
  logic         flush;

  assign abandon    = window_start && (state_q inside {BUILD_BANK, BUILD_RUN, BUILD_DRAIN});
  assign flush      = commit_request || update_request || abandon;
  assign pass_start = !flush && (state_q == BUILD_BANK) && bank_free;

  always_comb begin
    state_d = state_q;
    if (commit_request) begin
      state_d = shadow_empty ? BUILD_IDLE : BUILD_WEIGHTS;
    end else if (update_request) begin
      state_d = BUILD_WEIGHTS;
    end else if (window_take) begin
      state_d = BUILD_IDLE;
    end else if (abandon) begin
      state_d = BUILD_BANK;
    end else begin
      unique case (state_q)
        BUILD_WEIGHTS: if (weights_done) state_d = BUILD_BANK;
        BUILD_BANK:    if (bank_free) state_d = BUILD_RUN;
        BUILD_RUN:     if (pass_done) state_d = BUILD_DRAIN;
        BUILD_DRAIN:   if (!dp_busy) state_d = BUILD_READY;
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= BUILD_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign building    = state_q inside {BUILD_WEIGHTS, BUILD_BANK, BUILD_RUN, BUILD_DRAIN};
  assign pulse_ready = (state_q == BUILD_READY);
  assign pass_bank   = ~active_bank;

  // ---------------------------------------------------------------------------
  // Table snapshot in carrier order
  // ---------------------------------------------------------------------------

  kcf_carrier_t [CARRIERS-1:0]                source;
  logic         [CARRIERS-1:0][    CAR_W-1:0] order;
  logic         [ COUNT_W-1:0]                count;

  logic         [CARRIERS-1:0][    CAR_W-1:0] order_q;
  logic         [CARRIERS-1:0][SLOT_BITS-1:0] slot_q;
  logic         [CARRIERS-1:0][ OFFSET_W-1:0] offset_q;
  logic         [CARRIERS-1:0]                used_q;
  logic         [   CAR_W-1:0]                last_q;
  logic                                       bank_q;

  always_comb begin
    source = commit_open ? table_shadow : table_active;
    order  = '0;
    count  = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      if (source[k].enable) begin
        order[count[CAR_W-1:0]] = CAR_W'(k);
        count = count + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q  <= '0;
      slot_q   <= '0;
      offset_q <= '0;
      used_q   <= '0;
      last_q   <= '0;
      bank_q   <= 1'b0;
    end else if (pass_start) begin
      order_q <= order;
      for (int j = 0; j < CARRIERS; j++) begin
        slot_q[j]   <= source[order[j]].slot[SLOT_BITS-1:0];
        offset_q[j] <= source[order[j]].offset;
        used_q[j]   <= (COUNT_W'(j) < count);
      end
      last_q <= CAR_W'(count - COUNT_W'(1));
      bank_q <= pass_bank;
    end
  end

  logic [CARRIERS-1:0][WEIGHT_W-1:0] weight;

  always_comb begin
    for (int j = 0; j < CARRIERS; j++) begin
      weight[j] = bank_weight[bank_q][order_q[j]];
    end
  end

  // ---------------------------------------------------------------------------
  // Pass sequencer
  // ---------------------------------------------------------------------------

  logic                 seq_valid;
  logic [    CAR_W-1:0] seq_carrier_q;
  logic [WORD_BITS-1:0] seq_word_q;
  logic [          1:0] seq_step_q;
  logic                 seq_closing;
  logic                 group_end;
  logic                 fetch_d;
  logic                 fetch_q;

  assign seq_valid   = (state_q == BUILD_RUN);
  assign seq_closing = (seq_word_q == WORD_BITS'(CLOSE_WORD));
  assign group_end   = seq_closing ? seq_step_q[0] : (seq_step_q == 2'd3);
  assign pass_done   = seq_valid && seq_closing && group_end && (seq_carrier_q == last_q);
  assign fetch_d     = (state_d == BUILD_RUN) && (!seq_valid || group_end);

  // A fetch is step 0 of a group, so it follows a group end or the entry into
  // BUILD_RUN. It is registered so that the port enable is a flop output.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_q <= 1'b0;
    end else begin
      fetch_q <= fetch_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_carrier_q <= '0;
      seq_word_q    <= '0;
      seq_step_q    <= '0;
    end else if (!seq_valid) begin
      seq_carrier_q <= '0;
      seq_word_q    <= '0;
      seq_step_q    <= '0;
    end else if (!group_end) begin
      seq_step_q <= seq_step_q + 2'd1;
    end else begin
      seq_step_q <= '0;
      if (seq_carrier_q == last_q) begin
        seq_carrier_q <= '0;
        seq_word_q    <= seq_word_q + 1'b1;
      end else begin
        seq_carrier_q <= seq_carrier_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Prototype memory
  // ---------------------------------------------------------------------------

  // A register access takes the port in any cycle without a fetch. Fetches are
  // at least two cycles apart, so an access waits at most one cycle.
  logic                port_en;
  logic                port_we;
  logic [PROTO_AW-1:0] port_addr;
  logic [        31:0] port_rdata;
  logic                select_fetch_q;

  // The select and the request fields come from flops without reset, and the
  // enable is an OR of two reset flops. A reset can then only drop the enable,
  // and a write lands on its own word or not at all.
  always_ff @(posedge clk) begin
    select_fetch_q <= fetch_d;
  end

  assign port_en = fetch_q || proto_req.valid;
  assign port_we = !select_fetch_q && proto_req.write;
  assign port_addr = select_fetch_q ? {slot_q[seq_carrier_q], seq_word_q}
                                    : {proto_req.slot[SLOT_BITS-1:0], proto_req.word};

  assign proto_rsp.ready = proto_req.valid && !fetch_q;
  assign proto_rsp.rdata = port_rdata;

  kcf_ram_1p #(
      .DEPTH(CFG.slots * PROTO_WORDS),
      .WIDTH(32)
  ) u_proto_ram (
      .clk  (clk),
      .en   (port_en),
      .we   (port_we),
      .addr (port_addr),
      .wdata(proto_req.wdata),
      .rdata(port_rdata)
  );

  // ---------------------------------------------------------------------------
  // Slots in use
  // ---------------------------------------------------------------------------

  logic [CFG.slots-1:0] slots_d;

  always_comb begin
    slots_d = '0;
    for (int k = 0; k < CARRIERS; k++) begin
      if (table_active[k].enable) begin
        slots_d[table_active[k].slot[SLOT_BITS-1:0]] = 1'b1;
      end
      if (table_shadow[k].enable) begin
        slots_d[table_shadow[k].slot[SLOT_BITS-1:0]] = 1'b1;
      end
      if (seq_valid && used_q[k]) begin
        slots_d[slot_q[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_in_use <= '0;
    end else begin
      slots_in_use <= slots_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath and pulse center
  // ---------------------------------------------------------------------------

  logic [COEF_W-1:0] dp_center_i;
  logic [COEF_W-1:0] dp_center_q;

  kcf_synth_dp #(
      .CFG       (CFG),
      .pulse_wr_t(pulse_wr_t)
  ) u_dp (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .pass_init  (pass_start),
      .pass_bank  (bank_q),
      .seq_valid  (seq_valid && !flush),
      .seq_carrier(seq_carrier_q),
      .seq_word   (seq_word_q),
      .seq_step   (seq_step_q),
      .seq_first  (seq_carrier_q == '0),
      .seq_last   (seq_carrier_q == last_q),
      .offset     (offset_q),
      .weight     (weight),
      .proto_rdata(port_rdata),
      .pulse_wr   (pulse_wr),
      .center_i   (dp_center_i),
      .center_q   (dp_center_q),
      .busy       (dp_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      center_i <= '0;
      center_q <= '0;
    end else if (state_q == BUILD_DRAIN && state_d == BUILD_READY) begin
      center_i <= dp_center_i;
      center_q <= dp_center_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_pass_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> count != '0);

  a_pass_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n) seq_valid |-> $stable(source));

  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_q |=> !fetch_q);

  // Prototype port
  a_fetch_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    fetch_q == (seq_valid && seq_step_q == 2'd0));

  a_select_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) select_fetch_q == fetch_q);

  a_write_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
    port_en && port_we |-> proto_rsp.ready && proto_req.write);

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    proto_req.valid && !proto_rsp.ready |=> proto_req.valid && $stable(
      {proto_req.write, proto_req.slot, proto_req.word, proto_req.wdata}
  ));

  a_proto_served :
  assert property (@(posedge clk) disable iff (!rst_n) proto_req.valid && !proto_rsp.ready |=> proto_rsp.ready);

  a_write_target :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_wr.valid |-> pulse_wr.bank != active_bank);

  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) window_take |-> pulse_ready);
`endif

endmodule
