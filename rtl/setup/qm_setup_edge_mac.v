// =============================================================================
// qm_setup_edge_mac.v : edge and depth gradient multiply-accumulates
// =============================================================================

module qm_setup_edge_mac (
    clk,
    en,
    a0,
    a1,
    a2,
    b0,
    b1,
    b2,
    dxo0,
    dyo0,
    dxo1,
    dyo1,
    dxo2,
    dyo2,
    dz1,
    dz2,
    top_left0,
    top_left1,
    top_left2,
    e0,
    e1,
    e2,
    nx,
    ny
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  // The net type is left out of the signed ports because
  // verible-verilog-format aborts on "input wire signed".
  input signed [QM_SU_DIFF_W-1:0] a0;
  input signed [QM_SU_DIFF_W-1:0] a1;
  input signed [QM_SU_DIFF_W-1:0] a2;
  input signed [QM_SU_DIFF_W-1:0] b0;
  input signed [QM_SU_DIFF_W-1:0] b1;
  input signed [QM_SU_DIFF_W-1:0] b2;
  input signed [QM_SU_DIFF_W-1:0] dxo0;
  input signed [QM_SU_DIFF_W-1:0] dyo0;
  input signed [QM_SU_DIFF_W-1:0] dxo1;
  input signed [QM_SU_DIFF_W-1:0] dyo1;
  input signed [QM_SU_DIFF_W-1:0] dxo2;
  input signed [QM_SU_DIFF_W-1:0] dyo2;
  input signed [QM_SU_DIFF_W-1:0] dz1;
  input signed [QM_SU_DIFF_W-1:0] dz2;
  input wire top_left0;
  input wire top_left1;
  input wire top_left2;
  output signed [QM_SU_PROD_W-1:0] e0;
  output signed [QM_SU_PROD_W-1:0] e1;
  output signed [QM_SU_PROD_W-1:0] e2;
  output signed [QM_SU_PROD_W-1:0] nx;
  output signed [QM_SU_PROD_W-1:0] ny;

  // ---------------------------------------------------------------------------
  // Edges at the origin
  // ---------------------------------------------------------------------------
  qm_setup_mac u_e0_mac (
      .clk(clk),
      .en (en),
      .a1 (a0),
      .b1 (dxo0),
      .a2 (b0),
      .b2 (dyo0),
      .dec(!top_left0),
      .sum(e0)
  );

  qm_setup_mac u_e1_mac (
      .clk(clk),
      .en (en),
      .a1 (a1),
      .b1 (dxo1),
      .a2 (b1),
      .b2 (dyo1),
      .dec(!top_left1),
      .sum(e1)
  );

  qm_setup_mac u_e2_mac (
      .clk(clk),
      .en (en),
      .a1 (a2),
      .b1 (dxo2),
      .a2 (b2),
      .b2 (dyo2),
      .dec(!top_left2),
      .sum(e2)
  );

  // ---------------------------------------------------------------------------
  // Depth slope numerators
  // ---------------------------------------------------------------------------
  qm_setup_mac u_nx_mac (
      .clk(clk),
      .en (en),
      .a1 (a1),
      .b1 (dz1),
      .a2 (a2),
      .b2 (dz2),
      .dec(1'b0),
      .sum(nx)
  );

  qm_setup_mac u_ny_mac (
      .clk(clk),
      .en (en),
      .a1 (b1),
      .b1 (dz1),
      .a2 (b2),
      .b2 (dz2),
      .dec(1'b0),
      .sum(ny)
  );

endmodule
