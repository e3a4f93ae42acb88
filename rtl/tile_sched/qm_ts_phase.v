// =============================================================================
// qm_ts_phase.v : binning phase controller and sideband
// =============================================================================

module qm_ts_phase (
    clk,
    rst_n,
    ax_cfg_insts,
    ax_cfg_window,
    ax_job_start,
    ax_abort,
    ax_abort_shown,
    ax_owe,
    ax_tag,
    sb_out,
    sb_in,
    ts_pi_limit,
    ts_pi_freeze,
    ts_pi_cut_valid,
    ts_pi_cut,
    ts_pi_resume,
    pi_ts_cutp,
    pi_ts_winp,
    pi_ts_frozen,
    pi_ts_ended,
    lw_ts_stop_req,
    pw_ts_stop_req,
    lw_ts_oom,
    pw_ts_oom,
    lw_ts_flushed,
    ts_bin_release,
    ts_su_render,
    ts_ax_oom,
    ts_ax_abort,
    ts_ax_done,
    ts_ax_phase,
    render_start,
    render_partial,
    render_done
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [QM_INSTS_W-1:0] ax_cfg_insts;
  input wire [QM_SEQ_W-1:0] ax_cfg_window;
  input wire ax_job_start;
  input wire ax_abort;
  input wire ax_abort_shown;
  input wire [QM_INSTS-1:0] ax_owe;
  input wire [QM_JOB_TAG_W-1:0] ax_tag;
  output wire [QM_SB_W-1:0] sb_out;
  input wire [QM_INSTS*QM_SB_W-1:0] sb_in;
  output reg [QM_SEQ_W-1:0] ts_pi_limit;
  output wire ts_pi_freeze;
  output wire ts_pi_cut_valid;
  output wire [QM_SEQ_W-1:0] ts_pi_cut;
  output reg ts_pi_resume;
  input wire [QM_SEQ_W-1:0] pi_ts_cutp;
  input wire [QM_SEQ_W-1:0] pi_ts_winp;
  input wire pi_ts_frozen;
  input wire pi_ts_ended;
  input wire lw_ts_stop_req;
  input wire pw_ts_stop_req;
  input wire lw_ts_oom;
  input wire pw_ts_oom;
  input wire lw_ts_flushed;
  output reg ts_bin_release;
  output wire ts_su_render;
  output reg ts_ax_oom;
  output reg ts_ax_abort;
  output reg ts_ax_done;
  output wire [TS_PH_W-1:0] ts_ax_phase;
  output reg render_start;
  output wire render_partial;
  input wire render_done;

  localparam [31:0] SEQ_TOP = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------
  // Sideband fields of every instance
  // ---------------------------------------------------------------------------
  reg     [  QM_INSTS-1:0] inst_on;
  wire    [QM_INSTS*2-1:0] sb_phase;
  wire    [  QM_INSTS-1:0] sb_stop;
  wire    [  QM_INSTS-1:0] sb_abort;
  wire    [  QM_INSTS-1:0] sb_frozen;
  wire    [  QM_INSTS-1:0] sb_ended;
  wire    [  QM_INSTS-1:0] sb_active;
  wire    [          31:0] sb_cutp   [0:QM_INSTS-1];
  wire    [          31:0] sb_winp   [0:QM_INSTS-1];
  wire    [          31:0] win_term  [0:QM_INSTS-1];
  wire    [          31:0] cut_term  [0:QM_INSTS-1];

  // Control fields registered on entry (s1) and one sample older (s2)
  reg     [QM_INSTS*2-1:0] phase_s1;
  reg     [QM_INSTS*2-1:0] phase_s2;
  reg     [  QM_INSTS-1:0] stop_s1;
  reg     [  QM_INSTS-1:0] stop_s2;
  reg     [  QM_INSTS-1:0] frozen_s1;
  reg     [  QM_INSTS-1:0] frozen_s2;
  reg     [  QM_INSTS-1:0] ended_s1;
  reg     [  QM_INSTS-1:0] ended_s2;
  reg     [  QM_INSTS-1:0] active_s1;
  reg     [  QM_INSTS-1:0] active_s2;
  wire    [  QM_INSTS-1:0] phase_eq;

  reg     [           2:0] state_q;
  reg     [           1:0] phase_q;

  integer                  k;
  always @(*) begin
    for (k = 0; k < QM_INSTS; k = k + 1) inst_on[k] = (k < ax_cfg_insts);
  end

  genvar g;
  generate
    for (g = 0; g < QM_INSTS; g = g + 1) begin : gen_sb
      wire [QM_SB_W-1:0] bundle = sb_in[g*QM_SB_W+:QM_SB_W];
      assign sb_phase[g*2+:2] = bundle[QM_SB_PHASE_LSB+:2];
      assign sb_stop[g] = bundle[QM_SB_STOP] & inst_on[g];
      assign sb_abort[g] = bundle[QM_SB_ABORT] & inst_on[g];
      assign sb_frozen[g] = bundle[QM_SB_FROZEN];
      assign sb_ended[g] = bundle[QM_SB_ENDED];
      assign sb_active[g] = bundle[QM_SB_ACTIVE];
      assign sb_cutp[g] = bundle[QM_SB_CUTP_LSB+:32];
      assign sb_winp[g] = bundle[QM_SB_WINP_LSB+:32];

      assign phase_eq[g] = (phase_s1[g*2+:2] == phase_q) && (phase_s2[g*2+:2] == phase_q);

      // The owe bits and tags are read by qm_axi_regs
      /* verilator lint_off UNUSEDSIGNAL */
      wire owe_spare = |bundle[QM_SB_OWE_LSB+:8];
      /* verilator lint_on UNUSEDSIGNAL */

      // An instance that has not started yet counts as progress zero.
      assign win_term[g] = !inst_on[g] ? SEQ_TOP :
                           !sb_active[g] ? 32'd0 :
                           sb_ended[g] ? SEQ_TOP : sb_winp[g];
      assign cut_term[g] = inst_on[g] ? sb_cutp[g] : 32'd0;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_s1  <= {QM_INSTS * 2{1'b0}};
      phase_s2  <= {QM_INSTS * 2{1'b0}};
      stop_s1   <= {QM_INSTS{1'b0}};
      stop_s2   <= {QM_INSTS{1'b0}};
      frozen_s1 <= {QM_INSTS{1'b0}};
      frozen_s2 <= {QM_INSTS{1'b0}};
      ended_s1  <= {QM_INSTS{1'b0}};
      ended_s2  <= {QM_INSTS{1'b0}};
      active_s1 <= {QM_INSTS{1'b0}};
      active_s2 <= {QM_INSTS{1'b0}};
    end else begin
      phase_s1  <= sb_phase;
      phase_s2  <= phase_s1;
      stop_s1   <= sb_stop;
      stop_s2   <= stop_s1;
      frozen_s1 <= sb_frozen;
      frozen_s2 <= frozen_s1;
      ended_s1  <= sb_ended;
      ended_s2  <= ended_s1;
      active_s1 <= sb_active;
      active_s2 <= active_s1;
    end
  end

  // A bundle sampled as its instance is reset can mix old bits with zeros,
  // and the sample after it is zero. Barriers and cuts therefore need their
  // condition in both samples, and take the barrier kind and the cut value
  // from the older one. Freeze and abort act on one raw sample.
  wire        any_stop = |sb_stop;
  wire        any_abort = |sb_abort;
  wire        both_active = &(~inst_on | (active_s1 & active_s2));
  wire        all_frozen = both_active && &(~inst_on | (frozen_s1 & frozen_s2));
  wire        all_equal = both_active && &(~inst_on | phase_eq);
  wire        first_stop = |stop_s2;
  wire        first_ended = &(~inst_on | ended_s2);

  // ---------------------------------------------------------------------------
  // Window limit: smallest winp plus W, saturating
  // ---------------------------------------------------------------------------
  // The limit is the smaller of those of two consecutive samples, so that no
  // single sample can raise it. The compare runs beside the add, and the
  // previous sample's sum is kept for the case that its minimum was lower.
  reg  [31:0] win_min_a_s1;
  reg  [31:0] win_min_b_s1;
  reg  [31:0] win_min_s2;
  reg  [31:0] win_min_s3;
  reg  [31:0] win_cand_s3;
  wire [32:0] win_sum = {1'b0, win_min_s2} + {1'b0, ax_cfg_window};
  wire [31:0] win_cand = win_sum[32] ? SEQ_TOP : win_sum[31:0];
  wire        win_rose = win_min_s2 > win_min_s3;

  always @(posedge clk) begin
    win_min_a_s1 <= (win_term[0] < win_term[1]) ? win_term[0] : win_term[1];
    win_min_b_s1 <= (win_term[2] < win_term[3]) ? win_term[2] : win_term[3];
    win_min_s2   <= (win_min_a_s1 < win_min_b_s1) ? win_min_a_s1 : win_min_b_s1;
    win_min_s3   <= win_min_s2;
    win_cand_s3  <= win_cand;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ts_pi_limit <= 32'd0;
    else if (state_q == TS_PH_IDLE) ts_pi_limit <= 32'd0;
    else ts_pi_limit <= win_rose ? win_cand_s3 : win_cand;
  end

  // ---------------------------------------------------------------------------
  // Cut: largest cutp of the active instances
  // ---------------------------------------------------------------------------
  reg [31:0] cut_max_a_s1;
  reg [31:0] cut_max_b_s1;
  reg [31:0] cut_max_s2;

  always @(posedge clk) begin
    cut_max_a_s1 <= (cut_term[0] > cut_term[1]) ? cut_term[0] : cut_term[1];
    cut_max_b_s1 <= (cut_term[2] > cut_term[3]) ? cut_term[2] : cut_term[3];
    cut_max_s2   <= (cut_max_a_s1 > cut_max_b_s1) ? cut_max_a_s1 : cut_max_b_s1;
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  reg         stop_q;
  reg         freeze_q;
  reg         frozen_q;
  reg         ended_q;
  reg         active_q;
  reg         abort_q;
  reg  [ 3:0] owe_q;
  reg  [ 3:0] tag_q;
  reg  [31:0] cutp_q;
  reg  [31:0] winp_q;
  reg         cut_busy_q;
  reg         cut_valid_q;
  reg  [31:0] cut_q;
  reg         partial_q;

  wire        in_job = (state_q != TS_PH_IDLE);
  wire        binning = (state_q == TS_PH_BIN);
  wire        stop_raw = lw_ts_stop_req | pw_ts_stop_req;
  wire        cut_take = binning && freeze_q && !cut_busy_q && all_frozen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= TS_PH_IDLE;
      phase_q        <= 2'd0;
      stop_q         <= 1'b0;
      freeze_q       <= 1'b0;
      frozen_q       <= 1'b0;
      ended_q        <= 1'b0;
      active_q       <= 1'b0;
      abort_q        <= 1'b0;
      owe_q          <= 4'd0;
      tag_q          <= 4'd0;
      cutp_q         <= 32'd0;
      winp_q         <= 32'd0;
      cut_busy_q     <= 1'b0;
      cut_valid_q    <= 1'b0;
      cut_q          <= 32'd0;
      partial_q      <= 1'b0;
      ts_pi_resume   <= 1'b0;
      ts_bin_release <= 1'b0;
      ts_ax_oom      <= 1'b0;
      ts_ax_abort    <= 1'b0;
      ts_ax_done     <= 1'b0;
      render_start   <= 1'b0;
    end else begin
      ts_pi_resume   <= 1'b0;
      ts_bin_release <= 1'b0;
      ts_ax_done     <= 1'b0;
      render_start   <= 1'b0;
      abort_q        <= ax_abort_shown;
      owe_q          <= ax_owe;
      tag_q          <= ax_tag;
      ts_ax_oom      <= in_job && !ax_abort && (lw_ts_oom || pw_ts_oom);
      ts_ax_abort    <= in_job && !ax_abort && any_abort;
      ended_q        <= in_job && pi_ts_ended;
      cutp_q         <= pi_ts_cutp;
      winp_q         <= pi_ts_winp;

      // Progress and flags while binning. Both stop requests are low in the
      // cycle after the release, so every request seen here is current.
      if (binning) begin
        if (stop_raw) stop_q <= 1'b1;
        if (any_stop) freeze_q <= 1'b1;
        if (freeze_q && pi_ts_frozen) frozen_q <= 1'b1;
      end

      // The cut pipeline is as deep as the two samples of the frozen flags,
      // so cut_max_s2 holds the cutp values of the older sample.
      if (cut_take) begin
        cut_busy_q  <= 1'b1;
        cut_valid_q <= 1'b1;
        cut_q       <= cut_max_s2;
      end

      case (state_q)
        TS_PH_IDLE: begin
          if (ax_job_start && !ax_abort) begin
            state_q  <= TS_PH_BIN;
            phase_q  <= 2'd0;
            active_q <= 1'b1;

            // qm_prim_in clears its progress in this edge too, so the first
            // active bundle would still show the last job's values
            cutp_q   <= 32'd0;
            winp_q   <= 32'd0;
          end
        end
        TS_PH_BIN: begin
          if (lw_ts_flushed) begin
            state_q  <= TS_PH_BIN_BAR;
            phase_q  <= phase_q + 2'd1;
            frozen_q <= 1'b1;
          end
        end
        TS_PH_BIN_BAR: begin
          if (all_equal) begin
            state_q      <= TS_PH_RENDER;
            // A stop raised after every instance has ended needs no
            // partial render, because nothing is left to bin.
            partial_q    <= first_stop && !first_ended;
            render_start <= 1'b1;
            frozen_q     <= 1'b0;
          end
        end
        TS_PH_RENDER: begin
          if (render_done) begin
            state_q <= TS_PH_REND_BAR;
            phase_q <= phase_q + 2'd1;
          end
        end
        TS_PH_REND_BAR: begin
          if (all_equal && partial_q) begin
            state_q        <= TS_PH_RELEASE;
            ts_bin_release <= 1'b1;
            stop_q         <= 1'b0;
            freeze_q       <= 1'b0;
            cut_busy_q     <= 1'b0;
            cut_valid_q    <= 1'b0;
            partial_q      <= 1'b0;
          end else if (all_equal) begin
            state_q     <= TS_PH_IDLE;
            phase_q     <= 2'd0;
            active_q    <= 1'b0;
            ts_ax_done  <= 1'b1;
            stop_q      <= 1'b0;
            freeze_q    <= 1'b0;
            cut_busy_q  <= 1'b0;
            cut_valid_q <= 1'b0;
          end
        end
        TS_PH_RELEASE: begin
          state_q      <= TS_PH_BIN;
          ts_pi_resume <= 1'b1;
        end
        default: state_q <= TS_PH_IDLE;
      endcase

      // Abort from any source
      if (ax_abort) begin
        state_q      <= TS_PH_IDLE;
        phase_q      <= 2'd0;
        stop_q       <= 1'b0;
        freeze_q     <= 1'b0;
        frozen_q     <= 1'b0;
        active_q     <= 1'b0;
        cut_busy_q   <= 1'b0;
        cut_valid_q  <= 1'b0;
        partial_q    <= 1'b0;
        render_start <= 1'b0;
        ts_ax_done   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign sb_out[QM_SB_PHASE_LSB+:2] = phase_q;
  assign sb_out[QM_SB_STOP]         = stop_q;
  assign sb_out[QM_SB_ABORT]        = abort_q;
  assign sb_out[QM_SB_FROZEN]       = frozen_q;
  assign sb_out[QM_SB_ENDED]        = ended_q;
  assign sb_out[QM_SB_ACTIVE]       = active_q;
  assign sb_out[QM_SB_CUTP_LSB+:32] = cutp_q;
  assign sb_out[QM_SB_WINP_LSB+:32] = winp_q;
  assign sb_out[QM_SB_OWE_LSB+:4]   = owe_q;
  assign sb_out[QM_SB_TAG_LSB+:4]   = tag_q;

  assign ts_pi_freeze               = freeze_q;
  assign ts_pi_cut_valid            = cut_valid_q;
  assign ts_pi_cut                  = cut_q;
  assign ts_su_render               = (state_q == TS_PH_RENDER) || (state_q == TS_PH_REND_BAR);
  assign ts_ax_phase                = state_q;
  assign render_partial             = partial_q;

endmodule
