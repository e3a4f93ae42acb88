// =============================================================================
// qm_setup_mac.v : pipelined sum of two signed 25-bit products
// =============================================================================

module qm_setup_mac (
    input  wire               clk,
    input  wire               en,
    input  wire signed [24:0] a1,
    input  wire signed [24:0] b1,
    input  wire signed [24:0] a2,
    input  wire signed [24:0] b2,
    input  wire               dec,
    output wire signed [51:0] sum
);

  localparam integer W = 52;
  localparam integer HALF = 26;

  // ---------------------------------------------------------------------------
  // Carry-save helpers
  // ---------------------------------------------------------------------------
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
  // Stage 1: partial products
  // ---------------------------------------------------------------------------
  reg         [31:0] p1_ll_s1;
  reg signed  [25:0] p1_lh_s1;
  reg signed  [25:0] p1_hl_s1;
  reg signed  [17:0] p1_hh_s1;
  reg         [31:0] p2_ll_s1;
  reg signed  [25:0] p2_lh_s1;
  reg signed  [25:0] p2_hl_s1;
  reg signed  [17:0] p2_hh_s1;
  reg                dec_s1;

  wire signed [16:0] a1_lo = $signed({1'b0, a1[15:0]});
  wire signed [16:0] b1_lo = $signed({1'b0, b1[15:0]});
  wire signed [16:0] a2_lo = $signed({1'b0, a2[15:0]});
  wire signed [16:0] b2_lo = $signed({1'b0, b2[15:0]});
  wire signed [ 8:0] a1_hi = a1[24:16];
  wire signed [ 8:0] b1_hi = b1[24:16];
  wire signed [ 8:0] a2_hi = a2[24:16];
  wire signed [ 8:0] b2_hi = b2[24:16];

  always @(posedge clk) begin
    if (en) begin
      p1_ll_s1 <= a1[15:0] * b1[15:0];
      p1_lh_s1 <= a1_lo * b1_hi;
      p1_hl_s1 <= a1_hi * b1_lo;
      p1_hh_s1 <= a1_hi * b1_hi;
      p2_ll_s1 <= a2[15:0] * b2[15:0];
      p2_lh_s1 <= a2_lo * b2_hi;
      p2_hl_s1 <= a2_hi * b2_lo;
      p2_hh_s1 <= a2_hi * b2_hi;
      dec_s1   <= dec;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: carry-save tree, nine operands to two
  // ---------------------------------------------------------------------------
  wire [  W-1:0] op0 = {20'd0, p1_ll_s1};
  wire [  W-1:0] op1 = {{10{p1_lh_s1[25]}}, p1_lh_s1, 16'd0};
  wire [  W-1:0] op2 = {{10{p1_hl_s1[25]}}, p1_hl_s1, 16'd0};
  wire [  W-1:0] op3 = {{2{p1_hh_s1[17]}}, p1_hh_s1, 32'd0};
  wire [  W-1:0] op4 = {20'd0, p2_ll_s1};
  wire [  W-1:0] op5 = {{10{p2_lh_s1[25]}}, p2_lh_s1, 16'd0};
  wire [  W-1:0] op6 = {{10{p2_hl_s1[25]}}, p2_hl_s1, 16'd0};
  wire [  W-1:0] op7 = {{2{p2_hh_s1[17]}}, p2_hh_s1, 32'd0};
  wire [  W-1:0] op8 = {W{dec_s1}};

  wire [2*W-1:0] l1_0 = csa(op0, op1, op2);
  wire [2*W-1:0] l1_1 = csa(op3, op4, op5);
  wire [2*W-1:0] l1_2 = csa(op6, op7, op8);
  wire [2*W-1:0] l2_0 = csa(l1_0[W-1:0], l1_0[2*W-1:W], l1_1[W-1:0]);
  wire [2*W-1:0] l2_1 = csa(l1_1[2*W-1:W], l1_2[W-1:0], l1_2[2*W-1:W]);
  wire [2*W-1:0] l3_0 = csa(l2_0[W-1:0], l2_0[2*W-1:W], l2_1[W-1:0]);
  wire [2*W-1:0] l4_0 = csa(l3_0[W-1:0], l3_0[2*W-1:W], l2_1[2*W-1:W]);

  reg  [  W-1:0] cs_sum_s2;
  reg  [  W-1:0] cs_carry_s2;

  always @(posedge clk) begin
    if (en) begin
      cs_sum_s2   <= l4_0[W-1:0];
      cs_carry_s2 <= l4_0[2*W-1:W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: carry-propagate add in two halves
  // ---------------------------------------------------------------------------
  reg  [HALF-1:0] lo_s3;
  reg             lo_carry_s3;
  reg  [HALF-1:0] sum_hi_s3;
  reg  [HALF-1:0] carry_hi_s3;
  reg  [   W-1:0] sum_s4;

  wire [  HALF:0] lo_add = {1'b0, cs_sum_s2[HALF-1:0]} + {1'b0, cs_carry_s2[HALF-1:0]};

  always @(posedge clk) begin
    if (en) begin
      lo_s3       <= lo_add[HALF-1:0];
      lo_carry_s3 <= lo_add[HALF];
      sum_hi_s3   <= cs_sum_s2[W-1:HALF];
      carry_hi_s3 <= cs_carry_s2[W-1:HALF];
      sum_s4      <= {sum_hi_s3 + carry_hi_s3 + {{(HALF - 1) {1'b0}}, lo_carry_s3}, lo_s3};
    end
  end

  assign sum = sum_s4;

endmodule
