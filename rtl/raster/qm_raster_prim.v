// =============================================================================
// qm_raster_prim.v : primitive state lookup and block edge tests
// =============================================================================

module qm_raster_prim (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_width,
    ax_cfg_height,
    ax_st_valid,
    ax_st_index,
    ax_st_data,
    su_ra_valid,
    su_ra_ready,
    su_ra_data,
    prim_valid,
    prim_ready,
    prim_job,
    prim_edge_blks,
    prim_zlo,
    prim_zhi,
    prim_zfunc,
    prim_can_reject,
    prim_zwrite,
    prim_zout,
    prim_busy
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire ax_st_valid;
  input wire [QM_STATE_W-1:0] ax_st_index;
  input wire [QM_STE_W-1:0] ax_st_data;
  input wire su_ra_valid;
  output wire su_ra_ready;
  input wire [QM_SU_W-1:0] su_ra_data;
  output wire prim_valid;
  input wire prim_ready;
  output wire [RA_JB_W-1:0] prim_job;
  output wire [RA_BLOCKS-1:0] prim_edge_blks;
  output wire [QM_Z_W-1:0] prim_zlo;
  output wire [QM_Z_W-1:0] prim_zhi;
  output wire [QM_CMP_W-1:0] prim_zfunc;
  output wire prim_can_reject;
  output wire prim_zwrite;
  output wire prim_zout;
  output wire prim_busy;


  // ---------------------------------------------------------------------------
  // State table
  // ---------------------------------------------------------------------------
  wire st_front_keep =
      (ax_st_data[QM_STE_SFRONT_LSB+QM_SF_FAIL_LSB+:3] == QM_SOP_KEEP) &&
      (ax_st_data[QM_STE_SFRONT_LSB+QM_SF_ZFAIL_LSB+:3] == QM_SOP_KEEP);
  wire st_back_keep =
      (ax_st_data[QM_STE_SBACK_LSB+QM_SF_FAIL_LSB+:3] == QM_SOP_KEEP) &&
      (ax_st_data[QM_STE_SBACK_LSB+QM_SF_ZFAIL_LSB+:3] == QM_SOP_KEEP);

  wire [RA_ST_W-1:0] st_wr_data;
  assign st_wr_data[RA_ST_SCIS_EN] = ax_st_data[QM_STE_SCIS_EN];
  assign st_wr_data[RA_ST_SX0_LSB+:QM_PCOORD_W] = ax_st_data[QM_STE_SX0_LSB+:QM_PCOORD_W];
  assign st_wr_data[RA_ST_SY0_LSB+:QM_PCOORD_W] = ax_st_data[QM_STE_SY0_LSB+:QM_PCOORD_W];
  assign st_wr_data[RA_ST_SX1_LSB+:QM_PCOORD_W] = ax_st_data[QM_STE_SX1_LSB+:QM_PCOORD_W];
  assign st_wr_data[RA_ST_SY1_LSB+:QM_PCOORD_W] = ax_st_data[QM_STE_SY1_LSB+:QM_PCOORD_W];
  assign st_wr_data[RA_ST_ZTEST] = ax_st_data[QM_STE_ZTEST];
  assign st_wr_data[RA_ST_ZFUNC_LSB+:3] = ax_st_data[QM_STE_ZFUNC_LSB+:3];
  assign st_wr_data[RA_ST_ZWRITE] = ax_st_data[QM_STE_ZWRITE];
  assign st_wr_data[RA_ST_STEN_EN] = ax_st_data[QM_STE_STEN_EN];
  assign st_wr_data[RA_ST_FKEEP] = st_front_keep;
  assign st_wr_data[RA_ST_BKEEP] = st_back_keep;
  assign st_wr_data[RA_ST_ZOUT] = ax_st_data[QM_STE_ZOUT];

  wire               in_fire;
  wire [QM_SU_W-1:0] in_data;
  wire [RA_ST_W-1:0] st_rd_data;

  qm_ram_1r1w #(
      .DEPTH (QM_STATES),
      .WIDTH (RA_ST_W),
      .MASK_W(1)
  ) u_state (
      .clk    (clk),
      .wr_en  (ax_st_valid),
      .wr_addr(ax_st_index),
      .wr_data(st_wr_data),
      .wr_mask(1'b1),
      .rd_en  (in_fire),
      .rd_addr(in_data[QM_SU_STATE_LSB+:QM_STATE_W]),
      .rd_data(st_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------
  reg  p1_valid_q;
  reg  p2_valid_q;
  reg  p3_valid_q;
  reg  p4_valid_q;
  reg  p5_valid_q;
  wire advance = !p5_valid_q || prim_ready;

  // Ready stays low until the first cycle out of reset
  reg  run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Input slice
  // ---------------------------------------------------------------------------
  // The ready to qm_setup comes from an inverted copy of the slice's skid
  // flop, which selects every data bit. Otherwise it would follow the stall
  // chain back from the stamp output.
  reg                slice_valid_q;
  reg                slice_skid_q;
  reg                slice_ready_q;
  reg  [QM_SU_W-1:0] slice_data_q;
  reg  [QM_SU_W-1:0] slice_skid_data_q;

  wire               su_fire = su_ra_valid && su_ra_ready;
  wire               slice_take = !slice_valid_q || advance;

  assign su_ra_ready = run_q && slice_ready_q && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_q <= 1'b0;
      slice_skid_q  <= 1'b0;
      slice_ready_q <= 1'b1;
    end else if (ax_abort) begin
      slice_valid_q <= 1'b0;
      slice_skid_q  <= 1'b0;
      slice_ready_q <= 1'b1;
    end else if (slice_take) begin
      slice_valid_q <= su_fire || slice_skid_q;
      slice_skid_q  <= 1'b0;
      slice_ready_q <= 1'b1;
    end else if (su_fire) begin
      slice_skid_q  <= 1'b1;
      slice_ready_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (slice_take) slice_data_q <= slice_skid_q ? slice_skid_data_q : su_ra_data;
    if (su_fire && !slice_take) slice_skid_data_q <= su_ra_data;
  end

  assign in_fire = slice_valid_q && advance && !ax_abort;
  assign in_data = slice_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else if (ax_abort) begin
      p1_valid_q <= 1'b0;
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
      p4_valid_q <= 1'b0;
      p5_valid_q <= 1'b0;
    end else if (advance) begin
      p1_valid_q <= in_fire;
      p2_valid_q <= p1_valid_q;
      p3_valid_q <= p2_valid_q;
      p4_valid_q <= p3_valid_q;
      p5_valid_q <= p4_valid_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: clamp edges, clip box, small multiples
  // ---------------------------------------------------------------------------
  reg [QM_SU_W-1:0] p1_data_s1;

  always @(posedge clk) begin
    if (advance) p1_data_s1 <= in_data;
  end

  wire [QM_TCOORD_W-1:0] p1_tx = p1_data_s1[QM_SU_TX_LSB+:QM_TCOORD_W];
  wire [QM_TCOORD_W-1:0] p1_ty = p1_data_s1[QM_SU_TY_LSB+:QM_TCOORD_W];
  wire p1_scis = st_rd_data[RA_ST_SCIS_EN];

  // Tile-relative bound, clamped to 0..32
  function automatic [RA_BOX_W-1:0] rel_bound(input [QM_PCOORD_W-1:0] coord,
                                              input [QM_TCOORD_W-1:0] tile);
    reg signed [QM_PCOORD_W+1:0] diff;
    begin
      diff = $signed({2'b00, coord}) - $signed({3'b000, tile, {QM_TILE_LOG2{1'b0}}});
      if (diff < 0) rel_bound = {RA_BOX_W{1'b0}};
      else if (diff > $signed(QM_TILE_PX[QM_PCOORD_W+1:0])) rel_bound = QM_TILE_PX[RA_BOX_W-1:0];
      else rel_bound = diff[RA_BOX_W-1:0];
    end
  endfunction

  function automatic [RA_BOX_W-1:0] min_bound(input [RA_BOX_W-1:0] a, input [RA_BOX_W-1:0] b);
    min_bound = (a < b) ? a : b;
  endfunction

  wire [RA_BOX_W-1:0] p1_xrt = rel_bound(ax_cfg_width, p1_tx);
  wire [RA_BOX_W-1:0] p1_yrt = rel_bound(ax_cfg_height, p1_ty);
  wire [RA_BOX_W-1:0] p1_sx0 = rel_bound(st_rd_data[RA_ST_SX0_LSB+:QM_PCOORD_W], p1_tx);
  wire [RA_BOX_W-1:0] p1_sy0 = rel_bound(st_rd_data[RA_ST_SY0_LSB+:QM_PCOORD_W], p1_ty);
  wire [RA_BOX_W-1:0] p1_sx1 = rel_bound(st_rd_data[RA_ST_SX1_LSB+:QM_PCOORD_W], p1_tx);
  wire [RA_BOX_W-1:0] p1_sy1 = rel_bound(st_rd_data[RA_ST_SY1_LSB+:QM_PCOORD_W], p1_ty);

  wire [RA_BOX_W-1:0] p1_xlo = p1_scis ? p1_sx0 : {RA_BOX_W{1'b0}};
  wire [RA_BOX_W-1:0] p1_ylo = p1_scis ? p1_sy0 : {RA_BOX_W{1'b0}};
  wire [RA_BOX_W-1:0] p1_xhi = p1_scis ? min_bound(p1_xrt, p1_sx1) : p1_xrt;
  wire [RA_BOX_W-1:0] p1_yhi = p1_scis ? min_bound(p1_yrt, p1_sy1) : p1_yrt;

  // Depth bounds of the primitive, which hold every sample depth of the plane
  wire [QM_Z_W-1:0] p1_zlo = p1_data_s1[QM_SU_ZMIN_LSB+:QM_Z_W];
  wire [QM_Z_W-1:0] p1_zhi = p1_data_s1[QM_SU_ZMAX_LSB+:QM_Z_W];

  wire p1_front = p1_data_s1[QM_SU_FRONT_LSB];
  wire p1_keep = p1_front ? st_rd_data[RA_ST_FKEEP] : st_rd_data[RA_ST_BKEEP];
  wire p1_can_reject = st_rd_data[RA_ST_ZTEST] && !st_rd_data[RA_ST_ZOUT] &&
                       (!st_rd_data[RA_ST_STEN_EN] || p1_keep);

  // Edge constant limited to 2^40 in magnitude, which keeps its sign over the
  // tile because every product term stays below 2^39.
  localparam [RA_EC_W-1:0] EDGE_LIMIT = {
    {(RA_EC_W - RA_EC_LIMIT - 1) {1'b0}}, 1'b1, {RA_EC_LIMIT{1'b0}}
  };

  function automatic [RA_EC_W-1:0] limit_edge(input [QM_EDGE_C_W-1:0] c);
    if (c[QM_EDGE_C_W-1:RA_EC_LIMIT] == {(QM_EDGE_C_W - RA_EC_LIMIT) {c[QM_EDGE_C_W-1]}})
      limit_edge = c[RA_EC_W-1:0];
    else if (c[QM_EDGE_C_W-1]) limit_edge = -EDGE_LIMIT;
    else limit_edge = EDGE_LIMIT;
  endfunction

  function automatic [RA_EC_W-1:0] extend(input [QM_EDGE_AB_W-1:0] value);
    extend = {{(RA_EC_W - QM_EDGE_AB_W) {value[QM_EDGE_AB_W-1]}}, value};
  endfunction

  // The best corner of a block for an edge is the larger coordinate when the
  // coefficient is positive. Its term is split as A (2048 k) + A (corner),
  // with the corner at 2016 (2048 - 32) or at 32.
  reg     [RA_EC_W-1:0] p1_cclamp[0:2];
  reg     [RA_EC_W-1:0] p1_a     [0:2];
  reg     [RA_EC_W-1:0] p1_a3    [0:2];
  reg     [RA_EC_W-1:0] p1_acorn [0:2];
  reg     [RA_EC_W-1:0] p1_b     [0:2];
  reg     [RA_EC_W-1:0] p1_b3    [0:2];
  reg     [RA_EC_W-1:0] p1_bcorn [0:2];

  integer               e;
  always @(*) begin
    for (e = 0; e < 3; e = e + 1) begin
      p1_cclamp[e] = limit_edge(p1_data_s1[QM_SU_E0_LSB+e*QM_EDGE_W+QM_EDGE_C_LSB+:QM_EDGE_C_W]);
      p1_a[e] = extend(p1_data_s1[QM_SU_E0_LSB+e*QM_EDGE_W+QM_EDGE_A_LSB+:QM_EDGE_AB_W]);
      p1_b[e] = extend(p1_data_s1[QM_SU_E0_LSB+e*QM_EDGE_W+QM_EDGE_B_LSB+:QM_EDGE_AB_W]);
      p1_a3[e] = p1_a[e] + (p1_a[e] << 1);
      p1_b3[e] = p1_b[e] + (p1_b[e] << 1);
      p1_acorn[e] = p1_a[e][RA_EC_W-1] ? (p1_a[e] << 5) : ((p1_a[e] << 11) - (p1_a[e] << 5));
      p1_bcorn[e] = p1_b[e][RA_EC_W-1] ? (p1_b[e] << 5) : ((p1_b[e] << 11) - (p1_b[e] << 5));
    end
  end

  wire [RA_JB_W-1:0] p1_job;
  assign p1_job[RA_JB_HDR_LSB+:RA_JB_HDR_W] = p1_data_s1[RA_JB_HDR_W-1:0];
  assign p1_job[RA_JB_ZA_LSB+:QM_ZP_W] = p1_data_s1[QM_SU_ZA_LSB+:QM_ZP_W];
  assign p1_job[RA_JB_ZB_LSB+:QM_ZP_W] = p1_data_s1[QM_SU_ZB_LSB+:QM_ZP_W];
  assign p1_job[RA_JB_ZC_LSB+:QM_ZP_W] = p1_data_s1[QM_SU_ZC_LSB+:QM_ZP_W];
  assign p1_job[RA_JB_XLO_LSB+:RA_BOX_W] = p1_xlo;
  assign p1_job[RA_JB_XHI_LSB+:RA_BOX_W] = p1_xhi;
  assign p1_job[RA_JB_YLO_LSB+:RA_BOX_W] = p1_ylo;
  assign p1_job[RA_JB_YHI_LSB+:RA_BOX_W] = p1_yhi;
  assign p1_job[RA_JB_BLKS_LSB+:RA_BLOCKS] = {RA_BLOCKS{1'b0}};

  genvar ge;
  generate
    for (ge = 0; ge < 3; ge = ge + 1) begin : gen_job_edge
      assign p1_job[RA_JB_A0_LSB+ge*RA_JB_EDGE_W+:2*QM_EDGE_AB_W] =
          p1_data_s1[QM_SU_E0_LSB+ge*QM_EDGE_W+:2*QM_EDGE_AB_W];
      assign p1_job[RA_JB_A0_LSB+ge*RA_JB_EDGE_W+2*QM_EDGE_AB_W+:RA_EC_W] = p1_cclamp[ge];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage 2: corner terms per block column and row, block clip mask
  // ---------------------------------------------------------------------------
  reg     [RA_JB_W-1:0] p2_job_s2;
  reg     [ QM_Z_W-1:0] p2_zlo_s2;
  reg     [ QM_Z_W-1:0] p2_zhi_s2;
  reg     [        2:0] p2_zfunc_s2;
  reg                   p2_can_reject_s2;
  reg                   p2_zwrite_s2;
  reg                   p2_zout_s2;
  reg     [RA_EC_W-1:0] p2_c_s2          [0:2];
  reg     [RA_EC_W-1:0] p2_a_s2          [0:2];
  reg     [RA_EC_W-1:0] p2_a3_s2         [0:2];
  reg     [RA_EC_W-1:0] p2_acorn_s2      [0:2];
  reg     [RA_EC_W-1:0] p2_b_s2          [0:2];
  reg     [RA_EC_W-1:0] p2_b3_s2         [0:2];
  reg     [RA_EC_W-1:0] p2_bcorn_s2      [0:2];

  integer               e1;
  always @(posedge clk) begin
    if (advance) begin
      p2_job_s2        <= p1_job;
      p2_zlo_s2        <= p1_zlo;
      p2_zhi_s2        <= p1_zhi;
      p2_zfunc_s2      <= st_rd_data[RA_ST_ZFUNC_LSB+:3];
      p2_can_reject_s2 <= p1_can_reject;
      p2_zwrite_s2     <= st_rd_data[RA_ST_ZTEST] && st_rd_data[RA_ST_ZWRITE];
      p2_zout_s2       <= st_rd_data[RA_ST_ZOUT];
      for (e1 = 0; e1 < 3; e1 = e1 + 1) begin
        p2_c_s2[e1]     <= p1_cclamp[e1];
        p2_a_s2[e1]     <= p1_a[e1];
        p2_a3_s2[e1]    <= p1_a3[e1];
        p2_acorn_s2[e1] <= p1_acorn[e1];
        p2_b_s2[e1]     <= p1_b[e1];
        p2_b3_s2[e1]    <= p1_b3[e1];
        p2_bcorn_s2[e1] <= p1_bcorn[e1];
      end
    end
  end

  // Block offset 2048 k for k = 0 to 3
  function automatic [RA_EC_W-1:0] block_step(input [RA_EC_W-1:0] x1, input [RA_EC_W-1:0] x3,
                                              input integer k);
    case (k)
      0:       block_step = {RA_EC_W{1'b0}};
      1:       block_step = x1 << 11;
      2:       block_step = x1 << 12;
      default: block_step = x3 << 11;
    endcase
  endfunction

  wire [RA_BOX_W-1:0] p2_xlo = p2_job_s2[RA_JB_XLO_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] p2_xhi = p2_job_s2[RA_JB_XHI_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] p2_ylo = p2_job_s2[RA_JB_YLO_LSB+:RA_BOX_W];
  wire [RA_BOX_W-1:0] p2_yhi = p2_job_s2[RA_JB_YHI_LSB+:RA_BOX_W];
  reg [RA_BLOCKS-1:0] p2_box_blks;

  integer bx;
  integer by;
  // Block bounds in pixels, compared in their low RA_BOX_W bits
  /* verilator lint_off UNUSEDSIGNAL */
  integer box_x0;
  integer box_x1;
  integer box_y0;
  integer box_y1;
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (by = 0; by < 4; by = by + 1) begin
      for (bx = 0; bx < 4; bx = bx + 1) begin
        box_x0 = 8 * bx;
        box_x1 = 8 * bx + 8;
        box_y0 = 8 * by;
        box_y1 = 8 * by + 8;
        p2_box_blks[4*by+bx] = (box_x0[RA_BOX_W-1:0] < p2_xhi) && (p2_xlo < box_x1[RA_BOX_W-1:0]) &&
                               (box_y0[RA_BOX_W-1:0] < p2_yhi) && (p2_ylo < box_y1[RA_BOX_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: edge constant plus row term
  // ---------------------------------------------------------------------------
  reg     [  RA_JB_W-1:0] p3_job_s3;
  reg     [RA_BLOCKS-1:0] p3_box_blks_s3;
  reg     [   QM_Z_W-1:0] p3_zlo_s3;
  reg     [   QM_Z_W-1:0] p3_zhi_s3;
  reg     [          2:0] p3_zfunc_s3;
  reg                     p3_can_reject_s3;
  reg                     p3_zwrite_s3;
  reg                     p3_zout_s3;
  reg     [  RA_EC_W-1:0] p3_au_s3         [0:2] [0:3];
  reg     [  RA_EC_W-1:0] p3_bv_s3         [0:2] [0:3];
  reg     [  RA_EC_W-1:0] p3_c_s3          [0:2];

  integer                 e2;
  integer                 k2;
  always @(posedge clk) begin
    if (advance) begin
      p3_job_s3        <= p2_job_s2;
      p3_box_blks_s3   <= p2_box_blks;
      p3_zlo_s3        <= p2_zlo_s2;
      p3_zhi_s3        <= p2_zhi_s2;
      p3_zfunc_s3      <= p2_zfunc_s2;
      p3_can_reject_s3 <= p2_can_reject_s2;
      p3_zwrite_s3     <= p2_zwrite_s2;
      p3_zout_s3       <= p2_zout_s2;
      for (e2 = 0; e2 < 3; e2 = e2 + 1) begin
        p3_c_s3[e2] <= p2_c_s2[e2];
        for (k2 = 0; k2 < 4; k2 = k2 + 1) begin
          p3_au_s3[e2][k2] <= block_step(p2_a_s2[e2], p2_a3_s2[e2], k2) + p2_acorn_s2[e2];
          p3_bv_s3[e2][k2] <= block_step(p2_b_s2[e2], p2_b3_s2[e2], k2) + p2_bcorn_s2[e2];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: edge value at each block's best corner
  // ---------------------------------------------------------------------------
  reg     [  RA_JB_W-1:0] p4_job_s4;
  reg     [RA_BLOCKS-1:0] p4_box_blks_s4;
  reg     [   QM_Z_W-1:0] p4_zlo_s4;
  reg     [   QM_Z_W-1:0] p4_zhi_s4;
  reg     [          2:0] p4_zfunc_s4;
  reg                     p4_can_reject_s4;
  reg                     p4_zwrite_s4;
  reg                     p4_zout_s4;
  reg     [  RA_EC_W-1:0] p4_au_s4         [0:2][0:3];
  reg     [  RA_EC_W-1:0] p4_cb_s4         [0:2][0:3];

  integer                 e3;
  integer                 k3;
  always @(posedge clk) begin
    if (advance) begin
      p4_job_s4        <= p3_job_s3;
      p4_box_blks_s4   <= p3_box_blks_s3;
      p4_zlo_s4        <= p3_zlo_s3;
      p4_zhi_s4        <= p3_zhi_s3;
      p4_zfunc_s4      <= p3_zfunc_s3;
      p4_can_reject_s4 <= p3_can_reject_s3;
      p4_zwrite_s4     <= p3_zwrite_s3;
      p4_zout_s4       <= p3_zout_s3;
      for (e3 = 0; e3 < 3; e3 = e3 + 1) begin
        for (k3 = 0; k3 < 4; k3 = k3 + 1) begin
          p4_cb_s4[e3][k3] <= p3_c_s3[e3] + p3_bv_s3[e3][k3];
          p4_au_s4[e3][k3] <= p3_au_s3[e3][k3];
        end
      end
    end
  end

  reg [RA_BLOCKS-1:0] p4_edge_blks;
  reg [RA_EC_W-1:0] p4_corner;

  integer e4;
  integer b4;
  always @(*) begin
    for (b4 = 0; b4 < RA_BLOCKS; b4 = b4 + 1) begin
      p4_edge_blks[b4] = 1'b1;
      for (e4 = 0; e4 < 3; e4 = e4 + 1) begin
        p4_corner = p4_cb_s4[e4][b4/4] + p4_au_s4[e4][b4%4];
        if (p4_corner[RA_EC_W-1]) p4_edge_blks[b4] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: blocks the edges reach
  // ---------------------------------------------------------------------------
  reg [  RA_JB_W-1:0] p5_job_s5;
  reg [RA_BLOCKS-1:0] p5_blks_s5;
  reg [   QM_Z_W-1:0] p5_zlo_s5;
  reg [   QM_Z_W-1:0] p5_zhi_s5;
  reg [          2:0] p5_zfunc_s5;
  reg                 p5_can_reject_s5;
  reg                 p5_zwrite_s5;
  reg                 p5_zout_s5;

  always @(posedge clk) begin
    if (advance) begin
      p5_job_s5        <= p4_job_s4;
      p5_blks_s5       <= p4_edge_blks & p4_box_blks_s4;
      p5_zlo_s5        <= p4_zlo_s4;
      p5_zhi_s5        <= p4_zhi_s4;
      p5_zfunc_s5      <= p4_zfunc_s4;
      p5_can_reject_s5 <= p4_can_reject_s4;
      p5_zwrite_s5     <= p4_zwrite_s4;
      p5_zout_s5       <= p4_zout_s4;
    end
  end

  assign prim_valid = p5_valid_q;
  assign prim_job = p5_job_s5;
  assign prim_edge_blks = p5_blks_s5;
  assign prim_zlo = p5_zlo_s5;
  assign prim_zhi = p5_zhi_s5;
  assign prim_zfunc = p5_zfunc_s5;
  assign prim_can_reject = p5_can_reject_s5;
  assign prim_zwrite = p5_zwrite_s5;
  assign prim_zout = p5_zout_s5;
  assign prim_busy       = slice_valid_q || p1_valid_q || p2_valid_q || p3_valid_q || p4_valid_q || p5_valid_q;

endmodule
