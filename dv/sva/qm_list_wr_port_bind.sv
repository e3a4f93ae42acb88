// =============================================================================
// qm_list_wr_port_bind.sv : binds the list write-back checker
// =============================================================================

bind qm_list_wb qm_list_wb_sva #(
    .BANKS (BANKS),
    .VB_W  (VB_W),
    .RESP_N(RESP_N)
) u_wb_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_abort   (job_abort),
    .job_valid   (job_valid),
    .job_pop     (job_pop),
    .job_a_valid (job_a_valid),
    .job_a_block (job_a_block),
    .job_a_start (job_a_start),
    .job_a_end   (job_a_end),
    .job_a_close (job_a_close),
    .job_a_next  (job_a_next),
    .job_a_data  (job_a_data),
    .job_r_valid (job_r_valid),
    .job_r_slot  (job_r_slot),
    .job_b_valid (job_b_valid),
    .job_b_block (job_b_block),
    .job_b_offset(job_b_offset),
    .job_b_next  (job_b_next),
    .mw_aw_valid (mw_aw_valid),
    .mw_aw_ready (mw_aw_ready),
    .mw_aw_addr  (mw_aw_addr),
    .mw_aw_len   (mw_aw_len),
    .mw_w_valid  (mw_w_valid),
    .mw_w_ready  (mw_w_ready),
    .mw_w_data   (mw_w_data),
    .mw_w_strb   (mw_w_strb),
    .mw_w_last   (mw_w_last),
    .mw_b_valid  (mw_b_valid),
    .mw_b_resp   (mw_b_resp),
    .aw_push     (aw_push),
    .aw_addr     (aw_entry[QM_ADDR_W-1:0]),
    .rec_go      (rec_go),
    .rec_addr    (rec_addr)
);
