// =============================================================================
// qm_prim_in_sva.sv : triangle input and record stream rules
// =============================================================================

module qm_prim_in_sva #(
    parameter integer OUT_DEPTH = 12,
    parameter integer OUT_CNT_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 s_tri_tvalid,
    input logic                 s_tri_tready,
    input logic [        255:0] s_tri_tdata,
    input logic                 s_tri_tuser,
    input logic                 s_tri_tlast,
    input logic                 ax_abort,
    input logic                 ax_job_start,
    input logic                 ts_pi_freeze,
    input logic                 pi_pw_valid,
    input logic                 pi_pw_ready,
    input logic [        349:0] pi_pw_data,
    input logic                 pi_ax_drop,
    input logic [          1:0] pi_ax_drop_cause,
    input logic                 pi_ts_frozen,
    input logic [         31:0] pi_ts_cutp,
    input logic [         31:0] pi_ts_winp,
    input logic                 pi_idle,
    input logic                 port_open_q,
    input logic [          1:0] ibuf_cnt_q,
    input logic                 ibuf_pop,
    input logic                 head_valid,
    input logic                 head_pop,
    input logic                 ended_q,
    input logic                 cut_done_q,
    input logic                 issue_fend,
    input logic                 issue_cut,
    input logic                 take_tri,
    input logic                 oq_push,
    input logic [OUT_CNT_W-1:0] oq_cnt_q,
    input logic [OUT_CNT_W-1:0] occ_q,
    input logic [          7:0] flight_q,
    input logic [          7:0] place_cnt_q,
    input logic [         23:0] need_q
);

  `include "qm_defs.vh"

  wire [2:0] out_kind = pi_pw_data[QM_PR_KIND_LSB+:QM_KIND_W];

  // ---------------------------------------------------------------------------
  // Triangle port, the source side is checked as well
  // ---------------------------------------------------------------------------
  qm_hs_sva #(
      .WIDTH(258)
  ) u_tri_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_tri_tvalid),
      .ready(s_tri_tready),
      .data ({s_tri_tlast, s_tri_tuser, s_tri_tdata})
  );

  a_ready_needs_frame :
  assert property (@(posedge clk) disable iff (!rst_n) s_tri_tready |-> port_open_q);

  a_ibuf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ibuf_cnt_q <= 2'd2);

  a_pop_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      (head_pop |-> head_valid) and (ibuf_pop |-> ibuf_cnt_q != 2'd0));

  a_stopped_holds :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      (ended_q || cut_done_q) |-> !head_pop);

  a_one_issue :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({issue_fend, issue_cut, take_tri}));

  // ---------------------------------------------------------------------------
  // Record stream; an abort flushes it
  // ---------------------------------------------------------------------------
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      pi_pw_valid && !pi_pw_ready |=> pi_pw_valid && $stable(
      pi_pw_data
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) pi_pw_valid |-> !$isunknown(pi_pw_data));

  a_out_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_pw_valid |-> out_kind inside {QM_KIND_TRI, QM_KIND_FRAME_END, QM_KIND_CUT_END});

  a_ref_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_pw_valid |-> pi_pw_data[QM_PR_REF_LSB+:QM_REF_W] == '0);

  a_token_bare :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_pw_valid && out_kind != QM_KIND_TRI |-> pi_pw_data[QM_PR_W-1:QM_KIND_W] == '0);

  a_box_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_pw_valid && out_kind == QM_KIND_TRI |->
      pi_pw_data[QM_PR_TX0_LSB+:8] <= pi_pw_data[QM_PR_TX1_LSB+:8] &&
      pi_pw_data[QM_PR_TY0_LSB+:8] <= pi_pw_data[QM_PR_TY1_LSB+:8]);

  // ---------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------
  a_queue_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) oq_cnt_q <= occ_q && occ_q <= OUT_DEPTH);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      oq_push |-> oq_cnt_q != OUT_DEPTH);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) pi_pw_valid == (oq_cnt_q != '0));

  // ---------------------------------------------------------------------------
  // Reserve counts: a triangle without a slot is also in flight, and a list
  // need is left only while a triangle is in flight or just returned
  // ---------------------------------------------------------------------------
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      flight_q <= QM_FLIGHT && place_cnt_q <= flight_q);

  a_need_returned :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort || ax_job_start)
      flight_q == '0 && $past(flight_q) == '0 && $past(flight_q, 2) == '0 |-> need_q == '0);

  // ---------------------------------------------------------------------------
  // Progress and errors
  // ---------------------------------------------------------------------------
  a_frozen_cause :
  assert property (@(posedge clk) disable iff (!rst_n) pi_ts_frozen |-> $past(ts_pi_freeze));

  a_cutp_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      ax_job_start
  ) && !$past(
      ax_abort
  ) |-> pi_ts_cutp >= $past(
      pi_ts_cutp
  ) || $past(
      pi_ts_cutp
  ) == 32'hFFFF_FFFF);

  // winp never falls within a job and is never below cutp
  a_winp_rises :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      ax_job_start
  ) && !$past(
      ax_abort
  ) |-> pi_ts_winp >= $past(
      pi_ts_winp
  ));

  a_winp_cutp :
  assert property (@(posedge clk) disable iff (!rst_n) pi_ts_winp >= pi_ts_cutp);

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      pi_ax_drop |-> pi_ax_drop_cause inside {QM_DROP_SEQ, QM_DROP_STATE});

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) pi_idle |-> !pi_pw_valid && !port_open_q);

endmodule
