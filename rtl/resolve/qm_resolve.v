// =============================================================================
// qm_resolve.v : tile preparation, resolve and stores
// =============================================================================

module qm_resolve (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_format,
    ax_cfg_flags,
    ax_cfg_clear_depth,
    ax_cfg_clear_stencil,
    ax_cfg_color_addr,
    ax_cfg_color_pitch,
    ax_cfg_samp_addr,
    ax_cfg_zs_addr,
    ts_rs_valid,
    ts_rs_ready,
    ts_rs_data,
    rs_ts_ctx_ready,
    rs_ts_ctx_ready_ctx,
    rs_ts_ctx_free,
    rs_ts_ctx_free_ctx,
    rs_ts_stores_idle,
    rs_or_bind_valid,
    rs_or_bind_ctx,
    rs_or_bind_cslot,
    rs_ra_hiz_valid,
    rs_ra_hiz_ctx,
    rs_ra_hiz_min,
    rs_ra_hiz_max,
    rs_zs_cmd_valid,
    rs_zs_cmd_ready,
    rs_zs_cmd_op,
    rs_zs_cmd_ctx,
    rs_zs_cmd_stamp,
    rs_zs_cmd_wdata,
    zs_rs_rdata_valid,
    zs_rs_rdata_ready,
    zs_rs_rdata_data,
    bl_rs_done_valid,
    bl_rs_done_ctx,
    bl_rs_done_cslot,
    rs_bl_init_valid,
    rs_bl_init_cslot,
    rs_bl_init_clear,
    rs_bl_rd_valid,
    rs_bl_rd_cslot,
    rs_bl_rd_addr,
    bl_rs_rd_data,
    rs_bl_wr_valid,
    rs_bl_wr_cslot,
    rs_bl_wr_addr,
    rs_bl_wr_bank,
    rs_bl_wr_half,
    rs_bl_wr_data,
    rs_ml_ar_valid,
    rs_ml_ar_ready,
    rs_ml_ar_addr,
    rs_ml_ar_len,
    rs_ml_r_valid,
    rs_ml_r_ready,
    rs_ml_r_data,
    rs_ml_r_last,
    rs_ml_r_resp,
    rs_ms_aw_valid,
    rs_ms_aw_ready,
    rs_ms_aw_addr,
    rs_ms_aw_len,
    rs_ms_w_valid,
    rs_ms_w_ready,
    rs_ms_w_data,
    rs_ms_w_strb,
    rs_ms_w_last,
    rs_ms_b_valid,
    rs_ms_b_resp,
    rs_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire ax_cfg_format;
  input wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  input wire [QM_Z_W-1:0] ax_cfg_clear_depth;
  input wire [QM_S_W-1:0] ax_cfg_clear_stencil;
  input wire [QM_ADDR_W-1:0] ax_cfg_color_addr;
  input wire [QM_CFG_WORD_W-1:0] ax_cfg_color_pitch;
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire ts_rs_valid;
  output wire ts_rs_ready;
  input wire [QM_TC_W-1:0] ts_rs_data;
  output wire rs_ts_ctx_ready;
  output wire [QM_CTX_W-1:0] rs_ts_ctx_ready_ctx;
  output wire rs_ts_ctx_free;
  output wire [QM_CTX_W-1:0] rs_ts_ctx_free_ctx;
  output wire rs_ts_stores_idle;
  output wire rs_or_bind_valid;
  output wire [QM_CTX_W-1:0] rs_or_bind_ctx;
  output wire [QM_CSLOT_W-1:0] rs_or_bind_cslot;
  output wire rs_ra_hiz_valid;
  output wire [QM_CTX_W-1:0] rs_ra_hiz_ctx;
  output wire [QM_Z_W-1:0] rs_ra_hiz_min;
  output wire [QM_Z_W-1:0] rs_ra_hiz_max;
  output wire rs_zs_cmd_valid;
  input wire rs_zs_cmd_ready;
  output wire [QM_ZSOP_W-1:0] rs_zs_cmd_op;
  output wire [QM_CTX_W-1:0] rs_zs_cmd_ctx;
  output wire [QM_STAMP_W-1:0] rs_zs_cmd_stamp;
  output wire [QM_ZS_STAMP_W-1:0] rs_zs_cmd_wdata;
  input wire zs_rs_rdata_valid;
  output wire zs_rs_rdata_ready;
  input wire [QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;
  input wire bl_rs_done_valid;
  input wire [QM_CTX_W-1:0] bl_rs_done_ctx;
  input wire [QM_CSLOT_W-1:0] bl_rs_done_cslot;
  output wire rs_bl_init_valid;
  output wire [QM_CSLOT_W-1:0] rs_bl_init_cslot;
  output wire rs_bl_init_clear;
  output wire rs_bl_rd_valid;
  output wire [QM_CSLOT_W-1:0] rs_bl_rd_cslot;
  output wire [QM_QPOS_W-1:0] rs_bl_rd_addr;
  input wire [RS_WORD_W-1:0] bl_rs_rd_data;
  output wire rs_bl_wr_valid;
  output wire [QM_CSLOT_W-1:0] rs_bl_wr_cslot;
  output wire [QM_QPOS_W-1:0] rs_bl_wr_addr;
  output wire [QM_QUAD_MASK_W-1:0] rs_bl_wr_bank;
  output wire [QM_SLOT_HALF_W-1:0] rs_bl_wr_half;
  output wire [RS_WORD_W-1:0] rs_bl_wr_data;
  output wire rs_ml_ar_valid;
  input wire rs_ml_ar_ready;
  output wire [QM_ADDR_W-1:0] rs_ml_ar_addr;
  output wire [QM_LEN_W-1:0] rs_ml_ar_len;
  input wire rs_ml_r_valid;
  output wire rs_ml_r_ready;
  input wire [QM_DATA_W-1:0] rs_ml_r_data;
  input wire rs_ml_r_last;
  // Responses are checked by qm_axi_regs, which aborts the job on an error
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QM_RESP_W-1:0] rs_ml_r_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rs_ms_aw_valid;
  input wire rs_ms_aw_ready;
  output wire [QM_ADDR_W-1:0] rs_ms_aw_addr;
  output wire [QM_LEN_W-1:0] rs_ms_aw_len;
  output wire rs_ms_w_valid;
  input wire rs_ms_w_ready;
  output wire [QM_DATA_W-1:0] rs_ms_w_data;
  output wire [QM_STRB_W-1:0] rs_ms_w_strb;
  output wire rs_ms_w_last;
  input wire rs_ms_b_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [QM_RESP_W-1:0] rs_ms_b_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rs_idle;

  localparam integer TILE_W = 2 * QM_TCOORD_W + QM_PR_FLAGS_W;

  // ---------------------------------------------------------------------------
  // Preparation
  // ---------------------------------------------------------------------------
  wire prep_zcmd_valid;
  wire prep_zcmd_ready;
  wire [1:0] prep_zcmd_op;
  wire [QM_CTX_W-1:0] prep_zcmd_ctx;
  wire [QM_STAMP_W-1:0] prep_zcmd_stamp;
  wire [QM_ZS_STAMP_W-1:0] prep_zcmd_wdata;
  wire [QM_CSLOTS-1:0] slot_free_mask;
  wire [QM_CTXS*TILE_W-1:0] tile_table;
  wire prep_idle;

  qm_resolve_prep u_prep (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ax_abort            (ax_abort),
      .ax_cfg_format       (ax_cfg_format),
      .ax_cfg_flags        (ax_cfg_flags),
      .ax_cfg_samp_addr    (ax_cfg_samp_addr),
      .ax_cfg_zs_addr      (ax_cfg_zs_addr),
      .ax_cfg_clear_depth  (ax_cfg_clear_depth),
      .ax_cfg_clear_stencil(ax_cfg_clear_stencil),
      .ts_rs_valid         (ts_rs_valid),
      .ts_rs_ready         (ts_rs_ready),
      .ts_rs_data          (ts_rs_data),
      .rs_ts_ctx_ready     (rs_ts_ctx_ready),
      .rs_ts_ctx_ready_ctx (rs_ts_ctx_ready_ctx),
      .rs_or_bind_valid    (rs_or_bind_valid),
      .rs_or_bind_ctx      (rs_or_bind_ctx),
      .rs_or_bind_cslot    (rs_or_bind_cslot),
      .rs_ra_hiz_valid     (rs_ra_hiz_valid),
      .rs_ra_hiz_ctx       (rs_ra_hiz_ctx),
      .rs_ra_hiz_min       (rs_ra_hiz_min),
      .rs_ra_hiz_max       (rs_ra_hiz_max),
      .zcmd_valid          (prep_zcmd_valid),
      .zcmd_ready          (prep_zcmd_ready),
      .zcmd_op             (prep_zcmd_op),
      .zcmd_ctx            (prep_zcmd_ctx),
      .zcmd_stamp          (prep_zcmd_stamp),
      .zcmd_wdata          (prep_zcmd_wdata),
      .rs_ml_ar_valid      (rs_ml_ar_valid),
      .rs_ml_ar_ready      (rs_ml_ar_ready),
      .rs_ml_ar_addr       (rs_ml_ar_addr),
      .rs_ml_ar_len        (rs_ml_ar_len),
      .rs_ml_r_valid       (rs_ml_r_valid),
      .rs_ml_r_ready       (rs_ml_r_ready),
      .rs_ml_r_data        (rs_ml_r_data),
      .rs_ml_r_last        (rs_ml_r_last),
      .rs_bl_init_valid    (rs_bl_init_valid),
      .rs_bl_init_cslot    (rs_bl_init_cslot),
      .rs_bl_init_clear    (rs_bl_init_clear),
      .rs_bl_wr_valid      (rs_bl_wr_valid),
      .rs_bl_wr_cslot      (rs_bl_wr_cslot),
      .rs_bl_wr_addr       (rs_bl_wr_addr),
      .rs_bl_wr_bank       (rs_bl_wr_bank),
      .rs_bl_wr_half       (rs_bl_wr_half),
      .rs_bl_wr_data       (rs_bl_wr_data),
      .slot_free_mask      (slot_free_mask),
      .tile_table          (tile_table),
      .prep_idle           (prep_idle)
  );

  // ---------------------------------------------------------------------------
  // Stores
  // ---------------------------------------------------------------------------
  wire store_zcmd_valid;
  wire store_zcmd_ready;
  wire [QM_CTX_W-1:0] store_zcmd_ctx;
  wire [QM_STAMP_W-1:0] store_zcmd_stamp;
  wire store_idle;

  qm_resolve_store u_store (
      .clk               (clk),
      .rst_n             (rst_n),
      .ax_abort          (ax_abort),
      .ax_cfg_width      (ax_cfg_width),
      .ax_cfg_height     (ax_cfg_height),
      .ax_cfg_format     (ax_cfg_format),
      .ax_cfg_flags      (ax_cfg_flags),
      .ax_cfg_color_addr (ax_cfg_color_addr),
      .ax_cfg_color_pitch(ax_cfg_color_pitch),
      .ax_cfg_samp_addr  (ax_cfg_samp_addr),
      .ax_cfg_zs_addr    (ax_cfg_zs_addr),
      .bl_rs_done_valid  (bl_rs_done_valid),
      .bl_rs_done_ctx    (bl_rs_done_ctx),
      .bl_rs_done_cslot  (bl_rs_done_cslot),
      .tile_table        (tile_table),
      .rs_bl_rd_valid    (rs_bl_rd_valid),
      .rs_bl_rd_cslot    (rs_bl_rd_cslot),
      .rs_bl_rd_addr     (rs_bl_rd_addr),
      .bl_rs_rd_data     (bl_rs_rd_data),
      .zcmd_valid        (store_zcmd_valid),
      .zcmd_ready        (store_zcmd_ready),
      .zcmd_ctx          (store_zcmd_ctx),
      .zcmd_stamp        (store_zcmd_stamp),
      .zs_rs_rdata_valid (zs_rs_rdata_valid),
      .zs_rs_rdata_ready (zs_rs_rdata_ready),
      .zs_rs_rdata_data  (zs_rs_rdata_data),
      .rs_ms_aw_valid    (rs_ms_aw_valid),
      .rs_ms_aw_ready    (rs_ms_aw_ready),
      .rs_ms_aw_addr     (rs_ms_aw_addr),
      .rs_ms_aw_len      (rs_ms_aw_len),
      .rs_ms_w_valid     (rs_ms_w_valid),
      .rs_ms_w_ready     (rs_ms_w_ready),
      .rs_ms_w_data      (rs_ms_w_data),
      .rs_ms_w_strb      (rs_ms_w_strb),
      .rs_ms_w_last      (rs_ms_w_last),
      .rs_ms_b_valid     (rs_ms_b_valid),
      .slot_free_mask    (slot_free_mask),
      .rs_ts_ctx_free    (rs_ts_ctx_free),
      .rs_ts_ctx_free_ctx(rs_ts_ctx_free_ctx),
      .rs_ts_stores_idle (rs_ts_stores_idle),
      .store_idle        (store_idle)
  );

  // ---------------------------------------------------------------------------
  // D24S8 command arbiter
  // ---------------------------------------------------------------------------
  // The grant stays with a command until it is taken, so the data holds.
  reg  zcmd_lock_q;
  reg  zcmd_owner_q;
  wire zcmd_store = zcmd_lock_q ? zcmd_owner_q : !prep_zcmd_valid;

  assign rs_zs_cmd_valid  = zcmd_store ? store_zcmd_valid : prep_zcmd_valid;
  assign rs_zs_cmd_op     = zcmd_store ? QM_ZSOP_READ : prep_zcmd_op;
  assign rs_zs_cmd_ctx    = zcmd_store ? store_zcmd_ctx : prep_zcmd_ctx;
  assign rs_zs_cmd_stamp  = zcmd_store ? store_zcmd_stamp : prep_zcmd_stamp;
  assign rs_zs_cmd_wdata  = prep_zcmd_wdata;
  assign prep_zcmd_ready  = !zcmd_store && rs_zs_cmd_ready;
  assign store_zcmd_ready = zcmd_store && rs_zs_cmd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zcmd_lock_q  <= 1'b0;
      zcmd_owner_q <= 1'b0;
    end else begin
      zcmd_lock_q  <= rs_zs_cmd_valid && !rs_zs_cmd_ready && !ax_abort;
      zcmd_owner_q <= zcmd_store;
    end
  end

  assign rs_idle = prep_idle && store_idle && rs_ts_stores_idle;

endmodule
