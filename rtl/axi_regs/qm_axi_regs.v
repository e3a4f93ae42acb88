// =============================================================================
// qm_axi_regs.v : memory master, APB registers and job control
// =============================================================================

module qm_axi_regs (
    clk,
    rst_n,
    strap_inst,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    irq,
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
    lw_mc_ar_valid,
    lw_mc_ar_ready,
    lw_mc_ar_addr,
    lw_mc_ar_len,
    lw_mc_r_valid,
    lw_mc_r_ready,
    lw_mc_r_data,
    lw_mc_r_last,
    lw_mc_r_resp,
    ts_mf_ar_valid,
    ts_mf_ar_ready,
    ts_mf_ar_addr,
    ts_mf_ar_len,
    ts_mf_r_valid,
    ts_mf_r_ready,
    ts_mf_r_data,
    ts_mf_r_last,
    ts_mf_r_resp,
    rs_ml_ar_valid,
    rs_ml_ar_ready,
    rs_ml_ar_addr,
    rs_ml_ar_len,
    rs_ml_r_valid,
    rs_ml_r_ready,
    rs_ml_r_data,
    rs_ml_r_last,
    rs_ml_r_resp,
    lw_mr_ar_valid,
    lw_mr_ar_ready,
    lw_mr_ar_addr,
    lw_mr_ar_len,
    lw_mr_r_valid,
    lw_mr_r_ready,
    lw_mr_r_data,
    lw_mr_r_last,
    lw_mr_r_resp,
    pw_mw_aw_valid,
    pw_mw_aw_ready,
    pw_mw_aw_addr,
    pw_mw_aw_len,
    pw_mw_w_valid,
    pw_mw_w_ready,
    pw_mw_w_data,
    pw_mw_w_strb,
    pw_mw_w_last,
    pw_mw_b_valid,
    pw_mw_b_resp,
    lw_mw_aw_valid,
    lw_mw_aw_ready,
    lw_mw_aw_addr,
    lw_mw_aw_len,
    lw_mw_w_valid,
    lw_mw_w_ready,
    lw_mw_w_data,
    lw_mw_w_strb,
    lw_mw_w_last,
    lw_mw_b_valid,
    lw_mw_b_resp,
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
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_format,
    ax_cfg_flags,
    ax_cfg_insts,
    ax_cfg_inst,
    ax_cfg_clear_color,
    ax_cfg_clear_depth,
    ax_cfg_clear_stencil,
    ax_cfg_window,
    ax_cfg_st_count,
    ax_cfg_color_addr,
    ax_cfg_color_pitch,
    ax_cfg_samp_addr,
    ax_cfg_zs_addr,
    ax_cfg_ring_addr,
    ax_cfg_ring_size,
    ax_cfg_list_wm,
    ax_cfg_prim_base,
    ax_cfg_prim_blocks,
    ax_cfg_prim_wm,
    ax_cfg_rec_base,
    ax_cfg_bmp_base,
    ax_st_valid,
    ax_st_index,
    ax_st_data,
    ax_job_start,
    ax_abort,
    ax_abort_drain,
    ax_abort_shown,
    ax_owe,
    ax_tag,
    ts_ax_phase,
    ts_ax_done,
    ts_ax_oom,
    ts_ax_abort,
    sb_abort,
    sb_active,
    sb_owed,
    sb_owe_any,
    sb_tag,
    pi_ax_drop,
    pi_ax_drop_cause,
    or_ax_stray,
    bl_ax_discard_err,
    pi_idle,
    pw_idle,
    su_idle,
    lw_idle,
    ts_idle,
    ra_idle,
    zs_idle,
    or_idle,
    bl_idle,
    rs_idle,
    ev_tri,
    ev_cull_zero,
    ev_cull_face,
    ev_cull_guard,
    ev_cull_scissor,
    ev_tile_ref,
    ev_list_block,
    ev_prim_block,
    ev_partial,
    ev_tile,
    ev_tile_clear,
    ev_tile_load,
    ev_tile_store,
    ev_quad,
    ev_hiz_reject,
    ev_early_kill,
    ev_late_kill,
    ev_wait_shader,
    ev_wait_tag,
    ev_wait_slot,
    ev_wait_window
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [QM_INST_W-1:0] strap_inst;
  // APB slave
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [QM_APB_ADDR_W-1:0] paddr;
  input wire [QM_APB_DATA_W-1:0] pwdata;
  output wire [QM_APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
  // AXI4 master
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
  // Control read: free ring
  input wire lw_mc_ar_valid;
  output wire lw_mc_ar_ready;
  input wire [QM_ADDR_W-1:0] lw_mc_ar_addr;
  input wire [QM_LEN_W-1:0] lw_mc_ar_len;
  output wire lw_mc_r_valid;
  input wire lw_mc_r_ready;
  output wire [QM_DATA_W-1:0] lw_mc_r_data;
  output wire lw_mc_r_last;
  output wire [QM_RESP_W-1:0] lw_mc_r_resp;
  // Render fetch read
  input wire ts_mf_ar_valid;
  output wire ts_mf_ar_ready;
  input wire [QM_ADDR_W-1:0] ts_mf_ar_addr;
  input wire [QM_LEN_W-1:0] ts_mf_ar_len;
  output wire ts_mf_r_valid;
  input wire ts_mf_r_ready;
  output wire [QM_DATA_W-1:0] ts_mf_r_data;
  output wire ts_mf_r_last;
  output wire [QM_RESP_W-1:0] ts_mf_r_resp;
  // Tile load read
  input wire rs_ml_ar_valid;
  output wire rs_ml_ar_ready;
  input wire [QM_ADDR_W-1:0] rs_ml_ar_addr;
  input wire [QM_LEN_W-1:0] rs_ml_ar_len;
  output wire rs_ml_r_valid;
  input wire rs_ml_r_ready;
  output wire [QM_DATA_W-1:0] rs_ml_r_data;
  output wire rs_ml_r_last;
  output wire [QM_RESP_W-1:0] rs_ml_r_resp;
  // Bin read
  input wire lw_mr_ar_valid;
  output wire lw_mr_ar_ready;
  input wire [QM_ADDR_W-1:0] lw_mr_ar_addr;
  input wire [QM_LEN_W-1:0] lw_mr_ar_len;
  output wire lw_mr_r_valid;
  input wire lw_mr_r_ready;
  output wire [QM_DATA_W-1:0] lw_mr_r_data;
  output wire lw_mr_r_last;
  output wire [QM_RESP_W-1:0] lw_mr_r_resp;
  // Bin write: primitive blocks
  input wire pw_mw_aw_valid;
  output wire pw_mw_aw_ready;
  input wire [QM_ADDR_W-1:0] pw_mw_aw_addr;
  input wire [QM_LEN_W-1:0] pw_mw_aw_len;
  input wire pw_mw_w_valid;
  output wire pw_mw_w_ready;
  input wire [QM_DATA_W-1:0] pw_mw_w_data;
  input wire [QM_STRB_W-1:0] pw_mw_w_strb;
  input wire pw_mw_w_last;
  output wire pw_mw_b_valid;
  output wire [QM_RESP_W-1:0] pw_mw_b_resp;
  // Bin write port
  input wire lw_mw_aw_valid;
  output wire lw_mw_aw_ready;
  input wire [QM_ADDR_W-1:0] lw_mw_aw_addr;
  input wire [QM_LEN_W-1:0] lw_mw_aw_len;
  input wire lw_mw_w_valid;
  output wire lw_mw_w_ready;
  input wire [QM_DATA_W-1:0] lw_mw_w_data;
  input wire [QM_STRB_W-1:0] lw_mw_w_strb;
  input wire lw_mw_w_last;
  output wire lw_mw_b_valid;
  output wire [QM_RESP_W-1:0] lw_mw_b_resp;
  // Tile store write
  input wire rs_ms_aw_valid;
  output wire rs_ms_aw_ready;
  input wire [QM_ADDR_W-1:0] rs_ms_aw_addr;
  input wire [QM_LEN_W-1:0] rs_ms_aw_len;
  input wire rs_ms_w_valid;
  output wire rs_ms_w_ready;
  input wire [QM_DATA_W-1:0] rs_ms_w_data;
  input wire [QM_STRB_W-1:0] rs_ms_w_strb;
  input wire rs_ms_w_last;
  output wire rs_ms_b_valid;
  output wire [QM_RESP_W-1:0] rs_ms_b_resp;
  // Job configuration and state broadcast
  output wire [QM_PCOORD_W-1:0] ax_cfg_width;
  output wire [QM_PCOORD_W-1:0] ax_cfg_height;
  output wire ax_cfg_format;
  output wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  output wire [QM_INSTS_W-1:0] ax_cfg_insts;
  output wire [QM_INST_W-1:0] ax_cfg_inst;
  output wire [QM_COLOR_W-1:0] ax_cfg_clear_color;
  output wire [QM_Z_W-1:0] ax_cfg_clear_depth;
  output wire [QM_S_W-1:0] ax_cfg_clear_stencil;
  output wire [QM_SEQ_W-1:0] ax_cfg_window;
  output wire [QM_STATE_CNT_W-1:0] ax_cfg_st_count;
  output wire [QM_ADDR_W-1:0] ax_cfg_color_addr;
  output wire [QM_CFG_WORD_W-1:0] ax_cfg_color_pitch;
  output wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  output wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  output wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_ring_addr;
  output wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_ring_size;
  output wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_list_wm;
  output wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_prim_base;
  output wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_prim_blocks;
  output wire [QM_INSTS*QM_CFG_WORD_W-1:0] ax_cfg_prim_wm;
  output wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_rec_base;
  output wire [QM_INSTS*QM_ADDR_W-1:0] ax_cfg_bmp_base;
  output wire ax_st_valid;
  output wire [QM_STATE_W-1:0] ax_st_index;
  output wire [QM_STE_W-1:0] ax_st_data;
  output wire ax_job_start;
  output wire ax_abort;
  output wire ax_abort_drain;
  output wire ax_abort_shown;
  output wire [QM_INSTS-1:0] ax_owe;
  output wire [QM_JOB_TAG_W-1:0] ax_tag;
  // Job progress and unit reports
  input wire [QM_PHASE_W-1:0] ts_ax_phase;
  input wire ts_ax_done;
  input wire ts_ax_oom;
  input wire ts_ax_abort;
  input wire [QM_INSTS-1:0] sb_abort;
  input wire [QM_INSTS-1:0] sb_active;
  input wire [QM_INSTS-1:0] sb_owed;
  input wire [QM_INSTS-1:0] sb_owe_any;
  input wire [QM_INSTS*QM_JOB_TAG_W-1:0] sb_tag;
  input wire pi_ax_drop;
  input wire [QM_DROP_W-1:0] pi_ax_drop_cause;
  input wire or_ax_stray;
  input wire bl_ax_discard_err;
  input wire pi_idle;
  input wire pw_idle;
  input wire su_idle;
  input wire lw_idle;
  input wire ts_idle;
  input wire ra_idle;
  input wire zs_idle;
  input wire or_idle;
  input wire bl_idle;
  input wire rs_idle;
  // Event counter inputs
  input wire ev_tri;
  input wire ev_cull_zero;
  input wire ev_cull_face;
  input wire ev_cull_guard;
  input wire ev_cull_scissor;
  input wire [QM_BW_MASK_W-1:0] ev_tile_ref;
  input wire [QM_LW_BANKS-1:0] ev_list_block;
  input wire ev_prim_block;
  input wire ev_partial;
  input wire ev_tile;
  input wire ev_tile_clear;
  input wire ev_tile_load;
  input wire ev_tile_store;
  input wire ev_quad;
  input wire [QM_HIZ_BLOCKS-1:0] ev_hiz_reject;
  input wire [QM_STAMP_QUADS-1:0] ev_early_kill;
  input wire ev_late_kill;
  input wire ev_wait_shader;
  input wire ev_wait_tag;
  input wire ev_wait_slot;
  input wire ev_wait_window;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  localparam [11:0] REG_INFO = 12'h000;
  localparam [11:0] REG_CTRL = 12'h004;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_ERR = 12'h00C;
  localparam [11:0] REG_DESC_LO = 12'h010;
  localparam [11:0] REG_DESC_HI = 12'h014;
  localparam [11:0] REG_IRQ_STATUS = 12'h020;
  localparam [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam [11:0] REG_IRQ_CLEAR = 12'h028;
  localparam [11:0] REG_ERR_INFO = 12'h030;
  localparam [11:0] REG_ERR_ADDR_LO = 12'h034;
  localparam [11:0] REG_ERR_ADDR_HI = 12'h038;
  localparam [3:0] REG_CNT_PAGE = 4'h1;

  localparam integer CNT_N = 25;
  localparam integer CNT_IDX_W = 6;

  localparam [2:0] PHASE_BIN = 3'd1;
  localparam [2:0] PHASE_BIN_BAR = 3'd2;
  localparam [2:0] PHASE_RENDER = 3'd3;
  localparam [2:0] PHASE_REND_BAR = 3'd4;

  localparam [7:0] VERSION = 8'h01;

  localparam integer ERR_AXI = 0;
  localparam integer ERR_OOM = 1;
  localparam integer ERR_DROP = 2;
  localparam integer ERR_STRAY = 3;
  localparam integer ERR_DISCARD = 4;
  localparam integer ERR_REFUSED = 5;
  localparam integer ERR_REMOTE = 6;
  localparam integer ERR_RESERVE = 7;
  localparam integer ERR_BITS = 8;
  localparam integer ERR_TAG = 10;

  localparam integer IRQ_DONE = 0;
  localparam integer IRQ_ABORT = 1;
  localparam integer IRQ_ERROR = 2;
  localparam integer IRQ_BITS = 3;

  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Read and write paths
  // ---------------------------------------------------------------------------
  wire         fetch_ar_valid;
  wire         fetch_ar_ready;
  wire [ 39:0] fetch_ar_addr;
  wire [  1:0] fetch_ar_len;
  wire         fetch_r_valid;
  wire [255:0] fetch_r_data;
  wire         fetch_r_last;
  wire [  1:0] fetch_r_resp;
  wire         flush;
  wire         abort_ending;
  wire         rd_err_valid;
  wire [  2:0] rd_err_class;
  wire [ 39:0] rd_err_addr;
  wire [  1:0] rd_err_resp;
  wire         rd_idle;
  wire         wr_err_valid;
  wire [  2:0] wr_err_class;
  wire [ 39:0] wr_err_addr;
  wire [  1:0] wr_err_resp;
  wire         wr_idle;
  wire         issue_stop;
  wire         ar_pending;
  wire         aw_pending;

  qm_axi_regs_rd #(
      .REQS(5)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .hold(abort_ending),
      .stop(issue_stop),
      .req_valid({lw_mr_ar_valid, rs_ml_ar_valid, ts_mf_ar_valid, lw_mc_ar_valid, fetch_ar_valid}),
      .req_ready({lw_mr_ar_ready, rs_ml_ar_ready, ts_mf_ar_ready, lw_mc_ar_ready, fetch_ar_ready}),
      .req_addr({lw_mr_ar_addr, rs_ml_ar_addr, ts_mf_ar_addr, lw_mc_ar_addr, fetch_ar_addr}),
      .req_len({lw_mr_ar_len, rs_ml_ar_len, ts_mf_ar_len, lw_mc_ar_len, fetch_ar_len}),
      .ret_valid({lw_mr_r_valid, rs_ml_r_valid, ts_mf_r_valid, lw_mc_r_valid, fetch_r_valid}),
      .ret_ready({lw_mr_r_ready, rs_ml_r_ready, ts_mf_r_ready, lw_mc_r_ready, 1'b1}),
      .ret_data({lw_mr_r_data, rs_ml_r_data, ts_mf_r_data, lw_mc_r_data, fetch_r_data}),
      .ret_last({lw_mr_r_last, rs_ml_r_last, ts_mf_r_last, lw_mc_r_last, fetch_r_last}),
      .ret_resp({lw_mr_r_resp, rs_ml_r_resp, ts_mf_r_resp, lw_mc_r_resp, fetch_r_resp}),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .err_valid(rd_err_valid),
      .err_class(rd_err_class),
      .err_addr(rd_err_addr),
      .err_resp(rd_err_resp),
      .ar_pending(ar_pending),
      .idle(rd_idle)
  );

  qm_axi_regs_wr #(
      .CLIENTS(3)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .stop         (issue_stop),
      .aw_valid     ({rs_ms_aw_valid, lw_mw_aw_valid, pw_mw_aw_valid}),
      .aw_ready     ({rs_ms_aw_ready, lw_mw_aw_ready, pw_mw_aw_ready}),
      .aw_addr      ({rs_ms_aw_addr, lw_mw_aw_addr, pw_mw_aw_addr}),
      .aw_len       ({rs_ms_aw_len, lw_mw_aw_len, pw_mw_aw_len}),
      .w_valid      ({rs_ms_w_valid, lw_mw_w_valid, pw_mw_w_valid}),
      .w_ready      ({rs_ms_w_ready, lw_mw_w_ready, pw_mw_w_ready}),
      .w_data       ({rs_ms_w_data, lw_mw_w_data, pw_mw_w_data}),
      .w_strb       ({rs_ms_w_strb, lw_mw_w_strb, pw_mw_w_strb}),
      .w_last       ({rs_ms_w_last, lw_mw_w_last, pw_mw_w_last}),
      .b_valid      ({rs_ms_b_valid, lw_mw_b_valid, pw_mw_b_valid}),
      .b_resp       ({rs_ms_b_resp, lw_mw_b_resp, pw_mw_b_resp}),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .err_valid    (wr_err_valid),
      .err_class    (wr_err_class),
      .err_addr     (wr_err_addr),
      .err_resp     (wr_err_resp),
      .aw_pending   (aw_pending),
      .idle         (wr_idle)
  );

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  wire apb_access = psel && penable && ready_q;
  wire apb_wr = apb_access && pwrite;
  reg apb_mapped;

  // Counter page at 0x100
  wire [CNT_IDX_W-1:0] cnt_index = paddr[CNT_IDX_W+1:2];
  wire cnt_hit = (paddr[11:8] == REG_CNT_PAGE) && (paddr[1:0] == 2'b00) &&
      (cnt_index < CNT_N[CNT_IDX_W-1:0]);

  always @* begin
    case (paddr)
      REG_INFO, REG_CTRL, REG_STATUS, REG_ERR, REG_DESC_LO, REG_DESC_HI, REG_IRQ_STATUS,
      REG_IRQ_ENABLE, REG_IRQ_CLEAR, REG_ERR_INFO, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI:
      apb_mapped = 1'b1;
      default: apb_mapped = cnt_hit;
    endcase
  end

  wire wr_ctrl = apb_wr && (paddr == REG_CTRL);
  wire wr_err = apb_wr && (paddr == REG_ERR);
  wire wr_desc_lo = apb_wr && (paddr == REG_DESC_LO);
  wire wr_desc_hi = apb_wr && (paddr == REG_DESC_HI);
  wire wr_irq_enable = apb_wr && (paddr == REG_IRQ_ENABLE);
  wire wr_irq_clear = apb_wr && (paddr == REG_IRQ_CLEAR);

  // ---------------------------------------------------------------------------
  // Job control, descriptor fetch and configuration
  // ---------------------------------------------------------------------------
  wire axi_err = rd_err_valid || wr_err_valid;
  wire cap_clear = wr_err && pwdata[ERR_AXI];
  wire        all_units_idle = pi_idle && pw_idle && su_idle && lw_idle && ts_idle && ra_idle &&
      zs_idle && or_idle && bl_idle && rs_idle;
  wire start_ok;
  wire start_refused;
  wire tag_refused;
  wire insts_refused;
  wire reserve_refused;
  wire remote_abort;
  wire abort_finish;
  wire job_done;
  wire job_busy;
  wire job_fetching;
  wire abort_done;
  wire [39:7] desc_addr;
  wire [2:0] desc_insts;
  wire [3:0] desc_tag;

  qm_axi_regs_job u_job (
      .clk                 (clk),
      .rst_n               (rst_n),
      .strap_inst          (strap_inst),
      .pwdata              (pwdata),
      .wr_ctrl             (wr_ctrl),
      .wr_desc_lo          (wr_desc_lo),
      .wr_desc_hi          (wr_desc_hi),
      .fetch_ar_valid      (fetch_ar_valid),
      .fetch_ar_ready      (fetch_ar_ready),
      .fetch_ar_addr       (fetch_ar_addr),
      .fetch_ar_len        (fetch_ar_len),
      .fetch_r_valid       (fetch_r_valid),
      .fetch_r_data        (fetch_r_data),
      .axi_err             (axi_err),
      .ts_ax_done          (ts_ax_done),
      .ts_ax_oom           (ts_ax_oom),
      .ts_ax_abort         (ts_ax_abort),
      .sb_abort            (sb_abort),
      .sb_active           (sb_active),
      .sb_owed             (sb_owed),
      .sb_owe_any          (sb_owe_any),
      .sb_tag              (sb_tag),
      .all_units_idle      (all_units_idle),
      .rd_idle             (rd_idle),
      .wr_idle             (wr_idle),
      .ar_pending          (ar_pending),
      .aw_pending          (aw_pending),
      .start_ok            (start_ok),
      .start_refused       (start_refused),
      .tag_refused         (tag_refused),
      .issue_stop          (issue_stop),
      .insts_refused       (insts_refused),
      .reserve_refused     (reserve_refused),
      .remote_abort        (remote_abort),
      .abort_ending        (abort_ending),
      .abort_finish        (abort_finish),
      .done                (job_done),
      .busy                (job_busy),
      .fetching            (job_fetching),
      .abort_done          (abort_done),
      .desc_addr           (desc_addr),
      .desc_insts          (desc_insts),
      .desc_tag            (desc_tag),
      .ax_cfg_width        (ax_cfg_width),
      .ax_cfg_height       (ax_cfg_height),
      .ax_cfg_format       (ax_cfg_format),
      .ax_cfg_flags        (ax_cfg_flags),
      .ax_cfg_insts        (ax_cfg_insts),
      .ax_cfg_clear_color  (ax_cfg_clear_color),
      .ax_cfg_clear_depth  (ax_cfg_clear_depth),
      .ax_cfg_clear_stencil(ax_cfg_clear_stencil),
      .ax_cfg_window       (ax_cfg_window),
      .ax_cfg_st_count     (ax_cfg_st_count),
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
      .ax_st_valid         (ax_st_valid),
      .ax_st_index         (ax_st_index),
      .ax_st_data          (ax_st_data),
      .ax_job_start        (ax_job_start),
      .ax_abort            (ax_abort),
      .ax_abort_drain      (ax_abort_drain),
      .ax_abort_shown      (ax_abort_shown),
      .ax_owe              (ax_owe),
      .ax_tag              (ax_tag)
  );

  assign flush       = abort_finish;
  assign ax_cfg_inst = strap_inst;

  // ---------------------------------------------------------------------------
  // Error status and capture
  // ---------------------------------------------------------------------------
  reg  [ERR_BITS-1:0] err_q;
  reg                 err_tag_q;
  reg  [         1:0] drop_cause_q;
  reg                 cap_valid_q;
  reg  [         2:0] cap_class_q;
  reg  [        39:0] cap_addr_q;
  reg  [         1:0] cap_resp_q;

  wire [ERR_BITS-1:0] err_set;
  assign err_set[ERR_AXI]     = axi_err;
  assign err_set[ERR_OOM]     = ts_ax_oom;
  assign err_set[ERR_DROP]    = pi_ax_drop;
  assign err_set[ERR_STRAY]   = or_ax_stray;
  assign err_set[ERR_DISCARD] = bl_ax_discard_err;
  assign err_set[ERR_REFUSED] = start_refused || insts_refused;
  assign err_set[ERR_REMOTE]  = remote_abort && !ax_abort;
  assign err_set[ERR_RESERVE] = reserve_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q        <= {ERR_BITS{1'b0}};
      err_tag_q    <= 1'b0;
      drop_cause_q <= 2'd0;
      cap_valid_q  <= 1'b0;
      cap_class_q  <= 3'd0;
      cap_addr_q   <= 40'd0;
      cap_resp_q   <= 2'd0;
    end else begin
      err_q <= (err_q & ~(wr_err ? pwdata[ERR_BITS-1:0] : {ERR_BITS{1'b0}})) | err_set;
      err_tag_q <= (err_tag_q && !(wr_err && pwdata[ERR_TAG])) || tag_refused;
      if (pi_ax_drop) drop_cause_q <= pi_ax_drop_cause;

      // First bus error capture
      // An error in the cycle of the clear is taken, so it is not lost.
      if (cap_clear) cap_valid_q <= 1'b0;
      if (axi_err && (!cap_valid_q || cap_clear)) begin
        cap_valid_q <= 1'b1;
        cap_class_q <= rd_err_valid ? rd_err_class : wr_err_class;
        cap_addr_q  <= rd_err_valid ? rd_err_addr : wr_err_addr;
        cap_resp_q  <= rd_err_valid ? rd_err_resp : wr_err_resp;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  reg  [IRQ_BITS-1:0] irq_status_q;
  reg  [IRQ_BITS-1:0] irq_enable_q;
  reg                 irq_q;

  wire [IRQ_BITS-1:0] irq_set;
  assign irq_set[IRQ_DONE]  = job_done;
  assign irq_set[IRQ_ABORT] = abort_finish;
  assign irq_set[IRQ_ERROR] = |err_set || tag_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_BITS{1'b0}};
      irq_enable_q <= {IRQ_BITS{1'b0}};
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~(wr_irq_clear ? pwdata[IRQ_BITS-1:0] :
                                                      {IRQ_BITS{1'b0}})) | irq_set;
      if (wr_irq_enable) irq_enable_q <= pwdata[IRQ_BITS-1:0];
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ---------------------------------------------------------------------------
  // Event counters
  // ---------------------------------------------------------------------------
  wire [31:0] cnt_rdata;

  qm_axi_regs_cnt #(
      .CNT_N(CNT_N),
      .IDX_W(CNT_IDX_W)
  ) u_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (start_ok),
      .ev_tri         (ev_tri),
      .ev_cull_zero   (ev_cull_zero),
      .ev_cull_face   (ev_cull_face),
      .ev_cull_guard  (ev_cull_guard),
      .ev_cull_scissor(ev_cull_scissor),
      .ev_tile_ref    (ev_tile_ref),
      .ev_list_block  (ev_list_block),
      .ev_prim_block  (ev_prim_block),
      .ev_partial     (ev_partial),
      .ev_tile        (ev_tile),
      .ev_tile_clear  (ev_tile_clear),
      .ev_tile_load   (ev_tile_load),
      .ev_tile_store  (ev_tile_store),
      .ev_quad        (ev_quad),
      .ev_hiz_reject  (ev_hiz_reject),
      .ev_early_kill  (ev_early_kill),
      .ev_late_kill   (ev_late_kill),
      .ev_wait_shader (ev_wait_shader),
      .ev_wait_tag    (ev_wait_tag),
      .ev_wait_slot   (ev_wait_slot),
      .ev_wait_window (ev_wait_window),
      .ev_rd_beat     (m_axi_rvalid && m_axi_rready),
      .ev_wr_beat     (m_axi_wvalid && m_axi_wready),
      .ev_bin_cycle   ((ts_ax_phase == PHASE_BIN) || (ts_ax_phase == PHASE_BIN_BAR)),
      .ev_render_cycle((ts_ax_phase == PHASE_RENDER) || (ts_ax_phase == PHASE_REND_BAR)),
      .rd_index       (cnt_index),
      .rd_data        (cnt_rdata)
  );

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  reg [31:0] rdata;

  always @* begin
    rdata = 32'd0;
    case (paddr)
      REG_INFO: rdata = {16'd0, VERSION, 6'd0, strap_inst};
      REG_STATUS: begin
        rdata[0]   = job_busy;
        rdata[1]   = ax_abort;
        rdata[2]   = abort_done;
        rdata[3]   = job_fetching;
        rdata[6:4] = ts_ax_phase;
      end
      REG_ERR: rdata = {21'd0, err_tag_q, drop_cause_q, err_q};
      REG_DESC_LO: rdata = {desc_addr[31:7], desc_tag, desc_insts};
      REG_DESC_HI: rdata = {24'd0, desc_addr[39:32]};
      REG_IRQ_STATUS: rdata = {29'd0, irq_status_q};
      REG_IRQ_ENABLE: rdata = {29'd0, irq_enable_q};
      REG_ERR_INFO: rdata = {cap_valid_q, 25'd0, cap_resp_q, 1'b0, cap_class_q};
      REG_ERR_ADDR_LO: rdata = cap_addr_q[31:0];
      REG_ERR_ADDR_HI: rdata = {24'd0, cap_addr_q[39:32]};
      default: rdata = cnt_hit ? cnt_rdata : 32'd0;
    endcase
  end

  assign prdata  = rdata;
  assign pready  = ready_q;
  assign pslverr = apb_access && !apb_mapped;

  // Response codes of the fetch are checked through the error capture
  /* verilator lint_off UNUSEDSIGNAL */
  wire fetch_spare = fetch_r_last | (|fetch_r_resp);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
