// =============================================================================
// qm_csa_sum9.v : pipelined carry-save sum of nine terms
// =============================================================================

module qm_csa_sum9 #(
    parameter integer WIDTH    = 52,
    // 1: the tree has a stage of its own, three stages in all.
    // 0: the tree and the low half add share the first stage, two in all.
    parameter integer TREE_REG = 1
) (
    input  wire             clk,
    input  wire             en,
    input  wire [WIDTH-1:0] op0,
    input  wire [WIDTH-1:0] op1,
    input  wire [WIDTH-1:0] op2,
    input  wire [WIDTH-1:0] op3,
    input  wire [WIDTH-1:0] op4,
    input  wire [WIDTH-1:0] op5,
    input  wire [WIDTH-1:0] op6,
    input  wire [WIDTH-1:0] op7,
    input  wire [WIDTH-1:0] op8,
    output wire [WIDTH-1:0] sum
);

  localparam integer W = WIDTH;
  localparam integer HALF = WIDTH / 2;
  localparam integer HIGH = WIDTH - HALF;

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
  // Carry-save tree, nine rows to two
  // ---------------------------------------------------------------------------
  wire [2*W-1:0] l1_0 = csa(op0, op1, op2);
  wire [2*W-1:0] l1_1 = csa(op3, op4, op5);
  wire [2*W-1:0] l1_2 = csa(op6, op7, op8);
  wire [2*W-1:0] l2_0 = csa(l1_0[W-1:0], l1_0[2*W-1:W], l1_1[W-1:0]);
  wire [2*W-1:0] l2_1 = csa(l1_1[2*W-1:W], l1_2[W-1:0], l1_2[2*W-1:W]);
  wire [2*W-1:0] l3_0 = csa(l2_0[W-1:0], l2_0[2*W-1:W], l2_1[W-1:0]);
  wire [2*W-1:0] l4_0 = csa(l3_0[W-1:0], l3_0[2*W-1:W], l2_1[2*W-1:W]);

  wire [  W-1:0] cs_sum;
  wire [  W-1:0] cs_carry;

  generate
    if (TREE_REG != 0) begin : gen_tree_reg
      reg [W-1:0] cs_sum_q;
      reg [W-1:0] cs_carry_q;

      always @(posedge clk) begin
        if (en) begin
          cs_sum_q   <= l4_0[W-1:0];
          cs_carry_q <= l4_0[2*W-1:W];
        end
      end

      assign cs_sum   = cs_sum_q;
      assign cs_carry = cs_carry_q;
    end else begin : gen_tree_comb
      assign cs_sum   = l4_0[W-1:0];
      assign cs_carry = l4_0[2*W-1:W];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry-propagate add in two halves
  // ---------------------------------------------------------------------------
  reg  [HALF-1:0] lo_q;
  reg             lo_carry_q;
  reg  [HIGH-1:0] sum_hi_q;
  reg  [HIGH-1:0] carry_hi_q;
  reg  [   W-1:0] sum_q;

  wire [  HALF:0] lo_add = {1'b0, cs_sum[HALF-1:0]} + {1'b0, cs_carry[HALF-1:0]};

  always @(posedge clk) begin
    if (en) begin
      lo_q       <= lo_add[HALF-1:0];
      lo_carry_q <= lo_add[HALF];
      sum_hi_q   <= cs_sum[W-1:HALF];
      carry_hi_q <= cs_carry[W-1:HALF];
      sum_q      <= {sum_hi_q + carry_hi_q + {{(HIGH - 1) {1'b0}}, lo_carry_q}, lo_q};
    end
  end

  assign sum = sum_q;

endmodule
