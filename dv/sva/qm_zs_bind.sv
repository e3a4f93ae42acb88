// =============================================================================
// qm_zs_bind.sv : binds of the depth and stencil checkers
// =============================================================================

bind qm_zs qm_zs_sva u_zs_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ax_abort         (ax_abort),
    .ra_zs_valid      (ra_zs_valid),
    .ra_zs_ready      (ra_zs_ready),
    .ra_zs_data       (ra_zs_data),
    .zs_or_valid      (zs_or_valid),
    .zs_or_ready      (zs_or_ready),
    .zs_or_data       (zs_or_data),
    .rs_zs_cmd_valid  (rs_zs_cmd_valid),
    .rs_zs_cmd_ready  (rs_zs_cmd_ready),
    .rs_zs_cmd_op     (rs_zs_cmd_op),
    .zs_rs_rdata_valid(zs_rs_rdata_valid),
    .zs_rs_rdata_ready(zs_rs_rdata_ready),
    .zs_rs_rdata_data (zs_rs_rdata_data),
    .zs_rt_ready      (zs_rt_ready),
    .rt_fire          (rt_fire),
    .rt_tri           (rt_tri),
    .zs_bl_late_valid (zs_bl_late_valid),
    .early_rd         (early_rd),
    .early_bank       (early_bank),
    .late_read        (late_read),
    .late_bank        (late_bank),
    .early_wr         (early_wr),
    .early_wr_bank    (early_wr_bank),
    .late_wr          (late_wr),
    .late_wr_bank     (late_wr_bank),
    .queue_count      (queue_count),
    .dec_at_zero      (u_pend.dec_at_zero),
    .zs_idle          (zs_idle)
);
