// =============================================================================
// fakeram7_256x32.v
// Simulation model of the 256 x 32 one-port macro
// =============================================================================

`timescale 1ns / 1ps

module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output reg  [31:0] rd_out
);

  localparam integer WORDS = 256;
  localparam integer BITS = 32;

  // A word that was never written reads X, because its reg starts at X.
  reg     [BITS-1:0] memory [0:WORDS-1];
  integer            word;

  always @(posedge clk) begin
    // The data sheet gives no output for an idle or write cycle, so the
    // output is X after either. The macro views keep their own copy.
    rd_out <= {BITS{1'bx}};

    // Read
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= memory[addr_in];
    end

    // Write, or an unknown control that may write
    if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      if (^addr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          memory[word] <= {BITS{1'bx}};
        end
      end else if (ce_in === 1'b1 && we_in === 1'b1) begin
        memory[addr_in] <= wd_in;
      end else begin
        memory[addr_in] <= {BITS{1'bx}};
      end
    end
  end

endmodule
