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
  // Stages 2 to 4: carry-save tree and split carry-propagate add
  // ---------------------------------------------------------------------------
  qm_csa_sum9 #(
      .WIDTH   (W),
      .TREE_REG(1)
  ) u_sum (
      .clk(clk),
      .en (en),
      .op0({20'd0, p1_ll_s1}),
      .op1({{10{p1_lh_s1[25]}}, p1_lh_s1, 16'd0}),
      .op2({{10{p1_hl_s1[25]}}, p1_hl_s1, 16'd0}),
      .op3({{2{p1_hh_s1[17]}}, p1_hh_s1, 32'd0}),
      .op4({20'd0, p2_ll_s1}),
      .op5({{10{p2_lh_s1[25]}}, p2_lh_s1, 16'd0}),
      .op6({{10{p2_hl_s1[25]}}, p2_hl_s1, 16'd0}),
      .op7({{2{p2_hh_s1[17]}}, p2_hh_s1, 32'd0}),
      .op8({W{dec_s1}}),
      .sum(sum)
  );

endmodule
