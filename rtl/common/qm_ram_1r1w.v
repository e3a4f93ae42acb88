// =============================================================================
// qm_ram_1r1w.v : one-read one-write RAM wrapper with write mask
// =============================================================================

module qm_ram_1r1w #(
    parameter integer DEPTH  = 64,
    parameter integer WIDTH  = 64,
    parameter integer MASK_W = 1,
    parameter integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask,
    rd_en,
    rd_addr,
    rd_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [MASK_W-1:0] wr_mask;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  // Registered read data, one cycle after rd_en. A read of the word written in
  // the same cycle returns the old contents, so callers that need the new value
  // forward it themselves.
  output wire [WIDTH-1:0] rd_data;

  localparam integer GRAN = WIDTH / MASK_W;

  // ---------------------------------------------------------------------------
  // Bit-granular write enable
  // ---------------------------------------------------------------------------
  wire [WIDTH-1:0] wr_bits;

  genvar g;
  generate
    for (g = 0; g < MASK_W; g = g + 1) begin : gen_mask
      assign wr_bits[g*GRAN+:GRAN] = {GRAN{wr_mask[g]}};
    end
  endgenerate

`ifdef QM_ASAP7_MACROS
  // ---------------------------------------------------------------------------
  // Macro tiling: 128x64 register files, 64x64 for shallow arrays
  // ---------------------------------------------------------------------------
  localparam integer TILE_D = (DEPTH <= 64) ? 64 : 128;
  localparam integer TILE_AW = (DEPTH <= 64) ? 6 : 7;
  localparam integer ROWS = (DEPTH + TILE_D - 1) / TILE_D;
  localparam integer COLS = (WIDTH + 63) / 64;
  localparam integer PAD_W = COLS * 64;

  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  wire [  PAD_W-1:0] wr_data_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_data};
  wire [  PAD_W-1:0] wr_bits_pad = {{(PAD_W - WIDTH) {1'b0}}, wr_bits};
  wire [  PAD_W-1:0] row_data                                          [0:ROWS-1];
  wire [TILE_AW-1:0] rd_tile_addr;
  wire [TILE_AW-1:0] wr_tile_addr;
  wire [  ROW_W-1:0] rd_row;
  wire [  ROW_W-1:0] wr_row;
  reg  [  ROW_W-1:0] rd_row_q;

  // Address split: word within a macro, macro row above it. A shallow array
  // is zero-extended into the macro, so no part-select reaches past ADDR_W.
  generate
    if (ADDR_W > TILE_AW) begin : gen_rows
      assign rd_tile_addr = rd_addr[TILE_AW-1:0];
      assign wr_tile_addr = wr_addr[TILE_AW-1:0];
      assign rd_row       = rd_addr[ADDR_W-1:TILE_AW];
      assign wr_row       = wr_addr[ADDR_W-1:TILE_AW];
    end else if (ADDR_W == TILE_AW) begin : gen_full
      assign rd_tile_addr = rd_addr;
      assign wr_tile_addr = wr_addr;
      assign rd_row       = {ROW_W{1'b0}};
      assign wr_row       = {ROW_W{1'b0}};
    end else begin : gen_shallow
      assign rd_tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, rd_addr};
      assign wr_tile_addr = {{(TILE_AW - ADDR_W) {1'b0}}, wr_addr};
      assign rd_row       = {ROW_W{1'b0}};
      assign wr_row       = {ROW_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) rd_row_q <= rd_row;
  end

  genvar r;
  genvar c;
  generate
    for (r = 0; r < ROWS; r = r + 1) begin : gen_row
      localparam [ROW_W-1:0] ROW = r;
      wire row_wr = wr_en && (wr_row == ROW);
      wire row_rd = rd_en && (rd_row == ROW);
      for (c = 0; c < COLS; c = c + 1) begin : gen_col
        if (TILE_D == 64) begin : gen_64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd),
              .wen_in   (row_wr),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[c*64+:64]),
              .wmask_in (wr_bits_pad[c*64+:64]),
              .rdata_out(row_data[r][c*64+:64])
          );
        end else begin : gen_128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (row_rd),
              .wen_in   (row_wr),
              .raddr_in (rd_tile_addr),
              .waddr_in (wr_tile_addr),
              .wdata_in (wr_data_pad[c*64+:64]),
              .wmask_in (wr_bits_pad[c*64+:64]),
              .rdata_out(row_data[r][c*64+:64])
          );
        end
      end
    end
  endgenerate

  assign rd_data = row_data[rd_row_q][WIDTH-1:0];

`else
  // ---------------------------------------------------------------------------
  // Behavioural array
  // ---------------------------------------------------------------------------
  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [WIDTH-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) mem[wr_addr] <= (mem[wr_addr] & ~wr_bits) | (wr_data & wr_bits);
  end

  always @(posedge clk) begin
    if (rd_en) rd_data_q <= mem[rd_addr];
  end

  assign rd_data = rd_data_q;
`endif

endmodule
