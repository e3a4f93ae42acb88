// =============================================================================
// qm_axi_regs.v : memory master, APB registers and job control
// =============================================================================

module qm_axi_regs (
    input wire       clk,
    input wire       rst_n,
    input wire [1:0] strap_inst,

    // APB slave
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        irq,

    // AXI4 master
    output wire         m_axi_arvalid,
    input  wire         m_axi_arready,
    output wire [  3:0] m_axi_arid,
    output wire [ 39:0] m_axi_araddr,
    output wire [  7:0] m_axi_arlen,
    output wire [  2:0] m_axi_arsize,
    output wire [  1:0] m_axi_arburst,
    input  wire         m_axi_rvalid,
    output wire         m_axi_rready,
    input  wire [  3:0] m_axi_rid,
    input  wire [255:0] m_axi_rdata,
    input  wire [  1:0] m_axi_rresp,
    input  wire         m_axi_rlast,
    output wire         m_axi_awvalid,
    input  wire         m_axi_awready,
    output wire [  3:0] m_axi_awid,
    output wire [ 39:0] m_axi_awaddr,
    output wire [  7:0] m_axi_awlen,
    output wire [  2:0] m_axi_awsize,
    output wire [  1:0] m_axi_awburst,
    output wire         m_axi_wvalid,
    input  wire         m_axi_wready,
    output wire [255:0] m_axi_wdata,
    output wire [ 31:0] m_axi_wstrb,
    output wire         m_axi_wlast,
    input  wire         m_axi_bvalid,
    output wire         m_axi_bready,
    input  wire [  3:0] m_axi_bid,
    input  wire [  1:0] m_axi_bresp,

    // Control read: free ring
    input  wire         lw_mc_ar_valid,
    output wire         lw_mc_ar_ready,
    input  wire [ 39:0] lw_mc_ar_addr,
    input  wire [  1:0] lw_mc_ar_len,
    output wire         lw_mc_r_valid,
    input  wire         lw_mc_r_ready,
    output wire [255:0] lw_mc_r_data,
    output wire         lw_mc_r_last,
    output wire [  1:0] lw_mc_r_resp,

    // Render fetch read
    input  wire         ts_mf_ar_valid,
    output wire         ts_mf_ar_ready,
    input  wire [ 39:0] ts_mf_ar_addr,
    input  wire [  1:0] ts_mf_ar_len,
    output wire         ts_mf_r_valid,
    input  wire         ts_mf_r_ready,
    output wire [255:0] ts_mf_r_data,
    output wire         ts_mf_r_last,
    output wire [  1:0] ts_mf_r_resp,

    // Tile load read
    input  wire         rs_ml_ar_valid,
    output wire         rs_ml_ar_ready,
    input  wire [ 39:0] rs_ml_ar_addr,
    input  wire [  1:0] rs_ml_ar_len,
    output wire         rs_ml_r_valid,
    input  wire         rs_ml_r_ready,
    output wire [255:0] rs_ml_r_data,
    output wire         rs_ml_r_last,
    output wire [  1:0] rs_ml_r_resp,

    // Bin read
    input  wire         lw_mr_ar_valid,
    output wire         lw_mr_ar_ready,
    input  wire [ 39:0] lw_mr_ar_addr,
    input  wire [  1:0] lw_mr_ar_len,
    output wire         lw_mr_r_valid,
    input  wire         lw_mr_r_ready,
    output wire [255:0] lw_mr_r_data,
    output wire         lw_mr_r_last,
    output wire [  1:0] lw_mr_r_resp,

    // Bin write: primitive blocks
    input  wire         pw_mw_aw_valid,
    output wire         pw_mw_aw_ready,
    input  wire [ 39:0] pw_mw_aw_addr,
    input  wire [  1:0] pw_mw_aw_len,
    input  wire         pw_mw_w_valid,
    output wire         pw_mw_w_ready,
    input  wire [255:0] pw_mw_w_data,
    input  wire [ 31:0] pw_mw_w_strb,
    input  wire         pw_mw_w_last,
    output wire         pw_mw_b_valid,
    output wire [  1:0] pw_mw_b_resp,

    // Bin write: lists, records and bitmaps
    input  wire         lw_mw_aw_valid,
    output wire         lw_mw_aw_ready,
    input  wire [ 39:0] lw_mw_aw_addr,
    input  wire [  1:0] lw_mw_aw_len,
    input  wire         lw_mw_w_valid,
    output wire         lw_mw_w_ready,
    input  wire [255:0] lw_mw_w_data,
    input  wire [ 31:0] lw_mw_w_strb,
    input  wire         lw_mw_w_last,
    output wire         lw_mw_b_valid,
    output wire [  1:0] lw_mw_b_resp,

    // Tile store write
    input  wire         rs_ms_aw_valid,
    output wire         rs_ms_aw_ready,
    input  wire [ 39:0] rs_ms_aw_addr,
    input  wire [  1:0] rs_ms_aw_len,
    input  wire         rs_ms_w_valid,
    output wire         rs_ms_w_ready,
    input  wire [255:0] rs_ms_w_data,
    input  wire [ 31:0] rs_ms_w_strb,
    input  wire         rs_ms_w_last,
    output wire         rs_ms_b_valid,
    output wire [  1:0] rs_ms_b_resp,

    // Job configuration and state broadcast
    output wire [ 13:0] ax_cfg_width,
    output wire [ 13:0] ax_cfg_height,
    output wire         ax_cfg_format,
    output wire [  7:0] ax_cfg_flags,
    output wire [  2:0] ax_cfg_insts,
    output wire [  1:0] ax_cfg_inst,
    output wire [ 63:0] ax_cfg_clear_color,
    output wire [ 23:0] ax_cfg_clear_depth,
    output wire [  7:0] ax_cfg_clear_stencil,
    output wire [ 31:0] ax_cfg_window,
    output wire [  8:0] ax_cfg_st_count,
    output wire [ 39:0] ax_cfg_color_addr,
    output wire [ 31:0] ax_cfg_color_pitch,
    output wire [ 39:0] ax_cfg_samp_addr,
    output wire [ 39:0] ax_cfg_zs_addr,
    output wire [159:0] ax_cfg_ring_addr,
    output wire [127:0] ax_cfg_ring_size,
    output wire [127:0] ax_cfg_list_wm,
    output wire [159:0] ax_cfg_prim_base,
    output wire [127:0] ax_cfg_prim_blocks,
    output wire [127:0] ax_cfg_prim_wm,
    output wire [159:0] ax_cfg_rec_base,
    output wire [159:0] ax_cfg_bmp_base,
    output wire         ax_st_valid,
    output wire [  7:0] ax_st_index,
    output wire [255:0] ax_st_data,
    output wire         ax_job_start,
    output wire         ax_abort,
    output wire         ax_abort_drain,

    // Job progress and unit reports
    input wire [2:0] ts_ax_phase,
    input wire       ts_ax_done,
    input wire       ts_ax_oom,
    input wire       ts_ax_reserve,
    input wire       ts_ax_abort,
    input wire [3:0] sb_abort,
    input wire       pi_ax_drop,
    input wire [1:0] pi_ax_drop_cause,
    input wire       or_ax_stray,
    input wire       bl_ax_discard_err,
    input wire       pi_idle,
    input wire       pw_idle,
    input wire       su_idle,
    input wire       lw_idle,
    input wire       ts_idle,
    input wire       ra_idle,
    input wire       zs_idle,
    input wire       or_idle,
    input wire       bl_idle,
    input wire       rs_idle,

    // Event counter inputs
    input wire        ev_tri,
    input wire        ev_cull_zero,
    input wire        ev_cull_face,
    input wire        ev_cull_guard,
    input wire        ev_cull_scissor,
    input wire [ 3:0] ev_tile_ref,
    input wire [ 3:0] ev_list_block,
    input wire        ev_prim_block,
    input wire        ev_partial,
    input wire        ev_tile,
    input wire        ev_tile_clear,
    input wire        ev_tile_load,
    input wire        ev_tile_store,
    input wire        ev_quad,
    input wire [15:0] ev_hiz_reject,
    input wire [ 3:0] ev_early_kill,
    input wire        ev_late_kill,
    input wire        ev_wait_shader,
    input wire        ev_wait_tag,
    input wire        ev_wait_slot,
    input wire        ev_wait_window
);

  // The shared definitions hold constants of every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  localparam integer IRQ_DONE = 0;
  localparam integer IRQ_ABORT = 1;
  localparam integer IRQ_ERROR = 2;
  localparam integer IRQ_BITS = 3;

  // ---------------------------------------------------------------------------
  // Job states
  // ---------------------------------------------------------------------------
  localparam [2:0] J_IDLE = 3'd0;
  localparam [2:0] J_DESC = 3'd1;
  localparam [2:0] J_STATE = 3'd2;
  localparam [2:0] J_RUN = 3'd3;
  localparam [2:0] J_ABORT = 3'd4;

  localparam [8:0] DESC_BEATS = 9'd12;
  localparam [8:0] DESC_LAST = 9'd11;
  localparam integer ABORT_SETTLE = 3;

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

  qm_axi_regs_rd #(
      .REQS(5)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .hold(abort_ending),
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
      .idle(rd_idle)
  );

  qm_axi_regs_wr #(
      .CLIENTS(3)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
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
      .idle         (wr_idle)
  );

  // ---------------------------------------------------------------------------
  // APB decode
  // ---------------------------------------------------------------------------
  wire apb_access = psel && penable && ready_q;
  wire apb_wr = apb_access && pwrite;
  reg apb_mapped;

  // Counters fill the start of the 0x100 page, one word each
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
  // Job control
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg [39:7] desc_addr_q;
  reg abort_q;
  reg [1:0] abort_age_q;
  reg abort_done_q;
  reg units_idle_q;

  wire start_ok = wr_desc_lo && (state_q == J_IDLE) && !abort_q;
  wire start_refused = wr_desc_lo && !start_ok;

  wire axi_err = rd_err_valid || wr_err_valid;
  wire sw_abort = wr_ctrl && pwdata[0];
  wire start_remote;
  wire remote_abort = ts_ax_abort || start_remote;
  wire abort_req = sw_abort || axi_err || ts_ax_oom || ts_ax_reserve || remote_abort;

  wire all_units_idle = pi_idle && pw_idle && su_idle && lw_idle && ts_idle && ra_idle &&
      zs_idle && or_idle && bl_idle && rs_idle;

  // Idle reports are taken only once every unit has seen the abort. Grants
  // are held from registered terms in every cycle in which the abort may
  // end, so neither the idle inputs nor the B channel reach the request
  // ready outputs. The units are idle then and request nothing.
  assign abort_ending = abort_q && (abort_age_q == ABORT_SETTLE[1:0]) && units_idle_q;
  wire abort_finish = abort_ending && all_units_idle && rd_idle && wr_idle && !fetch_ar_valid;

  assign flush = abort_finish;

  wire desc_done;
  wire state_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= J_IDLE;
      desc_addr_q  <= 33'd0;
      abort_q      <= 1'b0;
      abort_age_q  <= 2'd0;
      abort_done_q <= 1'b0;
      units_idle_q <= 1'b0;
    end else begin
      units_idle_q <= all_units_idle;

      if (wr_desc_hi) desc_addr_q[39:32] <= pwdata[7:0];
      if (start_ok) desc_addr_q[31:7] <= pwdata[31:7];

      if (abort_q) begin
        if (abort_age_q != ABORT_SETTLE[1:0]) abort_age_q <= abort_age_q + 1'b1;
      end else begin
        abort_age_q <= 2'd0;
      end

      if (abort_finish) begin
        abort_q      <= 1'b0;
        abort_done_q <= 1'b1;
        state_q      <= J_IDLE;
      end else if (abort_req || abort_q) begin
        abort_q <= 1'b1;
        state_q <= J_ABORT;
      end else begin
        case (state_q)
          J_IDLE: begin
            if (start_ok) begin
              state_q      <= J_DESC;
              abort_done_q <= 1'b0;
            end
          end
          J_DESC:  if (desc_done) state_q <= J_STATE;
          J_STATE: if (state_done) state_q <= J_RUN;
          J_RUN:   if (ts_ax_done) state_q <= J_IDLE;
          default: state_q <= J_IDLE;
        endcase
      end
    end
  end

  assign ax_abort = abort_q;

  // qm_prim_in opens its port only at job start. A job aborted before that
  // has its frame still waiting at the input, so the port is opened here to
  // drop the frame up to its TLAST.
  reg abort_drain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_drain_q <= 1'b0;
    else abort_drain_q <= abort_req && !abort_q && ((state_q == J_DESC) || (state_q == J_STATE));
  end

  assign ax_abort_drain = abort_drain_q;

  // ---------------------------------------------------------------------------
  // Descriptor and state table fetch
  // ---------------------------------------------------------------------------
  reg  [39:0] req_addr_q;
  reg  [ 8:0] req_left_q;
  reg  [ 8:0] rcv_cnt_q;
  reg  [ 8:0] st_total_q;
  reg  [39:0] st_addr_q;
  reg         st_pend_q;

  wire [ 2:0] to_boundary = 3'd4 - {1'b0, req_addr_q[6:5]};
  wire [ 2:0] burst_beats = (req_left_q < {6'd0, to_boundary}) ? req_left_q[2:0] : to_boundary;

  assign fetch_ar_valid = ((state_q == J_DESC) || (state_q == J_STATE)) && !st_pend_q &&
      (req_left_q != 9'd0);
  assign fetch_ar_addr = req_addr_q;
  assign fetch_ar_len = burst_beats[1:0] - 2'd1;

  wire fetch_beat = fetch_r_valid && !abort_q;
  wire desc_beat = fetch_beat && (state_q == J_DESC);
  wire st_beat = fetch_beat && (state_q == J_STATE);

  assign desc_done  = desc_beat && (rcv_cnt_q == DESC_LAST);
  assign state_done = (state_q == J_STATE) && !st_pend_q && (rcv_cnt_q == st_total_q);

  // State entry count, 1 to 256
  wire [15:0] st_count_raw = fetch_r_data[79:64];
  wire [ 8:0] st_count = (st_count_raw > 16'd256) ? 9'd256 : st_count_raw[8:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_addr_q <= 40'd0;
      req_left_q <= 9'd0;
      rcv_cnt_q  <= 9'd0;
      st_total_q <= 9'd0;
      st_addr_q  <= 40'd0;
      st_pend_q  <= 1'b0;
    end else if (abort_q || state_q == J_IDLE || state_q == J_RUN) begin
      req_left_q <= 9'd0;
      rcv_cnt_q  <= 9'd0;
      st_pend_q  <= 1'b0;
      if (start_ok) begin
        req_addr_q <= {desc_addr_q[39:32], pwdata[31:7], 7'd0};
        req_left_q <= DESC_BEATS;
      end
    end else begin
      if (fetch_ar_valid && fetch_ar_ready) begin
        req_addr_q <= req_addr_q + {32'd0, burst_beats, 5'd0};
        req_left_q <= req_left_q - {6'd0, burst_beats};
      end

      if (fetch_beat) rcv_cnt_q <= rcv_cnt_q + 1'b1;

      // The table is requested once the descriptor has arrived
      if (desc_beat && rcv_cnt_q == 9'd2) begin
        st_addr_q  <= fetch_r_data[39:0];
        st_total_q <= st_count;
      end
      if (desc_done) begin
        st_pend_q <= 1'b1;
        rcv_cnt_q <= 9'd0;
      end
      if (st_pend_q) begin
        st_pend_q  <= 1'b0;
        req_addr_q <= st_addr_q;
        req_left_q <= st_total_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------
  reg     [13:0] cfg_width_q;
  reg     [13:0] cfg_height_q;
  reg            cfg_format_q;
  reg     [ 7:0] cfg_flags_q;
  reg     [ 2:0] cfg_insts_q;
  reg     [63:0] cfg_clear_color_q;
  reg     [23:0] cfg_clear_depth_q;
  reg     [ 7:0] cfg_clear_stencil_q;
  reg     [31:0] cfg_window_q;
  reg     [39:0] cfg_color_addr_q;
  reg     [31:0] cfg_color_pitch_q;
  reg     [39:0] cfg_samp_addr_q;
  reg     [39:0] cfg_zs_addr_q;
  reg     [39:0] cfg_ring_addr_q     [0:QM_INSTS-1];
  reg     [31:0] cfg_ring_size_q     [0:QM_INSTS-1];
  reg     [31:0] cfg_list_wm_q       [0:QM_INSTS-1];
  reg     [39:0] cfg_prim_base_q     [0:QM_INSTS-1];
  reg     [31:0] cfg_prim_blocks_q   [0:QM_INSTS-1];
  reg     [31:0] cfg_prim_wm_q       [0:QM_INSTS-1];
  reg     [39:0] cfg_rec_base_q      [0:QM_INSTS-1];
  reg     [39:0] cfg_bmp_base_q      [0:QM_INSTS-1];

  integer        k;

  // Descriptor beats: 0 to 2 global fields, 4 + 2 i and 5 + 2 i instance i
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_width_q         <= 14'd0;
      cfg_height_q        <= 14'd0;
      cfg_format_q        <= 1'b0;
      cfg_flags_q         <= 8'd0;
      cfg_insts_q         <= 3'd0;
      cfg_clear_color_q   <= 64'd0;
      cfg_clear_depth_q   <= 24'd0;
      cfg_clear_stencil_q <= 8'd0;
      cfg_window_q        <= 32'd0;
      cfg_color_addr_q    <= 40'd0;
      cfg_color_pitch_q   <= 32'd0;
      cfg_samp_addr_q     <= 40'd0;
      cfg_zs_addr_q       <= 40'd0;
      for (k = 0; k < QM_INSTS; k = k + 1) begin
        cfg_ring_addr_q[k]   <= 40'd0;
        cfg_ring_size_q[k]   <= 32'd0;
        cfg_list_wm_q[k]     <= 32'd0;
        cfg_prim_base_q[k]   <= 40'd0;
        cfg_prim_blocks_q[k] <= 32'd0;
        cfg_prim_wm_q[k]     <= 32'd0;
        cfg_rec_base_q[k]    <= 40'd0;
        cfg_bmp_base_q[k]    <= 40'd0;
      end
    end else if (desc_beat) begin
      if (rcv_cnt_q == 9'd0) begin
        cfg_width_q         <= fetch_r_data[13:0];
        cfg_height_q        <= fetch_r_data[29:16];
        cfg_format_q        <= fetch_r_data[32];
        cfg_flags_q         <= fetch_r_data[47:40];
        cfg_insts_q         <= fetch_r_data[50:48];
        cfg_clear_color_q   <= fetch_r_data[127:64];
        cfg_clear_depth_q   <= fetch_r_data[151:128];
        cfg_clear_stencil_q <= fetch_r_data[167:160];
        cfg_window_q        <= fetch_r_data[223:192];
      end
      if (rcv_cnt_q == 9'd1) begin
        cfg_color_addr_q  <= fetch_r_data[39:0];
        cfg_color_pitch_q <= fetch_r_data[95:64];
        cfg_samp_addr_q   <= fetch_r_data[167:128];
        cfg_zs_addr_q     <= fetch_r_data[231:192];
      end
      for (k = 0; k < QM_INSTS; k = k + 1) begin
        if (rcv_cnt_q == {k[7:0], 1'b0} + 9'd4) begin
          cfg_ring_addr_q[k]   <= fetch_r_data[39:0];
          cfg_ring_size_q[k]   <= fetch_r_data[95:64];
          cfg_list_wm_q[k]     <= fetch_r_data[127:96];
          cfg_prim_base_q[k]   <= fetch_r_data[167:128];
          cfg_prim_blocks_q[k] <= fetch_r_data[223:192];
          cfg_prim_wm_q[k]     <= fetch_r_data[255:224];
        end
        if (rcv_cnt_q == {k[7:0], 1'b0} + 9'd5) begin
          cfg_rec_base_q[k] <= fetch_r_data[39:0];
          cfg_bmp_base_q[k] <= fetch_r_data[103:64];
        end
      end
    end
  end

  assign ax_cfg_width         = cfg_width_q;
  assign ax_cfg_height        = cfg_height_q;
  assign ax_cfg_format        = cfg_format_q;
  assign ax_cfg_flags         = cfg_flags_q;
  assign ax_cfg_insts         = cfg_insts_q;
  assign ax_cfg_inst          = strap_inst;
  assign ax_cfg_clear_color   = cfg_clear_color_q;
  assign ax_cfg_clear_depth   = cfg_clear_depth_q;
  assign ax_cfg_clear_stencil = cfg_clear_stencil_q;
  assign ax_cfg_window        = cfg_window_q;
  assign ax_cfg_st_count      = st_total_q;
  assign ax_cfg_color_addr    = cfg_color_addr_q;
  assign ax_cfg_color_pitch   = cfg_color_pitch_q;
  assign ax_cfg_samp_addr     = cfg_samp_addr_q;
  assign ax_cfg_zs_addr       = cfg_zs_addr_q;

  genvar g;
  generate
    for (g = 0; g < QM_INSTS; g = g + 1) begin : gen_inst_cfg
      assign ax_cfg_ring_addr[40*g+:40]   = cfg_ring_addr_q[g];
      assign ax_cfg_ring_size[32*g+:32]   = cfg_ring_size_q[g];
      assign ax_cfg_list_wm[32*g+:32]     = cfg_list_wm_q[g];
      assign ax_cfg_prim_base[40*g+:40]   = cfg_prim_base_q[g];
      assign ax_cfg_prim_blocks[32*g+:32] = cfg_prim_blocks_q[g];
      assign ax_cfg_prim_wm[32*g+:32]     = cfg_prim_wm_q[g];
      assign ax_cfg_rec_base[40*g+:40]    = cfg_rec_base_q[g];
      assign ax_cfg_bmp_base[40*g+:40]    = cfg_bmp_base_q[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sideband abort while the job is started
  // ---------------------------------------------------------------------------
  // The instance count arrives with the first descriptor beat, so abort bits
  // seen earlier are held and masked once it is known. qm_ts_phase reports
  // the aborts of a running job, and the two overlap in J_RUN.
  reg  [QM_INSTS-1:0] start_seen_q;
  reg  [QM_INSTS-1:0] start_on;
  reg                 start_remote_q;

  wire                starting = (state_q == J_DESC) || (state_q == J_STATE) || (state_q == J_RUN);
  wire                insts_known = (state_q == J_STATE) || (state_q == J_RUN) ||
                                    ((state_q == J_DESC) && (rcv_cnt_q != 9'd0));

  always @(*) begin
    for (k = 0; k < QM_INSTS; k = k + 1) start_on[k] = (k < cfg_insts_q);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q   <= {QM_INSTS{1'b0}};
      start_remote_q <= 1'b0;
    end else begin
      start_seen_q   <= starting ? (start_seen_q | sb_abort) : {QM_INSTS{1'b0}};
      start_remote_q <= starting && insts_known && !abort_q && |(start_seen_q & start_on);
    end
  end

  assign start_remote = start_remote_q;

  // ---------------------------------------------------------------------------
  // State broadcast and job start
  // ---------------------------------------------------------------------------
  reg         st_valid_q;
  reg [  7:0] st_index_q;
  reg [255:0] st_data_q;
  reg         job_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid_q  <= 1'b0;
      job_start_q <= 1'b0;
    end else begin
      st_valid_q  <= st_beat;
      job_start_q <= state_done && !abort_q && !abort_req;
    end
  end

  always @(posedge clk) begin
    if (st_beat) begin
      st_index_q <= rcv_cnt_q[7:0];
      st_data_q  <= fetch_r_data;
    end
  end

  assign ax_st_valid  = st_valid_q;
  assign ax_st_index  = st_index_q;
  assign ax_st_data   = st_data_q;
  assign ax_job_start = job_start_q;

  // ---------------------------------------------------------------------------
  // Error status and capture
  // ---------------------------------------------------------------------------
  reg  [ERR_BITS-1:0] err_q;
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
  assign err_set[ERR_REFUSED] = start_refused;
  assign err_set[ERR_REMOTE]  = remote_abort && !abort_q;
  assign err_set[ERR_RESERVE] = ts_ax_reserve;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q        <= {ERR_BITS{1'b0}};
      drop_cause_q <= 2'd0;
      cap_valid_q  <= 1'b0;
      cap_class_q  <= 3'd0;
      cap_addr_q   <= 40'd0;
      cap_resp_q   <= 2'd0;
    end else begin
      err_q <= (err_q & ~(wr_err ? pwdata[ERR_BITS-1:0] : {ERR_BITS{1'b0}})) | err_set;
      if (pi_ax_drop) drop_cause_q <= pi_ax_drop_cause;

      // The first bus error is kept until software clears its status bit
      if (wr_err && pwdata[ERR_AXI]) cap_valid_q <= 1'b0;
      if (axi_err && !cap_valid_q) begin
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
  assign irq_set[IRQ_DONE]  = (state_q == J_RUN) && ts_ax_done && !abort_q && !abort_req;
  assign irq_set[IRQ_ABORT] = abort_finish;
  assign irq_set[IRQ_ERROR] = |err_set;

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
        rdata[0]   = (state_q != J_IDLE);
        rdata[1]   = abort_q;
        rdata[2]   = abort_done_q;
        rdata[3]   = (state_q == J_DESC) || (state_q == J_STATE);
        rdata[6:4] = ts_ax_phase;
      end
      REG_ERR: rdata = {22'd0, drop_cause_q, err_q};
      REG_DESC_LO: rdata = {desc_addr_q[31:7], 7'd0};
      REG_DESC_HI: rdata = {24'd0, desc_addr_q[39:32]};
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
  wire fetch_spare = fetch_r_last | (|fetch_r_resp) | (|pwdata[6:0] & wr_desc_lo);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
