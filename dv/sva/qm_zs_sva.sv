// =============================================================================
// qm_zs_sva.sv : depth and stencil port and pipeline checks
// =============================================================================

module qm_zs_sva #(
    parameter integer ST_W     = 1676,
    parameter integer ZQ_W     = 95,
    parameter integer STAMP_W  = 2048,
    parameter integer LATE_LAT = 3,
    parameter integer QDEPTH   = 8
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
    input logic               rs_zs_cmd_valid,
    input logic               rs_zs_cmd_ready,
    input logic [        1:0] rs_zs_cmd_op,
    input logic               zs_rs_rdata_valid,
    input logic               zs_rs_rdata_ready,
    input logic [STAMP_W-1:0] zs_rs_rdata_data,
    input logic               zs_rt_ready,
    input logic               rt_fire,
    input logic               rt_tri,
    input logic               zs_bl_late_valid,
    input logic               early_rd,
    input logic [        1:0] early_bank,
    input logic               late_read,
    input logic [        1:0] late_bank,
    input logic               early_wr,
    input logic [        1:0] early_wr_bank,
    input logic               late_wr,
    input logic [        1:0] late_wr_bank,
    input logic [        3:0] queue_count,
    input logic               dec_at_zero,
    input logic               zs_idle
);

  localparam int KIND_TRI = 0;
  localparam int ZQ_MASK_LSB = 78;

  // Handshakes
  qm_hs_sva #(
      .WIDTH(ST_W)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(ra_zs_valid),
      .ready(ra_zs_ready),
      .data (ra_zs_data)
  );

  qm_hs_sva #(
      .WIDTH(ZQ_W)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(zs_or_valid),
      .ready(zs_or_ready),
      .data (zs_or_data)
  );

  qm_hs_sva #(
      .WIDTH(2)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(rs_zs_cmd_valid),
      .ready(rs_zs_cmd_ready),
      .data (rs_zs_cmd_op)
  );

  qm_hs_sva #(
      .WIDTH(STAMP_W)
  ) u_rdata (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(zs_rs_rdata_valid),
      .ready(zs_rs_rdata_ready),
      .data (zs_rs_rdata_data)
  );

  // No port accepts in reset
  a_reset_ready :
  assert property (@(posedge clk)
      !rst_n ##1 !rst_n |-> !ra_zs_ready && !zs_rt_ready && !rs_zs_cmd_ready);

  // Late result latency, both directions
  a_late_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      rt_fire && rt_tri |-> ##LATE_LAT zs_bl_late_valid);

  a_late_only_after_retire :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) zs_bl_late_valid |-> $past(
      rt_fire && rt_tri, LATE_LAT
  ));

  // One access per bank port per cycle
  a_bank_read_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(early_rd && late_read && (early_bank == late_bank)));

  a_bank_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(early_wr && late_wr && (early_wr_bank == late_wr_bank)));

  // Queue bounds, quads carry coverage, pending counts balance
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QDEPTH);

  a_quad_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_or_valid && (zs_or_data[2:0] == KIND_TRI) |-> zs_or_data[ZQ_MASK_LSB+:16] != 16'd0);

  a_pending_balanced :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) !dec_at_zero);

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      zs_idle |-> !zs_or_valid && !zs_rs_rdata_valid);

endmodule
