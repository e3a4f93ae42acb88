// =============================================================================
// qm_raster_sva.sv : raster port and HiZ checks
// =============================================================================

module qm_raster_sva #(
    parameter integer SU_W    = 586,
    parameter integer ST_W    = 1676,
    parameter integer ENTRIES = 64,
    parameter integer CNT_W   = 8,
    parameter integer Z_W     = 24
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ax_abort,
    input logic                     su_ra_valid,
    input logic                     su_ra_ready,
    input logic [         SU_W-1:0] su_ra_data,
    input logic                     ra_zs_valid,
    input logic                     ra_zs_ready,
    input logic [         ST_W-1:0] ra_zs_data,
    input logic                     zs_ra_hiz_valid,
    input logic [  ENTRIES*Z_W-1:0] hiz_min,
    input logic [  ENTRIES*Z_W-1:0] hiz_max,
    input logic [ENTRIES*CNT_W-1:0] hiz_count,
    input logic [              5:0] report_entry,
    input logic                     ra_idle
);

  localparam int KIND_TRI = 0;
  localparam int MASK_LSB = 76;

  // Handshakes
  qm_hs_sva #(
      .WIDTH(SU_W)
  ) u_in (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(su_ra_valid),
      .ready(su_ra_ready),
      .data (su_ra_data)
  );

  qm_hs_sva #(
      .WIDTH(ST_W)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n && !ax_abort),
      .valid(ra_zs_valid),
      .ready(ra_zs_ready),
      .data (ra_zs_data)
  );

  // No input taken in reset
  a_reset_ready :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !su_ra_ready);

  // Stamps carry coverage
  a_stamp_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      ra_zs_valid && (ra_zs_data[2:0] == KIND_TRI) |-> ra_zs_data[MASK_LSB+:64] != 64'd0);

  // Idle means nothing to send
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ra_idle |-> !ra_zs_valid);

  // Every range is ordered
  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry
    a_range_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
        hiz_min[i*Z_W+:Z_W] <= hiz_max[i*Z_W+:Z_W]);
  end

  // A report never arrives for a block with nothing outstanding
  a_report_counted :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      zs_ra_hiz_valid |-> hiz_count[report_entry*CNT_W+:CNT_W] != '0);

endmodule
