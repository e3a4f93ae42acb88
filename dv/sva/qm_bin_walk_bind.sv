// =============================================================================
// qm_bin_walk_bind.sv : binds the qm_bin_walk checker
// =============================================================================

bind qm_bin_walk qm_bin_walk_sva u_bin_walk_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .ax_abort   (ax_abort),
    .bw_idle    (bw_idle),
    .su_bw_valid(su_bw_valid),
    .su_bw_ready(su_bw_ready),
    .su_bw_data (su_bw_data),
    .bw_lw_valid(bw_lw_valid),
    .bw_lw_ready(bw_lw_ready),
    .bw_lw_data (bw_lw_data)
);
