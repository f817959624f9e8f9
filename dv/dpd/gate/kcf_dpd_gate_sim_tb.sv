// =============================================================================
// kcf_dpd_gate_sim_tb.sv
// DPD netlist ports driven from the C++ testbench
// =============================================================================

`timescale 1ns / 1ps

module kcf_dpd_gate_sim_tb;

  parameter integer LANES = 1;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------

  reg                 clk = 1'b0;
  reg                 rst_n = 1'b1;
  reg                 s_axis_tvalid = 1'b0;
  reg  [32*LANES-1:0] s_axis_tdata = '0;
  reg                 s_axis_tuser = 1'b0;
  reg                 m_axis_tready = 1'b0;
  reg                 s_orx_tvalid = 1'b0;
  reg  [32*LANES-1:0] s_orx_tdata = '0;
  reg                 trigger = 1'b0;
  reg                 psel = 1'b0;
  reg                 penable = 1'b0;
  reg                 pwrite = 1'b0;
  reg  [15:0]         paddr = '0;
  reg  [31:0]         pwdata = '0;
  reg  [3:0]          pstrb = '0;
  reg  [2:0]          pprot = '0;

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
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .s_orx_tvalid (s_orx_tvalid),
      .s_orx_tready (s_orx_tready),
      .s_orx_tdata  (s_orx_tdata),
      .trigger      (trigger),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  string  input_path;
  string  output_path;
  integer input_file;
  integer output_file;
  integer fields;

  // Each line from the testbench sets every input at once, clock included.
  // The cell models have no delay, so the outputs have settled one time unit
  // later and go back as one line.
  initial begin
    if (!$value$plusargs("link_in=%s", input_path) ||
        !$value$plusargs("link_out=%s", output_path)) begin
      $display("FAIL gate link: +link_in= and +link_out= are required");
      $finish;
    end
    input_file  = $fopen(input_path, "r");
    output_file = $fopen(output_path, "w");
    if (input_file == 0 || output_file == 0) begin
      $display("FAIL gate link: cannot open %0s or %0s", input_path, output_path);
      $finish;
    end

    // The format ends without a newline, because a trailing blank in scanf
    // waits for the next line and would stall both ends.
    forever begin
      fields = $fscanf(input_file, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", clk,
                       rst_n, s_axis_tvalid, s_axis_tdata, s_axis_tuser, m_axis_tready,
                       s_orx_tvalid, s_orx_tdata, trigger, psel, penable, pwrite, paddr,
                       pwdata, pstrb, pprot);
      if (fields != 16) begin
        $finish;
      end
      #1;
      $fdisplay(output_file, "%h %h %h %h %h %h %h %h %h", s_axis_tready, m_axis_tvalid,
                m_axis_tdata, m_axis_tuser, s_orx_tready, pready, prdata, pslverr, irq);
      $fflush(output_file);
    end
  end

endmodule
