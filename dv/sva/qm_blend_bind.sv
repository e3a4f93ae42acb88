// =============================================================================
// qm_blend_bind.sv : binds the blend checker
// =============================================================================

bind qm_blend qm_blend_sva u_blend_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ax_abort          (ax_abort),
    .or_rt_valid       (or_rt_valid),
    .rt_ready          (bl_rt_ready && zs_rt_ready),
    .or_rt_data        (or_rt_data),
    .zs_bl_late_valid  (zs_bl_late_valid),
    .late_due          (cw_s3[CW_VALID] && !cw_s3[CW_END] && !replay_s3),
    .late_park         (park_late_v_q[QM_LATE_LAT]),
    .bl_rd_s1          (bl_rd_s1),
    .bl_rd_cslot       (cw_s1[CW_CSLOT_LSB]),
    .bl_write_s9       (bl_write_s9 && !ax_abort),
    .bl_cmd_cslot      (cw_s9[CW_CSLOT_LSB]),
    .bl_write_s10      (bl_write_s10),
    .bl_wr_cslot       (cw_s10[CW_CSLOT_LSB]),
    .rs_bl_rd_valid    (rs_bl_rd_valid),
    .rs_bl_rd_cslot    (rs_bl_rd_cslot),
    .rs_bl_wr_valid    (rs_bl_wr_valid),
    .rs_bl_wr_cslot    (rs_bl_wr_cslot),
    .rs_bl_init_valid  (rs_bl_init_valid),
    .rs_bl_init_cslot  (rs_bl_init_cslot),
    .bl_rs_done_valid  (bl_rs_done_valid),
    .suppress_s10      (cw_s10[CW_VALID] && cw_s10[CW_SUPPRESS]),
    .park_push         (park_push),
    .park_full         (park_full),
    .park_empty        (park_empty),
    .replay_go         (replay_go),
    .replay_late_ok    (park_late_ok_q[park_head_q]),
    .rt_end_fire       (rt_fire && rt_end),
    .bl_idle           (bl_idle),
    .bl_obs_write_valid(bl_obs_write_valid)
);
