// =============================================================================
// qm_order_port_bind.sv : retire handshake, dispatch queue and tag ring
// =============================================================================

// qm_order_chain has no valid and ready pair. Its valid outputs are lookup
// results read in the same cycle, so no handshake checker is bound to it.

// -----------------------------------------------------------------------------
// Retire stage
// -----------------------------------------------------------------------------
// or_rt_valid is forced low while an abort is in progress, so the stream is
// flushed by abort_any rather than by the registered flush.
bind qm_order_retire qm_hs_sva #(
    .WIDTH($bits(or_rt_data))
) u_rt_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(or_rt_valid),
    .ready(rt_ready),
    .flush(abort_any),
    .data (or_rt_data)
);

// Late results and the stage 2 retire pulse have no ready.
bind qm_order_retire qm_hs_sva #(
    .WIDTH($bits(late_pass))
) u_late_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(late_valid),
    .ready(1'b1),
    .flush(abort_any),
    .data (late_pass)
);

bind qm_order_retire qm_hs_sva #(
    .WIDTH($bits({rt_tag_s2, rt_ctx_s2}))
) u_s2_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(rt_valid_s2),
    .ready(1'b1),
    .flush(abort_any),
    .data ({rt_tag_s2, rt_ctx_s2})
);

// -----------------------------------------------------------------------------
// Dispatch queue
// -----------------------------------------------------------------------------
// A flush keeps the one beat already offered to the shader unless it is taken
// in that cycle.
bind qm_order qm_fifo_count_sva #(
    .DEPTH(OUT_DEPTH),
    .CNT_W(OUT_CNT_W)
) u_out_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (flush),
    .clear_count(OUT_CNT_W'(out_shown_q && !out_pop)),
    .push       (out_push),
    .pop        (out_pop),
    .count      (out_cnt_q)
);

// -----------------------------------------------------------------------------
// Retired tag ring
// -----------------------------------------------------------------------------
bind qm_order_alloc qm_fifo_count_sva #(
    .DEPTH(TAGS),
    .CNT_W(CNT_W)
) u_ring_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (flush),
    .clear_count('0),
    .push       (ring_push),
    .pop        (alloc_ring),
    .count      (ring_cnt_q)
);
