// =============================================================================
// qm_prim_wr_sva.sv : block packing, write port and token rules
// =============================================================================

module qm_prim_wr_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         pi_pw_valid,
    input logic         pi_pw_ready,
    input logic [349:0] pi_pw_data,
    input logic         pw_su_valid,
    input logic         pw_su_ready,
    input logic [349:0] pw_su_data,
    input logic         pw_mw_aw_valid,
    input logic         pw_mw_aw_ready,
    input logic [ 39:0] pw_mw_aw_addr,
    input logic [  1:0] pw_mw_aw_len,
    input logic         pw_mw_w_valid,
    input logic         pw_mw_w_ready,
    input logic [255:0] pw_mw_w_data,
    input logic [ 31:0] pw_mw_w_strb,
    input logic         pw_mw_w_last,
    input logic         pw_mw_b_valid,
    input logic         pw_idle,
    input logic [  3:0] vcount_q,
    input logic [  3:0] tcount_q,
    input logic         open_q,
    input logic         d_fire,
    input logic         d_is_tri,
    input logic         mw_drained,
    input logic         close,
    input logic         mw_space,
    input logic [  1:0] mw_cnt_q,
    input logic [  1:0] mw_aw_cnt_q,
    input logic [  3:0] mw_bout_q,
    input logic         ax_job_start,
    input logic         ts_bin_release,
    input logic         opening,
    input logic [ 31:0] cfg_blocks,
    input logic [ 31:0] cfg_wm,
    input logic [ 31:0] remain_q,
    input logic [ 35:0] cfg_room3_q,
    input logic [ 35:0] room3_q
);

  `include "qm_defs.vh"

  // ---------------------------------------------------------------------------
  // Record streams; an abort flushes them
  // ---------------------------------------------------------------------------
  a_in_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      pi_pw_valid && !pi_pw_ready |=> pi_pw_valid && $stable(
      pi_pw_data
  ));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      pw_su_valid && !pw_su_ready |=> pw_su_valid && $stable(
      pw_su_data
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) pw_su_valid |-> !$isunknown(pw_su_data));

  a_token_ref_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_su_valid && pw_su_data[QM_PR_KIND_LSB+:QM_KIND_W] != QM_KIND_TRI |->
      pw_su_data[QM_PR_REF_LSB+:QM_REF_W] == '0);

  // ---------------------------------------------------------------------------
  // Write port, held through an abort
  // ---------------------------------------------------------------------------
  qm_hs_sva #(
      .WIDTH(42)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pw_mw_aw_valid),
      .ready(pw_mw_aw_ready),
      .data ({pw_mw_aw_len, pw_mw_aw_addr})
  );

  qm_hs_sva #(
      .WIDTH(289)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pw_mw_w_valid),
      .ready(pw_mw_w_ready),
      .data ({pw_mw_w_last, pw_mw_w_strb, pw_mw_w_data})
  );

  a_aw_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_mw_aw_valid |-> pw_mw_aw_len == 2'd3 && pw_mw_aw_addr[6:0] == 7'd0);

  a_w_full :
  assert property (@(posedge clk) disable iff (!rst_n) pw_mw_w_valid |-> pw_mw_w_strb == '1);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) pw_mw_w_valid |-> mw_cnt_q != mw_aw_cnt_q);

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mw_cnt_q <= 2'd2 && mw_aw_cnt_q <= mw_cnt_q);

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> mw_space && !ax_abort);

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) pw_mw_b_valid |-> mw_bout_q != '0);

  // ---------------------------------------------------------------------------
  // Open block and tokens
  // ---------------------------------------------------------------------------
  a_block_bound :
  assert property (@(posedge clk) disable iff (!rst_n) vcount_q <= 4'd10 && tcount_q <= 4'd8);

  a_open_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_q == (tcount_q != 4'd0) && open_q == (vcount_q != 4'd0));

  a_token_after_b :
  assert property (@(posedge clk) disable iff (!rst_n)
      d_fire && !d_is_tri |-> mw_drained && !open_q);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      pw_idle |-> !pw_su_valid && !pw_mw_aw_valid && !pw_mw_w_valid && mw_bout_q == '0);

  // ---------------------------------------------------------------------------
  // Room in thirds of a block: the product registered ahead of a start holds,
  // so the configuration is static from two cycles before it
  // ---------------------------------------------------------------------------
  wire signed [35:0] room3_cfg = 36'sd3 * ($signed({4'd0, cfg_blocks}) - $signed({4'd0, cfg_wm}));
  wire signed [35:0] room3_left = 36'sd3 * ($signed({4'd0, remain_q}) - $signed({4'd0, cfg_wm}));

  a_room_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      ax_job_start || ts_bin_release |-> $signed(cfg_room3_q) == room3_cfg);

  a_room_tracks :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      $past(ax_job_start || ts_bin_release || opening) && !$past(ax_abort) |->
      $signed(room3_q) == room3_left);

endmodule
