// =============================================================================
// qm_ram_sp.v : single-port RAM wrapper
// =============================================================================

module qm_ram_sp #(
    parameter integer DEPTH  = 256,
    parameter integer WIDTH  = 64,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    en,
    wr,
    addr,
    wr_data,
    rd_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire wr;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

`ifdef QM_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // Macro tiling: 256x64 single-port RAMs
  // ---------------------------------------------------------------------------
  localparam integer TILE_D = 256;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer COLS = (WIDTH + 63) / 64;
  localparam integer PAD_W = COLS * 64;

  wire [ PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [ PAD_W-1:0] row_data                                          [0:ROWS-1];
  reg  [ADDR_W-1:0] addr_q;

  always @(posedge clk) begin
    if (en && !wr) addr_q <= addr;
  end

  genvar r, c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : gen_row
      wire row_en = en && ((addr / TILE_D) == r);
      for (c = 0; c < COLS; c = c + 1) begin : gen_col
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (wr),
            .addr_in(addr[7:0]),
            .wd_in  (wr_data_pad[c*64+:64]),
            .rd_out (row_data[r][c*64+:64])
        );
      end
    end
  endgenerate

  assign rd_data = row_data[addr_q/TILE_D][WIDTH-1:0];

`else
  // ---------------------------------------------------------------------------
  // Behavioural array
  // ---------------------------------------------------------------------------
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (en && wr) mem[addr] <= wr_data;
    if (en && !wr) rd_data_q <= mem[addr];
  end

  assign rd_data = rd_data_q;
`endif

endmodule
