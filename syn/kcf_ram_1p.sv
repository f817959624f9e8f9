// =============================================================================
// kcf_ram_1p.sv
// ASAP7 macro view of the one-port RAM wrapper
// =============================================================================

module kcf_ram_1p #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter type         data_t = logic [WIDTH-1:0]
) (
    input  logic                      clk,
    input  logic                      en,
    input  logic                      we,
    input  logic  [$clog2(DEPTH)-1:0] addr,
    input  data_t                     wdata,
    output data_t                     rdata
);

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------

  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 32;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned FULL_ADDR_W = MACRO_ADDR_W + ((ROWS > 1) ? $clog2(ROWS) : 0);
  localparam int unsigned WIDE_W = COLS * MACRO_WIDTH;

  if ($bits(data_t) != WIDTH) begin : g_width_check
    $error("kcf_ram_1p: data_t is not WIDTH bits wide");
  end

  logic [FULL_ADDR_W-1:0]             full_addr;
  logic [      ROW_W-1:0]             row;
  logic [     WIDE_W-1:0]             wdata_wide;
  logic [       ROWS-1:0][WIDE_W-1:0] rdata_row;

  assign full_addr  = FULL_ADDR_W'(addr);
  assign wdata_wide = WIDE_W'(wdata);

  if (ROWS > 1) begin : g_row_select
    assign row = full_addr[FULL_ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign row = '0;
  end

  // ---------------------------------------------------------------------------
  // Macros
  // ---------------------------------------------------------------------------

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (en && (row == ROW_W'(r))),
          .we_in  (we),
          .addr_in(full_addr[MACRO_ADDR_W-1:0]),
          .wd_in  (wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .rd_out (rdata_row[r][c*MACRO_WIDTH+:MACRO_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read data hold
  // ---------------------------------------------------------------------------

  // The macro data sheet does not say what rd_out does while ce_in is low, so
  // the last read word is kept here to honour the wrapper's hold rule. These
  // flops have no reset because the wrapper has none, and they settle on the
  // first clock edge because en and we come from reset state.
  logic             read_q;
  logic [ROW_W-1:0] row_q;
  logic [WIDTH-1:0] fresh;
  logic [WIDTH-1:0] held_q;

  always_ff @(posedge clk) begin
    read_q <= en && !we;
    if (en && !we) begin
      row_q <= row;
    end
    if (read_q) begin
      held_q <= fresh;
    end
  end

  assign fresh = rdata_row[row_q][WIDTH-1:0];
  assign rdata = data_t'(read_q ? fresh : held_q);

endmodule
