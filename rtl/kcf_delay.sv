// =============================================================================
// kcf_delay.sv
// Fixed delay line on one-read one-write RAMs
// =============================================================================

module kcf_delay #(
    parameter int unsigned DELAY = 157,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned PACK  = 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  // ---------------------------------------------------------------------------
  // Geometry
  // ---------------------------------------------------------------------------

  // A word is written on the enable that brings its last beat and read
  // DELAY - 2 enables after its first beat arrived. WORDS is the smallest ring
  // that keeps every word until it has been read, and it never puts a read and
  // a write on the same address in one cycle.
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned WORD_W = PACK * WIDTH;
  localparam int unsigned WORDS = (DELAY - 1) / PACK;
  localparam int unsigned BANKS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned PTR_W = $clog2(BANKS * MACRO_DEPTH);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FILL_W = $clog2(DELAY);

  if (PACK != 1 && PACK != 2) begin : g_pack_check
    $error("kcf_delay: PACK must be 1 or 2");
  end
  if (WORD_W > MACRO_WIDTH) begin : g_width_check
    $error("kcf_delay: a packed word is wider than the register file");
  end
  if (DELAY < 2 * PACK + 2) begin : g_delay_check
    $error("kcf_delay: DELAY is too short for the RAM read");
  end

  // ---------------------------------------------------------------------------
  // Fill and phase tracking
  // ---------------------------------------------------------------------------

  // fill_q counts enables since reset and stops at DELAY - 1. Until it gets
  // there the output register loads zero, because the RAM holds no beat yet.
  logic [FILL_W-1:0] fill_q;
  logic              read_go;
  logic              out_go;
  logic              write_phase_q;
  logic              read_phase_q;
  logic              out_phase_q;
  logic              write_now;
  logic              read_now;

  assign read_go = fill_q >= FILL_W'(DELAY - 2);
  assign out_go  = fill_q == FILL_W'(DELAY - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q        <= '0;
      write_phase_q <= 1'b0;
      read_phase_q  <= 1'b0;
      out_phase_q   <= 1'b0;
    end else if (en) begin
      if (!out_go) begin
        fill_q <= fill_q + 1'b1;
      end
      if (PACK == 2) begin
        write_phase_q <= !write_phase_q;
        if (read_go) begin
          read_phase_q <= !read_phase_q;
        end
        if (out_go) begin
          out_phase_q <= !out_phase_q;
        end
      end
    end
  end

  assign write_now = en && (PACK == 1 || write_phase_q);
  assign read_now  = en && read_go && (PACK == 1 || !read_phase_q);

  // ---------------------------------------------------------------------------
  // Word assembly
  // ---------------------------------------------------------------------------

  logic [WORD_W-1:0] word;

  if (PACK == 2) begin : g_stage
    logic [WIDTH-1:0] stage_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q <= '0;
      end else if (en && !write_phase_q) begin
        stage_q <= in_data;
      end
    end

    assign word = {in_data, stage_q};
  end else begin : g_direct
    assign word = in_data;
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (write_now) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(WORDS - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (read_now) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(WORDS - 1)) ? '0 : read_ptr_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register file banks
  // ---------------------------------------------------------------------------

  logic [BANK_W-1:0]             write_bank;
  logic [BANK_W-1:0]             read_bank;
  logic [BANK_W-1:0]             read_bank_q;
  logic [ BANKS-1:0][WORD_W-1:0] bank_rdata;

  if (BANKS > 1) begin : g_bank_select
    assign write_bank = write_ptr_q[PTR_W-1:MACRO_ADDR_W];
    assign read_bank  = read_ptr_q[PTR_W-1:MACRO_ADDR_W];
  end else begin : g_one_bank
    assign write_bank = '0;
    assign read_bank  = '0;
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    kcf_ram_1r1w #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .we   (write_now && (write_bank == BANK_W'(bank))),
        .waddr(write_ptr_q[MACRO_ADDR_W-1:0]),
        .wdata(word),
        .re   (read_now && (read_bank == BANK_W'(bank))),
        .raddr(read_ptr_q[MACRO_ADDR_W-1:0]),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_bank_q <= '0;
    end else if (read_now) begin
      read_bank_q <= read_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  logic [WORD_W-1:0] read_word;
  logic [ WIDTH-1:0] read_beat;

  assign read_word = bank_rdata[read_bank_q];

  if (PACK == 2) begin : g_unpack
    assign read_beat = out_phase_q ? read_word[WORD_W-1:WIDTH] : read_word[WIDTH-1:0];
  end else begin : g_whole
    assign read_beat = read_word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_data <= '0;
    end else if (en) begin
      out_data <= out_go ? read_beat : '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Words written but not yet read, counted independently of the pointers
  logic [PTR_W:0] stored_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stored_q <= '0;
    end else begin
      stored_q <= stored_q + (PTR_W + 1)'(write_now) - (PTR_W + 1)'(read_now);
    end
  end

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q <= (PTR_W + 1)'(WORDS));

  a_no_underrun :
  assert property (@(posedge clk) disable iff (!rst_n) read_now |-> stored_q != '0);

  a_write_phase_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    read_now && PACK == 2 |-> write_phase_q == 1'((DELAY - 2) % 2));
`endif

endmodule
