// =============================================================================
// qm_zs_bank.v : one stamp bank, column RAMs with local controls
// =============================================================================

module qm_zs_bank #(
    parameter integer BANK = 0
) (
    clk,
    rst_n,
    early_rd_next,
    early_rd_bank_next,
    early_rd_addr_next,
    late_rd_next,
    late_rd_bank_next,
    late_rd_quad_next,
    late_rd_addr_next,
    early_wr_next,
    early_wr_bank_next,
    early_wr_addr_next,
    early_wr_mask_next,
    late_wr_next,
    late_wr_bank_next,
    late_wr_quad_next,
    late_wr_addr_next,
    early_wr_data,
    late_wr_data,
    rd_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire early_rd_next;
  input wire [ZS_BANK_W-1:0] early_rd_bank_next;
  input wire [ZS_BANK_AW-1:0] early_rd_addr_next;
  input wire late_rd_next;
  input wire [ZS_BANK_W-1:0] late_rd_bank_next;
  input wire [ZS_QUAD_SEL_W-1:0] late_rd_quad_next;
  input wire [ZS_BANK_AW-1:0] late_rd_addr_next;
  input wire early_wr_next;
  input wire [ZS_BANK_W-1:0] early_wr_bank_next;
  input wire [ZS_BANK_AW-1:0] early_wr_addr_next;
  input wire [ZS_QUADS-1:0] early_wr_mask_next;
  input wire late_wr_next;
  input wire [ZS_BANK_W-1:0] late_wr_bank_next;
  input wire [ZS_QUAD_SEL_W-1:0] late_wr_quad_next;
  input wire [ZS_BANK_AW-1:0] late_wr_addr_next;
  input wire [QM_ZS_STAMP_W-1:0] early_wr_data;
  input wire [ZS_QUAD_W-1:0] late_wr_data;
  output wire [QM_ZS_STAMP_W-1:0] rd_data;

  localparam integer COL_W = 64;
  localparam integer COLS = QM_ZS_STAMP_W / COL_W;
  localparam integer QUAD_COLS = ZS_QUAD_W / COL_W;

  wire early_rd_here = early_rd_next && (early_rd_bank_next == BANK[1:0]);
  wire late_rd_here = late_rd_next && (late_rd_bank_next == BANK[1:0]);
  wire early_wr_here = early_wr_next && (early_wr_bank_next == BANK[1:0]);
  wire late_wr_here = late_wr_next && (late_wr_bank_next == BANK[1:0]);

  // ---------------------------------------------------------------------------
  // Columns
  // ---------------------------------------------------------------------------
  // Every column registers its own address and enables, so no control net
  // reaches more than one macro. A late quad uses only its own columns, and
  // the early and late pipelines never meet in one bank in one cycle.
  genvar c;
  generate
    for (c = 0; c < COLS; c = c + 1) begin : gen_col
      localparam integer QUAD = c / QUAD_COLS;

      wire                  late_rd_col = late_rd_here && (late_rd_quad_next == QUAD[1:0]);
      wire                  late_wr_col = late_wr_here && (late_wr_quad_next == QUAD[1:0]);

      reg                   rd_en_q;
      reg  [ZS_BANK_AW-1:0] rd_addr_q;
      reg                   wr_en_q;
      reg                   wr_late_q;
      reg  [ZS_BANK_AW-1:0] wr_addr_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_q <= 1'b0;
          wr_en_q <= 1'b0;
        end else begin
          rd_en_q <= early_rd_here || late_rd_col;
          wr_en_q <= (early_wr_here && early_wr_mask_next[QUAD]) || late_wr_col;
        end
      end

      (* keep *)
      always @(posedge clk) begin
        rd_addr_q <= late_rd_col ? late_rd_addr_next : early_rd_addr_next;
        wr_late_q <= late_wr_col;
        wr_addr_q <= late_wr_col ? late_wr_addr_next : early_wr_addr_next;
      end

      wire [COL_W-1:0] wr_data_col = wr_late_q ? late_wr_data[(c%QUAD_COLS)*COL_W+:COL_W] :
                                                 early_wr_data[c*COL_W+:COL_W];

      qm_ram_1r1w #(
          .DEPTH (ZS_BANK_DEPTH),
          .WIDTH (COL_W),
          .MASK_W(1)
      ) u_ram (
          .clk    (clk),
          .wr_en  (wr_en_q),
          .wr_addr(wr_addr_q),
          .wr_data(wr_data_col),
          .wr_mask(1'b1),
          .rd_en  (rd_en_q),
          .rd_addr(rd_addr_q),
          .rd_data(rd_data[c*COL_W+:COL_W])
      );
    end
  endgenerate

endmodule
