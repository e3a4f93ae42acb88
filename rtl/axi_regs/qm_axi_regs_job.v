// =============================================================================
// qm_axi_regs_job.v : job control, descriptor fetch and configuration
// =============================================================================

module qm_axi_regs_job (
    clk,
    rst_n,
    strap_inst,
    pwdata,
    wr_ctrl,
    wr_desc_lo,
    wr_desc_hi,
    fetch_ar_valid,
    fetch_ar_ready,
    fetch_ar_addr,
    fetch_ar_len,
    fetch_r_valid,
    fetch_r_data,
    axi_err,
    ts_ax_done,
    ts_ax_oom,
    ts_ax_abort,
    sb_abort,
    sb_active,
    sb_owed,
    sb_owe_any,
    sb_tag,
    all_units_idle,
    rd_idle,
    wr_idle,
    ar_pending,
    aw_pending,
    start_ok,
    start_refused,
    tag_refused,
    issue_stop,
    insts_refused,
    reserve_refused,
    remote_abort,
    abort_ending,
    abort_finish,
    done,
    busy,
    fetching,
    abort_done,
    desc_addr,
    desc_insts,
    desc_tag,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_format,
    ax_cfg_flags,
    ax_cfg_insts,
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
    ax_tag
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [QM_INST_W-1:0] strap_inst;
  // APB writes
  input wire [QM_APB_DATA_W-1:0] pwdata;
  input wire wr_ctrl;
  input wire wr_desc_lo;
  input wire wr_desc_hi;
  // Read path fetch port
  output wire fetch_ar_valid;
  input wire fetch_ar_ready;
  output wire [QM_ADDR_W-1:0] fetch_ar_addr;
  output wire [QM_LEN_W-1:0] fetch_ar_len;
  input wire fetch_r_valid;
  input wire [QM_DATA_W-1:0] fetch_r_data;
  // Abort sources and idle reports
  input wire axi_err;
  input wire ts_ax_done;
  input wire ts_ax_oom;
  input wire ts_ax_abort;
  input wire [QM_INSTS-1:0] sb_abort;
  input wire [QM_INSTS-1:0] sb_active;
  input wire [QM_INSTS-1:0] sb_owed;
  input wire [QM_INSTS-1:0] sb_owe_any;
  input wire [QM_INSTS*QM_JOB_TAG_W-1:0] sb_tag;
  input wire all_units_idle;
  input wire rd_idle;
  input wire wr_idle;
  input wire ar_pending;
  input wire aw_pending;
  // Job status
  output wire start_ok;
  output wire start_refused;
  output wire tag_refused;
  output wire issue_stop;
  output wire insts_refused;
  output wire reserve_refused;
  output wire remote_abort;
  output wire abort_ending;
  output wire abort_finish;
  output wire done;
  output wire busy;
  output wire fetching;
  output wire abort_done;
  output wire [QM_ADDR_W-1:QM_BLOCK_LOG2] desc_addr;
  output wire [QM_INSTS_W-1:0] desc_insts;
  output wire [QM_JOB_TAG_W-1:0] desc_tag;
  // Job configuration and state broadcast
  output wire [QM_PCOORD_W-1:0] ax_cfg_width;
  output wire [QM_PCOORD_W-1:0] ax_cfg_height;
  output wire ax_cfg_format;
  output wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  output wire [QM_INSTS_W-1:0] ax_cfg_insts;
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

  // ---------------------------------------------------------------------------
  // Job control
  // ---------------------------------------------------------------------------
  reg [2:0] state_q;
  reg [QM_ADDR_W-1:QM_BLOCK_LOG2] desc_addr_q;
  reg abort_q;
  reg [1:0] abort_age_q;
  reg abort_done_q;
  reg units_idle_q;
  reg issue_stop_q;
  reg quiet_q;
  wire tag_stale;

  // Instance count, 1, 2 or 4
  wire [QM_INSTS_W-1:0] wr_insts = pwdata[QM_DESC_LO_INSTS_LSB+:QM_INSTS_W];
  wire [QM_JOB_TAG_W-1:0] wr_tag = pwdata[QM_DESC_LO_TAG_LSB+:QM_JOB_TAG_W];
  wire insts_ok = (wr_insts == 3'd1) || (wr_insts == 3'd2) || (wr_insts == 3'd4);
  wire start_free = wr_desc_lo && (state_q == J_IDLE) && !abort_q && insts_ok;

  assign start_ok      = start_free && !tag_stale;
  assign tag_refused   = start_free && tag_stale;
  assign start_refused = wr_desc_lo && !start_free;

  wire sw_abort = wr_ctrl && pwdata[0];
  wire start_remote;
  reg  insts_refused_q;
  reg  reserve_refused_q;
  assign remote_abort = ts_ax_abort || start_remote;
  wire abort_req = sw_abort || axi_err || ts_ax_oom || remote_abort || insts_refused_q || reserve_refused_q;

  // Idle reports are taken only once every unit has seen the abort. Grants
  // are held from registered terms in every cycle in which the abort may
  // end, so neither the idle inputs nor the B channel reach the request
  // ready outputs. The units are idle then and request nothing.
  assign abort_ending = abort_q && quiet_q && (abort_age_q == ABORT_SETTLE[1:0]) && units_idle_q;
  assign abort_finish = abort_ending && all_units_idle && rd_idle && wr_idle && !fetch_ar_valid;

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

      if (wr_desc_hi)
        desc_addr_q[QM_ADDR_W-1:QM_APB_DATA_W] <= pwdata[QM_DESC_HI_ADDR_LSB+:QM_DESC_HI_ADDR_W];
      if (start_ok)
        desc_addr_q[QM_APB_DATA_W-1:QM_BLOCK_LOG2] <= pwdata[QM_APB_DATA_W-1:QM_DESC_LO_ADDR_LSB];

      if (abort_q && quiet_q) begin
        if (abort_age_q != ABORT_SETTLE[1:0]) abort_age_q <= abort_age_q + 1'b1;
      end else if (!abort_q) begin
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

  // ---------------------------------------------------------------------------
  // Address issue stop
  // ---------------------------------------------------------------------------
  // A copy of the abort flag stops AR and AW issue from the first abort cycle
  // to the next job start. An address already presented is held until its
  // handshake, as AXI requires, so the abort is shown on the sideband and its
  // settle count starts only once no address waits on either channel.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_stop_q <= 1'b0;
      quiet_q      <= 1'b0;
    end else begin
      if (abort_req) issue_stop_q <= 1'b1;
      else if (start_ok) issue_stop_q <= 1'b0;

      quiet_q <= issue_stop_q && !start_ok && (quiet_q || (!ar_pending && !aw_pending));
    end
  end

  assign issue_stop = issue_stop_q;

  // Only the abort of a started job goes on the sideband. An abort without a
  // job leaves the other instances and their owe bits alone, because such an
  // instance still has to be started for the job.
  reg  abort_shown_q;
  wire started = (state_q == J_DESC) || (state_q == J_STATE) || (state_q == J_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_shown_q <= 1'b0;
    else if (abort_finish) abort_shown_q <= 1'b0;
    else if (abort_req && !abort_q && started) abort_shown_q <= 1'b1;
  end

  assign ax_abort_shown = abort_shown_q && quiet_q;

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
  reg [QM_ADDR_W-1:0] req_addr_q;
  reg [8:0] req_left_q;
  reg [8:0] rcv_cnt_q;
  reg [8:0] st_total_q;
  reg [QM_ADDR_W-1:0] st_addr_q;
  reg st_pend_q;

  wire [2:0] to_boundary = 3'd4 - {1'b0, req_addr_q[6:5]};
  wire [2:0] burst_beats = (req_left_q < {6'd0, to_boundary}) ? req_left_q[2:0] : to_boundary;

  assign fetch_ar_valid = ((state_q == J_DESC) || (state_q == J_STATE)) && !st_pend_q &&
      (req_left_q != 9'd0);
  assign fetch_ar_addr = req_addr_q;
  assign fetch_ar_len = burst_beats[1:0] - 2'd1;

  wire fetch_beat = fetch_r_valid && !abort_q;
  wire desc_beat = fetch_beat && (state_q == J_DESC);
  wire st_beat = fetch_beat && (state_q == J_STATE);

  assign desc_done  = desc_beat && (rcv_cnt_q == DESC_LAST);
  assign state_done = (state_q == J_STATE) && !st_pend_q && (rcv_cnt_q == st_total_q);

  // State entries, 1 to 256
  wire [QM_DESC_ST_COUNT_W-1:0] st_count_raw = fetch_r_data[QM_DESC_ST_COUNT_LSB+:QM_DESC_ST_COUNT_W];
  wire [QM_STATE_CNT_W-1:0] st_count = (st_count_raw > 16'd256) ? 9'd256 : st_count_raw[QM_STATE_CNT_W-1:0];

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
        req_addr_q <= {
          desc_addr_q[QM_ADDR_W-1:QM_APB_DATA_W], pwdata[QM_APB_DATA_W-1:QM_DESC_LO_ADDR_LSB], 7'd0
        };
        req_left_q <= DESC_BEATS;
      end
    end else begin
      if (fetch_ar_valid && fetch_ar_ready) begin
        req_addr_q <= req_addr_q + {32'd0, burst_beats, 5'd0};
        req_left_q <= req_left_q - {6'd0, burst_beats};
      end

      if (fetch_beat) rcv_cnt_q <= rcv_cnt_q + 1'b1;

      // Table request after descriptor
      if (desc_beat && rcv_cnt_q == 9'd2) begin
        st_addr_q  <= fetch_r_data[QM_DESC_ST_ADDR_LSB+:QM_ADDR_W];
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
  reg     [    QM_PCOORD_W-1:0] cfg_width_q;
  reg     [    QM_PCOORD_W-1:0] cfg_height_q;
  reg                           cfg_format_q;
  reg     [QM_DESC_FLAGS_W-1:0] cfg_flags_q;
  reg     [     QM_INSTS_W-1:0] cfg_insts_q;
  reg     [     QM_COLOR_W-1:0] cfg_clear_color_q;
  reg     [         QM_Z_W-1:0] cfg_clear_depth_q;
  reg     [         QM_S_W-1:0] cfg_clear_stencil_q;
  reg     [  QM_CFG_WORD_W-1:0] cfg_window_q;
  reg     [      QM_ADDR_W-1:0] cfg_color_addr_q;
  reg     [  QM_CFG_WORD_W-1:0] cfg_color_pitch_q;
  reg     [      QM_ADDR_W-1:0] cfg_samp_addr_q;
  reg     [      QM_ADDR_W-1:0] cfg_zs_addr_q;
  reg     [      QM_ADDR_W-1:0] cfg_ring_addr_q     [0:QM_INSTS-1];
  reg     [  QM_CFG_WORD_W-1:0] cfg_ring_size_q     [0:QM_INSTS-1];
  reg     [  QM_CFG_WORD_W-1:0] cfg_list_wm_q       [0:QM_INSTS-1];
  reg     [      QM_ADDR_W-1:0] cfg_prim_base_q     [0:QM_INSTS-1];
  reg     [  QM_CFG_WORD_W-1:0] cfg_prim_blocks_q   [0:QM_INSTS-1];
  reg     [  QM_CFG_WORD_W-1:0] cfg_prim_wm_q       [0:QM_INSTS-1];
  reg     [      QM_ADDR_W-1:0] cfg_rec_base_q      [0:QM_INSTS-1];
  reg     [      QM_ADDR_W-1:0] cfg_bmp_base_q      [0:QM_INSTS-1];

  integer                       k;

  // Descriptor beats: 0 to 2 global fields, 4 + 2 i and 5 + 2 i instance i
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_width_q         <= 14'd0;
      cfg_height_q        <= 14'd0;
      cfg_format_q        <= 1'b0;
      cfg_flags_q         <= 8'd0;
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
        cfg_width_q         <= fetch_r_data[QM_DESC_WIDTH_LSB+:QM_PCOORD_W];
        cfg_height_q        <= fetch_r_data[QM_DESC_HEIGHT_LSB+:QM_PCOORD_W];
        cfg_format_q        <= fetch_r_data[QM_DESC_FORMAT_LSB];
        cfg_flags_q         <= fetch_r_data[QM_DESC_FLAGS_LSB+:QM_DESC_FLAGS_W];
        cfg_clear_color_q   <= fetch_r_data[QM_DESC_CLEAR_LSB+:QM_COLOR_W];
        cfg_clear_depth_q   <= fetch_r_data[QM_DESC_ZCLEAR_LSB+:QM_Z_W];
        cfg_clear_stencil_q <= fetch_r_data[QM_DESC_SCLEAR_LSB+:QM_S_W];
        cfg_window_q        <= fetch_r_data[QM_DESC_WINDOW_LSB+:QM_CFG_WORD_W];
      end
      if (rcv_cnt_q == 9'd1) begin
        cfg_color_addr_q  <= fetch_r_data[QM_DESC_COLOR_ADDR_LSB+:QM_ADDR_W];
        cfg_color_pitch_q <= fetch_r_data[QM_DESC_PITCH_LSB+:QM_CFG_WORD_W];
        cfg_samp_addr_q   <= fetch_r_data[QM_DESC_SAMP_ADDR_LSB+:QM_ADDR_W];
        cfg_zs_addr_q     <= fetch_r_data[QM_DESC_ZS_ADDR_LSB+:QM_ADDR_W];
      end
      for (k = 0; k < QM_INSTS; k = k + 1) begin
        if (rcv_cnt_q == {k[7:0], 1'b0} + 9'd4) begin
          cfg_ring_addr_q[k]   <= fetch_r_data[QM_DESC_RING_ADDR_LSB+:QM_ADDR_W];
          cfg_ring_size_q[k]   <= fetch_r_data[QM_DESC_RING_SIZE_LSB+:QM_CFG_WORD_W];
          cfg_list_wm_q[k]     <= fetch_r_data[QM_DESC_LIST_WM_LSB+:QM_CFG_WORD_W];
          cfg_prim_base_q[k]   <= fetch_r_data[QM_DESC_PRIM_BASE_LSB+:QM_ADDR_W];
          cfg_prim_blocks_q[k] <= fetch_r_data[QM_DESC_PRIM_BLOCKS_LSB+:QM_CFG_WORD_W];
          cfg_prim_wm_q[k]     <= fetch_r_data[QM_DESC_PRIM_WM_LSB+:QM_CFG_WORD_W];
        end
        if (rcv_cnt_q == {k[7:0], 1'b0} + 9'd5) begin
          cfg_rec_base_q[k] <= fetch_r_data[QM_DESC_REC_BASE_LSB+:QM_ADDR_W];
          cfg_bmp_base_q[k] <= fetch_r_data[QM_DESC_BMP_BASE_LSB+:QM_ADDR_W];
        end
      end
    end
  end

  // Instance count check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_insts_q     <= 3'd0;
      insts_refused_q <= 1'b0;
    end else begin
      if (start_ok) cfg_insts_q <= wr_insts;
      insts_refused_q <= desc_beat && (rcv_cnt_q == 9'd0) && !abort_q &&
          (fetch_r_data[QM_DESC_INSTS_LSB+:QM_INSTS_W] != cfg_insts_q);
    end
  end

  // Region reserve check
  // The compares are taken into reserve_short_q on each region beat and the
  // refusal is registered again at the last beat, so no 32-bit compare lies
  // between the R data and the abort request.
  reg [QM_INSTS-1:0] region_beat;
  reg reserve_short_q;

  wire ring_short = fetch_r_data[QM_DESC_RING_SIZE_LSB+:QM_CFG_WORD_W] <
      fetch_r_data[QM_DESC_LIST_WM_LSB+:QM_CFG_WORD_W];
  wire prim_short = fetch_r_data[QM_DESC_PRIM_BLOCKS_LSB+:QM_CFG_WORD_W] <
      fetch_r_data[QM_DESC_PRIM_WM_LSB+:QM_CFG_WORD_W];

  always @(*) begin
    for (k = 0; k < QM_INSTS; k = k + 1) begin
      region_beat[k] = (rcv_cnt_q == {k[7:0], 1'b0} + 9'd4) && (k < cfg_insts_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_short_q   <= 1'b0;
      reserve_refused_q <= 1'b0;
    end else begin
      if (start_ok) reserve_short_q <= 1'b0;
      else if (desc_beat && |region_beat && (ring_short || prim_short)) reserve_short_q <= 1'b1;

      reserve_refused_q <= desc_done && reserve_short_q;
    end
  end

  assign insts_refused        = insts_refused_q;
  assign reserve_refused      = reserve_refused_q;
  assign ax_cfg_width         = cfg_width_q;
  assign ax_cfg_height        = cfg_height_q;
  assign ax_cfg_format        = cfg_format_q;
  assign ax_cfg_flags         = cfg_flags_q;
  assign ax_cfg_insts         = cfg_insts_q;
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
  // Sideband abort and owe bits
  // ---------------------------------------------------------------------------
  // Members not yet seen to take part (active, abort or an owe bit toward
  // this instance) are noted from the start. After the job has ended they show
  // as owe bits until the next start, so a later start under the tag is refused.
  reg  [             QM_INSTS-1:0] pend_q;
  reg  [             QM_INSTS-1:0] start_seen_q;
  reg  [             QM_INSTS-1:0] start_on;
  reg  [             QM_INSTS-1:0] wr_on;
  reg  [             QM_INSTS-1:0] tag_same;
  reg  [             QM_INSTS-1:0] owe_wr_tag;
  reg  [         QM_JOB_TAG_W-1:0] tag_q;
  reg                              start_remote_q;

  // Bundle fields registered on entry (s1) and one sample older (s2)
  reg  [             QM_INSTS-1:0] active_s1;
  reg  [             QM_INSTS-1:0] active_s2;
  reg  [             QM_INSTS-1:0] abort_s1;
  reg  [             QM_INSTS-1:0] abort_s2;
  reg  [             QM_INSTS-1:0] owed_s1;
  reg  [             QM_INSTS-1:0] owed_s2;
  reg  [             QM_INSTS-1:0] owe_any_s1;
  reg  [             QM_INSTS-1:0] owe_any_s2;
  reg  [QM_INSTS*QM_JOB_TAG_W-1:0] tag_s1;
  reg  [QM_INSTS*QM_JOB_TAG_W-1:0] tag_s2;

  reg                              after_start_s1;
  reg                              after_start_s2;

  wire [             QM_INSTS-1:0] self_bit = {{(QM_INSTS - 1) {1'b0}}, 1'b1} << strap_inst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_s1  <= {QM_INSTS{1'b0}};
      active_s2  <= {QM_INSTS{1'b0}};
      abort_s1   <= {QM_INSTS{1'b0}};
      abort_s2   <= {QM_INSTS{1'b0}};
      owed_s1    <= {QM_INSTS{1'b0}};
      owed_s2    <= {QM_INSTS{1'b0}};
      owe_any_s1 <= {QM_INSTS{1'b0}};
      owe_any_s2 <= {QM_INSTS{1'b0}};
      tag_s1     <= {QM_INSTS * QM_JOB_TAG_W{1'b0}};
      tag_s2     <= {QM_INSTS * QM_JOB_TAG_W{1'b0}};
    end else begin
      active_s1  <= sb_active;
      active_s2  <= active_s1;
      abort_s1   <= sb_abort;
      abort_s2   <= abort_s1;
      owed_s1    <= sb_owed;
      owed_s2    <= owed_s1;
      owe_any_s1 <= sb_owe_any;
      owe_any_s2 <= owe_any_s1;
      tag_s1     <= sb_tag;
      tag_s2     <= tag_s1;
    end
  end

  // Decisions against the tag of a new job wait until both samples were
  // taken after its start. A bundle of the start cycle or earlier can still
  // show an earlier job of another instance, which would read as a later one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_start_s1 <= 1'b0;
      after_start_s2 <= 1'b0;
    end else begin
      after_start_s1 <= !start_ok;
      after_start_s2 <= after_start_s1 && !start_ok;
    end
  end

  // A bundle sampled while its instance is reset can pair a flag with a partly
  // cleared tag, so a tag decision needs its flag in both samples and takes the
  // tag from the older one. Active and abort act on the raw bundle, because a
  // clearing flop shows 1 only if the field was set.
  always @(*) begin
    for (k = 0; k < QM_INSTS; k = k + 1) begin
      start_on[k]   = (k < cfg_insts_q);
      wr_on[k]      = (k < wr_insts);
      tag_same[k]   = (tag_s2[4*k+:4] == tag_q);
      owe_wr_tag[k] = owe_any_s1[k] && owe_any_s2[k] && (tag_s2[4*k+:4] == wr_tag);
    end
  end

  // An owe bit counts only under the tag of this instance's own job. Another
  // instance that shows active or an abort under a different tag has begun a
  // later job, so the owe bits left by a job that software gave up are
  // dropped then.
  wire [QM_INSTS-1:0] owed_same = owed_s1 & owed_s2 & tag_same & {QM_INSTS{after_start_s2}};
  wire [QM_INSTS-1:0] shown_both = (active_s1 & active_s2) | (abort_s1 & abort_s2);
  wire                later_job = after_start_s2 && |(shown_both & ~tag_same & ~self_bit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {QM_INSTS{1'b0}};
      tag_q  <= 4'd0;
    end else if (start_ok) begin
      pend_q <= wr_on & ~self_bit;
      tag_q  <= pwdata[QM_DESC_LO_TAG_LSB+:QM_JOB_TAG_W];
    end else if (later_job) begin
      pend_q <= {QM_INSTS{1'b0}};
    end else begin
      pend_q <= pend_q & ~(sb_active | sb_abort | owed_same);
    end
  end

  assign ax_owe = started ? {QM_INSTS{1'b0}} : pend_q;

  // A start under the tag of an aborted job that some members never joined
  // looks like a late start of that job and is refused. Any instance's owe bit
  // counts, so that every instance refuses it and none waits at a barrier.
  assign tag_stale = |(owe_wr_tag & ~self_bit) ||
      ((pend_q != {QM_INSTS{1'b0}}) && (tag_q == wr_tag));

  // A member that shows an abort or owes this instance aborts the start.
  // qm_ts_phase reports the aborts of a running job, and the two overlap in
  // J_RUN.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q   <= {QM_INSTS{1'b0}};
      start_remote_q <= 1'b0;
    end else begin
      start_seen_q   <= started ? (start_seen_q | sb_abort | owed_same) : {QM_INSTS{1'b0}};
      start_remote_q <= started && !abort_q && |(start_seen_q & start_on & ~self_bit);
    end
  end

  assign start_remote = start_remote_q;

  // ---------------------------------------------------------------------------
  // State broadcast and job start
  // ---------------------------------------------------------------------------
  reg                  st_valid_q;
  reg [QM_STATE_W-1:0] st_index_q;
  reg [  QM_STE_W-1:0] st_data_q;
  reg                  job_start_q;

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
      st_index_q <= rcv_cnt_q[QM_STATE_W-1:0];
      st_data_q  <= fetch_r_data;
    end
  end

  assign ax_st_valid  = st_valid_q;
  assign ax_st_index  = st_index_q;
  assign ax_st_data   = st_data_q;
  assign ax_job_start = job_start_q;

  // ---------------------------------------------------------------------------
  // Job status
  // ---------------------------------------------------------------------------
  assign done         = (state_q == J_RUN) && ts_ax_done && !abort_q && !abort_req;
  assign busy         = (state_q != J_IDLE);
  assign fetching     = (state_q == J_DESC) || (state_q == J_STATE);
  assign abort_done   = abort_done_q;
  assign desc_addr    = desc_addr_q;
  assign desc_insts   = cfg_insts_q;
  assign desc_tag     = tag_q;
  assign ax_tag       = tag_q;

endmodule
