// =============================================================================
// qm_top.v : one Quamash-TBR instance
// =============================================================================

module qm_top (
    clk,
    rst_n,
    strap_inst,
    s_tri_tvalid,
    s_tri_tready,
    s_tri_tdata,
    s_tri_tuser,
    s_tri_tlast,
    m_quad_tvalid,
    m_quad_tready,
    m_quad_tdata,
    s_ret_tvalid,
    s_ret_tready,
    s_ret_tdata,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
    sb_out,
    sb_in
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CFG_WORD_W = 32;
  localparam integer INSTS_W = QM_INST_W + 1;
  localparam integer HIZ_BLOCKS = 1 << QM_HIZ_BLK_W;
  localparam integer SLOT_ADDR_W = QM_QPOS_W;
  localparam integer SLOT_BANKS = QM_QUAD_MASK_W;
  localparam integer SLOT_WORD_W = SLOT_BANKS * QM_COLOR_W;
  localparam integer ZSOP_W = 2;
  localparam integer TS_STATE_W = 3;
  localparam integer LW_BANKS = 4;
  localparam integer ZS_QUADS = 4;
  localparam integer TILE_REF_W = 4;

  // Descriptor flag bits
  localparam integer DF_COLOR_LOAD = 0;
  localparam integer DF_ZS_LOAD = 1;
  localparam integer DF_STORE_COLOR = 2;
  localparam integer DF_STORE_SAMP = 3;
  localparam integer DF_STORE_ZS = 4;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [QM_INST_W-1:0] strap_inst;
  input wire s_tri_tvalid;
  output wire s_tri_tready;
  input wire [QM_TRI_BEAT_W-1:0] s_tri_tdata;
  input wire s_tri_tuser;
  input wire s_tri_tlast;
  output wire m_quad_tvalid;
  input wire m_quad_tready;
  output wire [QM_QD_W-1:0] m_quad_tdata;
  input wire s_ret_tvalid;
  output wire s_ret_tready;
  input wire [QM_QR_W-1:0] s_ret_tdata;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [QM_AXI_ID_W-1:0] m_axi_arid;
  output wire [QM_ADDR_W-1:0] m_axi_araddr;
  output wire [QM_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [QM_AXI_SIZE_W-1:0] m_axi_arsize;
  output wire [QM_AXI_BURST_W-1:0] m_axi_arburst;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [QM_AXI_ID_W-1:0] m_axi_rid;
  input wire [QM_DATA_W-1:0] m_axi_rdata;
  input wire [QM_RESP_W-1:0] m_axi_rresp;
  input wire m_axi_rlast;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [QM_AXI_ID_W-1:0] m_axi_awid;
  output wire [QM_ADDR_W-1:0] m_axi_awaddr;
  output wire [QM_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [QM_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [QM_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [QM_DATA_W-1:0] m_axi_wdata;
  output wire [QM_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [QM_AXI_ID_W-1:0] m_axi_bid;
  input wire [QM_RESP_W-1:0] m_axi_bresp;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [QM_APB_ADDR_W-1:0] paddr;
  input wire [QM_APB_DATA_W-1:0] pwdata;
  output wire [QM_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  output wire [QM_SB_W-1:0] sb_out;
  input wire [QM_INSTS*QM_SB_W-1:0] sb_in;
  // ---------------------------------------------------------------------------
  // Nets between units
  // ---------------------------------------------------------------------------

  // Core reset
  wire                           core_rst_n;

  // Job configuration and state broadcast
  wire [        QM_PCOORD_W-1:0] ax_cfg_width;
  wire [        QM_PCOORD_W-1:0] ax_cfg_height;
  wire                           ax_cfg_format;
  wire [      QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  wire [            INSTS_W-1:0] ax_cfg_insts;
  wire [          QM_INST_W-1:0] ax_cfg_inst;
  wire [         QM_COLOR_W-1:0] ax_cfg_clear_color;
  wire [             QM_Z_W-1:0] ax_cfg_clear_depth;
  wire [             QM_S_W-1:0] ax_cfg_clear_stencil;
  wire [           QM_SEQ_W-1:0] ax_cfg_window;
  wire [          QM_ADDR_W-1:0] ax_cfg_color_addr;
  wire [         CFG_WORD_W-1:0] ax_cfg_color_pitch;
  wire [          QM_ADDR_W-1:0] ax_cfg_samp_addr;
  wire [          QM_ADDR_W-1:0] ax_cfg_zs_addr;
  wire [ QM_INSTS*QM_ADDR_W-1:0] ax_cfg_ring_addr;
  wire [QM_INSTS*CFG_WORD_W-1:0] ax_cfg_ring_size;
  wire [QM_INSTS*CFG_WORD_W-1:0] ax_cfg_list_wm;
  wire [ QM_INSTS*QM_ADDR_W-1:0] ax_cfg_prim_base;
  wire [QM_INSTS*CFG_WORD_W-1:0] ax_cfg_prim_blocks;
  wire [QM_INSTS*CFG_WORD_W-1:0] ax_cfg_prim_wm;
  wire [ QM_INSTS*QM_ADDR_W-1:0] ax_cfg_rec_base;
  wire [ QM_INSTS*QM_ADDR_W-1:0] ax_cfg_bmp_base;
  wire [           QM_STATE_W:0] ax_cfg_st_count;
  wire                           ax_st_valid;
  wire [         QM_STATE_W-1:0] ax_st_index;
  wire [           QM_STE_W-1:0] ax_st_data;
  wire                           ax_job_start;
  wire                           ax_abort;
  wire                           ax_abort_drain;
  wire                           ax_abort_shown;
  wire [           QM_INSTS-1:0] ax_owe;
  wire [                    3:0] ax_tag;
  wire [           QM_INSTS-1:0] sb_abort;
  wire [           QM_INSTS-1:0] sb_active;
  wire [           QM_INSTS-1:0] sb_owed;
  wire [           QM_INSTS-1:0] sb_owe_any;
  wire [         4*QM_INSTS-1:0] sb_tag;

  // Job progress, errors and idle
  wire [         TS_STATE_W-1:0] ts_ax_phase;
  wire                           ts_ax_done;
  wire                           ts_ax_abort;
  wire                           ts_ax_oom;
  wire                           pi_ax_drop;
  wire [                    1:0] pi_ax_drop_cause;
  wire                           or_ax_stray;
  wire                           bl_ax_discard_err;
  wire                           pi_idle;
  wire                           pw_idle;
  wire                           su_idle;
  wire                           bw_idle;
  wire                           setup_walk_idle;
  wire                           lw_idle;
  wire                           ts_idle;
  wire                           ra_idle;
  wire                           zs_idle;
  wire                           or_idle;
  wire                           bl_idle;
  wire                           rs_idle;

  // Unit events for the counters
  wire                           pi_ax_cull_zero;
  wire                           pi_ax_cull_face;
  wire                           pi_ax_cull_guard;
  wire                           pi_ax_cull_scissor;
  wire                           pi_ax_win_wait;
  wire                           pw_ax_block;
  wire [           LW_BANKS-1:0] lw_ax_block;
  wire [         HIZ_BLOCKS-1:0] ra_hiz_rejected;
  wire [           ZS_QUADS-1:0] zs_ax_early_kill;
  wire                           or_ax_tag_wait;
  wire                           or_ax_slot_wait;

  // Blend write observation, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                           bl_obs_write_valid;
  wire [           QM_TAG_W-1:0] bl_obs_write_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Binning controls
  wire [           QM_SEQ_W-1:0] ts_pi_limit;
  wire                           ts_pi_freeze;
  wire                           ts_pi_cut_valid;
  wire [           QM_SEQ_W-1:0] ts_pi_cut;
  wire                           ts_pi_resume;
  wire [           QM_SEQ_W-1:0] pi_ts_cutp;
  wire [           QM_SEQ_W-1:0] pi_ts_winp;
  wire                           pi_ts_frozen;
  wire                           pi_ts_ended;
  wire                           pw_ts_stop_req;
  wire                           pw_ts_oom;
  wire                           lw_ts_stop_req;
  wire                           lw_ts_oom;
  wire                           lw_ts_flushed;
  wire                           ts_bin_release;

  // Reserve counts
  wire [          QM_ROOM_W-1:0] pw_pi_room;
  wire                           pw_pi_place;
  wire [          QM_ROOM_W-1:0] lw_pi_room;
  wire                           lw_pi_done;

  // Binning streams
  wire                           pi_pw_valid;
  wire                           pi_pw_ready;
  wire [            QM_PR_W-1:0] pi_pw_data;
  wire                           pw_su_valid;
  wire                           pw_su_ready;
  wire [            QM_PR_W-1:0] pw_su_data;
  wire                           su_bw_valid;
  wire                           su_bw_ready;
  wire [            QM_BE_W-1:0] su_bw_data;
  wire                           bw_lw_valid;
  wire                           bw_lw_ready;
  wire [            QM_BW_W-1:0] bw_lw_data;

  // Render streams
  wire                           ts_su_render;
  wire                           ts_su_valid;
  wire                           ts_su_ready;
  wire [            QM_PR_W-1:0] ts_su_data;
  wire                           su_ra_valid;
  wire                           su_ra_ready;
  wire [            QM_SU_W-1:0] su_ra_data;
  wire                           ra_zs_valid;
  wire                           ra_zs_ready;
  wire [            QM_ST_W-1:0] ra_zs_data;
  wire                           zs_or_valid;
  wire                           zs_or_ready;
  wire [            QM_ZQ_W-1:0] zs_or_data;
  wire [           QM_TAG_W-1:0] or_zs_tag;
  wire                           or_rt_valid;
  wire                           zs_rt_ready;
  wire                           bl_rt_ready;
  wire [            QM_RT_W-1:0] or_rt_data;
  wire                           zs_bl_late_valid;
  wire [     QM_QUAD_MASK_W-1:0] zs_bl_late_pass;
  wire                           bl_or_replay;

  // HiZ updates
  wire                           rs_ra_hiz_valid;
  wire [           QM_CTX_W-1:0] rs_ra_hiz_ctx;
  wire [             QM_Z_W-1:0] rs_ra_hiz_min;
  wire [             QM_Z_W-1:0] rs_ra_hiz_max;
  wire                           zs_ra_hiz_valid;
  wire [           QM_CTX_W-1:0] zs_ra_hiz_ctx;
  wire [       QM_HIZ_BLK_W-1:0] zs_ra_hiz_blk;
  wire                           zs_ra_hiz_narrow;
  wire [             QM_Z_W-1:0] zs_ra_hiz_min;
  wire [             QM_Z_W-1:0] zs_ra_hiz_max;

  // Tile lifecycle
  wire                           ts_rs_valid;
  wire                           ts_rs_ready;
  wire [            QM_TC_W-1:0] ts_rs_data;
  wire                           rs_ts_ctx_ready;
  wire [           QM_CTX_W-1:0] rs_ts_ctx_ready_ctx;
  wire                           rs_ts_ctx_free;
  wire [           QM_CTX_W-1:0] rs_ts_ctx_free_ctx;
  wire                           rs_ts_stores_idle;
  wire                           rs_or_bind_valid;
  wire [           QM_CTX_W-1:0] rs_or_bind_ctx;
  wire [         QM_CSLOT_W-1:0] rs_or_bind_cslot;
  wire                           bl_rs_done_valid;
  wire [           QM_CTX_W-1:0] bl_rs_done_ctx;
  wire [         QM_CSLOT_W-1:0] bl_rs_done_cslot;

  // D24S8 command port
  wire                           rs_zs_cmd_valid;
  wire                           rs_zs_cmd_ready;
  wire [             ZSOP_W-1:0] rs_zs_cmd_op;
  wire [           QM_CTX_W-1:0] rs_zs_cmd_ctx;
  wire [         QM_STAMP_W-1:0] rs_zs_cmd_stamp;
  wire [      QM_ZS_STAMP_W-1:0] rs_zs_cmd_wdata;
  wire                           zs_rs_rdata_valid;
  wire                           zs_rs_rdata_ready;
  wire [      QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;

  // Color slot access port
  wire                           rs_bl_init_valid;
  wire [         QM_CSLOT_W-1:0] rs_bl_init_cslot;
  wire                           rs_bl_init_clear;
  wire                           rs_bl_rd_valid;
  wire [         QM_CSLOT_W-1:0] rs_bl_rd_cslot;
  wire [        SLOT_ADDR_W-1:0] rs_bl_rd_addr;
  wire [        SLOT_WORD_W-1:0] bl_rs_rd_data;
  wire                           rs_bl_wr_valid;
  wire [         QM_CSLOT_W-1:0] rs_bl_wr_cslot;
  wire [        SLOT_ADDR_W-1:0] rs_bl_wr_addr;
  wire [         SLOT_BANKS-1:0] rs_bl_wr_bank;
  wire [                    1:0] rs_bl_wr_half;
  wire [        SLOT_WORD_W-1:0] rs_bl_wr_data;

  // Free ring reads
  wire                           lw_mc_ar_valid;
  wire                           lw_mc_ar_ready;
  wire [          QM_ADDR_W-1:0] lw_mc_ar_addr;
  wire [           QM_LEN_W-1:0] lw_mc_ar_len;
  wire                           lw_mc_r_valid;
  wire                           lw_mc_r_ready;
  wire [          QM_DATA_W-1:0] lw_mc_r_data;
  wire                           lw_mc_r_last;
  wire [          QM_RESP_W-1:0] lw_mc_r_resp;

  // Render fetch reads
  wire                           ts_mf_ar_valid;
  wire                           ts_mf_ar_ready;
  wire [          QM_ADDR_W-1:0] ts_mf_ar_addr;
  wire [           QM_LEN_W-1:0] ts_mf_ar_len;
  wire                           ts_mf_r_valid;
  wire                           ts_mf_r_ready;
  wire [          QM_DATA_W-1:0] ts_mf_r_data;
  wire                           ts_mf_r_last;
  wire [          QM_RESP_W-1:0] ts_mf_r_resp;

  // Tile load reads
  wire                           rs_ml_ar_valid;
  wire                           rs_ml_ar_ready;
  wire [          QM_ADDR_W-1:0] rs_ml_ar_addr;
  wire [           QM_LEN_W-1:0] rs_ml_ar_len;
  wire                           rs_ml_r_valid;
  wire                           rs_ml_r_ready;
  wire [          QM_DATA_W-1:0] rs_ml_r_data;
  wire                           rs_ml_r_last;
  wire [          QM_RESP_W-1:0] rs_ml_r_resp;

  // Tile record reads
  wire                           lw_mr_ar_valid;
  wire                           lw_mr_ar_ready;
  wire [          QM_ADDR_W-1:0] lw_mr_ar_addr;
  wire [           QM_LEN_W-1:0] lw_mr_ar_len;
  wire                           lw_mr_r_valid;
  wire                           lw_mr_r_ready;
  wire [          QM_DATA_W-1:0] lw_mr_r_data;
  wire                           lw_mr_r_last;
  wire [          QM_RESP_W-1:0] lw_mr_r_resp;

  // Primitive block writes
  wire                           pw_mw_aw_valid;
  wire                           pw_mw_aw_ready;
  wire [          QM_ADDR_W-1:0] pw_mw_aw_addr;
  wire [           QM_LEN_W-1:0] pw_mw_aw_len;
  wire                           pw_mw_w_valid;
  wire                           pw_mw_w_ready;
  wire [          QM_DATA_W-1:0] pw_mw_w_data;
  wire [          QM_STRB_W-1:0] pw_mw_w_strb;
  wire                           pw_mw_w_last;
  wire                           pw_mw_b_valid;
  wire [          QM_RESP_W-1:0] pw_mw_b_resp;

  // List, record and bitmap writes
  wire                           lw_mw_aw_valid;
  wire                           lw_mw_aw_ready;
  wire [          QM_ADDR_W-1:0] lw_mw_aw_addr;
  wire [           QM_LEN_W-1:0] lw_mw_aw_len;
  wire                           lw_mw_w_valid;
  wire                           lw_mw_w_ready;
  wire [          QM_DATA_W-1:0] lw_mw_w_data;
  wire [          QM_STRB_W-1:0] lw_mw_w_strb;
  wire                           lw_mw_w_last;
  wire                           lw_mw_b_valid;
  wire [          QM_RESP_W-1:0] lw_mw_b_resp;

  // Tile store writes
  wire                           rs_ms_aw_valid;
  wire                           rs_ms_aw_ready;
  wire [          QM_ADDR_W-1:0] rs_ms_aw_addr;
  wire [           QM_LEN_W-1:0] rs_ms_aw_len;
  wire                           rs_ms_w_valid;
  wire                           rs_ms_w_ready;
  wire [          QM_DATA_W-1:0] rs_ms_w_data;
  wire [          QM_STRB_W-1:0] rs_ms_w_strb;
  wire                           rs_ms_w_last;
  wire                           rs_ms_b_valid;
  wire [          QM_RESP_W-1:0] rs_ms_b_resp;

  // Combined setup and walk idle
  assign setup_walk_idle = su_idle && bw_idle;

  // ---------------------------------------------------------------------------
  // Event counter sources
  // ---------------------------------------------------------------------------
  wire ev_tri;
  wire [TILE_REF_W-1:0] ev_tile_ref;
  wire ev_tile;
  wire ev_tile_clear;
  wire ev_tile_load;
  wire ev_tile_store;
  wire ev_quad;
  wire ev_wait_shader;
  wire ev_late_kill;

  // Binning events
  wire                  bw_lw_tri = (bw_lw_data[QM_BW_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI) ||
                                    (bw_lw_data[QM_BW_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI_LAST);

  assign ev_tri = s_tri_tvalid && s_tri_tready && !s_tri_tuser;
  assign ev_tile_ref = (bw_lw_valid && bw_lw_ready && bw_lw_tri) ?
      bw_lw_data[QM_BW_MASK_LSB+:TILE_REF_W] : {TILE_REF_W{1'b0}};

  // Tile commands
  wire [QM_PR_FLAGS_W-1:0] ts_rs_flags = ts_rs_data[QM_TC_FLAGS_LSB+:QM_PR_FLAGS_W];
  wire tile_zs_load = ts_rs_flags[QM_TF_ZS_LOAD] || ax_cfg_flags[DF_ZS_LOAD];
  wire tile_color_load = ts_rs_flags[QM_TF_COLOR_LOAD] || ax_cfg_flags[DF_COLOR_LOAD];
  wire tile_resolved = ax_cfg_flags[DF_STORE_COLOR] && !ts_rs_flags[QM_TF_PARTIAL];
  wire tile_samples = ts_rs_flags[QM_TF_STORE_SAMP] || ax_cfg_flags[DF_STORE_SAMP] ||
      ax_cfg_flags[DF_STORE_ZS];

  assign ev_tile        = ts_rs_valid && ts_rs_ready;
  assign ev_tile_clear  = ev_tile && !(tile_zs_load && tile_color_load);
  assign ev_tile_load   = ev_tile && (tile_zs_load || tile_color_load);
  assign ev_tile_store  = ev_tile && (tile_resolved || tile_samples);

  // Dispatch events
  assign ev_quad        = m_quad_tvalid && m_quad_tready;
  assign ev_wait_shader = m_quad_tvalid && !m_quad_tready;

  // Late kills: a late quad with a pixel left after discard whose pass mask,
  // QM_LATE_LAT cycles after its retire, is zero
  wire [QM_QUAD_MASK_W-1:0] rt_mask = or_rt_data[QM_RT_MASK_LSB+:QM_QUAD_MASK_W];
  wire [3:0] rt_discard = or_rt_data[QM_RT_DISCARD_LSB+:4];
  wire [QM_QUAD_MASK_W-1:0] rt_kept = rt_mask & ~{{4{rt_discard[3]}}, {4{rt_discard[2]}},
                                                 {4{rt_discard[1]}}, {4{rt_discard[0]}}};
  wire rt_late_live = or_rt_valid && zs_rt_ready && bl_rt_ready &&
      (or_rt_data[QM_RT_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI) && or_rt_data[QM_RT_LATE_LSB] &&
      (rt_kept != {QM_QUAD_MASK_W{1'b0}});
  reg [QM_LATE_LAT-1:0] late_live_q;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) late_live_q <= {QM_LATE_LAT{1'b0}};
    else late_live_q <= {late_live_q[QM_LATE_LAT-2:0], rt_late_live};
  end

  assign ev_late_kill = zs_bl_late_valid && late_live_q[QM_LATE_LAT-1] &&
      (zs_bl_late_pass == {QM_QUAD_MASK_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  // Two stages keep every unit in reset for two cycles after rst_n rises,
  // which is what the port reset rules require.
  qm_rst_sync #(
      .STAGES(2)
  ) u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_rst_n)
  );

  // ---------------------------------------------------------------------------
  // AXI master, registers and job control
  // ---------------------------------------------------------------------------
  genvar inst;
  generate
    for (inst = 0; inst < QM_INSTS; inst = inst + 1) begin : gen_sb_abort
      assign sb_abort[inst]  = sb_in[inst*QM_SB_W+QM_SB_ABORT];
      assign sb_active[inst] = sb_in[inst*QM_SB_W+QM_SB_ACTIVE];

      wire [QM_INSTS-1:0] owe_field = sb_in[inst*QM_SB_W+QM_SB_OWE_LSB+:QM_INSTS];
      assign sb_owed[inst] = owe_field[strap_inst];
      assign sb_owe_any[inst] = |owe_field;
      assign sb_tag[4*inst+:4] = sb_in[inst*QM_SB_W+QM_SB_TAG_LSB+:4];
    end
  endgenerate

  qm_axi_regs u_axi_regs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .strap_inst          (strap_inst),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .paddr               (paddr),
      .pwdata              (pwdata),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .irq                 (irq),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (m_axi_arready),
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_rvalid        (m_axi_rvalid),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           (m_axi_rid),
      .m_axi_rdata         (m_axi_rdata),
      .m_axi_rresp         (m_axi_rresp),
      .m_axi_rlast         (m_axi_rlast),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (m_axi_awready),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (m_axi_wready),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
      .m_axi_bvalid        (m_axi_bvalid),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           (m_axi_bid),
      .m_axi_bresp         (m_axi_bresp),
      .lw_mc_ar_valid      (lw_mc_ar_valid),
      .lw_mc_ar_ready      (lw_mc_ar_ready),
      .lw_mc_ar_addr       (lw_mc_ar_addr),
      .lw_mc_ar_len        (lw_mc_ar_len),
      .lw_mc_r_valid       (lw_mc_r_valid),
      .lw_mc_r_ready       (lw_mc_r_ready),
      .lw_mc_r_data        (lw_mc_r_data),
      .lw_mc_r_last        (lw_mc_r_last),
      .lw_mc_r_resp        (lw_mc_r_resp),
      .ts_mf_ar_valid      (ts_mf_ar_valid),
      .ts_mf_ar_ready      (ts_mf_ar_ready),
      .ts_mf_ar_addr       (ts_mf_ar_addr),
      .ts_mf_ar_len        (ts_mf_ar_len),
      .ts_mf_r_valid       (ts_mf_r_valid),
      .ts_mf_r_ready       (ts_mf_r_ready),
      .ts_mf_r_data        (ts_mf_r_data),
      .ts_mf_r_last        (ts_mf_r_last),
      .ts_mf_r_resp        (ts_mf_r_resp),
      .rs_ml_ar_valid      (rs_ml_ar_valid),
      .rs_ml_ar_ready      (rs_ml_ar_ready),
      .rs_ml_ar_addr       (rs_ml_ar_addr),
      .rs_ml_ar_len        (rs_ml_ar_len),
      .rs_ml_r_valid       (rs_ml_r_valid),
      .rs_ml_r_ready       (rs_ml_r_ready),
      .rs_ml_r_data        (rs_ml_r_data),
      .rs_ml_r_last        (rs_ml_r_last),
      .rs_ml_r_resp        (rs_ml_r_resp),
      .lw_mr_ar_valid      (lw_mr_ar_valid),
      .lw_mr_ar_ready      (lw_mr_ar_ready),
      .lw_mr_ar_addr       (lw_mr_ar_addr),
      .lw_mr_ar_len        (lw_mr_ar_len),
      .lw_mr_r_valid       (lw_mr_r_valid),
      .lw_mr_r_ready       (lw_mr_r_ready),
      .lw_mr_r_data        (lw_mr_r_data),
      .lw_mr_r_last        (lw_mr_r_last),
      .lw_mr_r_resp        (lw_mr_r_resp),
      .pw_mw_aw_valid      (pw_mw_aw_valid),
      .pw_mw_aw_ready      (pw_mw_aw_ready),
      .pw_mw_aw_addr       (pw_mw_aw_addr),
      .pw_mw_aw_len        (pw_mw_aw_len),
      .pw_mw_w_valid       (pw_mw_w_valid),
      .pw_mw_w_ready       (pw_mw_w_ready),
      .pw_mw_w_data        (pw_mw_w_data),
      .pw_mw_w_strb        (pw_mw_w_strb),
      .pw_mw_w_last        (pw_mw_w_last),
      .pw_mw_b_valid       (pw_mw_b_valid),
      .pw_mw_b_resp        (pw_mw_b_resp),
      .lw_mw_aw_valid      (lw_mw_aw_valid),
      .lw_mw_aw_ready      (lw_mw_aw_ready),
      .lw_mw_aw_addr       (lw_mw_aw_addr),
      .lw_mw_aw_len        (lw_mw_aw_len),
      .lw_mw_w_valid       (lw_mw_w_valid),
      .lw_mw_w_ready       (lw_mw_w_ready),
      .lw_mw_w_data        (lw_mw_w_data),
      .lw_mw_w_strb        (lw_mw_w_strb),
      .lw_mw_w_last        (lw_mw_w_last),
      .lw_mw_b_valid       (lw_mw_b_valid),
      .lw_mw_b_resp        (lw_mw_b_resp),
      .rs_ms_aw_valid      (rs_ms_aw_valid),
      .rs_ms_aw_ready      (rs_ms_aw_ready),
      .rs_ms_aw_addr       (rs_ms_aw_addr),
      .rs_ms_aw_len        (rs_ms_aw_len),
      .rs_ms_w_valid       (rs_ms_w_valid),
      .rs_ms_w_ready       (rs_ms_w_ready),
      .rs_ms_w_data        (rs_ms_w_data),
      .rs_ms_w_strb        (rs_ms_w_strb),
      .rs_ms_w_last        (rs_ms_w_last),
      .rs_ms_b_valid       (rs_ms_b_valid),
      .rs_ms_b_resp        (rs_ms_b_resp),
      .ax_cfg_width        (ax_cfg_width),
      .ax_cfg_height       (ax_cfg_height),
      .ax_cfg_format       (ax_cfg_format),
      .ax_cfg_flags        (ax_cfg_flags),
      .ax_cfg_insts        (ax_cfg_insts),
      .ax_cfg_inst         (ax_cfg_inst),
      .ax_cfg_clear_color  (ax_cfg_clear_color),
      .ax_cfg_clear_depth  (ax_cfg_clear_depth),
      .ax_cfg_clear_stencil(ax_cfg_clear_stencil),
      .ax_cfg_window       (ax_cfg_window),
      .ax_cfg_color_addr   (ax_cfg_color_addr),
      .ax_cfg_color_pitch  (ax_cfg_color_pitch),
      .ax_cfg_samp_addr    (ax_cfg_samp_addr),
      .ax_cfg_zs_addr      (ax_cfg_zs_addr),
      .ax_cfg_ring_addr    (ax_cfg_ring_addr),
      .ax_cfg_ring_size    (ax_cfg_ring_size),
      .ax_cfg_list_wm      (ax_cfg_list_wm),
      .ax_cfg_prim_base    (ax_cfg_prim_base),
      .ax_cfg_prim_blocks  (ax_cfg_prim_blocks),
      .ax_cfg_prim_wm      (ax_cfg_prim_wm),
      .ax_cfg_rec_base     (ax_cfg_rec_base),
      .ax_cfg_bmp_base     (ax_cfg_bmp_base),
      .ax_cfg_st_count     (ax_cfg_st_count),
      .ax_st_valid         (ax_st_valid),
      .ax_st_index         (ax_st_index),
      .ax_st_data          (ax_st_data),
      .ax_job_start        (ax_job_start),
      .ax_abort            (ax_abort),
      .ax_abort_drain      (ax_abort_drain),
      .ts_ax_phase         (ts_ax_phase),
      .ts_ax_done          (ts_ax_done),
      .ts_ax_oom           (ts_ax_oom),
      .ts_ax_abort         (ts_ax_abort),
      .sb_abort            (sb_abort),
      .sb_active           (sb_active),
      .sb_owed             (sb_owed),
      .sb_owe_any          (sb_owe_any),
      .sb_tag              (sb_tag),
      .ax_abort_shown      (ax_abort_shown),
      .ax_owe              (ax_owe),
      .ax_tag              (ax_tag),
      .pi_ax_drop          (pi_ax_drop),
      .pi_ax_drop_cause    (pi_ax_drop_cause),
      .or_ax_stray         (or_ax_stray),
      .bl_ax_discard_err   (bl_ax_discard_err),
      .pi_idle             (pi_idle),
      .pw_idle             (pw_idle),
      .su_idle             (setup_walk_idle),
      .lw_idle             (lw_idle),
      .ts_idle             (ts_idle),
      .ra_idle             (ra_idle),
      .zs_idle             (zs_idle),
      .or_idle             (or_idle),
      .bl_idle             (bl_idle),
      .rs_idle             (rs_idle),
      .ev_tri              (ev_tri),
      .ev_cull_zero        (pi_ax_cull_zero),
      .ev_cull_face        (pi_ax_cull_face),
      .ev_cull_guard       (pi_ax_cull_guard),
      .ev_cull_scissor     (pi_ax_cull_scissor),
      .ev_tile_ref         (ev_tile_ref),
      .ev_list_block       (lw_ax_block),
      .ev_prim_block       (pw_ax_block),
      .ev_partial          (ts_bin_release),
      .ev_tile             (ev_tile),
      .ev_tile_clear       (ev_tile_clear),
      .ev_tile_load        (ev_tile_load),
      .ev_tile_store       (ev_tile_store),
      .ev_quad             (ev_quad),
      .ev_hiz_reject       (ra_hiz_rejected),
      .ev_early_kill       (zs_ax_early_kill),
      .ev_late_kill        (ev_late_kill),
      .ev_wait_shader      (ev_wait_shader),
      .ev_wait_tag         (or_ax_tag_wait),
      .ev_wait_slot        (or_ax_slot_wait),
      .ev_wait_window      (pi_ax_win_wait)
  );

  // ---------------------------------------------------------------------------
  // Binning path
  // ---------------------------------------------------------------------------
  qm_prim_in u_prim_in (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .s_tri_tvalid      (s_tri_tvalid),
      .s_tri_tready      (s_tri_tready),
      .s_tri_tdata       (s_tri_tdata),
      .s_tri_tuser       (s_tri_tuser),
      .s_tri_tlast       (s_tri_tlast),
      .ax_st_valid       (ax_st_valid),
      .ax_st_index       (ax_st_index),
      .ax_st_data        (ax_st_data),
      .ax_cfg_width      (ax_cfg_width),
      .ax_cfg_height     (ax_cfg_height),
      .ax_cfg_st_count   (ax_cfg_st_count),
      .ax_job_start      (ax_job_start),
      .ax_abort          (ax_abort),
      .ax_abort_drain    (ax_abort_drain),
      .ts_pi_limit       (ts_pi_limit),
      .ts_pi_freeze      (ts_pi_freeze),
      .ts_pi_cut_valid   (ts_pi_cut_valid),
      .ts_pi_cut         (ts_pi_cut),
      .ts_pi_resume      (ts_pi_resume),
      .pi_ts_cutp        (pi_ts_cutp),
      .pi_ts_winp        (pi_ts_winp),
      .pi_ts_frozen      (pi_ts_frozen),
      .pi_ts_ended       (pi_ts_ended),
      .pi_pw_valid       (pi_pw_valid),
      .pi_pw_ready       (pi_pw_ready),
      .pi_pw_data        (pi_pw_data),
      .pw_pi_room        (pw_pi_room),
      .pw_pi_place       (pw_pi_place),
      .lw_pi_room        (lw_pi_room),
      .lw_pi_done        (lw_pi_done),
      .pi_ax_drop        (pi_ax_drop),
      .pi_ax_drop_cause  (pi_ax_drop_cause),
      .pi_ax_cull_zero   (pi_ax_cull_zero),
      .pi_ax_cull_face   (pi_ax_cull_face),
      .pi_ax_cull_guard  (pi_ax_cull_guard),
      .pi_ax_cull_scissor(pi_ax_cull_scissor),
      .pi_ax_win_wait    (pi_ax_win_wait),
      .pi_idle           (pi_idle)
  );

  qm_prim_wr u_prim_wr (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .pi_pw_valid       (pi_pw_valid),
      .pi_pw_ready       (pi_pw_ready),
      .pi_pw_data        (pi_pw_data),
      .pw_su_valid       (pw_su_valid),
      .pw_su_ready       (pw_su_ready),
      .pw_su_data        (pw_su_data),
      .pw_mw_aw_valid    (pw_mw_aw_valid),
      .pw_mw_aw_ready    (pw_mw_aw_ready),
      .pw_mw_aw_addr     (pw_mw_aw_addr),
      .pw_mw_aw_len      (pw_mw_aw_len),
      .pw_mw_w_valid     (pw_mw_w_valid),
      .pw_mw_w_ready     (pw_mw_w_ready),
      .pw_mw_w_data      (pw_mw_w_data),
      .pw_mw_w_strb      (pw_mw_w_strb),
      .pw_mw_w_last      (pw_mw_w_last),
      .pw_mw_b_valid     (pw_mw_b_valid),
      .pw_mw_b_resp      (pw_mw_b_resp),
      .ax_cfg_inst       (ax_cfg_inst),
      .ax_cfg_prim_base  (ax_cfg_prim_base),
      .ax_cfg_prim_blocks(ax_cfg_prim_blocks),
      .ax_cfg_prim_wm    (ax_cfg_prim_wm),
      .ax_job_start      (ax_job_start),
      .ax_abort          (ax_abort),
      .ts_bin_release    (ts_bin_release),
      .pw_pi_room        (pw_pi_room),
      .pw_pi_place       (pw_pi_place),
      .pw_ts_stop_req    (pw_ts_stop_req),
      .pw_ts_oom         (pw_ts_oom),
      .pw_ax_block       (pw_ax_block),
      .pw_idle           (pw_idle)
  );

  qm_setup u_setup (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .ax_abort    (ax_abort),
      .ts_su_render(ts_su_render),
      .su_idle     (su_idle),
      .pw_su_valid (pw_su_valid),
      .pw_su_ready (pw_su_ready),
      .pw_su_data  (pw_su_data),
      .ts_su_valid (ts_su_valid),
      .ts_su_ready (ts_su_ready),
      .ts_su_data  (ts_su_data),
      .su_bw_valid (su_bw_valid),
      .su_bw_ready (su_bw_ready),
      .su_bw_data  (su_bw_data),
      .su_ra_valid (su_ra_valid),
      .su_ra_ready (su_ra_ready),
      .su_ra_data  (su_ra_data)
  );

  qm_bin_walk u_bin_walk (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .ax_abort   (ax_abort),
      .bw_idle    (bw_idle),
      .su_bw_valid(su_bw_valid),
      .su_bw_ready(su_bw_ready),
      .su_bw_data (su_bw_data),
      .bw_lw_valid(bw_lw_valid),
      .bw_lw_ready(bw_lw_ready),
      .bw_lw_data (bw_lw_data)
  );

  qm_list_wr u_list_wr (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .bw_lw_valid     (bw_lw_valid),
      .bw_lw_ready     (bw_lw_ready),
      .bw_lw_data      (bw_lw_data),
      .ax_cfg_insts    (ax_cfg_insts),
      .ax_cfg_inst     (ax_cfg_inst),
      .ax_cfg_ring_addr(ax_cfg_ring_addr),
      .ax_cfg_ring_size(ax_cfg_ring_size),
      .ax_cfg_list_wm  (ax_cfg_list_wm),
      .ax_cfg_rec_base (ax_cfg_rec_base),
      .ax_cfg_bmp_base (ax_cfg_bmp_base),
      .ax_job_start    (ax_job_start),
      .ax_abort        (ax_abort),
      .ts_bin_release  (ts_bin_release),
      .ts_job_done     (ts_ax_done),
      .lw_pi_room      (lw_pi_room),
      .lw_pi_done      (lw_pi_done),
      .lw_ts_stop_req  (lw_ts_stop_req),
      .lw_ts_oom       (lw_ts_oom),
      .lw_ts_flushed   (lw_ts_flushed),
      .lw_idle         (lw_idle),
      .lw_ax_block     (lw_ax_block),
      .lw_mc_ar_valid  (lw_mc_ar_valid),
      .lw_mc_ar_ready  (lw_mc_ar_ready),
      .lw_mc_ar_addr   (lw_mc_ar_addr),
      .lw_mc_ar_len    (lw_mc_ar_len),
      .lw_mc_r_valid   (lw_mc_r_valid),
      .lw_mc_r_ready   (lw_mc_r_ready),
      .lw_mc_r_data    (lw_mc_r_data),
      .lw_mc_r_last    (lw_mc_r_last),
      .lw_mc_r_resp    (lw_mc_r_resp),
      .lw_mr_ar_valid  (lw_mr_ar_valid),
      .lw_mr_ar_ready  (lw_mr_ar_ready),
      .lw_mr_ar_addr   (lw_mr_ar_addr),
      .lw_mr_ar_len    (lw_mr_ar_len),
      .lw_mr_r_valid   (lw_mr_r_valid),
      .lw_mr_r_ready   (lw_mr_r_ready),
      .lw_mr_r_data    (lw_mr_r_data),
      .lw_mr_r_last    (lw_mr_r_last),
      .lw_mr_r_resp    (lw_mr_r_resp),
      .lw_mw_aw_valid  (lw_mw_aw_valid),
      .lw_mw_aw_ready  (lw_mw_aw_ready),
      .lw_mw_aw_addr   (lw_mw_aw_addr),
      .lw_mw_aw_len    (lw_mw_aw_len),
      .lw_mw_w_valid   (lw_mw_w_valid),
      .lw_mw_w_ready   (lw_mw_w_ready),
      .lw_mw_w_data    (lw_mw_w_data),
      .lw_mw_w_strb    (lw_mw_w_strb),
      .lw_mw_w_last    (lw_mw_w_last),
      .lw_mw_b_valid   (lw_mw_b_valid),
      .lw_mw_b_resp    (lw_mw_b_resp)
  );

  // ---------------------------------------------------------------------------
  // Tile scheduler and sideband
  // ---------------------------------------------------------------------------
  qm_tile_sched u_tile_sched (
      .clk                (clk),
      .rst_n              (core_rst_n),
      .ax_cfg_width       (ax_cfg_width),
      .ax_cfg_height      (ax_cfg_height),
      .ax_cfg_flags       (ax_cfg_flags),
      .ax_cfg_insts       (ax_cfg_insts),
      .ax_cfg_inst        (ax_cfg_inst),
      .ax_cfg_window      (ax_cfg_window),
      .ax_cfg_prim_base   (ax_cfg_prim_base),
      .ax_cfg_rec_base    (ax_cfg_rec_base),
      .ax_cfg_bmp_base    (ax_cfg_bmp_base),
      .ax_job_start       (ax_job_start),
      .ax_abort           (ax_abort),
      .ts_ax_oom          (ts_ax_oom),
      .ts_ax_abort        (ts_ax_abort),
      .ts_ax_done         (ts_ax_done),
      .ts_ax_phase        (ts_ax_phase),
      .ts_idle            (ts_idle),
      .ax_abort_shown     (ax_abort_shown),
      .ax_owe             (ax_owe),
      .ax_tag             (ax_tag),
      .sb_out             (sb_out),
      .sb_in              (sb_in),
      .ts_pi_limit        (ts_pi_limit),
      .ts_pi_freeze       (ts_pi_freeze),
      .ts_pi_cut_valid    (ts_pi_cut_valid),
      .ts_pi_cut          (ts_pi_cut),
      .ts_pi_resume       (ts_pi_resume),
      .pi_ts_cutp         (pi_ts_cutp),
      .pi_ts_winp         (pi_ts_winp),
      .pi_ts_frozen       (pi_ts_frozen),
      .pi_ts_ended        (pi_ts_ended),
      .lw_ts_stop_req     (lw_ts_stop_req),
      .pw_ts_stop_req     (pw_ts_stop_req),
      .lw_ts_oom          (lw_ts_oom),
      .pw_ts_oom          (pw_ts_oom),
      .lw_ts_flushed      (lw_ts_flushed),
      .ts_bin_release     (ts_bin_release),
      .ts_su_render       (ts_su_render),
      .ts_su_valid        (ts_su_valid),
      .ts_su_ready        (ts_su_ready),
      .ts_su_data         (ts_su_data),
      .ts_rs_valid        (ts_rs_valid),
      .ts_rs_ready        (ts_rs_ready),
      .ts_rs_data         (ts_rs_data),
      .rs_ts_ctx_ready    (rs_ts_ctx_ready),
      .rs_ts_ctx_ready_ctx(rs_ts_ctx_ready_ctx),
      .rs_ts_ctx_free     (rs_ts_ctx_free),
      .rs_ts_ctx_free_ctx (rs_ts_ctx_free_ctx),
      .rs_ts_stores_idle  (rs_ts_stores_idle),
      .ts_mf_ar_valid     (ts_mf_ar_valid),
      .ts_mf_ar_ready     (ts_mf_ar_ready),
      .ts_mf_ar_addr      (ts_mf_ar_addr),
      .ts_mf_ar_len       (ts_mf_ar_len),
      .ts_mf_r_valid      (ts_mf_r_valid),
      .ts_mf_r_ready      (ts_mf_r_ready),
      .ts_mf_r_data       (ts_mf_r_data),
      .ts_mf_r_last       (ts_mf_r_last),
      .ts_mf_r_resp       (ts_mf_r_resp)
  );

  // ---------------------------------------------------------------------------
  // Render path
  // ---------------------------------------------------------------------------
  qm_raster u_raster (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .ax_abort        (ax_abort),
      .ax_cfg_width    (ax_cfg_width),
      .ax_cfg_height   (ax_cfg_height),
      .ax_st_valid     (ax_st_valid),
      .ax_st_index     (ax_st_index),
      .ax_st_data      (ax_st_data),
      .su_ra_valid     (su_ra_valid),
      .su_ra_ready     (su_ra_ready),
      .su_ra_data      (su_ra_data),
      .ra_zs_valid     (ra_zs_valid),
      .ra_zs_ready     (ra_zs_ready),
      .ra_zs_data      (ra_zs_data),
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
      .ra_hiz_rejected (ra_hiz_rejected),
      .ra_idle         (ra_idle)
  );

  qm_zs u_zs (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ax_abort            (ax_abort),
      .ax_cfg_clear_depth  (ax_cfg_clear_depth),
      .ax_cfg_clear_stencil(ax_cfg_clear_stencil),
      .ax_st_valid         (ax_st_valid),
      .ax_st_index         (ax_st_index),
      .ax_st_data          (ax_st_data),
      .ra_zs_valid         (ra_zs_valid),
      .ra_zs_ready         (ra_zs_ready),
      .ra_zs_data          (ra_zs_data),
      .zs_or_valid         (zs_or_valid),
      .zs_or_ready         (zs_or_ready),
      .zs_or_data          (zs_or_data),
      .or_zs_tag           (or_zs_tag),
      .or_rt_valid         (or_rt_valid),
      .zs_rt_ready         (zs_rt_ready),
      .bl_rt_ready         (bl_rt_ready),
      .or_rt_data          (or_rt_data),
      .zs_bl_late_valid    (zs_bl_late_valid),
      .zs_bl_late_pass     (zs_bl_late_pass),
      .zs_ra_hiz_valid     (zs_ra_hiz_valid),
      .zs_ra_hiz_ctx       (zs_ra_hiz_ctx),
      .zs_ra_hiz_blk       (zs_ra_hiz_blk),
      .zs_ra_hiz_narrow    (zs_ra_hiz_narrow),
      .zs_ra_hiz_min       (zs_ra_hiz_min),
      .zs_ra_hiz_max       (zs_ra_hiz_max),
      .rs_zs_cmd_valid     (rs_zs_cmd_valid),
      .rs_zs_cmd_ready     (rs_zs_cmd_ready),
      .rs_zs_cmd_op        (rs_zs_cmd_op),
      .rs_zs_cmd_ctx       (rs_zs_cmd_ctx),
      .rs_zs_cmd_stamp     (rs_zs_cmd_stamp),
      .rs_zs_cmd_wdata     (rs_zs_cmd_wdata),
      .zs_rs_rdata_valid   (zs_rs_rdata_valid),
      .zs_rs_rdata_ready   (zs_rs_rdata_ready),
      .zs_rs_rdata_data    (zs_rs_rdata_data),
      .zs_idle             (zs_idle),
      .zs_ax_early_kill    (zs_ax_early_kill)
  );

  qm_order u_order (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .zs_or_valid     (zs_or_valid),
      .zs_or_ready     (zs_or_ready),
      .zs_or_data      (zs_or_data),
      .or_zs_tag       (or_zs_tag),
      .m_quad_tvalid   (m_quad_tvalid),
      .m_quad_tready   (m_quad_tready),
      .m_quad_tdata    (m_quad_tdata),
      .s_ret_tvalid    (s_ret_tvalid),
      .s_ret_tready    (s_ret_tready),
      .s_ret_tdata     (s_ret_tdata),
      .or_rt_valid     (or_rt_valid),
      .zs_rt_ready     (zs_rt_ready),
      .bl_rt_ready     (bl_rt_ready),
      .or_rt_data      (or_rt_data),
      .zs_bl_late_valid(zs_bl_late_valid),
      .zs_bl_late_pass (zs_bl_late_pass),
      .bl_or_replay    (bl_or_replay),
      .rs_or_bind_valid(rs_or_bind_valid),
      .rs_or_bind_ctx  (rs_or_bind_ctx),
      .rs_or_bind_cslot(rs_or_bind_cslot),
      .ax_abort        (ax_abort),
      .or_idle         (or_idle),
      .or_ax_stray     (or_ax_stray),
      .or_ax_slot_wait (or_ax_slot_wait),
      .or_ax_tag_wait  (or_ax_tag_wait)
  );

  qm_blend u_blend (
      .clk               (clk),
      .rst_n             (core_rst_n),
      .ax_abort          (ax_abort),
      .ax_cfg_format     (ax_cfg_format),
      .ax_cfg_clear_color(ax_cfg_clear_color),
      .ax_st_valid       (ax_st_valid),
      .ax_st_index       (ax_st_index),
      .ax_st_data        (ax_st_data),
      .or_rt_valid       (or_rt_valid),
      .or_rt_data        (or_rt_data),
      .zs_rt_ready       (zs_rt_ready),
      .bl_rt_ready       (bl_rt_ready),
      .zs_bl_late_valid  (zs_bl_late_valid),
      .zs_bl_late_pass   (zs_bl_late_pass),
      .bl_rs_done_valid  (bl_rs_done_valid),
      .bl_rs_done_ctx    (bl_rs_done_ctx),
      .bl_rs_done_cslot  (bl_rs_done_cslot),
      .rs_bl_init_valid  (rs_bl_init_valid),
      .rs_bl_init_cslot  (rs_bl_init_cslot),
      .rs_bl_init_clear  (rs_bl_init_clear),
      .rs_bl_rd_valid    (rs_bl_rd_valid),
      .rs_bl_rd_cslot    (rs_bl_rd_cslot),
      .rs_bl_rd_addr     (rs_bl_rd_addr),
      .bl_rs_rd_data     (bl_rs_rd_data),
      .rs_bl_wr_valid    (rs_bl_wr_valid),
      .rs_bl_wr_cslot    (rs_bl_wr_cslot),
      .rs_bl_wr_addr     (rs_bl_wr_addr),
      .rs_bl_wr_bank     (rs_bl_wr_bank),
      .rs_bl_wr_half     (rs_bl_wr_half),
      .rs_bl_wr_data     (rs_bl_wr_data),
      .bl_ax_discard_err (bl_ax_discard_err),
      .bl_idle           (bl_idle),
      .bl_or_replay      (bl_or_replay),
      .bl_obs_write_valid(bl_obs_write_valid),
      .bl_obs_write_tag  (bl_obs_write_tag)
  );

  qm_resolve u_resolve (
      .clk                 (clk),
      .rst_n               (core_rst_n),
      .ax_abort            (ax_abort),
      .ax_cfg_width        (ax_cfg_width),
      .ax_cfg_height       (ax_cfg_height),
      .ax_cfg_format       (ax_cfg_format),
      .ax_cfg_flags        (ax_cfg_flags),
      .ax_cfg_clear_depth  (ax_cfg_clear_depth),
      .ax_cfg_clear_stencil(ax_cfg_clear_stencil),
      .ax_cfg_color_addr   (ax_cfg_color_addr),
      .ax_cfg_color_pitch  (ax_cfg_color_pitch),
      .ax_cfg_samp_addr    (ax_cfg_samp_addr),
      .ax_cfg_zs_addr      (ax_cfg_zs_addr),
      .ts_rs_valid         (ts_rs_valid),
      .ts_rs_ready         (ts_rs_ready),
      .ts_rs_data          (ts_rs_data),
      .rs_ts_ctx_ready     (rs_ts_ctx_ready),
      .rs_ts_ctx_ready_ctx (rs_ts_ctx_ready_ctx),
      .rs_ts_ctx_free      (rs_ts_ctx_free),
      .rs_ts_ctx_free_ctx  (rs_ts_ctx_free_ctx),
      .rs_ts_stores_idle   (rs_ts_stores_idle),
      .rs_or_bind_valid    (rs_or_bind_valid),
      .rs_or_bind_ctx      (rs_or_bind_ctx),
      .rs_or_bind_cslot    (rs_or_bind_cslot),
      .rs_ra_hiz_valid     (rs_ra_hiz_valid),
      .rs_ra_hiz_ctx       (rs_ra_hiz_ctx),
      .rs_ra_hiz_min       (rs_ra_hiz_min),
      .rs_ra_hiz_max       (rs_ra_hiz_max),
      .rs_zs_cmd_valid     (rs_zs_cmd_valid),
      .rs_zs_cmd_ready     (rs_zs_cmd_ready),
      .rs_zs_cmd_op        (rs_zs_cmd_op),
      .rs_zs_cmd_ctx       (rs_zs_cmd_ctx),
      .rs_zs_cmd_stamp     (rs_zs_cmd_stamp),
      .rs_zs_cmd_wdata     (rs_zs_cmd_wdata),
      .zs_rs_rdata_valid   (zs_rs_rdata_valid),
      .zs_rs_rdata_ready   (zs_rs_rdata_ready),
      .zs_rs_rdata_data    (zs_rs_rdata_data),
      .bl_rs_done_valid    (bl_rs_done_valid),
      .bl_rs_done_ctx      (bl_rs_done_ctx),
      .bl_rs_done_cslot    (bl_rs_done_cslot),
      .rs_bl_init_valid    (rs_bl_init_valid),
      .rs_bl_init_cslot    (rs_bl_init_cslot),
      .rs_bl_init_clear    (rs_bl_init_clear),
      .rs_bl_rd_valid      (rs_bl_rd_valid),
      .rs_bl_rd_cslot      (rs_bl_rd_cslot),
      .rs_bl_rd_addr       (rs_bl_rd_addr),
      .bl_rs_rd_data       (bl_rs_rd_data),
      .rs_bl_wr_valid      (rs_bl_wr_valid),
      .rs_bl_wr_cslot      (rs_bl_wr_cslot),
      .rs_bl_wr_addr       (rs_bl_wr_addr),
      .rs_bl_wr_bank       (rs_bl_wr_bank),
      .rs_bl_wr_half       (rs_bl_wr_half),
      .rs_bl_wr_data       (rs_bl_wr_data),
      .rs_ml_ar_valid      (rs_ml_ar_valid),
      .rs_ml_ar_ready      (rs_ml_ar_ready),
      .rs_ml_ar_addr       (rs_ml_ar_addr),
      .rs_ml_ar_len        (rs_ml_ar_len),
      .rs_ml_r_valid       (rs_ml_r_valid),
      .rs_ml_r_ready       (rs_ml_r_ready),
      .rs_ml_r_data        (rs_ml_r_data),
      .rs_ml_r_last        (rs_ml_r_last),
      .rs_ml_r_resp        (rs_ml_r_resp),
      .rs_ms_aw_valid      (rs_ms_aw_valid),
      .rs_ms_aw_ready      (rs_ms_aw_ready),
      .rs_ms_aw_addr       (rs_ms_aw_addr),
      .rs_ms_aw_len        (rs_ms_aw_len),
      .rs_ms_w_valid       (rs_ms_w_valid),
      .rs_ms_w_ready       (rs_ms_w_ready),
      .rs_ms_w_data        (rs_ms_w_data),
      .rs_ms_w_strb        (rs_ms_w_strb),
      .rs_ms_w_last        (rs_ms_w_last),
      .rs_ms_b_valid       (rs_ms_b_valid),
      .rs_ms_b_resp        (rs_ms_b_resp),
      .rs_idle             (rs_idle)
  );

endmodule
