// =============================================================================
// qm_tile_sched_bind.sv : binds of the tile scheduler checkers
// =============================================================================

bind qm_tile_sched qm_tile_sched_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ts_su_render   (ts_su_render),
    .ts_su_valid    (ts_su_valid),
    .ts_su_ready    (ts_su_ready),
    .ts_su_data     (ts_su_data),
    .ts_rs_valid    (ts_rs_valid),
    .ts_rs_ready    (ts_rs_ready),
    .ts_rs_data     (ts_rs_data),
    .ts_mf_ar_valid (ts_mf_ar_valid),
    .ts_mf_ar_ready (ts_mf_ar_ready),
    .ts_mf_ar_addr  (ts_mf_ar_addr),
    .ts_mf_ar_len   (ts_mf_ar_len),
    .ts_mf_r_valid  (ts_mf_r_valid),
    .ts_mf_r_ready  (ts_mf_r_ready),
    .quiet          (quiet),
    .ts_pi_freeze   (ts_pi_freeze),
    .ts_pi_cut_valid(ts_pi_cut_valid),
    .ax_abort       (ax_abort)
);

bind qm_ts_phase qm_tile_sched_phase_sva u_phase_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ax_cfg_insts  (ax_cfg_insts),
    .ax_abort      (ax_abort),
    .lw_ts_stop_req(lw_ts_stop_req),
    .pw_ts_stop_req(pw_ts_stop_req),
    .ts_ax_reserve (ts_ax_reserve),
    .sb_in         (sb_in),
    .sb_out        (sb_out),
    .state_q       (state_q),
    .render_start  (render_start),
    .ts_bin_release(ts_bin_release),
    .ts_pi_resume  (ts_pi_resume)
);

bind qm_ts_queue qm_tile_sched_queue_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_queue_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind qm_ts_ramq qm_tile_sched_queue_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_ramq_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
