// =============================================================================
// qm_tile_sched_sva.sv : tile scheduler port rules
// =============================================================================

module qm_tile_sched_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         ts_su_render,
    input logic         ts_su_valid,
    input logic         ts_su_ready,
    input logic [349:0] ts_su_data,
    input logic         ts_rs_valid,
    input logic         ts_rs_ready,
    input logic [ 25:0] ts_rs_data,
    input logic         ts_mf_ar_valid,
    input logic         ts_mf_ar_ready,
    input logic [ 39:0] ts_mf_ar_addr,
    input logic [  1:0] ts_mf_ar_len,
    input logic         ts_mf_r_valid,
    input logic         ts_mf_r_ready,
    input logic         quiet,
    input logic         tag_head_valid,
    input logic         ts_pi_freeze,
    input logic         ts_pi_cut_valid,
    input logic         ax_abort
);

  // ---------------------------------------------------------------------------
  // Streams
  // ---------------------------------------------------------------------------
  // An abort empties the output stages, so these rules pause while it lasts.
  a_su_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      ts_su_valid && !ts_su_ready |=> ts_su_valid && $stable(
      ts_su_data
  ) || ax_abort);

  a_rs_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      ts_rs_valid && !ts_rs_ready |=> ts_rs_valid && $stable(
      ts_rs_data
  ) || ax_abort);

  a_su_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ts_su_valid
  ) && (!ts_su_valid || !$isunknown(
      ts_su_data
  )));

  a_rs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      ts_rs_valid
  ) && (!ts_rs_valid || !$isunknown(
      ts_rs_data
  )));

  qm_hs_sva #(
      .WIDTH(42)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ts_mf_ar_valid),
      .ready(ts_mf_ar_ready),
      .data ({ts_mf_ar_len, ts_mf_ar_addr})
  );

  // ---------------------------------------------------------------------------
  // Fetch port
  // ---------------------------------------------------------------------------
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      ts_mf_ar_valid |-> ts_mf_ar_addr[4:0] == 5'd0 &&
                         ({1'b0, ts_mf_ar_addr[6:5]} + {1'b0, ts_mf_ar_len}) <= 3'd3);

  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ts_mf_r_ready);

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ts_mf_r_valid |-> !quiet);

  // A beat is routed by the tag at the head of the RAM-backed tag queue, so
  // that tag must have reached the queue's output buffer when the beat arrives.
  a_r_tagged :
  assert property (@(posedge clk) disable iff (!rst_n) ts_mf_r_valid |-> tag_head_valid);

  // ---------------------------------------------------------------------------
  // Phase outputs
  // ---------------------------------------------------------------------------
  a_su_in_render :
  assert property (@(posedge clk) disable iff (!rst_n) ts_su_valid && !ax_abort |-> ts_su_render);

  a_cut_frozen :
  assert property (@(posedge clk) disable iff (!rst_n) ts_pi_cut_valid |-> ts_pi_freeze);

  // ---------------------------------------------------------------------------
  // Abort input
  // ---------------------------------------------------------------------------
  // The blocks clear from copies of ax_abort taken one cycle late, so a
  // single-cycle abort would end before the clear acts.
  a_abort_two_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(ax_abort) |=> ax_abort);

endmodule
