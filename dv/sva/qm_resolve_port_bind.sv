// =============================================================================
// qm_resolve_port_bind.sv : handshake checkers of the resolve prep engine
// =============================================================================

// -----------------------------------------------------------------------------
// Streams with a ready
// -----------------------------------------------------------------------------
// The tile command and the load address may drop at an abort, which the
// unit checker allows by holding its rules off while the abort lasts.
bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits(ts_rs_data))
) u_tile_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ts_rs_valid),
    .ready(ts_rs_ready),
    .flush(ax_abort),
    .data (ts_rs_data)
);

bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_ml_ar_addr, rs_ml_ar_len}))
) u_ar_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_ml_ar_valid),
    .ready(rs_ml_ar_ready),
    .flush(ax_abort),
    .data ({rs_ml_ar_addr, rs_ml_ar_len})
);

// Queued depth commands are dropped by an abort, and the read buffer of
// qm_axi_regs is flushed at the end of one.
bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({zcmd_op, zcmd_ctx, zcmd_stamp, zcmd_wdata}))
) u_zcmd_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(zcmd_valid),
    .ready(zcmd_ready),
    .flush(ax_abort),
    .data ({zcmd_op, zcmd_ctx, zcmd_stamp, zcmd_wdata})
);

bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_ml_r_data, rs_ml_r_last}))
) u_r_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_ml_r_valid),
    .ready(rs_ml_r_ready),
    .flush(ax_abort),
    .data ({rs_ml_r_data, rs_ml_r_last})
);

// -----------------------------------------------------------------------------
// Events with no ready
// -----------------------------------------------------------------------------
bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_or_bind_ctx, rs_or_bind_cslot}))
) u_bind_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_or_bind_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({rs_or_bind_ctx, rs_or_bind_cslot})
);

bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_ra_hiz_ctx, rs_ra_hiz_min, rs_ra_hiz_max}))
) u_hiz_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_ra_hiz_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({rs_ra_hiz_ctx, rs_ra_hiz_min, rs_ra_hiz_max})
);

bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_bl_init_cslot, rs_bl_init_clear}))
) u_init_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_bl_init_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({rs_bl_init_cslot, rs_bl_init_clear})
);

bind qm_resolve_prep qm_hs_sva #(
    .WIDTH($bits({rs_bl_wr_cslot, rs_bl_wr_addr, rs_bl_wr_bank, rs_bl_wr_half, rs_bl_wr_data}))
) u_load_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rs_bl_wr_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({rs_bl_wr_cslot, rs_bl_wr_addr, rs_bl_wr_bank, rs_bl_wr_half, rs_bl_wr_data})
);
