// =============================================================================
// fakeregfile_128x64.v
// Simulation model of the 128 x 64 register file macro
// =============================================================================

`timescale 1ns / 1ps

module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam integer WORDS = 128;
  localparam integer BITS = 64;

  // A word that was never written reads X, because its reg starts at X.
  reg     [BITS-1:0] memory     [0:WORDS-1];
  integer            word;
  integer            collisions;

  initial collisions = 0;

  // Write port
  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) begin
        for (word = 0; word < WORDS; word = word + 1) begin
          memory[word] <= {BITS{1'bx}};
        end
      end else if (wen_in === 1'b1) begin
        memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
      end else begin
        memory[waddr_in] <= {BITS{1'bx}};
      end
    end
  end

  // Read port
  always @(posedge rclk) begin
    rdata_out <= {BITS{1'bx}};
    if (ren_in === 1'b1) begin
      rdata_out <= memory[raddr_in];
    end

    // The data sheet does not order a read and a write of one word on one
    // edge, so such a read returns X. Only tied clocks are detected here.
    if (ren_in !== 1'b0 && wen_in !== 1'b0 && wclk === 1'b1 && raddr_in == waddr_in) begin
      rdata_out <= {BITS{1'bx}};
      if (collisions == 0) begin
        $display("%m: read and write of word %0d at %0t, read data is X", raddr_in, $time);
      end
      collisions <= collisions + 1;
    end
  end

endmodule
