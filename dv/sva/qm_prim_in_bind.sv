// =============================================================================
// qm_prim_in_bind.sv : bind of the qm_prim_in checker
// =============================================================================

bind qm_prim_in qm_prim_in_sva #(
    .OUT_DEPTH(OUT_DEPTH),
    .OUT_CNT_W(OUT_CNT_W)
) u_prim_in_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_tri_tvalid    (s_tri_tvalid),
    .s_tri_tready    (s_tri_tready),
    .s_tri_tdata     (s_tri_tdata),
    .s_tri_tuser     (s_tri_tuser),
    .s_tri_tlast     (s_tri_tlast),
    .ax_abort        (ax_abort),
    .ax_job_start    (ax_job_start),
    .ts_pi_freeze    (ts_pi_freeze),
    .pi_pw_valid     (pi_pw_valid),
    .pi_pw_ready     (pi_pw_ready),
    .pi_pw_data      (pi_pw_data),
    .pi_ax_drop      (pi_ax_drop),
    .pi_ax_drop_cause(pi_ax_drop_cause),
    .pi_ts_frozen    (pi_ts_frozen),
    .pi_ts_cutp      (pi_ts_cutp),
    .pi_ts_winp      (pi_ts_winp),
    .pi_idle         (pi_idle),
    .port_open_q     (port_open_q),
    .ibuf_cnt_q      (ibuf_cnt_q),
    .ibuf_pop        (ibuf_pop),
    .head_valid      (head_valid),
    .head_pop        (head_pop),
    .ended_q         (ended_q),
    .cut_done_q      (cut_done_q),
    .issue_fend      (issue_fend),
    .issue_cut       (issue_cut),
    .take_tri        (take_tri),
    .oq_push         (oq_push),
    .oq_cnt_q        (oq_cnt_q),
    .occ_q           (occ_q),
    .flight_q        (flight_q),
    .place_cnt_q     (place_cnt_q),
    .need_q          (need_q)
);
