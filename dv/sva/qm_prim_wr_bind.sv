// =============================================================================
// qm_prim_wr_bind.sv : bind of the qm_prim_wr checker
// =============================================================================

bind qm_prim_wr qm_prim_wr_sva u_prim_wr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ax_abort      (ax_abort),
    .pi_pw_valid   (pi_pw_valid),
    .pi_pw_ready   (pi_pw_ready),
    .pi_pw_data    (pi_pw_data),
    .pw_su_valid   (pw_su_valid),
    .pw_su_ready   (pw_su_ready),
    .pw_su_data    (pw_su_data),
    .pw_mw_aw_valid(pw_mw_aw_valid),
    .pw_mw_aw_ready(pw_mw_aw_ready),
    .pw_mw_aw_addr (pw_mw_aw_addr),
    .pw_mw_aw_len  (pw_mw_aw_len),
    .pw_mw_w_valid (pw_mw_w_valid),
    .pw_mw_w_ready (pw_mw_w_ready),
    .pw_mw_w_data  (pw_mw_w_data),
    .pw_mw_w_strb  (pw_mw_w_strb),
    .pw_mw_w_last  (pw_mw_w_last),
    .pw_mw_b_valid (pw_mw_b_valid),
    .pw_idle       (pw_idle),
    .vcount_q      (vcount_q),
    .tcount_q      (tcount_q),
    .open_q        (open_q),
    .d_fire        (d_fire),
    .d_is_tri      (d_is_tri),
    .mw_drained    (mw_drained),
    .close         (close),
    .mw_space      (mw_space),
    .mw_cnt_q      (u_mw.cnt_q),
    .mw_aw_cnt_q   (u_mw.aw_cnt_q),
    .mw_bout_q     (u_mw.bout_q)
);
