// =============================================================================
// qm_blend_slot.v : one color slot of sixteen sample banks
// =============================================================================

module qm_blend_slot (
    clk,
    wr_en,
    wr_addr,
    wr_bank,
    wr_half,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  // Shared header, most of it unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../blend/qm_blend_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire wr_en;
  input wire [BL_WADDR_W-1:0] wr_addr;
  input wire [BL_BANKS-1:0] wr_bank;
  input wire [1:0] wr_half;
  input wire [BL_QUAD_W-1:0] wr_data;
  input wire rd_en;
  input wire [BL_WADDR_W-1:0] rd_addr;
  output wire [BL_QUAD_W-1:0] rd_data;

  genvar b;
  generate
    for (b = 0; b < BL_BANKS; b = b + 1) begin : gen_bank
      qm_ram_1r1w #(
          .DEPTH (BL_WORDS),
          .WIDTH (QM_COLOR_W),
          .MASK_W(2)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en && wr_bank[b]),
          .wr_addr(wr_addr),
          .wr_data(wr_data[QM_COLOR_W*b+:QM_COLOR_W]),
          .wr_mask(wr_half),
          .rd_en  (rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data[QM_COLOR_W*b+:QM_COLOR_W])
      );
    end
  endgenerate

endmodule
