// =============================================================================
// qm_raster.v : HiZ and fine raster
// =============================================================================

module qm_raster (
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
    ra_zs_valid,
    ra_zs_ready,
    ra_zs_data,
    rs_ra_hiz_valid,
    rs_ra_hiz_ctx,
    rs_ra_hiz_min,
    rs_ra_hiz_max,
    zs_ra_hiz_valid,
    zs_ra_hiz_ctx,
    zs_ra_hiz_blk,
    zs_ra_hiz_narrow,
    zs_ra_hiz_min,
    zs_ra_hiz_max,
    ra_hiz_rejected,
    ra_idle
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
  output wire ra_zs_valid;
  input wire ra_zs_ready;
  output wire [QM_ST_W-1:0] ra_zs_data;
  input wire rs_ra_hiz_valid;
  input wire [QM_CTX_W-1:0] rs_ra_hiz_ctx;
  input wire [QM_Z_W-1:0] rs_ra_hiz_min;
  input wire [QM_Z_W-1:0] rs_ra_hiz_max;
  input wire zs_ra_hiz_valid;
  input wire [QM_CTX_W-1:0] zs_ra_hiz_ctx;
  input wire [QM_HIZ_BLK_W-1:0] zs_ra_hiz_blk;
  input wire zs_ra_hiz_narrow;
  input wire [QM_Z_W-1:0] zs_ra_hiz_min;
  input wire [QM_Z_W-1:0] zs_ra_hiz_max;
  output wire [RA_BLOCKS-1:0] ra_hiz_rejected;
  output wire ra_idle;

  wire                    prim_valid;
  wire                    prim_ready;
  wire [     RA_JB_W-1:0] prim_job;
  wire [   RA_BLOCKS-1:0] prim_edge_blks;
  wire [      QM_Z_W-1:0] prim_zlo;
  wire [      QM_Z_W-1:0] prim_zhi;
  wire [             2:0] prim_zfunc;
  wire                    prim_can_reject;
  wire                    prim_zwrite;
  wire                    prim_zout;
  wire                    prim_busy;
  wire                    job_valid;
  wire                    job_ready;
  wire [     RA_JB_W-1:0] job_data;
  wire                    walk_enable;
  wire                    walk_valid;
  wire [     RA_JB_W-1:0] walk_job;
  wire [             2:0] walk_sx;
  wire [             2:0] walk_sy;
  wire                    walk_last;
  wire                    walk_busy;
  wire                    cnt_valid;
  wire [    QM_CTX_W-1:0] cnt_ctx;
  wire [QM_HIZ_BLK_W-1:0] cnt_blk;
  wire                    cnt_sent;
  wire                    cnt_last;
  wire                    stamp_busy;
  wire                    hiz_busy;

  // ---------------------------------------------------------------------------
  // Primitive front end
  // ---------------------------------------------------------------------------
  qm_raster_prim u_prim (
      .clk            (clk),
      .rst_n          (rst_n),
      .ax_abort       (ax_abort),
      .ax_cfg_width   (ax_cfg_width),
      .ax_cfg_height  (ax_cfg_height),
      .ax_st_valid    (ax_st_valid),
      .ax_st_index    (ax_st_index),
      .ax_st_data     (ax_st_data),
      .su_ra_valid    (su_ra_valid),
      .su_ra_ready    (su_ra_ready),
      .su_ra_data     (su_ra_data),
      .prim_valid     (prim_valid),
      .prim_ready     (prim_ready),
      .prim_job       (prim_job),
      .prim_edge_blks (prim_edge_blks),
      .prim_zlo       (prim_zlo),
      .prim_zhi       (prim_zhi),
      .prim_zfunc     (prim_zfunc),
      .prim_can_reject(prim_can_reject),
      .prim_zwrite    (prim_zwrite),
      .prim_zout      (prim_zout),
      .prim_busy      (prim_busy)
  );

  // ---------------------------------------------------------------------------
  // HiZ
  // ---------------------------------------------------------------------------
  qm_raster_hiz u_hiz (
      .clk             (clk),
      .rst_n           (rst_n),
      .ax_abort        (ax_abort),
      .prim_valid      (prim_valid),
      .prim_ready      (prim_ready),
      .prim_job        (prim_job),
      .prim_edge_blks  (prim_edge_blks),
      .prim_zlo        (prim_zlo),
      .prim_zhi        (prim_zhi),
      .prim_zfunc      (prim_zfunc),
      .prim_can_reject (prim_can_reject),
      .prim_zwrite     (prim_zwrite),
      .prim_zout       (prim_zout),
      .job_valid       (job_valid),
      .job_ready       (job_ready),
      .job_data        (job_data),
      .rs_ra_hiz_valid (rs_ra_hiz_valid),
      .rs_ra_hiz_ctx   (rs_ra_hiz_ctx),
      .rs_ra_hiz_min   (rs_ra_hiz_min),
      .rs_ra_hiz_max   (rs_ra_hiz_max),
      .zs_ra_hiz_valid (zs_ra_hiz_valid),
      .zs_ra_hiz_ctx   (zs_ra_hiz_ctx),
      .zs_ra_hiz_blk   (zs_ra_hiz_blk),
      .zs_ra_hiz_narrow(zs_ra_hiz_narrow),
      .zs_ra_hiz_min   (zs_ra_hiz_min),
      .zs_ra_hiz_max   (zs_ra_hiz_max),
      .cnt_valid       (cnt_valid),
      .cnt_ctx         (cnt_ctx),
      .cnt_blk         (cnt_blk),
      .cnt_sent        (cnt_sent),
      .cnt_last        (cnt_last),
      .hiz_busy        (hiz_busy),
      .hiz_rejected    (ra_hiz_rejected)
  );

  // ---------------------------------------------------------------------------
  // Stamp walk and fine raster
  // ---------------------------------------------------------------------------
  qm_raster_walk u_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .ax_abort   (ax_abort),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_data   (job_data),
      .walk_enable(walk_enable),
      .walk_valid (walk_valid),
      .walk_job   (walk_job),
      .walk_sx    (walk_sx),
      .walk_sy    (walk_sy),
      .walk_last  (walk_last),
      .walk_busy  (walk_busy)
  );

  qm_raster_stamp u_stamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .ax_abort   (ax_abort),
      .walk_valid (walk_valid),
      .walk_job   (walk_job),
      .walk_sx    (walk_sx),
      .walk_sy    (walk_sy),
      .walk_last  (walk_last),
      .walk_enable(walk_enable),
      .ra_zs_valid(ra_zs_valid),
      .ra_zs_ready(ra_zs_ready),
      .ra_zs_head (ra_zs_data[QM_ST_DEPTH_LSB-1:0]),
      .ra_zs_depth(ra_zs_data[QM_ST_W-1:QM_ST_DEPTH_LSB]),
      .cnt_valid  (cnt_valid),
      .cnt_ctx    (cnt_ctx),
      .cnt_blk    (cnt_blk),
      .cnt_sent   (cnt_sent),
      .cnt_last   (cnt_last),
      .stamp_busy (stamp_busy)
  );

  // Outstanding stamp counts belong to qm_zs traffic and do not hold idle
  wire unused_hiz_busy = hiz_busy;

  assign ra_idle = !prim_busy && !walk_busy && !stamp_busy;

endmodule
