// =============================================================================
// qm_bin_walk_tb_top.sv : bin walk alone or behind qm_setup
// =============================================================================

module qm_bin_walk_tb_top (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         ax_abort,
    input  logic         sel_setup,
    input  logic         pw_su_valid,
    output logic         pw_su_ready,
    input  logic [349:0] pw_su_data,
    input  logic         su_bw_valid,
    output logic         su_bw_ready,
    input  logic [422:0] su_bw_data,
    output logic         bw_lw_valid,
    input  logic         bw_lw_ready,
    output logic [ 84:0] bw_lw_data,
    output logic         bw_idle,
    output logic         su_idle
);

  logic         setup_valid;
  logic         setup_ready;
  logic [422:0] setup_data;
  logic         walk_ready;
  logic         su_ra_valid;
  logic [585:0] su_ra_data;
  logic         ts_su_ready;

  qm_setup u_setup (
      .clk         (clk),
      .rst_n       (rst_n),
      .ax_abort    (ax_abort),
      .ts_su_render(1'b0),
      .su_idle     (su_idle),
      .pw_su_valid (pw_su_valid),
      .pw_su_ready (pw_su_ready),
      .pw_su_data  (pw_su_data),
      .ts_su_valid (1'b0),
      .ts_su_ready (ts_su_ready),
      .ts_su_data  ('0),
      .su_bw_valid (setup_valid),
      .su_bw_ready (setup_ready),
      .su_bw_data  (setup_data),
      .su_ra_valid (su_ra_valid),
      .su_ra_ready (1'b1),
      .su_ra_data  (su_ra_data)
  );

  qm_bin_walk u_bin_walk (
      .clk        (clk),
      .rst_n      (rst_n),
      .ax_abort   (ax_abort),
      .bw_idle    (bw_idle),
      .su_bw_valid(sel_setup ? setup_valid : su_bw_valid),
      .su_bw_ready(walk_ready),
      .su_bw_data (sel_setup ? setup_data : su_bw_data),
      .bw_lw_valid(bw_lw_valid),
      .bw_lw_ready(bw_lw_ready),
      .bw_lw_data (bw_lw_data)
  );

  assign setup_ready = sel_setup && walk_ready;
  assign su_bw_ready = !sel_setup && walk_ready;

  a_no_render :
  assert property (@(posedge clk) disable iff (!rst_n) !su_ra_valid);

endmodule
