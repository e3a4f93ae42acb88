// =============================================================================
// qm_csa_sum9.v : pipelined carry-save sum of nine terms
// =============================================================================

module qm_csa_sum9 #(
    parameter integer WIDTH  = 52,
    // Set to register the terms first, which gives four stages instead of
    // three.
    parameter integer IN_REG = 0
) (
    clk,
    en,
    op0,
    op1,
    op2,
    op3,
    op4,
    op5,
    op6,
    op7,
    op8,
    sum
);

  input wire clk;
  input wire en;
  input wire [WIDTH-1:0] op0;
  input wire [WIDTH-1:0] op1;
  input wire [WIDTH-1:0] op2;
  input wire [WIDTH-1:0] op3;
  input wire [WIDTH-1:0] op4;
  input wire [WIDTH-1:0] op5;
  input wire [WIDTH-1:0] op6;
  input wire [WIDTH-1:0] op7;
  input wire [WIDTH-1:0] op8;
  output wire [WIDTH-1:0] sum;

  localparam integer W = WIDTH;
  localparam integer HALF = WIDTH / 2;
  localparam integer HIGH = WIDTH - HALF;

  // Three-row carry-save add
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
  // Terms
  // ---------------------------------------------------------------------------
  wire [W-1:0] term[0:8];

  generate
    if (IN_REG != 0) begin : gen_in_reg
      reg [W-1:0] term_q[0:8];

      always @(posedge clk) begin
        if (en) begin
          term_q[0] <= op0;
          term_q[1] <= op1;
          term_q[2] <= op2;
          term_q[3] <= op3;
          term_q[4] <= op4;
          term_q[5] <= op5;
          term_q[6] <= op6;
          term_q[7] <= op7;
          term_q[8] <= op8;
        end
      end

      genvar t;
      for (t = 0; t < 9; t = t + 1) begin : gen_term
        assign term[t] = term_q[t];
      end
    end else begin : gen_in_comb
      assign term[0] = op0;
      assign term[1] = op1;
      assign term[2] = op2;
      assign term[3] = op3;
      assign term[4] = op4;
      assign term[5] = op5;
      assign term[6] = op6;
      assign term[7] = op7;
      assign term[8] = op8;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry-save tree, nine rows to two
  // ---------------------------------------------------------------------------
  wire [2*W-1:0] l1_0 = csa(term[0], term[1], term[2]);
  wire [2*W-1:0] l1_1 = csa(term[3], term[4], term[5]);
  wire [2*W-1:0] l1_2 = csa(term[6], term[7], term[8]);
  wire [2*W-1:0] l2_0 = csa(l1_0[W-1:0], l1_0[2*W-1:W], l1_1[W-1:0]);
  wire [2*W-1:0] l2_1 = csa(l1_1[2*W-1:W], l1_2[W-1:0], l1_2[2*W-1:W]);
  wire [2*W-1:0] l3_0 = csa(l2_0[W-1:0], l2_0[2*W-1:W], l2_1[W-1:0]);
  wire [2*W-1:0] l4_0 = csa(l3_0[W-1:0], l3_0[2*W-1:W], l2_1[2*W-1:W]);

  reg  [  W-1:0] cs_sum_q;
  reg  [  W-1:0] cs_carry_q;

  always @(posedge clk) begin
    if (en) begin
      cs_sum_q   <= l4_0[W-1:0];
      cs_carry_q <= l4_0[2*W-1:W];
    end
  end

  // ---------------------------------------------------------------------------
  // Carry-propagate add in two halves
  // ---------------------------------------------------------------------------
  reg  [HALF-1:0] lo_q;
  reg             lo_carry_q;
  reg  [HIGH-1:0] sum_hi_q;
  reg  [HIGH-1:0] carry_hi_q;
  reg  [   W-1:0] sum_q;

  wire [  HALF:0] lo_add = {1'b0, cs_sum_q[HALF-1:0]} + {1'b0, cs_carry_q[HALF-1:0]};

  always @(posedge clk) begin
    if (en) begin
      lo_q       <= lo_add[HALF-1:0];
      lo_carry_q <= lo_add[HALF];
      sum_hi_q   <= cs_sum_q[W-1:HALF];
      carry_hi_q <= cs_carry_q[W-1:HALF];
      sum_q      <= {sum_hi_q + carry_hi_q + {{(HIGH - 1) {1'b0}}, lo_carry_q}, lo_q};
    end
  end

  assign sum = sum_q;

endmodule
