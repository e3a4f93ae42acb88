// =============================================================================
// qm_prim_in.v : triangle input, window, cut and culling
// =============================================================================

module qm_prim_in (
    clk,
    rst_n,
    s_tri_tvalid,
    s_tri_tready,
    s_tri_tdata,
    s_tri_tuser,
    s_tri_tlast,
    ax_st_valid,
    ax_st_index,
    ax_st_data,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_st_count,
    ax_job_start,
    ax_abort,
    ax_abort_drain,
    ts_pi_limit,
    ts_pi_freeze,
    ts_pi_cut_valid,
    ts_pi_cut,
    ts_pi_resume,
    pi_ts_cutp,
    pi_ts_winp,
    pi_ts_frozen,
    pi_ts_ended,
    pi_pw_valid,
    pi_pw_ready,
    pi_pw_data,
    pw_pi_room,
    pw_pi_place,
    lw_pi_room,
    lw_pi_done,
    pi_ax_drop,
    pi_ax_drop_cause,
    pi_ax_cull_zero,
    pi_ax_cull_face,
    pi_ax_cull_guard,
    pi_ax_cull_scissor,
    pi_ax_win_wait,
    pi_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire s_tri_tvalid;
  output wire s_tri_tready;
  input wire [QM_TRI_BEAT_W-1:0] s_tri_tdata;
  input wire s_tri_tuser;
  input wire s_tri_tlast;
  input wire ax_st_valid;
  input wire [QM_STATE_W-1:0] ax_st_index;
  input wire [QM_STE_W-1:0] ax_st_data;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire [QM_STATE_CNT_W-1:0] ax_cfg_st_count;
  input wire ax_job_start;
  input wire ax_abort;
  input wire ax_abort_drain;
  input wire [QM_SEQ_W-1:0] ts_pi_limit;
  input wire ts_pi_freeze;
  input wire ts_pi_cut_valid;
  input wire [QM_SEQ_W-1:0] ts_pi_cut;
  input wire ts_pi_resume;
  output wire [QM_SEQ_W-1:0] pi_ts_cutp;
  output wire [QM_SEQ_W-1:0] pi_ts_winp;
  output wire pi_ts_frozen;
  output wire pi_ts_ended;
  output wire pi_pw_valid;
  input wire pi_pw_ready;
  output wire [QM_PR_W-1:0] pi_pw_data;
  input wire [QM_ROOM_W-1:0] pw_pi_room;
  input wire pw_pi_place;
  input wire [QM_ROOM_W-1:0] lw_pi_room;
  input wire lw_pi_done;
  output wire pi_ax_drop;
  output wire [QM_DROP_W-1:0] pi_ax_drop_cause;
  output wire pi_ax_cull_zero;
  output wire pi_ax_cull_face;
  output wire pi_ax_cull_guard;
  output wire pi_ax_cull_scissor;
  output wire pi_ax_win_wait;
  output wire pi_idle;

  localparam integer BEAT_W = QM_TRI_BEAT_W + 2;
  localparam integer BEAT_USER = QM_TRI_BEAT_W;
  localparam integer BEAT_LAST = QM_TRI_BEAT_W + 1;
  localparam integer STE_W = 60;
  localparam integer REC_W = 292;
  localparam integer OUT_DEPTH = 12;
  localparam integer OUT_PTR_W = 4;
  localparam integer OUT_CNT_W = 4;
  localparam [OUT_PTR_W-1:0] OUT_PTR_LAST = OUT_DEPTH[OUT_PTR_W-1:0] - 1'b1;
  localparam [OUT_CNT_W-1:0] OUT_FULL = OUT_DEPTH[OUT_CNT_W-1:0];
  localparam integer SPAN_W = QM_TCOORD_W + 1;
  localparam integer TILE_LSB = QM_SUBPIX_BITS + QM_TILE_LOG2;
  localparam integer FLIGHT_PTR_W = QM_FLIGHT_W - 1;
  localparam integer CULL_DELAY = 8;
  localparam [QM_FLIGHT_W-1:0] FLIGHT_FULL = QM_FLIGHT[QM_FLIGHT_W-1:0];

  // ---------------------------------------------------------------------------
  // Job and frame flags
  // ---------------------------------------------------------------------------
  reg               port_open_q;
  reg               ended_q;
  reg               fend_pend_q;
  reg               cut_done_q;
  reg               have_prev_q;

  // ---------------------------------------------------------------------------
  // Input buffer, two entries, ready from flops
  // ---------------------------------------------------------------------------
  reg  [BEAT_W-1:0] ibuf_q                                   [0:1];
  reg               ibuf_wr_q;
  reg               ibuf_rd_q;
  reg  [       1:0] ibuf_cnt_q;

  wire              port_take = s_tri_tvalid && s_tri_tready;
  wire              ibuf_push = port_take && !ax_abort;
  wire              ibuf_pop;
  wire              ibuf_valid = (ibuf_cnt_q != 2'd0);
  wire [BEAT_W-1:0] ibuf_head = ibuf_q[ibuf_rd_q];

  assign s_tri_tready = port_open_q && (ax_abort || (ibuf_cnt_q != 2'd2));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ibuf_wr_q  <= 1'b0;
      ibuf_rd_q  <= 1'b0;
      ibuf_cnt_q <= 2'd0;
    end else if (ax_abort) begin
      ibuf_wr_q  <= 1'b0;
      ibuf_rd_q  <= 1'b0;
      ibuf_cnt_q <= 2'd0;
    end else begin
      if (ibuf_push) ibuf_wr_q <= !ibuf_wr_q;
      if (ibuf_pop) ibuf_rd_q <= !ibuf_rd_q;
      if (ibuf_push && !ibuf_pop) ibuf_cnt_q <= ibuf_cnt_q + 2'd1;
      else if (ibuf_pop && !ibuf_push) ibuf_cnt_q <= ibuf_cnt_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (ibuf_push) ibuf_q[ibuf_wr_q] <= {s_tri_tlast, s_tri_tuser, s_tri_tdata};
  end

  // ---------------------------------------------------------------------------
  // List need ahead of the head: vertex box clamped to the target's tiles
  // ---------------------------------------------------------------------------
  // The need is known when the triangle reaches the head, so the reserve
  // counts every accepted triangle from the next cycle. Each vertex is
  // clamped on its own, which can only widen the box.
  reg  [QM_TCOORD_W-1:0] last_tx_q;
  reg  [QM_TCOORD_W-1:0] last_ty_q;

  wire [QM_PCOORD_W-1:0] last_x = ax_cfg_width - {{(QM_PCOORD_W - 1) {1'b0}}, 1'b1};
  wire [QM_PCOORD_W-1:0] last_y = ax_cfg_height - {{(QM_PCOORD_W - 1) {1'b0}}, 1'b1};
  wire                   last_unused = last_x[QM_PCOORD_W-1] | last_y[QM_PCOORD_W-1];

  always @(posedge clk) begin
    last_tx_q <= last_x[QM_TILE_LOG2+:QM_TCOORD_W];
    last_ty_q <= last_y[QM_TILE_LOG2+:QM_TCOORD_W];
  end

  function automatic [QM_TCOORD_W-1:0] clamp_tile;
    input [QM_VTX_W-1:0] coord;
    input [QM_TCOORD_W-1:0] last;
    begin
      if (coord[QM_VTX_W-1]) clamp_tile = {QM_TCOORD_W{1'b0}};
      else if (coord[QM_VTX_W-2:TILE_LSB] > {2'b00, last}) clamp_tile = last;
      else clamp_tile = coord[TILE_LSB+:QM_TCOORD_W];
    end
  endfunction

  function automatic [SPAN_W-1:0] tile_span;
    input [QM_TCOORD_W-1:0] t0;
    input [QM_TCOORD_W-1:0] t1;
    input [QM_TCOORD_W-1:0] t2;
    reg [QM_TCOORD_W-1:0] lo;
    reg [QM_TCOORD_W-1:0] hi;
    begin
      lo = (t0 < t1) ? t0 : t1;
      lo = (t2 < lo) ? t2 : lo;
      hi = (t0 > t1) ? t0 : t1;
      hi = (t2 > hi) ? t2 : hi;
      tile_span = {1'b0, hi} - {1'b0, lo} + {{(SPAN_W - 1) {1'b0}}, 1'b1};
    end
  endfunction

  wire [QM_TCOORD_W-1:0] ib_tx0 = clamp_tile(
      ibuf_head[QM_BEAT_V0_LSB+QM_VERT_X_LSB+:QM_VTX_W], last_tx_q
  );
  wire [QM_TCOORD_W-1:0] ib_tx1 = clamp_tile(
      ibuf_head[QM_BEAT_V1_LSB+QM_VERT_X_LSB+:QM_VTX_W], last_tx_q
  );
  wire [QM_TCOORD_W-1:0] ib_tx2 = clamp_tile(
      ibuf_head[QM_BEAT_V2_LSB+QM_VERT_X_LSB+:QM_VTX_W], last_tx_q
  );
  wire [QM_TCOORD_W-1:0] ib_ty0 = clamp_tile(
      ibuf_head[QM_BEAT_V0_LSB+QM_VERT_Y_LSB+:QM_VTX_W], last_ty_q
  );
  wire [QM_TCOORD_W-1:0] ib_ty1 = clamp_tile(
      ibuf_head[QM_BEAT_V1_LSB+QM_VERT_Y_LSB+:QM_VTX_W], last_ty_q
  );
  wire [QM_TCOORD_W-1:0] ib_ty2 = clamp_tile(
      ibuf_head[QM_BEAT_V2_LSB+QM_VERT_Y_LSB+:QM_VTX_W], last_ty_q
  );

  // Stage X: spans, stage H: need, the head of the decision below
  reg x_valid_q;
  reg [BEAT_W-1:0] x_beat_q;
  reg [SPAN_W-1:0] x_span_x_q;
  reg [SPAN_W-1:0] x_span_y_q;
  reg h_valid_q;
  reg [BEAT_W-1:0] h_beat_q;
  reg [QM_TRI_NEED_W-1:0] h_need_q;

  wire head_pop;
  wire h_load = !h_valid_q || head_pop;
  wire x_load = !x_valid_q || h_load;
  wire [2*SPAN_W-1:0] x_need = x_span_x_q * x_span_y_q;
  wire need_unused = x_need[2*SPAN_W-1];

  assign ibuf_pop = ibuf_valid && x_load && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid_q <= 1'b0;
      h_valid_q <= 1'b0;
    end else if (ax_abort) begin
      x_valid_q <= 1'b0;
      h_valid_q <= 1'b0;
    end else begin
      if (x_load) x_valid_q <= ibuf_valid;
      if (h_load) h_valid_q <= x_valid_q;
    end
  end

  always @(posedge clk) begin
    if (x_load) begin
      x_beat_q   <= ibuf_head;
      x_span_x_q <= tile_span(ib_tx0, ib_tx1, ib_tx2);
      x_span_y_q <= tile_span(ib_ty0, ib_ty1, ib_ty2);
    end
    if (h_load) begin
      h_beat_q <= x_beat_q;
      h_need_q <= x_need[QM_TRI_NEED_W-1:0];
    end
  end

  wire              head_valid = h_valid_q;
  wire [BEAT_W-1:0] head = h_beat_q;

  // ---------------------------------------------------------------------------
  // State table
  // ---------------------------------------------------------------------------
  wire [ STE_W-1:0] st_wr_data = ax_st_data[STE_W-1:0];
  wire              st_unused = ^ax_st_data[QM_STE_W-1:STE_W];
  wire [ STE_W-1:0] st_rd_data;

  qm_ram_1r1w #(
      .DEPTH (QM_STATES),
      .WIDTH (STE_W),
      .MASK_W(1)
  ) u_state (
      .clk    (clk),
      .wr_en  (ax_st_valid),
      .wr_addr(ax_st_index),
      .wr_data(st_wr_data),
      .wr_mask(1'b1),
      .rd_en  (head_valid),
      .rd_addr(head[QM_BEAT_STATE_LSB+:QM_STATE_W]),
      .rd_data(st_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Head decision
  // ---------------------------------------------------------------------------
  reg [31:0] prev_seq_q;
  reg [31:0] cutp_q;
  reg [OUT_CNT_W-1:0] occ_q;

  wire [31:0] head_seq = head[QM_BEAT_SEQ_LSB+:QM_SEQ_W];
  wire [31:0] head_next = head_seq + 32'd1;
  wire [7:0] head_state = head[QM_BEAT_STATE_LSB+:QM_STATE_W];
  wire head_marker = head[BEAT_USER];
  wire head_last = head[BEAT_LAST];

  wire credit = (occ_q != OUT_FULL);
  wire cut_mode = ts_pi_cut_valid && !cut_done_q;
  wire stopped = ended_q || cut_done_q;
  wire at_cut = cut_mode && (head_seq >= ts_pi_cut);
  wire seq_bad = have_prev_q && (head_seq <= prev_seq_q);
  wire state_bad = !head_marker && ({1'b0, head_state} >= ax_cfg_st_count);
  wire below_limit = head_seq < ts_pi_limit;
  wire open_head = head_valid && !fend_pend_q && !stopped;

  // Reserve gates, from counts that hold every triangle accepted before the head
  reg [QM_FLIGHT_W-1:0] place_cnt_q;
  reg [QM_FLIGHT_W-1:0] flight_q;
  reg [QM_NEED_W-1:0] need_q;

  wire flight_room = (flight_q != FLIGHT_FULL);
  wire prim_room = !pw_pi_room[QM_ROOM_W-1] &&
      (pw_pi_room >= {{(QM_ROOM_W - QM_FLIGHT_W) {1'b0}}, place_cnt_q});
  wire list_room = !lw_pi_room[QM_ROOM_W-1] &&
      (lw_pi_room >= {{(QM_ROOM_W - QM_NEED_W) {1'b0}}, need_q});

  wire issue_fend = fend_pend_q && credit;
  wire issue_cut = open_head && at_cut && credit;
  wire drop_head = open_head && !at_cut && (seq_bad || state_bad);
  wire take_marker = open_head && !at_cut && !seq_bad && head_marker && (cut_mode || !ts_pi_freeze);
  wire        take_tri    = open_head && !at_cut && !seq_bad && !state_bad && !head_marker &&
                            credit && flight_room &&
                            (cut_mode || (!ts_pi_freeze && below_limit && prim_room && list_room));

  wire issue = issue_fend || issue_cut || take_tri;
  wire [2:0]  issue_kind  = issue_fend ? QM_KIND_FRAME_END :
                            issue_cut ? QM_KIND_CUT_END : QM_KIND_TRI;

  assign head_pop = drop_head || take_marker || take_tri;

  // ---------------------------------------------------------------------------
  // Frame, cut and sequence state
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_open_q <= 1'b0;
      ended_q     <= 1'b0;
      fend_pend_q <= 1'b0;
      cut_done_q  <= 1'b0;
      have_prev_q <= 1'b0;
      prev_seq_q  <= 32'd0;
      cutp_q      <= 32'd0;
    end else if (ax_abort) begin
      if (port_take && s_tri_tlast) port_open_q <= 1'b0;
      else if (ax_abort_drain) port_open_q <= 1'b1;
      ended_q     <= 1'b0;
      fend_pend_q <= 1'b0;
      cut_done_q  <= 1'b0;
      have_prev_q <= 1'b0;
      cutp_q      <= 32'd0;
    end else if (ax_job_start) begin
      port_open_q <= 1'b1;
      ended_q     <= 1'b0;
      fend_pend_q <= 1'b0;
      cut_done_q  <= 1'b0;
      have_prev_q <= 1'b0;
      prev_seq_q  <= 32'd0;
      cutp_q      <= 32'd0;
    end else begin
      if (port_take && s_tri_tlast) port_open_q <= 1'b0;

      if (take_marker || take_tri) begin
        have_prev_q <= 1'b1;
        prev_seq_q  <= head_seq;
      end
      if (head_pop && head_last) begin
        ended_q     <= 1'b1;
        fend_pend_q <= 1'b1;
      end
      if (take_tri) cutp_q <= head_next;

      if (issue_fend) fend_pend_q <= 1'b0;
      if (issue_cut) cut_done_q <= 1'b1;

      // An ended input repeats its FRAME_END after a partial render
      if (ts_pi_resume) begin
        cut_done_q <= 1'b0;
        if (ended_q) fend_pend_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Progress and window
  // ---------------------------------------------------------------------------
  reg  [31:0] base_q;
  reg  [31:0] winp_q;
  reg         frozen_q;
  reg         drop_q;
  reg  [ 1:0] drop_cause_q;
  wire        cull_busy;

  wire        head_waits = head_valid && !head_marker && !state_bad;

  // Base and winp take an accepted beat in the same edge as cutp, so winp
  // never shows the departing head below the new cutp.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q       <= 32'd0;
      winp_q       <= 32'd0;
      frozen_q     <= 1'b0;
      drop_q       <= 1'b0;
      drop_cause_q <= 2'd0;
    end else begin
      if (ax_job_start || ax_abort) begin
        base_q <= 32'd0;
        winp_q <= 32'd0;
      end else if (take_tri) begin
        base_q <= head_next;
        winp_q <= head_next;
      end else if (take_marker) begin
        base_q <= head_seq;
        winp_q <= head_seq;
      end else begin
        winp_q <= (head_waits && (head_seq > base_q)) ? head_seq : base_q;
      end
      frozen_q     <= ts_pi_freeze && !ax_abort && !cull_busy && !take_tri;
      drop_q       <= drop_head && !ax_abort;
      drop_cause_q <= seq_bad ? QM_DROP_SEQ : QM_DROP_STATE;
    end
  end

  assign pi_ts_cutp       = cutp_q;
  assign pi_ts_winp       = winp_q;
  assign pi_ts_frozen     = frozen_q;
  assign pi_ts_ended      = ended_q;
  assign pi_ax_drop       = drop_q;
  assign pi_ax_drop_cause = drop_cause_q;

  // A triangle held at the head by the run-ahead window alone
  reg win_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_wait_q <= 1'b0;
    else
      win_wait_q <= open_head && !at_cut && !seq_bad && !state_bad && !head_marker &&
                       !cut_mode && !ts_pi_freeze && !below_limit && !ax_abort;
  end

  assign pi_ax_win_wait = win_wait_q;

  // ---------------------------------------------------------------------------
  // Area, facing and culling pipeline
  // ---------------------------------------------------------------------------
  wire             cull_valid;
  wire             cull_keep;
  wire [      3:0] cull_why;
  wire [REC_W-1:0] cull_rec;

  qm_prim_in_cull u_cull (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (ax_abort),
      .cfg_width (ax_cfg_width),
      .cfg_height(ax_cfg_height),
      .in_valid  (issue && !ax_abort),
      .in_kind   (issue_kind),
      .in_verts  (head[QM_BEAT_V0_LSB+:3*QM_VERT_W]),
      .in_seq    (head_seq),
      .in_state  (head_state),
      .st_entry  (st_rd_data),
      .out_valid (cull_valid),
      .out_keep  (cull_keep),
      .out_cull  (cull_why),
      .out_rec   (cull_rec),
      .busy      (cull_busy)
  );

  assign pi_ax_cull_zero    = cull_why[0];
  assign pi_ax_cull_face    = cull_why[1];
  assign pi_ax_cull_guard   = cull_why[2];
  assign pi_ax_cull_scissor = cull_why[3];

  // ---------------------------------------------------------------------------
  // Output queue, admission by credit
  // ---------------------------------------------------------------------------
  reg  [    REC_W-1:0] oq_q                                [0:OUT_DEPTH-1];
  reg  [OUT_PTR_W-1:0] oq_wr_q;
  reg  [OUT_PTR_W-1:0] oq_rd_q;
  reg  [OUT_CNT_W-1:0] oq_cnt_q;

  wire                 oq_push = cull_valid && cull_keep;
  wire                 oq_pop = pi_pw_valid && pi_pw_ready;
  wire                 retire = cull_valid && !cull_keep;
  wire                 admit = issue && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oq_wr_q  <= {OUT_PTR_W{1'b0}};
      oq_rd_q  <= {OUT_PTR_W{1'b0}};
      oq_cnt_q <= {OUT_CNT_W{1'b0}};
      occ_q    <= {OUT_CNT_W{1'b0}};
    end else if (ax_abort) begin
      oq_wr_q  <= {OUT_PTR_W{1'b0}};
      oq_rd_q  <= {OUT_PTR_W{1'b0}};
      oq_cnt_q <= {OUT_CNT_W{1'b0}};
      occ_q    <= {OUT_CNT_W{1'b0}};
    end else begin
      if (oq_push) oq_wr_q <= (oq_wr_q == OUT_PTR_LAST) ? {OUT_PTR_W{1'b0}} : oq_wr_q + 1'b1;
      if (oq_pop) oq_rd_q <= (oq_rd_q == OUT_PTR_LAST) ? {OUT_PTR_W{1'b0}} : oq_rd_q + 1'b1;
      if (oq_push && !oq_pop) oq_cnt_q <= oq_cnt_q + 1'b1;
      else if (oq_pop && !oq_push) oq_cnt_q <= oq_cnt_q - 1'b1;
      occ_q <= occ_q + {{(OUT_CNT_W - 1) {1'b0}}, admit}
                     - {{(OUT_CNT_W - 1) {1'b0}}, oq_pop}
                     - {{(OUT_CNT_W - 1) {1'b0}}, retire};
    end
  end

  always @(posedge clk) begin
    if (oq_push) oq_q[oq_wr_q] <= cull_rec;
  end

  wire [REC_W-1:0] oq_head = oq_q[oq_rd_q];

  assign pi_pw_valid = (oq_cnt_q != {OUT_CNT_W{1'b0}});
  assign pi_pw_data = {
    {(QM_PR_W - QM_PR_TX0_LSB - 4 * QM_TCOORD_W) {1'b0}},
    oq_head[REC_W-1:QM_PR_REF_LSB],
    {QM_REF_W{1'b0}},
    oq_head[QM_PR_REF_LSB-1:0]
  };

  assign pi_idle = !port_open_q && (ibuf_cnt_q == 2'd0) && !x_valid_q && !h_valid_q &&
                   !fend_pend_q && (occ_q == {OUT_CNT_W{1'b0}});

  // ---------------------------------------------------------------------------
  // Reserve counts
  // ---------------------------------------------------------------------------
  // The need of each triangle travels beside the cull pipeline. A culled
  // triangle returns its need there, and a kept one queues it until
  // qm_list_wr reports the triangle's last beat, in the same order.
  reg     [   CULL_DELAY-1:0] cn_tri_q;
  reg     [QM_TRI_NEED_W-1:0] cn_need_q                         [0:CULL_DELAY-1];
  reg     [ FLIGHT_PTR_W-1:0] fq_wr_q;
  reg     [ FLIGHT_PTR_W-1:0] fq_rd_q;
  reg                         fq_pop_q;
  reg     [QM_TRI_NEED_W-1:0] ret_cull_q;
  wire    [QM_TRI_NEED_W-1:0] fq_rd_need;
  integer                     c;

  wire                        cull_tri = cn_tri_q[CULL_DELAY-1];
  wire                        cull_drop = retire;
  wire                        fq_push = oq_push && cull_tri;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_tri_q <= {CULL_DELAY{1'b0}};
    end else if (ax_abort) begin
      cn_tri_q <= {CULL_DELAY{1'b0}};
    end else begin
      cn_tri_q <= {cn_tri_q[CULL_DELAY-2:0], take_tri};
    end
  end

  always @(posedge clk) begin
    cn_need_q[0] <= h_need_q;
    for (c = 1; c < CULL_DELAY; c = c + 1) cn_need_q[c] <= cn_need_q[c-1];
  end

  qm_ram_1r1w #(
      .DEPTH (QM_FLIGHT),
      .WIDTH (QM_TRI_NEED_W),
      .MASK_W(1)
  ) u_need (
      .clk    (clk),
      .wr_en  (fq_push),
      .wr_addr(fq_wr_q),
      .wr_data(cn_need_q[CULL_DELAY-1]),
      .wr_mask(1'b1),
      .rd_en  (lw_pi_done),
      .rd_addr(fq_rd_q),
      .rd_data(fq_rd_need)
  );

  // Needs returned in one cycle are summed first, so the count takes one add
  wire [QM_TRI_NEED_W:0] ret_sum = {1'b0, ret_cull_q} +
      {1'b0, fq_pop_q ? fq_rd_need : {QM_TRI_NEED_W{1'b0}}};
  wire [QM_NEED_W-1:0] need_kept = need_q - {{(QM_NEED_W - QM_TRI_NEED_W - 1) {1'b0}}, ret_sum};
  wire [QM_NEED_W-1:0] need_taken = need_kept + {{(QM_NEED_W - QM_TRI_NEED_W) {1'b0}}, h_need_q};

  wire [QM_FLIGHT_W-1:0] take_w = {{(QM_FLIGHT_W - 1) {1'b0}}, take_tri};
  wire [QM_FLIGHT_W-1:0] drop_w = {{(QM_FLIGHT_W - 1) {1'b0}}, cull_drop};
  wire [QM_FLIGHT_W-1:0] place_w = {{(QM_FLIGHT_W - 1) {1'b0}}, pw_pi_place};
  wire [QM_FLIGHT_W-1:0] done_w = {{(QM_FLIGHT_W - 1) {1'b0}}, lw_pi_done};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_cnt_q <= {QM_FLIGHT_W{1'b0}};
      flight_q    <= {QM_FLIGHT_W{1'b0}};
      need_q      <= {QM_NEED_W{1'b0}};
      fq_wr_q     <= {FLIGHT_PTR_W{1'b0}};
      fq_rd_q     <= {FLIGHT_PTR_W{1'b0}};
      fq_pop_q    <= 1'b0;
      ret_cull_q  <= {QM_TRI_NEED_W{1'b0}};
    end else if (ax_abort || ax_job_start) begin
      place_cnt_q <= {QM_FLIGHT_W{1'b0}};
      flight_q    <= {QM_FLIGHT_W{1'b0}};
      need_q      <= {QM_NEED_W{1'b0}};
      fq_wr_q     <= {FLIGHT_PTR_W{1'b0}};
      fq_rd_q     <= {FLIGHT_PTR_W{1'b0}};
      fq_pop_q    <= 1'b0;
      ret_cull_q  <= {QM_TRI_NEED_W{1'b0}};
    end else begin
      place_cnt_q <= place_cnt_q + take_w - drop_w - place_w;
      flight_q    <= flight_q + take_w - drop_w - done_w;
      need_q      <= take_tri ? need_taken : need_kept;
      if (fq_push) fq_wr_q <= fq_wr_q + 1'b1;
      if (lw_pi_done) fq_rd_q <= fq_rd_q + 1'b1;
      fq_pop_q   <= lw_pi_done;
      ret_cull_q <= cull_drop ? cn_need_q[CULL_DELAY-1] : {QM_TRI_NEED_W{1'b0}};
    end
  end

endmodule
