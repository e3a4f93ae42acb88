// =============================================================================
// qm_zs_sva.sv : depth and stencil port and pipeline checks
// =============================================================================

module qm_zs_sva #(
    parameter integer ST_W     = 1676,
    parameter integer ZQ_W     = 95,
    parameter integer RT_W     = 700,
    parameter integer STAMP_W  = 2048,
    parameter integer QUAD_W   = 16,
    parameter integer LATE_LAT = 3,
    parameter integer QDEPTH   = 8,
    parameter integer RDEPTH   = 2
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ax_abort,
    input logic               ra_zs_valid,
    input logic               ra_zs_ready,
    input logic [   ST_W-1:0] ra_zs_data,
    input logic               zs_or_valid,
    input logic               zs_or_ready,
    input logic [   ZQ_W-1:0] zs_or_data,
    input logic               or_rt_valid,
    input logic               zs_rt_ready,
    input logic               bl_rt_ready,
    input logic [   RT_W-1:0] or_rt_data,
    input logic               rs_zs_cmd_valid,
    input logic               rs_zs_cmd_ready,
    input logic [        1:0] rs_zs_cmd_op,
    input logic               zs_rs_rdata_valid,
    input logic               zs_rs_rdata_ready,
    input logic [STAMP_W-1:0] zs_rs_rdata_data,
    input logic               rt_fire,
    input logic               rt_tri,
    input logic               rt_late,
    input logic [ QUAD_W-1:0] rt_mask,
    input logic               zs_bl_late_valid,
    input logic [ QUAD_W-1:0] zs_bl_late_pass,
    input logic               zs_ra_hiz_valid,
    input logic               zs_ra_hiz_narrow,
    input logic [       23:0] zs_ra_hiz_min,
    input logic [       23:0] zs_ra_hiz_max,
    input logic               early_rd,
    input logic [        1:0] early_bank,
    input logic               late_read,
    input logic [        1:0] late_bank,
    input logic               early_wr,
    input logic [        1:0] early_wr_bank,
    input logic               late_wr,
    input logic [        1:0] late_wr_bank,
    input logic               push_valid,
    input logic [        3:0] queue_count,
    input logic               read_valid,
    input logic [        1:0] rdata_count,
    input logic               rdata_lanes_agree,
    input logic               early_select_check,
    input logic               late_select_check,
    input logic               out_copy_check,
    input logic               clear_copy_check,
    input logic               dec_at_zero,
    input logic               zs_idle
);

  localparam int KIND_TRI = 0;
  localparam int ZQ_MASK_LSB = 78;

  // ===========================================================================
  // Handshakes
  // ===========================================================================
  qm_hs_sva #(
      .WIDTH(ST_W)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(ra_zs_valid),
      .ready(ra_zs_ready),
      .flush(ax_abort),
      .data (ra_zs_data)
  );

  qm_hs_sva #(
      .WIDTH(ZQ_W)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(zs_or_valid),
      .ready(zs_or_ready),
      .flush(ax_abort),
      .data (zs_or_data)
  );

  qm_hs_sva #(
      .WIDTH(RT_W)
  ) u_retire (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(or_rt_valid),
      .ready(zs_rt_ready && bl_rt_ready),
      .flush(ax_abort),
      .data (or_rt_data)
  );

  qm_hs_sva #(
      .WIDTH(2)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rs_zs_cmd_valid),
      .ready(rs_zs_cmd_ready),
      .flush(ax_abort),
      .data (rs_zs_cmd_op)
  );

  qm_hs_sva #(
      .WIDTH(STAMP_W)
  ) u_rdata (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(zs_rs_rdata_valid),
      .ready(zs_rs_rdata_ready),
      .flush(ax_abort),
      .data (zs_rs_rdata_data)
  );

  // ===========================================================================
  // Reset and abort
  // ===========================================================================
  a_reset_ready :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !ra_zs_ready && !zs_rt_ready && !rs_zs_cmd_ready);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      ax_abort |-> !ra_zs_ready && !zs_rt_ready && !rs_zs_cmd_ready && !zs_or_valid &&
                   !zs_bl_late_valid && !zs_ra_hiz_valid);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_idle |-> !zs_or_valid && !zs_rs_rdata_valid);

  // ===========================================================================
  // Late results
  // ===========================================================================
  a_late_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      rt_fire && rt_tri |-> ##LATE_LAT zs_bl_late_valid);

  a_late_only_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      zs_bl_late_valid |-> $past(rt_fire && rt_tri, LATE_LAT));

  a_late_pass_covered :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      zs_bl_late_valid && $past(rt_late, LATE_LAT) |->
      (zs_bl_late_pass & ~$past(rt_mask, LATE_LAT)) == '0);

  a_early_pass_all :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      zs_bl_late_valid && !$past(rt_late, LATE_LAT) |-> zs_bl_late_pass == '1);

  // ===========================================================================
  // Bank ports
  // ===========================================================================
  // Both pipelines register their bank requests, so one read and one write
  // request per bank and cycle is enough.
  a_bank_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(early_rd && late_read && (early_bank == late_bank)));

  a_bank_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(early_wr && late_wr && (early_wr_bank == late_wr_bank)));

  // ===========================================================================
  // Queues
  // ===========================================================================
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QDEPTH);

  a_queue_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      push_valid |-> queue_count < QDEPTH);

  a_rdata_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_count <= RDEPTH);

  a_rdata_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> rdata_count < RDEPTH);

  a_rdata_lanes :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_lanes_agree);

  a_quad_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_or_valid && (zs_or_data[2:0] == KIND_TRI) |-> zs_or_data[ZQ_MASK_LSB+:16] != 16'd0);

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // Duplicated selects and pointers are one-hot where they select, and every
  // copy holds the value of its siblings.
  a_early_selects :
  assert property (@(posedge clk) disable iff (!rst_n) early_select_check);

  a_late_selects :
  assert property (@(posedge clk) disable iff (!rst_n) late_select_check);

  a_out_copies :
  assert property (@(posedge clk) disable iff (!rst_n) out_copy_check);

  a_clear_copies :
  assert property (@(posedge clk) disable iff (!rst_n) clear_copy_check);

  a_pending_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) !dec_at_zero);

  a_hiz_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_ra_hiz_valid |-> zs_ra_hiz_min <= zs_ra_hiz_max);

  a_hiz_wide_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_ra_hiz_valid && !zs_ra_hiz_narrow |-> zs_ra_hiz_min == '0 && zs_ra_hiz_max == '1);

endmodule
