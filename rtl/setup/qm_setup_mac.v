// =============================================================================
// qm_setup_mac.v : pipelined sum of two signed 25-bit products
// =============================================================================

module qm_setup_mac (
    clk,
    en,
    a1,
    b1,
    a2,
    b2,
    dec,
    sum
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  // The net type is left out of the signed ports because
  // verible-verilog-format aborts on "input wire signed".
  input signed [QM_SU_DIFF_W-1:0] a1;
  input signed [QM_SU_DIFF_W-1:0] b1;
  input signed [QM_SU_DIFF_W-1:0] a2;
  input signed [QM_SU_DIFF_W-1:0] b2;
  input wire dec;
  output signed [QM_SU_PROD_W-1:0] sum;

  localparam integer W = 52;

  // ---------------------------------------------------------------------------
  // Partial products, registered at stage 1 by the sum
  // ---------------------------------------------------------------------------
  wire        [31:0] p1_ll = a1[15:0] * b1[15:0];
  wire signed [25:0] p1_lh = $signed({1'b0, a1[15:0]}) * $signed(b1[24:16]);
  wire signed [25:0] p1_hl = $signed(a1[24:16]) * $signed({1'b0, b1[15:0]});
  wire signed [17:0] p1_hh = $signed(a1[24:16]) * $signed(b1[24:16]);
  wire        [31:0] p2_ll = a2[15:0] * b2[15:0];
  wire signed [25:0] p2_lh = $signed({1'b0, a2[15:0]}) * $signed(b2[24:16]);
  wire signed [25:0] p2_hl = $signed(a2[24:16]) * $signed({1'b0, b2[15:0]});
  wire signed [17:0] p2_hh = $signed(a2[24:16]) * $signed(b2[24:16]);

  // ---------------------------------------------------------------------------
  // Stages 1 to 4: terms, carry-save tree and split carry-propagate add
  // ---------------------------------------------------------------------------
  qm_csa_sum9 #(
      .WIDTH (W),
      .IN_REG(1)
  ) u_sum (
      .clk(clk),
      .en (en),
      .op0({20'd0, p1_ll}),
      .op1({{10{p1_lh[25]}}, p1_lh, 16'd0}),
      .op2({{10{p1_hl[25]}}, p1_hl, 16'd0}),
      .op3({{2{p1_hh[17]}}, p1_hh, 32'd0}),
      .op4({20'd0, p2_ll}),
      .op5({{10{p2_lh[25]}}, p2_lh, 16'd0}),
      .op6({{10{p2_hl[25]}}, p2_hl, 16'd0}),
      .op7({{2{p2_hh[17]}}, p2_hh, 32'd0}),
      .op8({W{dec}}),
      .sum(sum)
  );

endmodule
