// =============================================================================
// qm_setup_plane.v : slope quotients and depth at the tile origin
// =============================================================================

module qm_setup_plane (
    clk,
    en,
    x_ws_end,
    x_wc_end,
    x_pos_end,
    x_neg_end,
    y_ws_end,
    y_wc_end,
    y_pos_end,
    y_neg_end,
    plane_s55,
    za_s59,
    zb_s59,
    zc_s59
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [QM_SU_RES_W-1:0] x_ws_end;
  input wire [QM_SU_RES_W-1:0] x_wc_end;
  input wire [QM_SU_QUO_W-1:0] x_pos_end;
  input wire [QM_SU_QUO_W-1:0] x_neg_end;
  input wire [QM_SU_RES_W-1:0] y_ws_end;
  input wire [QM_SU_RES_W-1:0] y_wc_end;
  input wire [QM_SU_QUO_W-1:0] y_pos_end;
  input wire [QM_SU_QUO_W-1:0] y_neg_end;
  input wire [QM_SU_PLANE_W-1:0] plane_s55;
  output wire [QM_ZP_W-1:0] za_s59;
  output wire [QM_ZP_W-1:0] zb_s59;
  output wire [QM_ZP_W-1:0] zc_s59;

  localparam integer FRAC_GAP = 3;  // GX fraction bits above those of ZA
  localparam integer PC_SHIFT = 7;  // PC fraction bits above those of ZC
  localparam integer ZP_W = QM_ZP_W;

  // ---------------------------------------------------------------------------
  // Carry-save helpers
  // ---------------------------------------------------------------------------
  // Three-row carry-save add
  function [109:0] csa;
    input [54:0] x;
    input [54:0] y;
    input [54:0] z;
    begin
      csa = {(x[53:0] & y[53:0]) | (x[53:0] & z[53:0]) | (y[53:0] & z[53:0]), 1'b0, x ^ y ^ z};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 52 to 55: final residual sign and quotient
  // ---------------------------------------------------------------------------
  // A negative final residual means the digits overshoot by one, so the
  // floor quotient is P - N - 1.
  reg                   x_rc_s52;
  reg                   y_rc_s52;
  reg [           24:0] x_rs_hi_s52;
  reg [           24:0] x_rc_hi_s52;
  reg [           24:0] y_rs_hi_s52;
  reg [           24:0] y_rc_hi_s52;
  reg [QM_SU_QUO_W-1:0] x_pos_s52;
  reg [QM_SU_QUO_W-1:0] x_neg_s52;
  reg [QM_SU_QUO_W-1:0] y_pos_s52;
  reg [QM_SU_QUO_W-1:0] y_neg_s52;

  always @(posedge clk) begin
    if (en) begin
      x_rc_s52    <= x_ws_end[25:0] > ~x_wc_end[25:0];
      y_rc_s52    <= y_ws_end[25:0] > ~y_wc_end[25:0];
      x_rs_hi_s52 <= x_ws_end[50:26];
      x_rc_hi_s52 <= x_wc_end[50:26];
      y_rs_hi_s52 <= y_ws_end[50:26];
      y_rc_hi_s52 <= y_wc_end[50:26];
      x_pos_s52   <= x_pos_end;
      x_neg_s52   <= x_neg_end;
      y_pos_s52   <= y_pos_end;
      y_neg_s52   <= y_neg_end;
    end
  end

  reg                    x_over_s53;
  reg                    y_over_s53;
  reg  [QM_SU_QUO_W-1:0] x_pos_s53;
  reg  [QM_SU_QUO_W-1:0] x_neg_s53;
  reg  [QM_SU_QUO_W-1:0] y_pos_s53;
  reg  [QM_SU_QUO_W-1:0] y_neg_s53;

  // Only the sign of the final residual is used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [           24:0] x_res_hi = x_rs_hi_s52 + x_rc_hi_s52 + {24'd0, x_rc_s52};
  wire [           24:0] y_res_hi = y_rs_hi_s52 + y_rc_hi_s52 + {24'd0, y_rc_s52};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (en) begin
      x_over_s53 <= x_res_hi[24];
      y_over_s53 <= y_res_hi[24];
      x_pos_s53  <= x_pos_s52;
      x_neg_s53  <= x_neg_s52;
      y_pos_s53  <= y_pos_s52;
      y_neg_s53  <= y_neg_s52;
    end
  end

  reg  [27:0] gx_lo_s54;
  reg  [27:0] gy_lo_s54;
  reg         gx_cy_s54;
  reg         gy_cy_s54;
  reg  [26:0] x_pos_hi_s54;
  reg  [26:0] x_neg_hi_s54;
  reg  [26:0] y_pos_hi_s54;
  reg  [26:0] y_neg_hi_s54;

  wire [28:0] gx_lo = {1'b0, x_pos_s53[27:0]} + {1'b0, ~x_neg_s53[27:0]} + {28'd0, !x_over_s53};
  wire [28:0] gy_lo = {1'b0, y_pos_s53[27:0]} + {1'b0, ~y_neg_s53[27:0]} + {28'd0, !y_over_s53};

  always @(posedge clk) begin
    if (en) begin
      gx_lo_s54    <= gx_lo[27:0];
      gy_lo_s54    <= gy_lo[27:0];
      gx_cy_s54    <= gx_lo[28];
      gy_cy_s54    <= gy_lo[28];
      x_pos_hi_s54 <= x_pos_s53[54:28];
      x_neg_hi_s54 <= x_neg_s53[54:28];
      y_pos_hi_s54 <= y_pos_s53[54:28];
      y_neg_hi_s54 <= y_neg_s53[54:28];
    end
  end

  reg [54:0] gx_s55;
  reg [54:0] gy_s55;

  always @(posedge clk) begin
    if (en) begin
      gx_s55 <= {x_pos_hi_s54 + ~x_neg_hi_s54 + {26'd0, gx_cy_s54}, gx_lo_s54};
      gy_s55 <= {y_pos_hi_s54 + ~y_neg_hi_s54 + {26'd0, gy_cy_s54}, gy_lo_s54};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 56: tile-origin depth partial products
  // ---------------------------------------------------------------------------
  wire signed [QM_SU_DIFF_W-1:0] dx0 = plane_s55[24+:25];
  wire signed [QM_SU_DIFF_W-1:0] dy0 = plane_s55[49+:25];
  wire signed [             8:0] dx0_hi = dx0[24:16];
  wire signed [             8:0] dy0_hi = dy0[24:16];

  reg         [            31:0] px_ll0_s56;
  reg         [            31:0] px_ll1_s56;
  reg         [            22:0] px_ll2_s56;
  reg         [             6:0] px_ll3_s56;
  reg signed  [            25:0] px_lh0_s56;
  reg         [            22:0] px_lh1_s56;
  reg         [             6:0] px_lh2_s56;
  reg         [            31:0] py_ll0_s56;
  reg         [            31:0] py_ll1_s56;
  reg         [            22:0] py_ll2_s56;
  reg         [             6:0] py_ll3_s56;
  reg signed  [            25:0] py_lh0_s56;
  reg         [            22:0] py_lh1_s56;
  reg         [             6:0] py_lh2_s56;
  reg         [      QM_Z_W-1:0] z0_s56;
  reg         [     QM_ZP_W-1:0] za_s56;
  reg         [     QM_ZP_W-1:0] zb_s56;

  // Products placed at bit 32 or above keep only the bits below 55

  always @(posedge clk) begin
    if (en) begin
      px_ll0_s56 <= gx_s55[15:0] * dx0[15:0];
      px_ll1_s56 <= gx_s55[31:16] * dx0[15:0];
      px_ll2_s56 <= gx_s55[47:32] * dx0[15:0];
      px_ll3_s56 <= gx_s55[54:48] * dx0[6:0];
      px_lh0_s56 <= $signed({1'b0, gx_s55[15:0]}) * dx0_hi;
      px_lh1_s56 <= $signed({1'b0, gx_s55[31:16]}) * dx0_hi;
      px_lh2_s56 <= gx_s55[38:32] * dx0[22:16];
      py_ll0_s56 <= gy_s55[15:0] * dy0[15:0];
      py_ll1_s56 <= gy_s55[31:16] * dy0[15:0];
      py_ll2_s56 <= gy_s55[47:32] * dy0[15:0];
      py_ll3_s56 <= gy_s55[54:48] * dy0[6:0];
      py_lh0_s56 <= $signed({1'b0, gy_s55[15:0]}) * dy0_hi;
      py_lh1_s56 <= $signed({1'b0, gy_s55[31:16]}) * dy0_hi;
      py_lh2_s56 <= gy_s55[38:32] * dy0[22:16];
      z0_s56     <= plane_s55[23:0];
      za_s56     <= gx_s55[FRAC_GAP+:ZP_W];
      zb_s56     <= gy_s55[FRAC_GAP+:ZP_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 57: carry-save tree, fifteen operands to two
  // ---------------------------------------------------------------------------
  wire [54:0] pc_op[0:14];

  assign pc_op[0]  = {23'd0, px_ll0_s56};
  assign pc_op[1]  = {7'd0, px_ll1_s56, 16'd0};
  assign pc_op[2]  = {px_ll2_s56, 32'd0};
  assign pc_op[3]  = {px_ll3_s56, 48'd0};
  assign pc_op[4]  = {{13{px_lh0_s56[25]}}, px_lh0_s56, 16'd0};
  assign pc_op[5]  = {px_lh1_s56, 32'd0};
  assign pc_op[6]  = {px_lh2_s56, 48'd0};
  assign pc_op[7]  = {23'd0, py_ll0_s56};
  assign pc_op[8]  = {7'd0, py_ll1_s56, 16'd0};
  assign pc_op[9]  = {py_ll2_s56, 32'd0};
  assign pc_op[10] = {py_ll3_s56, 48'd0};
  assign pc_op[11] = {{13{py_lh0_s56[25]}}, py_lh0_s56, 16'd0};
  assign pc_op[12] = {py_lh1_s56, 32'd0};
  assign pc_op[13] = {py_lh2_s56, 48'd0};
  assign pc_op[14] = {4'd0, z0_s56, 27'd0};

  wire [109:0] t1_0 = csa(pc_op[0], pc_op[1], pc_op[2]);
  wire [109:0] t1_1 = csa(pc_op[3], pc_op[4], pc_op[5]);
  wire [109:0] t1_2 = csa(pc_op[6], pc_op[7], pc_op[8]);
  wire [109:0] t1_3 = csa(pc_op[9], pc_op[10], pc_op[11]);
  wire [109:0] t1_4 = csa(pc_op[12], pc_op[13], pc_op[14]);

  wire [109:0] t2_0 = csa(t1_0[54:0], t1_0[109:55], t1_1[54:0]);
  wire [109:0] t2_1 = csa(t1_1[109:55], t1_2[54:0], t1_2[109:55]);
  wire [109:0] t2_2 = csa(t1_3[54:0], t1_3[109:55], t1_4[54:0]);

  wire [109:0] t3_0 = csa(t2_0[54:0], t2_0[109:55], t2_1[54:0]);
  wire [109:0] t3_1 = csa(t2_1[109:55], t2_2[54:0], t2_2[109:55]);

  wire [109:0] t4_0 = csa(t3_0[54:0], t3_0[109:55], t3_1[54:0]);
  wire [109:0] t5_0 = csa(t4_0[54:0], t4_0[109:55], t3_1[109:55]);
  wire [109:0] t6_0 = csa(t5_0[54:0], t5_0[109:55], t1_4[109:55]);

  reg [54:0] pc_sum_s57;
  reg [54:0] pc_carry_s57;
  reg [QM_ZP_W-1:0] za_s57;
  reg [QM_ZP_W-1:0] zb_s57;

  always @(posedge clk) begin
    if (en) begin
      pc_sum_s57   <= t6_0[54:0];
      pc_carry_s57 <= t6_0[109:55];
      za_s57       <= za_s56;
      zb_s57       <= zb_s56;
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 58 and 59: tile-origin depth
  // ---------------------------------------------------------------------------
  reg  [       20:0] pc_lo_s58;
  reg                pc_cy_s58;
  reg  [       26:0] pc_sum_hi_s58;
  reg  [       26:0] pc_carry_hi_s58;
  reg  [QM_ZP_W-1:0] za_s58;
  reg  [QM_ZP_W-1:0] zb_s58;

  // The fraction bits below ZC only feed the carry
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       28:0] pc_lo = {1'b0, pc_sum_s57[27:0]} + {1'b0, pc_carry_s57[27:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (en) begin
      pc_lo_s58       <= pc_lo[27:PC_SHIFT];
      pc_cy_s58       <= pc_lo[28];
      pc_sum_hi_s58   <= pc_sum_s57[54:28];
      pc_carry_hi_s58 <= pc_carry_s57[54:28];
      za_s58          <= za_s57;
      zb_s58          <= zb_s57;
    end
  end

  reg [QM_ZP_W-1:0] zc_q;
  reg [QM_ZP_W-1:0] za_q;
  reg [QM_ZP_W-1:0] zb_q;

  always @(posedge clk) begin
    if (en) begin
      zc_q <= {pc_sum_hi_s58 + pc_carry_hi_s58 + {26'd0, pc_cy_s58}, pc_lo_s58};
      za_q <= za_s58;
      zb_q <= zb_s58;
    end
  end

  assign za_s59 = za_q;
  assign zb_s59 = zb_q;
  assign zc_s59 = zc_q;

endmodule
