// =============================================================================
// fakeregfile_128x64.v : simulation model of the 128x64 register file macro
// =============================================================================

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire        wen_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    output reg  [63:0] rdata_out
);

  localparam integer DEPTH = 128;

  reg     [63:0] mem  [0:DEPTH-1];
  integer        word;

  // Write port, bit mask active high. An unknown enable or address writes X
  // over the whole array, because silicon would write some random word.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= 64'bx;
    end
  end

  // Read port, old data on a same-cycle write, output held while idle
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else if (ren_in !== 1'b0) begin
      rdata_out <= 64'bx;
    end
  end

endmodule
