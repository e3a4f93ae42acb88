// =============================================================================
// qm_bin_walk_port_bind.sv : scan, group and block queue checkers
// =============================================================================

// -----------------------------------------------------------------------------
// Triangle scan
// -----------------------------------------------------------------------------
// An abort drops every triangle in flight, so both streams are flushed by it.
bind qm_bin_walk_scan qm_hs_sva #(
    .WIDTH($bits({tri_kind, tri_seq, tri_ref, tri_box, tri_a, tri_b, tri_sab, tri_fsx, tri_fsy,
                  tri_emax, tri_emin, tri_eg}))
) u_tri_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(tri_valid),
    .ready(tri_take),
    .flush(ax_abort),
    .data ({tri_kind, tri_seq, tri_ref, tri_box, tri_a, tri_b, tri_sab, tri_fsx, tri_fsy,
            tri_emax, tri_emin, tri_eg})
);

// The block output is a queue push with no ready, so only the known rules
// apply. Room is checked on the queue itself.
bind qm_bin_walk_scan qm_hs_sva #(
    .WIDTH($bits({blk_kind, blk_last, blk_skip, blk_accept, blk_range, blk_seq, blk_ref, blk_box,
                  blk_a, blk_b, blk_sab, blk_eg}))
) u_blk_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(blk_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({blk_kind, blk_last, blk_skip, blk_accept, blk_range, blk_seq, blk_ref, blk_box,
            blk_a, blk_b, blk_sab, blk_eg})
);

// -----------------------------------------------------------------------------
// Group walk
// -----------------------------------------------------------------------------
bind qm_bin_walk_group qm_hs_sva #(
    .WIDTH($bits({blk_kind, blk_last, blk_skip, blk_accept, blk_range, blk_seq, blk_ref, blk_box,
                  blk_a, blk_b, blk_sab, blk_eg}))
) u_blk_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(blk_valid),
    .ready(blk_pop),
    .flush(ax_abort),
    .data ({blk_kind, blk_last, blk_skip, blk_accept, blk_range, blk_seq, blk_ref, blk_box,
            blk_a, blk_b, blk_sab, blk_eg})
);

bind qm_bin_walk_group qm_hs_sva #(
    .WIDTH(QM_BW_W)
) u_out_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(bw_lw_valid),
    .ready(bw_lw_ready),
    .flush(ax_abort),
    .data (bw_lw_data)
);

// -----------------------------------------------------------------------------
// Block queue
// -----------------------------------------------------------------------------
bind qm_bin_walk qm_fifo_count_sva #(
    .DEPTH(FIFO_DEPTH),
    .CNT_W(3)
) u_blk_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (ax_abort),
    .clear_count(3'd0),
    .push       (blk_push),
    .pop        (blk_pop),
    .count      (fifo_count_q)
);
