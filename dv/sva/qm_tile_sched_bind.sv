// =============================================================================
// qm_tile_sched_bind.sv : binds of the tile scheduler checkers
// =============================================================================

bind qm_tile_sched qm_tile_sched_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ts_su_render   (ts_su_render),
    .ts_su_valid    (ts_su_valid),
    .ts_su_ready    (ts_su_ready),
    .ts_su_data     (ts_su_data),
    .ts_rs_valid    (ts_rs_valid),
    .ts_rs_ready    (ts_rs_ready),
    .ts_rs_data     (ts_rs_data),
    .ts_mf_ar_valid (ts_mf_ar_valid),
    .ts_mf_ar_ready (ts_mf_ar_ready),
    .ts_mf_ar_addr  (ts_mf_ar_addr),
    .ts_mf_ar_len   (ts_mf_ar_len),
    .ts_mf_r_valid  (ts_mf_r_valid),
    .ts_mf_r_ready  (ts_mf_r_ready),
    .quiet          (quiet),
    .tag_head_valid (u_fetch.tag_valid),
    .ts_pi_freeze   (ts_pi_freeze),
    .ts_pi_cut_valid(ts_pi_cut_valid),
    .ax_abort       (ax_abort),
    .ax_cfg_insts   (ax_cfg_insts),
    .rec_grant      (u_fetch.rec_grant),
    .rec_bin        (u_fetch.rec_bin),
    .rec_lane       (u_fetch.rec_lane),
    .merge_end      (u_merge.do_end),
    .merge_mask     (u_merge.mask),
    .merge_lanes    ({u_merge.lane_q[3], u_merge.lane_q[2], u_merge.lane_q[1], u_merge.lane_q[0]})
);

bind qm_ts_phase qm_tile_sched_phase_sva u_phase_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .ax_cfg_insts   (ax_cfg_insts),
    .ax_abort       (ax_abort),
    .lw_ts_stop_req (lw_ts_stop_req),
    .pw_ts_stop_req (pw_ts_stop_req),
    .sb_in          (sb_in),
    .sb_out         (sb_out),
    .state_q        (state_q),
    .render_start   (render_start),
    .ts_bin_release (ts_bin_release),
    .ts_pi_resume   (ts_pi_resume),
    .ts_ax_done     (ts_ax_done),
    .ts_pi_cut_valid(ts_pi_cut_valid),
    .ts_pi_cut      (ts_pi_cut)
);

bind qm_ts_fetch qm_tile_sched_fetch_sva u_fetch_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ar_load       (ar_load),
    .pick_tag      (pick_tag),
    .prim_req_valid(prim_req_valid),
    .have          ({gen_bin[3].have_q, gen_bin[2].have_q, gen_bin[1].have_q, gen_bin[0].have_q}),
    .waiting       ({gen_bin[3].wait_q, gen_bin[2].wait_q, gen_bin[1].wait_q, gen_bin[0].wait_q}),
    .used          ({
      gen_bin[3].used_q[1],
      gen_bin[3].used_q[0],
      gen_bin[2].used_q[1],
      gen_bin[2].used_q[0],
      gen_bin[1].used_q[1],
      gen_bin[1].used_q[0],
      gen_bin[0].used_q[1],
      gen_bin[0].used_q[0]
    })
);

// The queues of this unit are never pushed when full
bind qm_tile_sched qm_fifo_push_sva u_fetch_tiles_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_fetch_tiles.in_valid),
    .in_ready(u_fetch_tiles.in_ready)
);

bind qm_tile_sched qm_fifo_push_sva u_cmd_tiles_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_cmd_tiles.in_valid),
    .in_ready(u_cmd_tiles.in_ready)
);

bind qm_tile_sched qm_fifo_push_sva u_merge_tiles_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_merge_tiles.in_valid),
    .in_ready(u_merge_tiles.in_ready)
);

bind qm_ts_primcache qm_fifo_push_sva u_req_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_req.in_valid),
    .in_ready(u_req.in_ready)
);

bind qm_ts_primcache qm_fifo_push_sva u_out_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_out.in_valid),
    .in_ready(u_out.in_ready)
);

bind qm_ts_fetch qm_fifo_push_sva u_bin0_rec_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(gen_bin[0].u_rec.in_valid),
    .in_ready(gen_bin[0].u_rec.in_ready)
);

bind qm_ts_fetch qm_fifo_push_sva u_bin1_rec_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(gen_bin[1].u_rec.in_valid),
    .in_ready(gen_bin[1].u_rec.in_ready)
);

bind qm_ts_fetch qm_fifo_push_sva u_bin2_rec_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(gen_bin[2].u_rec.in_valid),
    .in_ready(gen_bin[2].u_rec.in_ready)
);

bind qm_ts_fetch qm_fifo_push_sva u_bin3_rec_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(gen_bin[3].u_rec.in_valid),
    .in_ready(gen_bin[3].u_rec.in_ready)
);

bind qm_ts_fetch qm_fifo_push_sva u_tags_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_tags.in_valid),
    .in_ready(u_tags.in_ready)
);

bind qm_ts_ctx qm_fifo_push_sva u_order_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_order.in_valid),
    .in_ready(u_order.in_ready)
);

bind qm_ts_ctx qm_fifo_push_sva u_out_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_out.in_valid),
    .in_ready(u_out.in_ready)
);

bind qm_ts_decode qm_fifo_push_sva u_entries_push_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(u_entries.in_valid),
    .in_ready(u_entries.in_ready)
);

bind qm_ts_ramq qm_tile_sched_queue_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_ramq_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
