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
  wire              head_pop;
  wire              head_valid = (ibuf_cnt_q != 2'd0);
  wire [BEAT_W-1:0] head = ibuf_q[ibuf_rd_q];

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
      if (head_pop) ibuf_rd_q <= !ibuf_rd_q;
      if (ibuf_push && !head_pop) ibuf_cnt_q <= ibuf_cnt_q + 2'd1;
      else if (head_pop && !ibuf_push) ibuf_cnt_q <= ibuf_cnt_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (ibuf_push) ibuf_q[ibuf_wr_q] <= {s_tri_tlast, s_tri_tuser, s_tri_tdata};
  end

  // ---------------------------------------------------------------------------
  // State table
  // ---------------------------------------------------------------------------
  wire [STE_W-1:0] st_wr_data = ax_st_data[STE_W-1:0];
  wire             st_unused = ^ax_st_data[QM_STE_W-1:STE_W];
  wire [STE_W-1:0] st_rd_data;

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

  wire issue_fend = fend_pend_q && credit;
  wire issue_cut = open_head && at_cut && credit;
  wire drop_head = open_head && !at_cut && (seq_bad || state_bad);
  wire take_marker = open_head && !at_cut && !seq_bad && head_marker && (cut_mode || !ts_pi_freeze);
  wire        take_tri    = open_head && !at_cut && !seq_bad && !state_bad && !head_marker &&
                            credit && (cut_mode || (!ts_pi_freeze && below_limit));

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

  assign pi_idle = !port_open_q && (ibuf_cnt_q == 2'd0) && !fend_pend_q &&
                   (occ_q == {OUT_CNT_W{1'b0}});

endmodule
