// =============================================================================
// fakeram_256x64.v : simulation model of the 256x64 single-port RAM macro
// =============================================================================

module fakeram_256x64 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [63:0] wd_in,
    output reg  [63:0] rd_out
);

  localparam integer DEPTH = 256;

  reg     [63:0] mem  [0:DEPTH-1];
  integer        word;

  // Write or read, output held on writes and while idle. An unknown enable
  // or address writes X over the whole array and the read data.
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= mem[addr_in];
    end else if (ce_in !== 1'b0) begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] <= 64'bx;
      rd_out <= 64'bx;
    end
  end

endmodule
