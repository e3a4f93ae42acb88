// =============================================================================
// qm_resolve_bind.sv : binds the resolve checkers
// =============================================================================

bind qm_resolve qm_resolve_sva u_resolve_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ax_abort         (ax_abort),
    .ts_rs_valid      (ts_rs_valid),
    .ts_rs_ready      (ts_rs_ready),
    .ts_rs_data       (ts_rs_data),
    .rs_zs_cmd_valid  (rs_zs_cmd_valid),
    .rs_zs_cmd_ready  (rs_zs_cmd_ready),
    .rs_zs_cmd_head   ({rs_zs_cmd_op, rs_zs_cmd_ctx, rs_zs_cmd_stamp}),
    .rs_ml_ar_valid   (rs_ml_ar_valid),
    .rs_ml_ar_ready   (rs_ml_ar_ready),
    .rs_ml_ar_head    ({rs_ml_ar_len, rs_ml_ar_addr}),
    .rs_ms_aw_valid   (rs_ms_aw_valid),
    .rs_ms_aw_ready   (rs_ms_aw_ready),
    .rs_ms_aw_head    ({rs_ms_aw_len, rs_ms_aw_addr}),
    .rs_ms_w_valid    (rs_ms_w_valid),
    .rs_ms_w_ready    (rs_ms_w_ready),
    .rs_ms_w_beat     ({rs_ms_w_last, rs_ms_w_strb, rs_ms_w_data}),
    .rs_ts_stores_idle(rs_ts_stores_idle),
    .rs_idle          (rs_idle)
);

bind qm_resolve_store qm_resolve_store_sva u_store_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .push0       (push0 && !ax_abort),
    .push1       (push1 && !ax_abort),
    .row0_count  (row0_count),
    .row1_count  (row1_count),
    .merge_go    (merge_go),
    .samp_push   (samp_push),
    .z_push      (z_push),
    .filler      (filler),
    .wq_push     (wq_push),
    .wq_in_ready (wq_in_ready),
    .awq_push    (awq_push),
    .awq_in_ready(awq_in_ready),
    .w_last_fire (rs_ms_w_valid && rs_ms_w_ready && rs_ms_w_last),
    .aw_ahead    (aw_ahead_q),
    .b_valid     (rs_ms_b_valid),
    .b_pending   (b_pending_q)
);
