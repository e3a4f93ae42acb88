// =============================================================================
// qm_bin_walk_sum.v : pipelined sum of up to nine 52-bit terms
// =============================================================================

module qm_bin_walk_sum (
    input  wire        clk,
    input  wire        en,
    input  wire [51:0] op0,
    input  wire [51:0] op1,
    input  wire [51:0] op2,
    input  wire [51:0] op3,
    input  wire [51:0] op4,
    input  wire [51:0] op5,
    input  wire [51:0] op6,
    input  wire [51:0] op7,
    input  wire [51:0] op8,
    output wire [51:0] sum
);

  localparam integer W = 52;
  localparam integer HALF = 26;

  // Returns {carry, sum} of three rows
  function [2*W-1:0] csa;
    input [W-1:0] x;
    input [W-1:0] y;
    input [W-1:0] z;
    begin
      csa = {
        (x[W-2:0] & y[W-2:0]) | (x[W-2:0] & z[W-2:0]) | (y[W-2:0] & z[W-2:0]), 1'b0, x ^ y ^ z
      };
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: carry-save tree
  // ---------------------------------------------------------------------------
  wire [2*W-1:0] l1_0 = csa(op0, op1, op2);
  wire [2*W-1:0] l1_1 = csa(op3, op4, op5);
  wire [2*W-1:0] l1_2 = csa(op6, op7, op8);
  wire [2*W-1:0] l2_0 = csa(l1_0[W-1:0], l1_0[2*W-1:W], l1_1[W-1:0]);
  wire [2*W-1:0] l2_1 = csa(l1_1[2*W-1:W], l1_2[W-1:0], l1_2[2*W-1:W]);
  wire [2*W-1:0] l3_0 = csa(l2_0[W-1:0], l2_0[2*W-1:W], l2_1[W-1:0]);
  wire [2*W-1:0] l4_0 = csa(l3_0[W-1:0], l3_0[2*W-1:W], l2_1[2*W-1:W]);

  reg  [  W-1:0] cs_sum_s1;
  reg  [  W-1:0] cs_carry_s1;

  always @(posedge clk) begin
    if (en) begin
      cs_sum_s1   <= l4_0[W-1:0];
      cs_carry_s1 <= l4_0[2*W-1:W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 2 and 3: carry-propagate add in two halves
  // ---------------------------------------------------------------------------
  reg  [HALF-1:0] lo_s2;
  reg             lo_carry_s2;
  reg  [HALF-1:0] sum_hi_s2;
  reg  [HALF-1:0] carry_hi_s2;
  reg  [   W-1:0] sum_s3;

  wire [  HALF:0] lo_add = {1'b0, cs_sum_s1[HALF-1:0]} + {1'b0, cs_carry_s1[HALF-1:0]};

  always @(posedge clk) begin
    if (en) begin
      lo_s2       <= lo_add[HALF-1:0];
      lo_carry_s2 <= lo_add[HALF];
      sum_hi_s2   <= cs_sum_s1[W-1:HALF];
      carry_hi_s2 <= cs_carry_s1[W-1:HALF];
      sum_s3      <= {sum_hi_s2 + carry_hi_s2 + {{(HALF - 1) {1'b0}}, lo_carry_s2}, lo_s2};
    end
  end

  assign sum = sum_s3;

endmodule
