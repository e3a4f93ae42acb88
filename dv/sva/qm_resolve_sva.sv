// =============================================================================
// qm_resolve_sva.sv : resolve port handshakes and store queue invariants
// =============================================================================

module qm_resolve_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         ts_rs_valid,
    input logic         ts_rs_ready,
    input logic [ 25:0] ts_rs_data,
    input logic         rs_zs_cmd_valid,
    input logic         rs_zs_cmd_ready,
    input logic [  9:0] rs_zs_cmd_head,
    input logic         rs_ml_ar_valid,
    input logic         rs_ml_ar_ready,
    input logic [ 41:0] rs_ml_ar_head,
    input logic         rs_ms_aw_valid,
    input logic         rs_ms_aw_ready,
    input logic [ 41:0] rs_ms_aw_head,
    input logic         rs_ms_w_valid,
    input logic         rs_ms_w_ready,
    input logic [288:0] rs_ms_w_beat,
    input logic         rs_ts_stores_idle,
    input logic         rs_idle
);

  wire live_n = rst_n && !ax_abort;

  qm_hs_sva #(
      .WIDTH(26)
  ) u_ts_rs (
      .clk  (clk),
      .rst_n(live_n),
      .valid(ts_rs_valid),
      .ready(ts_rs_ready),
      .data (ts_rs_data)
  );

  qm_hs_sva #(
      .WIDTH(10)
  ) u_zs_cmd (
      .clk  (clk),
      .rst_n(live_n),
      .valid(rs_zs_cmd_valid),
      .ready(rs_zs_cmd_ready),
      .data (rs_zs_cmd_head)
  );

  qm_hs_sva #(
      .WIDTH(42)
  ) u_ml_ar (
      .clk  (clk),
      .rst_n(live_n),
      .valid(rs_ml_ar_valid),
      .ready(rs_ml_ar_ready),
      .data (rs_ml_ar_head)
  );

  // Store bursts are completed even through an abort
  qm_hs_sva #(
      .WIDTH(42)
  ) u_ms_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rs_ms_aw_valid),
      .ready(rs_ms_aw_ready),
      .data (rs_ms_aw_head)
  );

  qm_hs_sva #(
      .WIDTH(289)
  ) u_ms_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rs_ms_w_valid),
      .ready(rs_ms_w_ready),
      .data (rs_ms_w_beat)
  );

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_idle |-> !rs_ms_aw_valid && !rs_ms_w_valid && !rs_ml_ar_valid && rs_ts_stores_idle);

endmodule

// -----------------------------------------------------------------------------
// Store engine invariants
// -----------------------------------------------------------------------------
module qm_resolve_store_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       push0,
    input logic       push1,
    input logic [3:0] row0_count,
    input logic [3:0] row1_count,
    input logic       merge_go,
    input logic       samp_push,
    input logic       z_push,
    input logic       filler,
    input logic       wq_push,
    input logic       wq_in_ready,
    input logic       awq_push,
    input logic       awq_in_ready,
    input logic       w_last_fire,
    input logic [3:0] aw_ahead,
    input logic       b_valid,
    input logic [9:0] b_pending
);

  a_row0_room :
  assert property (@(posedge clk) disable iff (!rst_n) push0 |-> row0_count < 12);
  a_row1_room :
  assert property (@(posedge clk) disable iff (!rst_n) push1 |-> row1_count < 12);
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_in_ready);
  a_aw_room :
  assert property (@(posedge clk) disable iff (!rst_n) awq_push |-> awq_in_ready);
  a_one_src :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {merge_go, samp_push, z_push, filler}
  ));
  a_w_behind :
  assert property (@(posedge clk) disable iff (!rst_n) w_last_fire |-> aw_ahead != 0);
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b_pending != 0);

endmodule
