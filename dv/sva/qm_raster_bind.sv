// =============================================================================
// qm_raster_bind.sv : binds of the raster checkers
// =============================================================================

bind qm_raster qm_raster_sva u_raster_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ax_abort       (ax_abort),
    .su_ra_valid    (su_ra_valid),
    .su_ra_ready    (su_ra_ready),
    .su_ra_data     (su_ra_data),
    .ra_zs_valid    (ra_zs_valid),
    .ra_zs_ready    (ra_zs_ready),
    .ra_zs_data     (ra_zs_data),
    .zs_ra_hiz_valid(zs_ra_hiz_valid),
    .hiz_min        (u_hiz.hmin_flat),
    .hiz_max        (u_hiz.hmax_flat),
    .hiz_count      (u_hiz.count_flat),
    .report_entry   ({zs_ra_hiz_ctx, zs_ra_hiz_blk}),
    .ra_idle        (ra_idle)
);
