// =============================================================================
// kcf_band_fft_delay.sv
// Feedback delay line of one FFT stage
// =============================================================================

module kcf_band_fft_delay #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 108
) (
    input  logic             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the register file line has an address to reset
    input  logic             rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             en,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data
);

  // ---------------------------------------------------------------------------
  // Entry flop
  // ---------------------------------------------------------------------------

  // out_data on an enable is in_data of the enable DEPTH enables earlier.
  // Lines over 4096 bits go to a register file macro behind the entry flop,
  // shorter ones are flops.
  localparam int unsigned RAM_BITS = 4096;
  localparam bit IN_RAM = DEPTH * WIDTH > RAM_BITS;

  logic [WIDTH-1:0] entry_q;

  always_ff @(posedge clk) begin
    if (en) begin
      entry_q <= in_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Rest of the line
  // ---------------------------------------------------------------------------

  if (IN_RAM) begin : g_ram
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    if (DEPTH != (1 << ADDR_W) || DEPTH < 4) begin : g_depth_check
      $error("kcf_band_fft_delay: a RAM line needs a power of two of at least 4 words");
    end

    // A word is written on the enable after it entered entry_q and read on
    // the enable before it leaves. The read address thus runs two words ahead
    // of the write address and never meets it.
    logic [ADDR_W-1:0] write_addr_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_addr_q <= '0;
      end else if (en) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
    end

    kcf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .we   (en),
        .waddr(write_addr_q),
        .wdata(entry_q),
        .re   (en),
        .raddr(write_addr_q + ADDR_W'(2)),
        .rdata(out_data)
    );
  end else if (DEPTH > 1) begin : g_flops
    logic [DEPTH-2:0][WIDTH-1:0] tail_q;

    always_ff @(posedge clk) begin
      if (en) begin
        tail_q[0] <= entry_q;
        for (int i = 1; i < DEPTH - 1; i++) begin
          tail_q[i] <= tail_q[i-1];
        end
      end
    end

    assign out_data = tail_q[DEPTH-2];
  end else begin : g_entry
    assign out_data = entry_q;
  end

endmodule
