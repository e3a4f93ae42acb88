// =============================================================================
// qm_blend_slot.v : one color slot of sixteen sample banks
// =============================================================================

module qm_blend_slot (
    clk,
    rst_n,
    cmd_valid,
    cmd_addr,
    cmd_bank,
    cmd_half,
    wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../blend/qm_blend_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire cmd_valid;
  input wire [BL_WADDR_W-1:0] cmd_addr;
  input wire [BL_BANKS-1:0] cmd_bank;
  input wire [QM_SLOT_HALF_W-1:0] cmd_half;
  input wire [BL_QUAD_W-1:0] wr_data;
  input wire rd_en;
  input wire [BL_RADDR_W-1:0] rd_addr;
  output wire [BL_QUAD_W-1:0] rd_data;

  // ---------------------------------------------------------------------------
  // Write command register
  // ---------------------------------------------------------------------------
  // The command arrives one cycle ahead of its data. Each bank keeps its own
  // enable and half mask because one mask bit drives 64 macro mask pins of
  // the bank. The mask is gated with the bank bit so that synthesis sees a
  // different function per bank and does not merge the copies again.
  reg [  BL_BANKS-1:0] wr_en_q;
  reg [2*BL_BANKS-1:0] wr_half_q;
  reg [BL_WADDR_W-1:0] wr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wr_en_q <= {BL_BANKS{1'b0}};
    else wr_en_q <= cmd_bank & {BL_BANKS{cmd_valid}};
  end

  always @(posedge clk) wr_addr_q <= cmd_addr;

  genvar b;
  generate
    for (b = 0; b < BL_BANKS; b = b + 1) begin : gen_half
      always @(posedge clk) wr_half_q[2*b+:2] <= cmd_half & {2{cmd_bank[b]}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // The low eight banks read at rd_addr[7:0] and the high eight at
  // rd_addr[15:8].
  generate
    for (b = 0; b < BL_BANKS; b = b + 1) begin : gen_bank
      qm_ram_1r1w #(
          .DEPTH (BL_WORDS),
          .WIDTH (QM_COLOR_W),
          .MASK_W(2)
      ) u_bank (
          .clk    (clk),
          .wr_en  (wr_en_q[b]),
          .wr_addr(wr_addr_q),
          .wr_data(wr_data[QM_COLOR_W*b+:QM_COLOR_W]),
          .wr_mask(wr_half_q[2*b+:2]),
          .rd_en  (rd_en),
          .rd_addr(rd_addr[BL_WADDR_W*(2*b/BL_BANKS)+:BL_WADDR_W]),
          .rd_data(rd_data[QM_COLOR_W*b+:QM_COLOR_W])
      );
    end
  endgenerate

endmodule
