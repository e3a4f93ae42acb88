// =============================================================================
// qm_list_wr_bind.sv : binds of the list writer checkers
// =============================================================================

bind qm_list_wr qm_list_wr_sva u_list_wr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .state_q       (state_q),
    .lw_ts_flushed (lw_ts_flushed),
    .ts_bin_release(ts_bin_release),
    .wb_writes_done(wb_writes_done),
    .lw_mw_aw_valid(lw_mw_aw_valid),
    .lw_mw_aw_addr (lw_mw_aw_addr),
    .lw_mw_aw_len  (lw_mw_aw_len),
    .lw_mr_ar_valid(lw_mr_ar_valid),
    .lw_mr_ar_addr (lw_mr_ar_addr),
    .lw_mr_ar_len  (lw_mr_ar_len),
    .lw_mc_ar_valid(lw_mc_ar_valid),
    .lw_mc_ar_addr (lw_mc_ar_addr),
    .lw_mc_ar_len  (lw_mc_ar_len),
    .lw_mr_r_valid (lw_mr_r_valid),
    .order_count   (5'(order_count)),
    .lw_idle       (lw_idle),
    .ax_abort      (ax_abort),
    .alloc_grant   (alloc_grant),
    .bank_appended (bank_appended),
    .room_q        (room_q),
    .alloc_free    (alloc_free),
    .list_wm       (list_wm)
);

// Handshakes at the ports
bind qm_list_wr qm_hs_sva #(
    .WIDTH(85)
) u_bw_lw_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(bw_lw_valid),
    .ready(bw_lw_ready),
    .flush(ax_abort),
    .data (bw_lw_data)
);

bind qm_list_wr qm_hs_sva #(
    .WIDTH(42)
) u_mc_ar_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lw_mc_ar_valid),
    .ready(lw_mc_ar_ready),
    .flush(1'b0),
    .data ({lw_mc_ar_len, lw_mc_ar_addr})
);

bind qm_list_wr qm_hs_sva #(
    .WIDTH(42)
) u_mr_ar_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lw_mr_ar_valid),
    .ready(lw_mr_ar_ready),
    .flush(1'b0),
    .data ({lw_mr_ar_len, lw_mr_ar_addr})
);

bind qm_list_wr qm_hs_sva #(
    .WIDTH(42)
) u_mw_aw_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lw_mw_aw_valid),
    .ready(lw_mw_aw_ready),
    .flush(1'b0),
    .data ({lw_mw_aw_len, lw_mw_aw_addr})
);

bind qm_list_wr qm_hs_sva #(
    .WIDTH(289)
) u_mw_w_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(lw_mw_w_valid),
    .ready(lw_mw_w_ready),
    .flush(1'b0),
    .data ({lw_mw_w_last, lw_mw_w_strb, lw_mw_w_data})
);

bind qm_list_bank qm_list_wr_bank_sva #(
    .LINES(LINES),
    .VB_N (VB_N),
    .PEND_N (PEND_N),
    .JOBS   (JOBS),
    .IDX_W(IDX_W),
    .VB_W (VB_W),
    .PEND_C_W($clog2(PEND_N + 1)),
    .JOB_C_W ($clog2(JOBS + 1))
) u_bank_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .tag_valid_q  (u_look.tag_valid_q),
    .tag_q        (u_look.tag_q),
    .vb_valid_q   (u_victim.valid_q),
    .vb_live_q    (u_victim.live_q),
    .vb_tile_q    (u_victim.tile_q),
    .vb_issued_q  (u_victim.issued_q),
    .vb_write     (vb_write),
    .vb_slot      (vb_slot),
    .vb_issue     (vb_issue),
    .vb_rd_blocked(vb_rd_blocked),
    .head_move    (head_move),
    .job_valid    (job_valid),
    .job_r_valid  (job_r_valid),
    .job_r_slot   (job_r_slot),
    .vb_rd_tile   (vb_rd_tile),
    .vb_rd_record (vb_rd_record),
    .head_record  ({
      64'd0,
      u_victim.count_q[job_r_slot],
      u_victim.ref_q[job_r_slot],
      u_victim.seq_q[job_r_slot],
      25'd0,
      u_victim.off_q[job_r_slot],
      u_victim.tail_q[job_r_slot],
      u_victim.head_q[job_r_slot]
    }),
    .pend_count_q (u_look.pend_count_q),
    .job_count_q  (u_line.job_count_q),
    .new_off      (u_place.new_off),
    .s5_fire      (u_place.s5_fire),
    .s5_append_q  (u_place.s5_append_q),
    .alloc_req    (alloc_req),
    .alloc_grant  (alloc_grant),
    .need_block   (u_place.need_block),
    .held_q       (u_place.held_q),
    .s5_valid_q   (u_place.s5_valid_q),
    .job_abort    (job_abort),
    .clear        (clear)
);
