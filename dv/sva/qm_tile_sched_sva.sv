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
    input logic         ax_abort,
    input logic [  2:0] ax_cfg_insts,
    input logic         rec_grant,
    input logic [  1:0] rec_bin,
    input logic [  1:0] rec_lane,
    input logic         merge_end,
    input logic [  3:0] merge_mask,
    input logic [  7:0] merge_lanes
);

  // ---------------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------------
  // A binner's lane is congruent to the binner modulo the instance count, so
  // no two active binners ever share a lane.
  function automatic logic lane_fits(input logic [2:0] insts, input logic [1:0] bin,
                                     input logic [1:0] lane);
    case (insts)
      3'd4:    return lane == bin;
      3'd2:    return lane[0] == bin[0];
      default: return 1'b1;
    endcase
  endfunction

  a_record_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_grant |-> lane_fits(ax_cfg_insts, rec_bin, rec_lane));

  a_merge_lanes :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_end |-> (!merge_mask[0] || lane_fits(ax_cfg_insts, 2'd0, merge_lanes[1:0])) &&
                    (!merge_mask[1] || lane_fits(ax_cfg_insts, 2'd1, merge_lanes[3:2])) &&
                    (!merge_mask[2] || lane_fits(ax_cfg_insts, 2'd2, merge_lanes[5:4])) &&
                    (!merge_mask[3] || lane_fits(ax_cfg_insts, 2'd3, merge_lanes[7:6])));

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
