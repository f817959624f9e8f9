// =============================================================================
// kcf_dpd_gate_x_tb.sv
// Reset from X of the DPD netlist
// =============================================================================

`timescale 1ns / 1ps

module kcf_dpd_gate_x_tb;

  parameter integer LANES = 2;
  parameter integer RESET_CYCLES = 8;
  parameter integer IDLE_CYCLES = 200;

  localparam integer RELEASE_EDGES = 2;

  // ---------------------------------------------------------------------------
  // Netlist and idle stimulus
  // ---------------------------------------------------------------------------

  reg                 clk = 1'b0;
  reg                 rst_n = 1'b1;

  wire                s_axis_tready;
  wire                m_axis_tvalid;
  wire [32*LANES-1:0] m_axis_tdata;
  wire                m_axis_tuser;
  wire                s_orx_tready;
  wire                pready;
  wire [31:0]         prdata;
  wire                pslverr;
  wire                irq;

  kcf_dpd_top dut (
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
      .s_orx_tvalid (1'b0),
      .s_orx_tready (s_orx_tready),
      .s_orx_tdata  ({32 * LANES{1'b0}}),
      .trigger      (1'b0),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .paddr        (16'd0),
      .pwdata       (32'd0),
      .pstrb        (4'd0),
      .pprot        (3'd0),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  always #1.017 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  wire [5:0] controls = {s_axis_tready, m_axis_tvalid, s_orx_tready, pready, pslverr, irq};

  integer errors = 0;
  integer flop_errors = 0;
  integer flops = 0;
  integer edges_after_release = -1;
  integer cycle = 0;

  task automatic report(input string what);
    begin
      if (errors < 20) begin
        $display("cycle %0d: %0s, s_axis_tready %b m_axis_tvalid %b s_orx_tready %b pready %b pslverr %b irq %b prdata %h",
                 cycle, what, s_axis_tready, m_axis_tvalid, s_orx_tready, pready, pslverr, irq,
                 prdata);
      end
      errors = errors + 1;
    end
  endtask

  // One flop with a reset, by its inverted output and the value that its
  // reset or set pin gives it
  task automatic check_flop(input value, input expected, input string name);
    begin
      flops = flops + 1;
      if (value !== expected) begin
        if (flop_errors < 20) begin
          $display("cycle %0d: flop %0s is %b in reset, expected QN %b", cycle, name, value,
                   expected);
        end
        flop_errors = flop_errors + 1;
      end
    end
  endtask

  task automatic check_flop_known(input value, input string name);
    begin
      check_flop(value, value === 1'b0 ? 1'b0 : 1'b1, name);
    end
  endtask

  // The list is taken from the netlist by the make target, one check_flop
  // call for each flop whose reset or set pin is not tied off
  task automatic check_flops;
    begin
      flops = 0;
`include "kcf_dpd_gate_flops.vh"
    end
  endtask

  // Outputs are sampled on the falling edge, half a cycle after the flops
  // change, so each sample belongs to one clock cycle.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (rst_n === 1'b0) begin
      check_flops();
    end
    if (rst_n === 1'b0 || (edges_after_release >= 0 && edges_after_release < RELEASE_EDGES)) begin
      if ({s_axis_tready, m_axis_tvalid, s_orx_tready, pready, irq} !== 5'b00000) begin
        report("port open during reset");
      end else if (prdata !== 32'd0) begin
        report("read data not zero during reset");
      end
    end else if (edges_after_release >= RELEASE_EDGES) begin
      if (^controls === 1'bx) begin
        report("control output unknown");
      end else if (m_axis_tvalid !== 1'b0) begin
        report("output valid with no input");
      end else if (s_axis_tready !== 1'b1 || s_orx_tready !== 1'b1) begin
        report("stream not ready after reset");
      end else if (pready !== 1'b0 || irq !== 1'b0) begin
        report("APB ready or interrupt with no cause");
      end else if (prdata !== 32'd0) begin
        report("read data not zero outside a read");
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

    // The flops are checked once before the first clock edge, because a flop
    // whose reset is lost can still load a known value from its D input.
    #0.2 check_flops();
    repeat (RESET_CYCLES) @(posedge clk);

    #0.5 rst_n = 1'b1;
    edges_after_release = 0;
    repeat (IDLE_CYCLES + RELEASE_EDGES) @(posedge clk);
    @(negedge clk);

    if (flops == 0) begin
      $display("FAIL gate_x: no flop with a reset was checked");
    end else if (errors == 0 && flop_errors == 0) begin
      $display("PASS gate_x: %0d flops with a reset known in reset, outputs known for %0d cycles after it",
               flops, IDLE_CYCLES);
    end else begin
      $display("FAIL gate_x: %0d flop samples unknown in reset, %0d failing output cycles",
               flop_errors, errors);
    end
    $finish;
  end

endmodule
