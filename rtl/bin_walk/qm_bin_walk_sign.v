// =============================================================================
// qm_bin_walk_sign.v : pipelined sign test of a carry-save value plus offset
// =============================================================================

module qm_bin_walk_sign (
    clk,
    en,
    val_sum,
    val_carry,
    offset,
    neg
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [QM_BW_TERM_W-1:0] val_sum;
  input wire [QM_BW_TERM_W-1:0] val_carry;
  input wire [QM_BW_TERM_W-1:0] offset;
  output wire neg;

  localparam integer W = QM_BW_TERM_W;
  localparam integer HALF = 26;

  // ---------------------------------------------------------------------------
  // Stage 1: add the offset in carry-save form
  // ---------------------------------------------------------------------------
  reg [W-1:0] cs_sum_s1;
  reg [W-1:0] cs_carry_s1;

  always @(posedge clk) begin
    if (en) begin
      cs_sum_s1 <= val_sum ^ val_carry ^ offset;
      cs_carry_s1 <= {
        (val_sum[W-2:0] & val_carry[W-2:0]) | (val_sum[W-2:0] & offset[W-2:0]) |
            (val_carry[W-2:0] & offset[W-2:0]),
        1'b0
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: sign of the sum, low half first
  // ---------------------------------------------------------------------------
  reg             lo_carry_s2;
  reg  [HALF-1:0] sum_hi_s2;
  reg  [HALF-1:0] carry_hi_s2;
  reg             neg_s3;

  wire [HALF-1:0] hi_add = sum_hi_s2 + carry_hi_s2 + {{(HALF - 1) {1'b0}}, lo_carry_s2};

  always @(posedge clk) begin
    if (en) begin
      lo_carry_s2 <= cs_sum_s1[HALF-1:0] > ~cs_carry_s1[HALF-1:0];
      sum_hi_s2   <= cs_sum_s1[W-1:HALF];
      carry_hi_s2 <= cs_carry_s1[W-1:HALF];
      neg_s3      <= hi_add[HALF-1];
    end
  end

  assign neg = neg_s3;

endmodule
