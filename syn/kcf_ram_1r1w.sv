// =============================================================================
// kcf_ram_1r1w.sv
// ASAP7 macro view of the one-read one-write RAM wrapper
// =============================================================================

module kcf_ram_1r1w #(
    parameter int unsigned DEPTH  = 128,
    parameter int unsigned WIDTH  = 64,
    parameter type         data_t = logic [WIDTH-1:0]
) (
    input  logic                      clk,
    input  logic                      we,
    input  logic  [$clog2(DEPTH)-1:0] waddr,
    input  data_t                     wdata,
    input  logic                      re,
    input  logic  [$clog2(DEPTH)-1:0] raddr,
    output data_t                     rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ((ROWS > 1) ? $clog2(ROWS) : 0);
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  if ($bits(data_t) != WIDTH) begin : g_width_check
    $error("kcf_ram_1r1w: data_t is not WIDTH bits wide");
  end

  logic [FULL_ADDR_W-1:0]             full_waddr;
  logic [FULL_ADDR_W-1:0]             full_raddr;
  logic [      ROW_W-1:0]             write_row;
  logic [      ROW_W-1:0]             read_row;
  logic [     WIDE_W-1:0]             wdata_wide;
  logic [       ROWS-1:0][WIDE_W-1:0] rdata_row;

  assign full_waddr = FULL_ADDR_W'(waddr);
  assign full_raddr = FULL_ADDR_W'(raddr);
  assign wdata_wide = WIDE_W'(wdata);

  if (ROWS > 1) begin : g_row_select
    assign write_row = full_waddr[FULL_ADDR_W-1:MACRO_ADDR_W];
    assign read_row  = full_raddr[FULL_ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign write_row = '0;
    assign read_row  = '0;
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (we && (write_row == ROW_W'(r))),
          .waddr_in (full_waddr[MACRO_ADDR_W-1:0]),
          .wdata_in (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re && (read_row == ROW_W'(r))),
          .raddr_in (full_raddr[MACRO_ADDR_W-1:0]),
          .rdata_out(rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data hold
  // ---------------------------------------------------------------------------

  // The macro data sheet does not say what rdata_out does while ren_in is low,
  // so the last read word is kept here to honour the wrapper's hold rule.
  // These flops have no reset because the wrapper has none, and they settle on
  // the first clock edge because re comes from reset state.
  logic             read_q;
  logic [ROW_W-1:0] row_q;
  logic [WIDTH-1:0] fresh;
  logic [WIDTH-1:0] held_q;

  always_ff @(posedge clk) begin
    read_q <= re;
    if (re) begin
      row_q <= read_row;
    end
    if (read_q) begin
      held_q <= fresh;
    end
  end

  assign fresh = rdata_row[row_q][WIDTH-1:0];
  assign rdata = data_t'(read_q ? fresh : held_q);

endmodule
