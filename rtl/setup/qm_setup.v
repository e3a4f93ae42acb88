// =============================================================================
// qm_setup.v : exact edge functions and depth plane setup
// =============================================================================

module qm_setup (
    clk,
    rst_n,
    ax_abort,
    ts_su_render,
    su_idle,
    pw_su_valid,
    pw_su_ready,
    pw_su_data,
    ts_su_valid,
    ts_su_ready,
    ts_su_data,
    su_bw_valid,
    su_bw_ready,
    su_bw_data,
    su_ra_valid,
    su_ra_ready,
    su_ra_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire ts_su_render;
  output wire su_idle;
  input wire pw_su_valid;
  output wire pw_su_ready;
  input wire [QM_PR_W-1:0] pw_su_data;
  input wire ts_su_valid;
  output wire ts_su_ready;
  input wire [QM_PR_W-1:0] ts_su_data;
  output wire su_bw_valid;
  input wire su_bw_ready;
  output wire [QM_BE_W-1:0] su_bw_data;
  output wire su_ra_valid;
  input wire su_ra_ready;
  output wire [QM_SU_W-1:0] su_ra_data;

  // ---------------------------------------------------------------------------
  // Pipeline shape
  // ---------------------------------------------------------------------------
  localparam integer SRT_STAGES = 38;  // two quotient digits per stage, 49 + 27 digits
  localparam integer S_MAC2 = 11;  // edges, slope numerators and area ready
  localparam integer S_SRT0 = 13;  // divider input registers
  localparam integer S_SLOPE = S_SRT0 + SRT_STAGES + 4;  // GX and GY ready
  localparam integer S_LAST = S_SLOPE + 4;  // tile-origin depth ready
  localparam integer DELAY_DEPTH = 64;
  localparam integer DELAY_AW = 6;
  localparam integer S_HEAD = 3;  // header and depth range ready
  localparam integer PLANE_BACK = S_SLOPE - S_MAC2 - 1;
  localparam integer REC_BACK = S_LAST - S_MAC2 - 1;
  localparam integer HEAD_BACK = S_LAST - S_HEAD - 1;

  // Delayed header fields, written at S_HEAD and read at S_LAST
  localparam integer PH_KIND = 0;
  localparam integer PH_RENDER = 3;
  localparam integer PH_CTX = 4;
  localparam integer PH_SEQ = 22;
  localparam integer PH_REF = 71;
  localparam integer PH_BOX = 103;
  localparam integer PH_ZMIN = 135;
  localparam integer PH_W = 183;
  localparam integer HEAD_W = PH_REF - PH_CTX;
  localparam integer VERTS_W = 3 * QM_VERT_W;

  // Delayed edge fields, written at S_MAC2 and read at S_LAST
  localparam integer PL_A0 = 0;
  localparam integer PL_A1 = 25;
  localparam integer PL_A2 = 50;
  localparam integer PL_B0 = 75;
  localparam integer PL_B1 = 100;
  localparam integer PL_B2 = 125;
  localparam integer PL_C0 = 150;
  localparam integer PL_C1 = 202;
  localparam integer PL_C2 = 254;
  localparam integer PL_W = 306;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Top-left edges keep E, the others take E - 1
  function top_left;
    input [QM_SU_DIFF_W-1:0] a;
    input [QM_SU_DIFF_W-1:0] b;
    begin
      top_left = (!a[24] && (a != 25'd0)) || ((a == 25'd0) && !b[24] && (b != 25'd0));
    end
  endfunction

  function [5:0] lead_zeros;
    input [QM_SU_DIV_W-1:0] d;
    integer i;
    reg [5:0] n;
    begin
      lead_zeros = 6'd48;
      n = 6'd48;
      for (i = 0; i <= 48; i = i + 1) begin
        if (d[i]) lead_zeros = n;
        n = n - 6'd1;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flow control
  // ---------------------------------------------------------------------------
  // Every stage moves together while the output slice has room.
  reg                out_valid_q;
  reg  [QM_SU_W-1:0] out_data_q;
  reg                out_render_q;
  reg                ra_valid_q;
  reg                bw_valid_q;
  reg                skid_valid_q;
  reg  [QM_SU_W-1:0] skid_data_q;
  reg                skid_render_q;
  reg                take_q;
  reg  [   S_LAST:1] valid_q;

  // The input ready comes from take_q, a copy of !skid_valid_q, because the
  // skid flop itself drives the enable of every stage.
  wire               adv = !skid_valid_q;
  wire               in_valid = ts_su_render ? ts_su_valid : pw_su_valid;
  wire [QM_PR_W-1:0] in_data = ts_su_render ? ts_su_data : pw_su_data;
  wire               in_take = take_q || ax_abort;
  wire               in_fire = in_valid && adv && !ax_abort;

  assign pw_su_ready = !ts_su_render && in_take;
  assign ts_su_ready = ts_su_render && in_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {S_LAST{1'b0}};
    end else if (ax_abort) begin
      valid_q <= {S_LAST{1'b0}};
    end else if (adv) begin
      valid_q <= {valid_q[S_LAST-1:1], in_fire};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: input record
  // ---------------------------------------------------------------------------
  reg        [    QM_KIND_W-1:0] kind_s1;
  reg                            render_s1;
  reg        [       HEAD_W-1:0] head_s1;
  reg        [     QM_REF_W-1:0] ref_s1;
  reg        [4*QM_TCOORD_W-1:0] box_s1;
  reg signed [     QM_VTX_W-1:0] x0_s1;
  reg signed [     QM_VTX_W-1:0] y0_s1;
  reg        [       QM_Z_W-1:0] z0_s1;
  reg signed [     QM_VTX_W-1:0] x1_s1;
  reg signed [     QM_VTX_W-1:0] y1_s1;
  reg        [       QM_Z_W-1:0] z1_s1;
  reg signed [     QM_VTX_W-1:0] x2_s1;
  reg signed [     QM_VTX_W-1:0] y2_s1;
  reg        [       QM_Z_W-1:0] z2_s1;
  reg        [  QM_TCOORD_W-1:0] org_tx_s1;
  reg        [  QM_TCOORD_W-1:0] org_ty_s1;

  wire       [  QM_TCOORD_W-1:0] in_tx = in_data[QM_PR_TX_LSB+:QM_TCOORD_W];
  wire       [  QM_TCOORD_W-1:0] in_ty = in_data[QM_PR_TY_LSB+:QM_TCOORD_W];
  wire       [              4:0] in_bx0 = in_data[QM_PR_TX0_LSB+3+:5];
  wire       [              4:0] in_by0 = in_data[QM_PR_TY0_LSB+3+:5];

  always @(posedge clk) begin
    if (adv) begin
      kind_s1 <= in_data[QM_PR_KIND_LSB+:QM_KIND_W];
      render_s1 <= ts_su_render;
      head_s1 <= {
        in_data[QM_PR_FLAGS_LSB+:QM_PR_FLAGS_W],
        in_data[QM_PR_FRONT_LSB],
        in_data[QM_PR_STATE_LSB+:QM_STATE_W],
        in_data[QM_PR_SEQ_LSB+:QM_SEQ_W],
        in_ty,
        in_tx,
        in_data[QM_PR_CTX_LSB+:QM_CTX_W]
      };
      ref_s1 <= in_data[QM_PR_REF_LSB+:QM_REF_W];
      box_s1 <= in_data[QM_PR_TX0_LSB+:4*QM_TCOORD_W];
      x0_s1 <= in_data[QM_PR_V0_LSB+QM_VERT_X_LSB+:QM_VTX_W];
      y0_s1 <= in_data[QM_PR_V0_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
      z0_s1 <= in_data[QM_PR_V0_LSB+QM_VERT_Z_LSB+:QM_Z_W];
      x1_s1 <= in_data[QM_PR_V1_LSB+QM_VERT_X_LSB+:QM_VTX_W];
      y1_s1 <= in_data[QM_PR_V1_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
      z1_s1 <= in_data[QM_PR_V1_LSB+QM_VERT_Z_LSB+:QM_Z_W];
      x2_s1 <= in_data[QM_PR_V2_LSB+QM_VERT_X_LSB+:QM_VTX_W];
      y2_s1 <= in_data[QM_PR_V2_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
      z2_s1 <= in_data[QM_PR_V2_LSB+QM_VERT_Z_LSB+:QM_Z_W];
      org_tx_s1 <= ts_su_render ? in_tx : {in_bx0, 3'b000};
      org_ty_s1 <= ts_su_render ? in_ty : {in_by0, 3'b000};
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: area differences, depth range
  // ---------------------------------------------------------------------------
  reg signed [QM_SU_DIFF_W-1:0] ar_dx1_s2;
  reg signed [QM_SU_DIFF_W-1:0] ar_dy2_s2;
  reg signed [QM_SU_DIFF_W-1:0] ar_dx2_s2;
  reg signed [QM_SU_DIFF_W-1:0] ar_ndy1_s2;
  reg        [      QM_Z_W-1:0] zmin_s2;
  reg        [      QM_Z_W-1:0] zmax_s2;

  wire       [      QM_Z_W-1:0] zmin01 = (z0_s1 < z1_s1) ? z0_s1 : z1_s1;
  wire       [      QM_Z_W-1:0] zmax01 = (z0_s1 < z1_s1) ? z1_s1 : z0_s1;

  always @(posedge clk) begin
    if (adv) begin
      ar_dx1_s2  <= x1_s1 - x0_s1;
      ar_dy2_s2  <= y2_s1 - y0_s1;
      ar_dx2_s2  <= x2_s1 - x0_s1;
      ar_ndy1_s2 <= y0_s1 - y1_s1;
      zmin_s2    <= (z2_s1 < zmin01) ? z2_s1 : zmin01;
      zmax_s2    <= (z2_s1 > zmax01) ? z2_s1 : zmax01;
    end
  end

  // Header delay line
  reg [QM_KIND_W-1:0] kind_d[2:S_HEAD];
  reg render_d[2:S_HEAD];
  reg [HEAD_W-1:0] head_d[2:S_HEAD];
  reg [QM_REF_W-1:0] ref_d[2:S_HEAD];
  reg [4*QM_TCOORD_W-1:0] box_d[2:S_HEAD];
  reg [2*QM_Z_W-1:0] zrange_s3;
  reg [VERTS_W-1:0] vert_d[2:6];
  reg [2*QM_TCOORD_W-1:0] org_d[2:6];

  integer k;
  always @(posedge clk) begin
    if (adv) begin
      kind_d[2]   <= kind_s1;
      render_d[2] <= render_s1;
      head_d[2]   <= head_s1;
      ref_d[2]    <= ref_s1;
      box_d[2]    <= box_s1;
      vert_d[2]   <= {z2_s1, y2_s1, x2_s1, z1_s1, y1_s1, x1_s1, z0_s1, y0_s1, x0_s1};
      org_d[2]    <= {org_ty_s1, org_tx_s1};
      kind_d[3]   <= kind_d[2];
      render_d[3] <= render_d[2];
      head_d[3]   <= head_d[2];
      ref_d[3]    <= ref_d[2];
      box_d[3]    <= box_d[2];
      zrange_s3   <= {zmax_s2, zmin_s2};
      for (k = 3; k <= 6; k = k + 1) begin
        vert_d[k] <= vert_d[k-1];
        org_d[k]  <= org_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 to 6: doubled area
  // ---------------------------------------------------------------------------
  // Bits 50 and 49 copy the sign
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [QM_SU_PROD_W-1:0] area_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  qm_setup_mac u_area_mac (
      .clk(clk),
      .en (adv),
      .a1 (ar_dx1_s2),
      .b1 (ar_dy2_s2),
      .a2 (ar_dx2_s2),
      .b2 (ar_ndy1_s2),
      .dec(1'b0),
      .sum(area_s6)
  );

  // ---------------------------------------------------------------------------
  // Stage 7: exchange vertices 1 and 2 on a negative area, edge terms
  // ---------------------------------------------------------------------------
  wire swap = area_s6[51];
  wire signed [QM_VTX_W-1:0] sw_x0 = vert_d[6][QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] sw_y0 = vert_d[6][QM_VERT_Y_LSB+:QM_VTX_W];
  wire [QM_Z_W-1:0] sw_z0 = vert_d[6][QM_VERT_Z_LSB+:QM_Z_W];
  wire signed [QM_VTX_W-1:0] sw_x1 = swap ? vert_d[6][2*QM_VERT_W+QM_VERT_X_LSB+:QM_VTX_W] : vert_d[6][QM_VERT_W+QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] sw_y1 = swap ? vert_d[6][2*QM_VERT_W+QM_VERT_Y_LSB+:QM_VTX_W] : vert_d[6][QM_VERT_W+QM_VERT_Y_LSB+:QM_VTX_W];
  wire        [QM_Z_W-1:0] sw_z1 = swap ? vert_d[6][2*QM_VERT_W+QM_VERT_Z_LSB+:QM_Z_W] : vert_d[6][QM_VERT_W+QM_VERT_Z_LSB+:QM_Z_W];
  wire signed [QM_VTX_W-1:0] sw_x2 = swap ? vert_d[6][QM_VERT_W+QM_VERT_X_LSB+:QM_VTX_W] : vert_d[6][2*QM_VERT_W+QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] sw_y2 = swap ? vert_d[6][QM_VERT_W+QM_VERT_Y_LSB+:QM_VTX_W] : vert_d[6][2*QM_VERT_W+QM_VERT_Y_LSB+:QM_VTX_W];
  wire        [QM_Z_W-1:0] sw_z2 = swap ? vert_d[6][QM_VERT_W+QM_VERT_Z_LSB+:QM_Z_W] : vert_d[6][2*QM_VERT_W+QM_VERT_Z_LSB+:QM_Z_W];
  wire signed [QM_SU_DIFF_W-1:0] org_x = {4'd0, org_d[6][0+:QM_TCOORD_W], 13'd0};
  wire signed [QM_SU_DIFF_W-1:0] org_y = {4'd0, org_d[6][QM_TCOORD_W+:QM_TCOORD_W], 13'd0};

  reg signed [QM_SU_DIFF_W-1:0] a0_s7;
  reg signed [QM_SU_DIFF_W-1:0] a1_s7;
  reg signed [QM_SU_DIFF_W-1:0] a2_s7;
  reg signed [QM_SU_DIFF_W-1:0] b0_s7;
  reg signed [QM_SU_DIFF_W-1:0] b1_s7;
  reg signed [QM_SU_DIFF_W-1:0] b2_s7;
  reg signed [QM_SU_DIFF_W-1:0] dxo0_s7;
  reg signed [QM_SU_DIFF_W-1:0] dyo0_s7;
  reg signed [QM_SU_DIFF_W-1:0] dxo1_s7;
  reg signed [QM_SU_DIFF_W-1:0] dyo1_s7;
  reg signed [QM_SU_DIFF_W-1:0] dxo2_s7;
  reg signed [QM_SU_DIFF_W-1:0] dyo2_s7;
  reg signed [QM_SU_DIFF_W-1:0] dz1_s7;
  reg signed [QM_SU_DIFF_W-1:0] dz2_s7;
  reg [QM_Z_W-1:0] z0_s7;

  always @(posedge clk) begin
    if (adv) begin
      a0_s7   <= sw_y1 - sw_y2;
      b0_s7   <= sw_x2 - sw_x1;
      a1_s7   <= sw_y2 - sw_y0;
      b1_s7   <= sw_x0 - sw_x2;
      a2_s7   <= sw_y0 - sw_y1;
      b2_s7   <= sw_x1 - sw_x0;
      dxo0_s7 <= org_x - sw_x1;
      dyo0_s7 <= org_y - sw_y1;
      dxo1_s7 <= org_x - sw_x2;
      dyo1_s7 <= org_y - sw_y2;
      dxo2_s7 <= org_x - sw_x0;
      dyo2_s7 <= org_y - sw_y0;
      dz1_s7  <= $signed({1'b0, sw_z1}) - $signed({1'b0, sw_z0});
      dz2_s7  <= $signed({1'b0, sw_z2}) - $signed({1'b0, sw_z0});
      z0_s7   <= sw_z0;
    end
  end

  wire top_left0 = top_left(a0_s7, b0_s7);
  wire top_left1 = top_left(a1_s7, b1_s7);
  wire top_left2 = top_left(a2_s7, b2_s7);

  // Edge and plane delay line
  reg [6*QM_SU_DIFF_W-1:0] ab_d[8:S_MAC2];
  reg [QM_Z_W-1:0] z0_d[8:S_MAC2];
  reg [2*QM_SU_DIFF_W-1:0] dorg_d[8:S_MAC2];

  always @(posedge clk) begin
    if (adv) begin
      ab_d[8]   <= {b2_s7, b1_s7, b0_s7, a2_s7, a1_s7, a0_s7};
      z0_d[8]   <= z0_s7;
      dorg_d[8] <= {dyo2_s7, dxo2_s7};
      for (k = 9; k <= S_MAC2; k = k + 1) begin
        ab_d[k]   <= ab_d[k-1];
        z0_d[k]   <= z0_d[k-1];
        dorg_d[k] <= dorg_d[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 8 to 11: edges at the origin, slope numerators, positive area
  // ---------------------------------------------------------------------------
  wire signed [QM_SU_PROD_W-1:0] e0_s11;
  wire signed [QM_SU_PROD_W-1:0] e1_s11;
  wire signed [QM_SU_PROD_W-1:0] e2_s11;
  wire signed [QM_SU_PROD_W-1:0] nx_s11;
  wire signed [QM_SU_PROD_W-1:0] ny_s11;

  qm_setup_edge_mac u_edge_mac (
      .clk      (clk),
      .en       (adv),
      .a0       (a0_s7),
      .a1       (a1_s7),
      .a2       (a2_s7),
      .b0       (b0_s7),
      .b1       (b1_s7),
      .b2       (b2_s7),
      .dxo0     (dxo0_s7),
      .dyo0     (dyo0_s7),
      .dxo1     (dxo1_s7),
      .dyo1     (dyo1_s7),
      .dxo2     (dxo2_s7),
      .dyo2     (dyo2_s7),
      .dz1      (dz1_s7),
      .dz2      (dz2_s7),
      .top_left0(top_left0),
      .top_left1(top_left1),
      .top_left2(top_left2),
      .e0       (e0_s11),
      .e1       (e1_s11),
      .e2       (e2_s11),
      .nx       (nx_s11),
      .ny       (ny_s11)
  );

  // ---------------------------------------------------------------------------
  // Stages 7 to 11: positive area
  // ---------------------------------------------------------------------------
  // The exchange negates the area, so its magnitude is taken from the first
  // area instead of a second product sum. The magnitude is below 2^49.
  reg [QM_SU_DIV_W-1:0] area_ones_s7;
  reg                   area_neg_s7;
  reg [QM_SU_DIV_W-1:0] area_d       [8:11];

  always @(posedge clk) begin
    if (adv) begin
      area_ones_s7 <= area_s6[48:0] ^ {49{swap}};
      area_neg_s7  <= swap;
      area_d[8]    <= area_ones_s7 + {48'd0, area_neg_s7};
      area_d[9]    <= area_d[8];
      area_d[10]   <= area_d[9];
      area_d[11]   <= area_d[10];
    end
  end

  wire [  QM_SU_DIV_W-1:0] area_s11 = area_d[11];

  // ---------------------------------------------------------------------------
  // Delay lines to the slopes and the output
  // ---------------------------------------------------------------------------
  reg  [     DELAY_AW-1:0] delay_wr_q;
  wire [         PL_W-1:0] payload_s11;
  wire [         PL_W-1:0] payload_s59;
  wire [QM_SU_PLANE_W-1:0] plane_s55;

  wire [         PH_W-1:0] header_s3;
  wire [         PH_W-1:0] header_s59;

  assign header_s3   = {zrange_s3, box_d[3], ref_d[3], head_d[3], render_d[3], kind_d[3]};
  assign payload_s11 = {e2_s11, e1_s11, e0_s11, ab_d[S_MAC2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_wr_q <= {DELAY_AW{1'b0}};
    end else if (adv) begin
      delay_wr_q <= delay_wr_q + 1'b1;
    end
  end

  // The header line is written at stage 3, the others at stage 11. The plane
  // inputs are read for stage 55, the header and the edges for stage 59.
  qm_ram_1r1w #(
      .DEPTH (DELAY_DEPTH),
      .WIDTH (PH_W),
      .MASK_W(1)
  ) u_header_delay (
      .clk    (clk),
      .wr_en  (adv),
      .wr_addr(delay_wr_q),
      .wr_data(header_s3),
      .wr_mask(1'b1),
      .rd_en  (adv),
      .rd_addr(delay_wr_q - HEAD_BACK[DELAY_AW-1:0]),
      .rd_data(header_s59)
  );

  qm_ram_1r1w #(
      .DEPTH (DELAY_DEPTH),
      .WIDTH (QM_SU_PLANE_W),
      .MASK_W(1)
  ) u_plane_delay (
      .clk    (clk),
      .wr_en  (adv),
      .wr_addr(delay_wr_q),
      .wr_data({dorg_d[S_MAC2], z0_d[S_MAC2]}),
      .wr_mask(1'b1),
      .rd_en  (adv),
      .rd_addr(delay_wr_q - PLANE_BACK[DELAY_AW-1:0]),
      .rd_data(plane_s55)
  );

  qm_ram_1r1w #(
      .DEPTH (DELAY_DEPTH),
      .WIDTH (PL_W),
      .MASK_W(1)
  ) u_rec_delay (
      .clk    (clk),
      .wr_en  (adv),
      .wr_addr(delay_wr_q),
      .wr_data(payload_s11),
      .wr_mask(1'b1),
      .rd_en  (adv),
      .rd_addr(delay_wr_q - REC_BACK[DELAY_AW-1:0]),
      .rd_data(payload_s59)
  );

  // ---------------------------------------------------------------------------
  // Stage 12: normalize the area
  // ---------------------------------------------------------------------------
  reg        [             5:0] norm_s12;
  reg        [ QM_SU_DIV_W-1:0] area_s12;
  reg signed [QM_SU_PROD_W-1:0] nx_s12;
  reg signed [QM_SU_PROD_W-1:0] ny_s12;

  always @(posedge clk) begin
    if (adv) begin
      norm_s12 <= lead_zeros(area_s11);
      area_s12 <= area_s11;
      nx_s12   <= nx_s11;
      ny_s12   <= ny_s11;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 13: divider operands
  // ---------------------------------------------------------------------------
  // The dividend 2^27 N 2^s enters in two parts: its top becomes the first
  // residual and its next 49 bits are shifted in one per step.
  wire [99:0] nx_shift = {{48{nx_s12[51]}}, nx_s12} << norm_s12;
  wire [99:0] ny_shift = {{48{ny_s12[51]}}, ny_s12} << norm_s12;

  reg [QM_SU_DIV_W-1:0] m_s13;
  reg [QM_SU_RES_W-1:0] x_ws_s13;
  reg [QM_SU_DIV_W-1:0] x_bits_s13;
  reg [QM_SU_RES_W-1:0] y_ws_s13;
  reg [QM_SU_DIV_W-1:0] y_bits_s13;

  always @(posedge clk) begin
    if (adv) begin
      m_s13      <= area_s12 << norm_s12;
      x_ws_s13   <= nx_shift[99:49];
      x_bits_s13 <= nx_shift[48:0];
      y_ws_s13   <= ny_shift[99:49];
      y_bits_s13 <= ny_shift[48:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 14 to 51: slope division
  // ---------------------------------------------------------------------------
  // Two runs of 19 stages, each laid out as a block of its own
  wire [QM_SU_DIV_W-1:0] div_mid_m;
  wire [QM_SU_RES_W-1:0] div_mid_x_ws;
  wire [QM_SU_RES_W-1:0] div_mid_x_wc;
  wire [QM_SU_DIV_W-1:0] div_mid_x_bits;
  wire [QM_SU_QUO_W-1:0] div_mid_x_pos;
  wire [QM_SU_QUO_W-1:0] div_mid_x_neg;
  wire [QM_SU_RES_W-1:0] div_mid_y_ws;
  wire [QM_SU_RES_W-1:0] div_mid_y_wc;
  wire [QM_SU_DIV_W-1:0] div_mid_y_bits;
  wire [QM_SU_QUO_W-1:0] div_mid_y_pos;
  wire [QM_SU_QUO_W-1:0] div_mid_y_neg;

  // The divisor and the dividend bits are spent by the last stage
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QM_SU_DIV_W-1:0] div_end_m;
  wire [QM_SU_DIV_W-1:0] div_end_x_bits;
  wire [QM_SU_DIV_W-1:0] div_end_y_bits;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [QM_SU_RES_W-1:0] div_end_x_ws;
  wire [QM_SU_RES_W-1:0] div_end_x_wc;
  wire [QM_SU_QUO_W-1:0] div_end_x_pos;
  wire [QM_SU_QUO_W-1:0] div_end_x_neg;
  wire [QM_SU_RES_W-1:0] div_end_y_ws;
  wire [QM_SU_RES_W-1:0] div_end_y_wc;
  wire [QM_SU_QUO_W-1:0] div_end_y_pos;
  wire [QM_SU_QUO_W-1:0] div_end_y_neg;

  qm_setup_div #(
      .FIRST (0),
      .STAGES(SRT_STAGES / 2)
  ) u_div_hi (
      .clk       (clk),
      .en        (adv),
      .m_in      (m_s13),
      .x_ws_in   (x_ws_s13),
      .x_wc_in   (51'd0),
      .x_bits_in (x_bits_s13),
      .x_pos_in  (55'd0),
      .x_neg_in  (55'd0),
      .y_ws_in   (y_ws_s13),
      .y_wc_in   (51'd0),
      .y_bits_in (y_bits_s13),
      .y_pos_in  (55'd0),
      .y_neg_in  (55'd0),
      .m_out     (div_mid_m),
      .x_ws_out  (div_mid_x_ws),
      .x_wc_out  (div_mid_x_wc),
      .x_bits_out(div_mid_x_bits),
      .x_pos_out (div_mid_x_pos),
      .x_neg_out (div_mid_x_neg),
      .y_ws_out  (div_mid_y_ws),
      .y_wc_out  (div_mid_y_wc),
      .y_bits_out(div_mid_y_bits),
      .y_pos_out (div_mid_y_pos),
      .y_neg_out (div_mid_y_neg)
  );

  qm_setup_div #(
      .FIRST (SRT_STAGES / 2),
      .STAGES(SRT_STAGES / 2)
  ) u_div_lo (
      .clk       (clk),
      .en        (adv),
      .m_in      (div_mid_m),
      .x_ws_in   (div_mid_x_ws),
      .x_wc_in   (div_mid_x_wc),
      .x_bits_in (div_mid_x_bits),
      .x_pos_in  (div_mid_x_pos),
      .x_neg_in  (div_mid_x_neg),
      .y_ws_in   (div_mid_y_ws),
      .y_wc_in   (div_mid_y_wc),
      .y_bits_in (div_mid_y_bits),
      .y_pos_in  (div_mid_y_pos),
      .y_neg_in  (div_mid_y_neg),
      .m_out     (div_end_m),
      .x_ws_out  (div_end_x_ws),
      .x_wc_out  (div_end_x_wc),
      .x_bits_out(div_end_x_bits),
      .x_pos_out (div_end_x_pos),
      .x_neg_out (div_end_x_neg),
      .y_ws_out  (div_end_y_ws),
      .y_wc_out  (div_end_y_wc),
      .y_bits_out(div_end_y_bits),
      .y_pos_out (div_end_y_pos),
      .y_neg_out (div_end_y_neg)
  );

  // ---------------------------------------------------------------------------
  // Stages 52 to 59: slopes and depth at the tile origin
  // ---------------------------------------------------------------------------
  wire [QM_ZP_W-1:0] za_s59;
  wire [QM_ZP_W-1:0] zb_s59;
  wire [QM_ZP_W-1:0] zc_s59;

  qm_setup_plane u_plane (
      .clk      (clk),
      .en       (adv),
      .x_ws_end (div_end_x_ws),
      .x_wc_end (div_end_x_wc),
      .x_pos_end(div_end_x_pos),
      .x_neg_end(div_end_x_neg),
      .y_ws_end (div_end_y_ws),
      .y_wc_end (div_end_y_wc),
      .y_pos_end(div_end_y_pos),
      .y_neg_end(div_end_y_neg),
      .plane_s55(plane_s55),
      .za_s59   (za_s59),
      .zb_s59   (zb_s59),
      .zc_s59   (zc_s59)
  );

  // ---------------------------------------------------------------------------
  // Output records
  // ---------------------------------------------------------------------------
  wire [QM_KIND_W-1:0] last_kind = header_s59[PH_KIND+:QM_KIND_W];
  wire last_render = header_s59[PH_RENDER];
  wire last_tri = (last_kind == QM_KIND_TRI);

  wire [QM_EDGE_W-1:0] edge0 = {
    {4{payload_s59[PL_C0+51]}},
    payload_s59[PL_C0+:52],
    payload_s59[PL_B0+24],
    payload_s59[PL_B0+:25],
    payload_s59[PL_A0+24],
    payload_s59[PL_A0+:25]
  };
  wire [QM_EDGE_W-1:0] edge1 = {
    {4{payload_s59[PL_C1+51]}},
    payload_s59[PL_C1+:52],
    payload_s59[PL_B1+24],
    payload_s59[PL_B1+:25],
    payload_s59[PL_A1+24],
    payload_s59[PL_A1+:25]
  };
  wire [QM_EDGE_W-1:0] edge2 = {
    {4{payload_s59[PL_C2+51]}},
    payload_s59[PL_C2+:52],
    payload_s59[PL_B2+24],
    payload_s59[PL_B2+:25],
    payload_s59[PL_A2+24],
    payload_s59[PL_A2+:25]
  };
  wire [3*QM_EDGE_W-1:0] edges = last_tri ? {edge2, edge1, edge0} : {3 * QM_EDGE_W{1'b0}};
  wire [3*QM_ZP_W+2*QM_Z_W-1:0] plane = last_tri ?
      {header_s59[PH_ZMIN+:2*QM_Z_W],
       zc_s59,
       zb_s59,
       za_s59} : {(3 * QM_ZP_W + 2 * QM_Z_W) {1'b0}};

  wire [QM_SU_W-1:0] render_rec = {plane, edges, header_s59[PH_CTX+:67], last_kind};
  wire [QM_BE_W-1:0] bin_rec = {
    edges, header_s59[PH_BOX+:32], header_s59[PH_REF+:32], header_s59[PH_SEQ+:32], last_kind
  };
  wire [QM_SU_W-1:0] last_rec = last_render ? render_rec : {{(QM_SU_W - QM_BE_W) {1'b0}}, bin_rec};

  // ---------------------------------------------------------------------------
  // Output slice
  // ---------------------------------------------------------------------------
  wire last_valid = valid_q[S_LAST];
  wire out_ready = out_render_q ? su_ra_ready : su_bw_ready;
  wire out_fire = out_valid_q && out_ready;
  wire push = last_valid && adv;
  wire next_valid = push || skid_valid_q;
  wire next_render = skid_valid_q ? skid_render_q : last_render;

  // The port valids have flops of their own, because out_valid_q also
  // enables every bit of the output record. They and take_q also make
  // su_idle, for the same reason.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      ra_valid_q   <= 1'b0;
      bw_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
      take_q       <= 1'b1;
    end else if (ax_abort) begin
      out_valid_q  <= 1'b0;
      ra_valid_q   <= 1'b0;
      bw_valid_q   <= 1'b0;
      skid_valid_q <= 1'b0;
      take_q       <= 1'b1;
    end else begin
      if (!out_valid_q || out_fire) begin
        out_valid_q  <= next_valid;
        ra_valid_q   <= next_valid && next_render;
        bw_valid_q   <= next_valid && !next_render;
        skid_valid_q <= 1'b0;
        take_q       <= 1'b1;
      end else if (push) begin
        skid_valid_q <= 1'b1;
        take_q       <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!out_valid_q || out_fire) begin
      out_data_q   <= skid_valid_q ? skid_data_q : last_rec;
      out_render_q <= next_render;
    end
    if (push && out_valid_q && !out_ready) begin
      skid_data_q   <= last_rec;
      skid_render_q <= last_render;
    end
  end

  assign su_ra_valid = ra_valid_q;
  assign su_bw_valid = bw_valid_q;
  assign su_ra_data  = out_data_q;
  assign su_bw_data  = out_data_q[QM_BE_W-1:0];
  assign su_idle     = !(|valid_q) && !ra_valid_q && !bw_valid_q && take_q;

endmodule
