// =============================================================================
// qm_blend_sva.sv : blend handshake, alignment and slot sharing rules
// =============================================================================

module qm_blend_sva (
    input logic clk,
    input logic rst_n,
    input logic ax_abort,
    input logic or_rt_valid,
    input logic rt_ready,
    input logic [411:0] or_rt_data,
    input logic zs_bl_late_valid,
    input logic late_due,
    input logic late_park,
    input logic bl_rd_s1,
    input logic bl_rd_cslot,
    input logic bl_write_s9,
    input logic bl_cmd_cslot,
    input logic bl_write_s10,
    input logic bl_wr_cslot,
    input logic rs_bl_rd_valid,
    input logic rs_bl_rd_cslot,
    input logic rs_bl_wr_valid,
    input logic rs_bl_wr_cslot,
    input logic rs_bl_init_valid,
    input logic rs_bl_init_cslot,
    input logic bl_rs_done_valid,
    input logic suppress_s10,
    input logic park_push,
    input logic park_room,
    input logic park_over,
    input logic park_empty,
    input logic withdraw,
    input logic late_slot_taken,
    input logic replay_go,
    input logic port_enter,
    input logic replay_late_ok,
    input logic rt_end_enter,
    input logic rt_end_offer,
    input logic passing_s1,
    input logic bl_idle,
    input logic bl_obs_write_valid
);

  qm_hs_sva #(
      .WIDTH(412)
  ) u_rt_hs (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(or_rt_valid),
      .ready(rt_ready),
      .data (or_rt_data)
  );

  // Late result lines up with the quad in s3, or with a parked quad
  a_late_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      zs_bl_late_valid == (late_due || late_park));

  // Resolve owns a slot only while the blend leaves it alone
  a_rs_rd_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_bl_rd_valid && bl_rd_s1 |-> rs_bl_rd_cslot != bl_rd_cslot);

  // Both write commands are registered in the slot, so they meet there
  a_rs_wr_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_bl_wr_valid && bl_write_s9 |-> rs_bl_wr_cslot != bl_cmd_cslot);

  a_init_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      rs_bl_init_valid && bl_write_s10 |-> rs_bl_init_cslot != bl_wr_cslot);

  // A suppressed quad never reaches the slot
  a_suppress :
  assert property (@(posedge clk) disable iff (!rst_n) suppress_s10 |-> !bl_write_s10);

  // Interlock buffer
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_push |-> park_room);

  a_park_over :
  assert property (@(posedge clk) disable iff (!rst_n) !park_over);

  // A withdrawn quad takes the late slot left free by its own entry to s1
  a_withdraw_slot :
  assert property (@(posedge clk) disable iff (!rst_n) withdraw |-> !late_slot_taken);

  a_replay_late :
  assert property (@(posedge clk) disable iff (!rst_n) replay_go |-> !park_empty && replay_late_ok);

  // A replay owns s1, and only a quad that parks is taken beside it
  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) replay_go |-> !port_enter);

  // A tile end passes no parked or passing quad, and it holds the retire
  // port only while the buffer is full
  a_end_after_park :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      rt_end_enter |-> park_empty && !passing_s1);

  a_end_taken :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      rt_end_offer && park_room |-> rt_ready);

  // Write observation marks every slot write and never a tile end
  a_obs_write :
  assert property (@(posedge clk) disable iff (!rst_n) bl_write_s10 |-> bl_obs_write_valid);

  a_obs_not_end :
  assert property (@(posedge clk) disable iff (!rst_n) bl_obs_write_valid |-> !bl_rs_done_valid);

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bl_rs_done_valid |-> !bl_idle);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      bl_idle
  ) && !$isunknown(
      rt_ready
  ) && !$isunknown(
      bl_rs_done_valid
  ) && !$isunknown(
      bl_obs_write_valid
  ));

endmodule
