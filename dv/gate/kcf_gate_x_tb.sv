// =============================================================================
// kcf_gate_x_tb.sv
// Reset from X of the synthesized netlist
// =============================================================================

`timescale 1ns / 1ps

module kcf_gate_x_tb;

  parameter integer LANES = 2;
  parameter integer RESET_CYCLES = 8;
  parameter integer IDLE_CYCLES = 200;

  localparam integer RELEASE_EDGES = 2;

  // ---------------------------------------------------------------------------
  // Netlist and idle stimulus
  // ---------------------------------------------------------------------------

  reg                  clk = 1'b0;
  reg                  rst_n = 1'b1;

  wire                 s_axis_tready;
  wire                 m_axis_tvalid;
  wire [32*LANES-1:0]  m_axis_tdata;
  wire                 m_axis_tuser;
  wire                 s_pwr_tready;
  wire                 pready;
  wire [31:0]          prdata;
  wire                 pslverr;

  kcf_top dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(1'b0),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata ({32 * LANES{1'b0}}),
      .s_axis_tuser (1'b0),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(1'b1),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .s_pwr_tvalid (1'b0),
      .s_pwr_tready (s_pwr_tready),
      .s_pwr_tdata  (32'd0),
      .s_pwr_tid    (3'd0),
      .s_pwr_tlast  (1'b0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (12'd0),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr)
  );

  always #1.017 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  wire [4:0] controls = {s_axis_tready, m_axis_tvalid, s_pwr_tready, pready, pslverr};

  integer errors = 0;
  integer edges_after_release = -1;
  integer cycle = 0;

  task automatic report(input [8*48-1:0] what);
    begin
      if (errors < 20) begin
        $display("cycle %0d: %0s, s_axis_tready %b m_axis_tvalid %b s_pwr_tready %b pready %b pslverr %b",
                 cycle, what, s_axis_tready, m_axis_tvalid, s_pwr_tready, pready, pslverr);
      end
      errors = errors + 1;
    end
  endtask

  // Outputs are sampled on the falling edge, half a cycle after the flops
  // change, so each sample belongs to one clock cycle.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n === 1'b0 || (edges_after_release >= 0 && edges_after_release < RELEASE_EDGES)) begin
      if ({s_axis_tready, m_axis_tvalid, s_pwr_tready, pready} !== 4'b0000) begin
        report("port open during reset");
      end
    end else if (edges_after_release >= RELEASE_EDGES) begin
      if (^controls === 1'bx) begin
        report("control output unknown");
      end else if (m_axis_tvalid !== 1'b0) begin
        report("output valid with no input");
      end else if (s_axis_tready !== 1'b1 || s_pwr_tready !== 1'b1) begin
        report("stream not ready after reset");
      end
    end
  end

  always @(posedge clk) begin
    if (edges_after_release >= 0) begin
      edges_after_release = edges_after_release + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    // Every flop and macro word starts at X. Reset falls after time zero so
    // that the asynchronous reset is an event.
    #0.5 rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    #0.5 rst_n = 1'b1;
    edges_after_release = 0;
    repeat (IDLE_CYCLES + RELEASE_EDGES) @(posedge clk);
    @(negedge clk);

    if (errors == 0) begin
      $display("PASS gate_x: control outputs known for %0d cycles after reset", IDLE_CYCLES);
    end else begin
      $display("FAIL gate_x: %0d failing cycles", errors);
    end
    $finish;
  end

endmodule
