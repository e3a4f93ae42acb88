// =============================================================================
// qm_zs_bind.sv : binds of the depth and stencil checkers
// =============================================================================

bind qm_zs qm_zs_sva #(
    .ST_W    (QM_ST_W),
    .ZQ_W    (QM_ZQ_W),
    .RT_W    (QM_RT_W),
    .STAMP_W (QM_ZS_STAMP_W),
    .QUAD_W  (QM_QUAD_MASK_W),
    .LATE_LAT(QM_LATE_LAT),
    .QDEPTH  (ZS_QUEUE_DEPTH),
    .RDEPTH  (ZS_RDATA_DEPTH)
) u_zs_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .ax_abort          (ax_abort),
    .ra_zs_valid       (ra_zs_valid),
    .ra_zs_ready       (ra_zs_ready),
    .ra_zs_data        (ra_zs_data),
    .zs_or_valid       (zs_or_valid),
    .zs_or_ready       (zs_or_ready),
    .zs_or_data        (zs_or_data),
    .or_rt_valid       (or_rt_valid),
    .zs_rt_ready       (zs_rt_ready),
    .bl_rt_ready       (bl_rt_ready),
    .or_rt_data        (or_rt_data),
    .rs_zs_cmd_valid   (rs_zs_cmd_valid),
    .rs_zs_cmd_ready   (rs_zs_cmd_ready),
    .rs_zs_cmd_op      (rs_zs_cmd_op),
    .zs_rs_rdata_valid (zs_rs_rdata_valid),
    .zs_rs_rdata_ready (zs_rs_rdata_ready),
    .zs_rs_rdata_data  (zs_rs_rdata_data),
    .rt_fire           (rt_fire),
    .rt_tri            (rt_tri),
    .rt_late           (rt_late),
    .rt_mask           (or_rt_data[QM_RT_MASK_LSB+:QM_QUAD_MASK_W]),
    .zs_bl_late_valid  (zs_bl_late_valid),
    .zs_bl_late_pass   (zs_bl_late_pass),
    .zs_ra_hiz_valid   (zs_ra_hiz_valid),
    .zs_ra_hiz_narrow  (zs_ra_hiz_narrow),
    .zs_ra_hiz_min     (zs_ra_hiz_min),
    .zs_ra_hiz_max     (zs_ra_hiz_max),
    .early_rd          (early_rd),
    .early_bank        (early_bank),
    .late_read         (late_read),
    .late_bank         (late_bank),
    .early_wr          (early_wr_next),
    .early_wr_bank     (early_wr_bank),
    .late_wr           (late_wr_next),
    .late_wr_bank      (late_wr_bank),
    .push_valid        (push_valid),
    .queue_count       (queue_count),
    .read_valid        (read_valid),
    .rdata_count       (rdata_count),
    .rdata_lanes_agree (rdata_lanes_agree),
    .early_select_check(gen_quad[0].u_quad.select_check && gen_quad[1].u_quad.select_check &&
                        gen_quad[2].u_quad.select_check && gen_quad[3].u_quad.select_check &&
                        (gen_quad[1].u_quad.bank_sel_first == gen_quad[0].u_quad.bank_sel_first) &&
                        (gen_quad[2].u_quad.bank_sel_first == gen_quad[0].u_quad.bank_sel_first) &&
                        (gen_quad[3].u_quad.bank_sel_first == gen_quad[0].u_quad.bank_sel_first)),
    .late_select_check (gen_pick[0].u_pick.select_check && gen_pick[1].u_pick.select_check &&
                        gen_pick[2].u_pick.select_check && gen_pick[3].u_pick.select_check &&
                        gen_pick[4].u_pick.select_check && gen_pick[5].u_pick.select_check &&
                        gen_pick[6].u_pick.select_check && gen_pick[7].u_pick.select_check &&
                        (gen_pick[1].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[2].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[3].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[4].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[5].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[6].u_pick.source == gen_pick[0].u_pick.source) &&
                        (gen_pick[7].u_pick.source == gen_pick[0].u_pick.source)),
    .out_copy_check    (u_out.copy_check),
    .clear_copy_check  ((gen_quad[0].u_quad.clear_word == clear_word) &&
                        (gen_quad[1].u_quad.clear_word == clear_word) &&
                        (gen_quad[2].u_quad.clear_word == clear_word) &&
                        (gen_quad[3].u_quad.clear_word == clear_word)),
    .dec_at_zero       (u_pend.dec_at_zero),
    .zs_idle           (zs_idle)
);
