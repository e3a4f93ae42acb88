// =============================================================================
// qm_setup_bind.sv : binds the qm_setup checker
// =============================================================================

bind qm_setup qm_setup_sva u_setup_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ax_abort    (ax_abort),
    .ts_su_render(ts_su_render),
    .su_idle     (su_idle),
    .pw_su_valid (pw_su_valid),
    .pw_su_ready (pw_su_ready),
    .pw_su_data  (pw_su_data),
    .ts_su_valid (ts_su_valid),
    .ts_su_ready (ts_su_ready),
    .ts_su_data  (ts_su_data),
    .su_bw_valid (su_bw_valid),
    .su_bw_ready (su_bw_ready),
    .su_bw_data  (su_bw_data),
    .su_ra_valid (su_ra_valid),
    .su_ra_ready (su_ra_ready),
    .su_ra_data  (su_ra_data)
);
