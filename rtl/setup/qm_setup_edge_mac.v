// =============================================================================
// qm_setup_edge_mac.v : edge and depth gradient multiply-accumulates
// =============================================================================

module qm_setup_edge_mac (
    input  wire               clk,
    input  wire               en,
    input  wire signed [24:0] a0,
    input  wire signed [24:0] a1,
    input  wire signed [24:0] a2,
    input  wire signed [24:0] b0,
    input  wire signed [24:0] b1,
    input  wire signed [24:0] b2,
    input  wire signed [24:0] dxo0,
    input  wire signed [24:0] dyo0,
    input  wire signed [24:0] dxo1,
    input  wire signed [24:0] dyo1,
    input  wire signed [24:0] dxo2,
    input  wire signed [24:0] dyo2,
    input  wire signed [24:0] dz1,
    input  wire signed [24:0] dz2,
    input  wire               top_left0,
    input  wire               top_left1,
    input  wire               top_left2,
    output wire signed [51:0] e0,
    output wire signed [51:0] e1,
    output wire signed [51:0] e2,
    output wire signed [51:0] nx,
    output wire signed [51:0] ny
);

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
