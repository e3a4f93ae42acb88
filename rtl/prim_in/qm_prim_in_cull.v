// =============================================================================
// qm_prim_in_cull.v : exact area, facing, culling and tile box
// =============================================================================

module qm_prim_in_cull (
    clk,
    rst_n,
    flush,
    cfg_width,
    cfg_height,
    in_valid,
    in_kind,
    in_verts,
    in_seq,
    in_state,
    st_entry,
    out_valid,
    out_keep,
    out_cull,
    out_rec,
    busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire [QM_PCOORD_W-1:0] cfg_width;
  input wire [QM_PCOORD_W-1:0] cfg_height;
  input wire in_valid;
  input wire [QM_KIND_W-1:0] in_kind;
  input wire [QM_TRI_VERT_W-1:0] in_verts;
  input wire [QM_SEQ_W-1:0] in_seq;
  input wire [QM_STATE_W-1:0] in_state;
  input wire [QM_STE_ZTEST-1:0] st_entry;
  output reg out_valid;
  output reg out_keep;
  output reg [QM_CULL_CAUSE_W-1:0] out_cull;
  output wire [QM_PR_TX0_LSB-1:0] out_rec;
  output wire busy;

  // Packed state entry, read one cycle after issue
  localparam integer STE_CULL_LSB = 0;
  localparam integer STE_FRONTCW = 2;
  localparam integer STE_SCIS_EN = 3;
  localparam integer STE_SX0_LSB = 4;
  localparam integer STE_SY0_LSB = 18;
  localparam integer STE_SX1_LSB = 32;
  localparam integer STE_SY1_LSB = 46;

  // Product split: low pieces unsigned, high pieces signed
  localparam integer DIFF_W = QM_VTX_W + 1;
  localparam integer LO_W = 13;
  localparam integer HI_W = DIFF_W - LO_W;
  localparam integer HH_W = 2 * HI_W;
  localparam integer HL_W = HI_W + LO_W + 1;
  localparam integer LL_W = 2 * LO_W;
  localparam integer MID_W = HL_W + 1;
  localparam integer MD_W = MID_W + 1;
  localparam integer L_W = LL_W + 2;
  localparam integer H_W = HH_W + 3;
  localparam integer PIX_W = QM_VTX_W - QM_SUBPIX_BITS;
  localparam integer BND_W = PIX_W + 1;

  localparam integer REC_KIND_LSB = 0;
  localparam integer REC_VERT_LSB = 3;
  localparam integer REC_SEQ_LSB = 219;
  localparam integer REC_STATE_LSB = 251;
  localparam integer REC_FRONT_LSB = 259;
  localparam integer REC_BOX_LSB = 260;

  localparam integer STAGES = 7;

  // ---------------------------------------------------------------------------
  // Payload shift register, stages 1 to 7
  // ---------------------------------------------------------------------------
  reg     [STAGES:1] vld_q;
  reg     [STAGES:1] tri_q;
  reg     [     2:0] kind_q [1:STAGES];
  reg     [   215:0] verts_q[1:STAGES];
  reg     [    31:0] seq_q  [1:STAGES];
  reg     [     7:0] state_q[1:STAGES];

  integer            s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_q <= {STAGES{1'b0}};
      tri_q <= {STAGES{1'b0}};
    end else if (flush) begin
      vld_q <= {STAGES{1'b0}};
      tri_q <= {STAGES{1'b0}};
    end else begin
      vld_q <= {vld_q[STAGES-1:1], in_valid};
      tri_q <= {tri_q[STAGES-1:1], in_valid && (in_kind == QM_KIND_TRI)};
    end
  end

  always @(posedge clk) begin
    kind_q[1]  <= in_kind;
    verts_q[1] <= in_verts;
    seq_q[1]   <= in_seq;
    state_q[1] <= in_state;
    for (s = 2; s <= STAGES; s = s + 1) begin
      kind_q[s]  <= kind_q[s-1];
      verts_q[s] <= verts_q[s-1];
      seq_q[s]   <= seq_q[s-1];
      state_q[s] <= state_q[s-1];
    end
  end

  assign busy = |tri_q;

  // ---------------------------------------------------------------------------
  // Stage 1: edge differences, vertex order, bounds
  // ---------------------------------------------------------------------------
  wire signed [QM_VTX_W-1:0] x0 = verts_q[1][QM_BEAT_V0_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] y0 = verts_q[1][QM_BEAT_V0_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] x1 = verts_q[1][QM_BEAT_V1_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] y1 = verts_q[1][QM_BEAT_V1_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] x2 = verts_q[1][QM_BEAT_V2_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire signed [QM_VTX_W-1:0] y2 = verts_q[1][QM_BEAT_V2_LSB+QM_VERT_Y_LSB+:QM_VTX_W];

  wire        [        13:0] sx0 = st_entry[STE_SX0_LSB+:14];
  wire        [        13:0] sy0 = st_entry[STE_SY0_LSB+:14];
  wire        [        13:0] sx1 = st_entry[STE_SX1_LSB+:14];
  wire        [        13:0] sy1 = st_entry[STE_SY1_LSB+:14];
  wire                       scis_en = st_entry[STE_SCIS_EN];

  reg signed  [  DIFF_W-1:0] dx1_s2;
  reg signed  [  DIFF_W-1:0] dx2_s2;
  reg signed  [  DIFF_W-1:0] dy1_s2;
  reg signed  [  DIFF_W-1:0] dy2_s2;
  reg         [         2:0] xlt_s2;
  reg         [         2:0] ylt_s2;
  reg         [        13:0] lox_s2;
  reg         [        13:0] loy_s2;
  reg         [        13:0] hix_excl_s2;
  reg         [        13:0] hiy_excl_s2;
  reg         [         1:0] cull_s2;
  reg                        frontcw_s2;

  always @(posedge clk) begin
    dx1_s2      <= {x1[QM_VTX_W-1], x1} - {x0[QM_VTX_W-1], x0};
    dx2_s2      <= {x2[QM_VTX_W-1], x2} - {x0[QM_VTX_W-1], x0};
    dy1_s2      <= {y1[QM_VTX_W-1], y1} - {y0[QM_VTX_W-1], y0};
    dy2_s2      <= {y2[QM_VTX_W-1], y2} - {y0[QM_VTX_W-1], y0};
    xlt_s2      <= {x1 < x2, x0 < x2, x0 < x1};
    ylt_s2      <= {y1 < y2, y0 < y2, y0 < y1};
    lox_s2      <= scis_en ? sx0 : 14'd0;
    loy_s2      <= scis_en ? sy0 : 14'd0;
    hix_excl_s2 <= (scis_en && (sx1 < cfg_width)) ? sx1 : cfg_width;
    hiy_excl_s2 <= (scis_en && (sy1 < cfg_height)) ? sy1 : cfg_height;
    cull_s2     <= st_entry[STE_CULL_LSB+:2];
    frontcw_s2  <= st_entry[STE_FRONTCW];
  end

  // ---------------------------------------------------------------------------
  // Stage 2: partial products, vertex box
  // ---------------------------------------------------------------------------
  wire signed [    HI_W-1:0] dx1_hi = dx1_s2[DIFF_W-1:LO_W];
  wire signed [    HI_W-1:0] dx2_hi = dx2_s2[DIFF_W-1:LO_W];
  wire signed [    HI_W-1:0] dy1_hi = dy1_s2[DIFF_W-1:LO_W];
  wire signed [    HI_W-1:0] dy2_hi = dy2_s2[DIFF_W-1:LO_W];
  wire signed [      LO_W:0] dx1_lo = {1'b0, dx1_s2[LO_W-1:0]};
  wire signed [      LO_W:0] dx2_lo = {1'b0, dx2_s2[LO_W-1:0]};
  wire signed [      LO_W:0] dy1_lo = {1'b0, dy1_s2[LO_W-1:0]};
  wire signed [      LO_W:0] dy2_lo = {1'b0, dy2_s2[LO_W-1:0]};

  wire        [QM_VTX_W-1:0] vx0 = verts_q[2][QM_BEAT_V0_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire        [QM_VTX_W-1:0] vy0 = verts_q[2][QM_BEAT_V0_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
  wire        [QM_VTX_W-1:0] vx1 = verts_q[2][QM_BEAT_V1_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire        [QM_VTX_W-1:0] vy1 = verts_q[2][QM_BEAT_V1_LSB+QM_VERT_Y_LSB+:QM_VTX_W];
  wire        [QM_VTX_W-1:0] vx2 = verts_q[2][QM_BEAT_V2_LSB+QM_VERT_X_LSB+:QM_VTX_W];
  wire        [QM_VTX_W-1:0] vy2 = verts_q[2][QM_BEAT_V2_LSB+QM_VERT_Y_LSB+:QM_VTX_W];

  // Order bits are {v1 < v2, v0 < v2, v0 < v1}
  wire        [QM_VTX_W-1:0] xmin = (xlt_s2[0] && xlt_s2[1]) ? vx0 : (xlt_s2[2] ? vx1 : vx2);
  wire        [QM_VTX_W-1:0] xmax = (!xlt_s2[0] && !xlt_s2[1]) ? vx0 : (!xlt_s2[2] ? vx1 : vx2);
  wire        [QM_VTX_W-1:0] ymin = (ylt_s2[0] && ylt_s2[1]) ? vy0 : (ylt_s2[2] ? vy1 : vy2);
  wire        [QM_VTX_W-1:0] ymax = (!ylt_s2[0] && !ylt_s2[1]) ? vy0 : (!ylt_s2[2] ? vy1 : vy2);

  reg signed  [    HH_W-1:0] hh1_s3;
  reg signed  [    HL_W-1:0] hl1_s3;
  reg signed  [    HL_W-1:0] lh1_s3;
  reg         [    LL_W-1:0] ll1_s3;
  reg signed  [    HH_W-1:0] hh2_s3;
  reg signed  [    HL_W-1:0] hl2_s3;
  reg signed  [    HL_W-1:0] lh2_s3;
  reg         [    LL_W-1:0] ll2_s3;
  reg signed  [   BND_W-1:0] pxmin_s3;
  reg signed  [   BND_W-1:0] pxmax_s3;
  reg signed  [   BND_W-1:0] pymin_s3;
  reg signed  [   BND_W-1:0] pymax_s3;
  reg signed  [   BND_W-1:0] lox_s3;
  reg signed  [   BND_W-1:0] loy_s3;
  reg signed  [   BND_W-1:0] hix_s3;
  reg signed  [   BND_W-1:0] hiy_s3;
  reg         [         1:0] cull_s3;
  reg                        frontcw_s3;

  // area2 = dx1 * dy2 - dx2 * dy1
  always @(posedge clk) begin
    hh1_s3     <= dx1_hi * dy2_hi;
    hl1_s3     <= dx1_hi * dy2_lo;
    lh1_s3     <= dx1_lo * dy2_hi;
    ll1_s3     <= dx1_s2[LO_W-1:0] * dy2_s2[LO_W-1:0];
    hh2_s3     <= dx2_hi * dy1_hi;
    hl2_s3     <= dx2_hi * dy1_lo;
    lh2_s3     <= dx2_lo * dy1_hi;
    ll2_s3     <= dx2_s2[LO_W-1:0] * dy1_s2[LO_W-1:0];
    pxmin_s3   <= {xmin[QM_VTX_W-1], xmin[QM_VTX_W-1:QM_SUBPIX_BITS]};
    pxmax_s3   <= {xmax[QM_VTX_W-1], xmax[QM_VTX_W-1:QM_SUBPIX_BITS]};
    pymin_s3   <= {ymin[QM_VTX_W-1], ymin[QM_VTX_W-1:QM_SUBPIX_BITS]};
    pymax_s3   <= {ymax[QM_VTX_W-1], ymax[QM_VTX_W-1:QM_SUBPIX_BITS]};
    lox_s3     <= {3'b000, lox_s2};
    loy_s3     <= {3'b000, loy_s2};
    hix_s3     <= {3'b000, hix_excl_s2} - 17'sd1;
    hiy_s3     <= {3'b000, hiy_excl_s2} - 17'sd1;
    cull_s3    <= cull_s2;
    frontcw_s3 <= frontcw_s2;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: middle sums, pixel box
  // ---------------------------------------------------------------------------
  reg signed [ HH_W-1:0] hh1_s4;
  reg signed [ HH_W-1:0] hh2_s4;
  reg signed [MID_W-1:0] mid1_s4;
  reg signed [MID_W-1:0] mid2_s4;
  reg        [ LL_W-1:0] ll1_s4;
  reg        [ LL_W-1:0] ll2_s4;
  reg signed [BND_W-1:0] bx0_s4;
  reg signed [BND_W-1:0] bx1_s4;
  reg signed [BND_W-1:0] by0_s4;
  reg signed [BND_W-1:0] by1_s4;
  reg        [      1:0] cull_s4;
  reg                    frontcw_s4;

  always @(posedge clk) begin
    hh1_s4     <= hh1_s3;
    hh2_s4     <= hh2_s3;
    mid1_s4    <= {hl1_s3[HL_W-1], hl1_s3} + {lh1_s3[HL_W-1], lh1_s3};
    mid2_s4    <= {hl2_s3[HL_W-1], hl2_s3} + {lh2_s3[HL_W-1], lh2_s3};
    ll1_s4     <= ll1_s3;
    ll2_s4     <= ll2_s3;
    bx0_s4     <= (pxmin_s3 > lox_s3) ? pxmin_s3 : lox_s3;
    bx1_s4     <= (pxmax_s3 < hix_s3) ? pxmax_s3 : hix_s3;
    by0_s4     <= (pymin_s3 > loy_s3) ? pymin_s3 : loy_s3;
    by1_s4     <= (pymax_s3 < hiy_s3) ? pymax_s3 : hiy_s3;
    cull_s4    <= cull_s3;
    frontcw_s4 <= frontcw_s3;
  end

  // Outside the target whatever the scissor
  wire signed [BND_W-1:0] width_s3 = {3'b000, cfg_width};
  wire signed [BND_W-1:0] height_s3 = {3'b000, cfg_height};
  reg                     off_s4;

  always @(posedge clk) begin
    off_s4 <= pxmax_s3[BND_W-1] || pymax_s3[BND_W-1] || (pxmin_s3 >= width_s3) ||
        (pymin_s3 >= height_s3);
  end

  // ---------------------------------------------------------------------------
  // Stage 4: differences of the pieces, empty box
  // ---------------------------------------------------------------------------
  reg signed [HH_W:0] adh_s5;
  reg signed [MD_W-1:0] md_s5;
  reg signed [LL_W:0] adl_s5;
  reg [4*QM_TCOORD_W-1:0] box_s5;
  reg empty_s5;
  reg off_s5;
  reg [1:0] cull_s5;
  reg frontcw_s5;

  always @(posedge clk) begin
    adh_s5 <= {hh1_s4[HH_W-1], hh1_s4} - {hh2_s4[HH_W-1], hh2_s4};
    md_s5 <= {mid1_s4[MID_W-1], mid1_s4} - {mid2_s4[MID_W-1], mid2_s4};
    adl_s5 <= {1'b0, ll1_s4} - {1'b0, ll2_s4};
    empty_s5 <= (bx0_s4 > bx1_s4) || (by0_s4 > by1_s4);
    off_s5 <= off_s4;
    box_s5 <= {
      by1_s4[QM_TILE_LOG2+:QM_TCOORD_W],
      bx1_s4[QM_TILE_LOG2+:QM_TCOORD_W],
      by0_s4[QM_TILE_LOG2+:QM_TCOORD_W],
      bx0_s4[QM_TILE_LOG2+:QM_TCOORD_W]
    };
    cull_s5 <= cull_s4;
    frontcw_s5 <= frontcw_s4;
  end

  // ---------------------------------------------------------------------------
  // Stage 5: area2 = H * 2^26 + L
  // ---------------------------------------------------------------------------
  wire signed [L_W-1:0] md_lo_shift = {2'b00, md_s5[LO_W-1:0], {LO_W{1'b0}}};
  wire signed [H_W-1:0] md_hi = {{(H_W - MD_W + LO_W) {md_s5[MD_W-1]}}, md_s5[MD_W-1:LO_W]};

  reg signed [L_W-1:0] l_s6;
  reg signed [H_W-1:0] h_s6;
  reg [4*QM_TCOORD_W-1:0] box_s6;
  reg empty_s6;
  reg off_s6;
  reg [1:0] cull_s6;
  reg frontcw_s6;

  always @(posedge clk) begin
    l_s6       <= {adl_s5[LL_W], adl_s5} + md_lo_shift;
    h_s6       <= {{(H_W - HH_W - 1) {adh_s5[HH_W]}}, adh_s5} + md_hi;
    box_s6     <= box_s5;
    empty_s6   <= empty_s5;
    off_s6     <= off_s5;
    cull_s6    <= cull_s5;
    frontcw_s6 <= frontcw_s5;
  end

  // ---------------------------------------------------------------------------
  // Stage 6: fold the carry of L into H
  // ---------------------------------------------------------------------------
  wire signed [H_W-1:0] l_carry = {{(H_W - 2) {l_s6[L_W-1]}}, l_s6[L_W-1:LL_W]};

  reg signed [H_W-1:0] hc_s7;
  reg lr_nz_s7;
  reg [4*QM_TCOORD_W-1:0] box_s7;
  reg empty_s7;
  reg off_s7;
  reg [1:0] cull_s7;
  reg frontcw_s7;

  always @(posedge clk) begin
    hc_s7      <= h_s6 + l_carry;
    lr_nz_s7   <= |l_s6[LL_W-1:0];
    box_s7     <= box_s6;
    empty_s7   <= empty_s6;
    off_s7     <= off_s6;
    cull_s7    <= cull_s6;
    frontcw_s7 <= frontcw_s6;
  end

  // ---------------------------------------------------------------------------
  // Stage 7: facing and cull decision
  // ---------------------------------------------------------------------------
  wire         area_neg = hc_s7[H_W-1];
  wire         area_zero = (hc_s7 == {H_W{1'b0}}) && !lr_nz_s7;
  wire         front = frontcw_s7 ? (!area_neg && !area_zero) : area_neg;
  wire         face_cull = front ? cull_s7[1] : cull_s7[0];
  wire         culled = area_zero || face_cull || empty_s7;
  wire         cull_face = !area_zero && face_cull;
  wire         cull_guard = !area_zero && !face_cull && empty_s7 && off_s7;
  wire         cull_scissor = !area_zero && !face_cull && empty_s7 && !off_s7;

  reg  [291:0] rec_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_keep  <= 1'b0;
      out_cull  <= 4'd0;
    end else if (flush) begin
      out_valid <= 1'b0;
      out_keep  <= 1'b0;
      out_cull  <= 4'd0;
    end else begin
      out_valid <= vld_q[STAGES];
      out_keep  <= vld_q[STAGES] && !(tri_q[STAGES] && culled);
      out_cull  <= tri_q[STAGES] ? {cull_scissor, cull_guard, cull_face, area_zero} : 4'd0;
    end
  end

  // Tokens leave with every field but the kind cleared
  always @(posedge clk) begin
    rec_q                          <= {292{1'b0}};
    rec_q[REC_KIND_LSB+:QM_KIND_W] <= kind_q[STAGES];
    if (tri_q[STAGES]) begin
      rec_q[REC_VERT_LSB+:3*QM_VERT_W]  <= verts_q[STAGES];
      rec_q[REC_SEQ_LSB+:QM_SEQ_W]      <= seq_q[STAGES];
      rec_q[REC_STATE_LSB+:QM_STATE_W]  <= state_q[STAGES];
      rec_q[REC_FRONT_LSB]              <= front;
      rec_q[REC_BOX_LSB+:4*QM_TCOORD_W] <= box_s7;
    end
  end

  assign out_rec = rec_q;

endmodule
