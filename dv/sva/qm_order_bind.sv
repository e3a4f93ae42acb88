// =============================================================================
// qm_order_bind.sv : binds the qm_order checker
// =============================================================================

bind qm_order qm_order_sva #(
    .TAG_BITS(TAG_BITS),
    .POS_BITS(POS_BITS),
    .CTX_BITS(CTX_BITS)
) u_order_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ax_abort        (ax_abort),
    .zs_or_valid     (zs_or_valid),
    .zs_or_ready     (zs_or_ready),
    .zs_or_data      (zs_or_data),
    .or_zs_tag       (or_zs_tag),
    .m_quad_tvalid   (m_quad_tvalid),
    .m_quad_tready   (m_quad_tready),
    .m_quad_tdata    (m_quad_tdata),
    .s_ret_tvalid    (s_ret_tvalid),
    .s_ret_tready    (s_ret_tready),
    .s_ret_tdata     (s_ret_tdata),
    .or_rt_valid     (or_rt_valid),
    .zs_rt_ready     (zs_rt_ready),
    .bl_rt_ready     (bl_rt_ready),
    .or_rt_data      (or_rt_data),
    .rs_or_bind_valid(rs_or_bind_valid),
    .rs_or_bind_ctx  (rs_or_bind_ctx),
    .or_idle         (or_idle),
    .or_ax_stray     (or_ax_stray),
    .or_ax_slot_wait (or_ax_slot_wait)
);
