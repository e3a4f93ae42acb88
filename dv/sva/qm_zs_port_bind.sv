// =============================================================================
// qm_zs_port_bind.sv : pending counter and depth range valid checkers
// =============================================================================

// These ports are single-cycle events with no ready, so only the known rules
// of the handshake checker apply.

// -----------------------------------------------------------------------------
// Pending counters of one context
// -----------------------------------------------------------------------------
bind qm_zs_pend_ctx qm_hs_sva #(
    .WIDTH($bits({inc_ctx, inc_stamp, inc_quads}))
) u_inc_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(inc_valid),
    .ready(1'b1),
    .flush(abort_q),
    .data ({inc_ctx, inc_stamp, inc_quads})
);

bind qm_zs_pend_ctx qm_hs_sva #(
    .WIDTH($bits({dec_ctx, dec_qpos}))
) u_dec_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(dec_valid),
    .ready(1'b1),
    .flush(abort_q),
    .data ({dec_ctx, dec_qpos})
);

// -----------------------------------------------------------------------------
// Depth range
// -----------------------------------------------------------------------------
bind qm_zs_range qm_hs_sva #(
    .WIDTH($bits({in_write, in_ctx, in_stamp, in_exact, in_depth}))
) u_in_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({in_write, in_ctx, in_stamp, in_exact, in_depth})
);

bind qm_zs_range qm_hs_sva #(
    .WIDTH($bits({poison_ctx, poison_qpos}))
) u_poison_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(poison_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({poison_ctx, poison_qpos})
);

bind qm_zs_range qm_hs_sva #(
    .WIDTH($bits({sum_write, sum_ctx, sum_stamp, sum_exact, sum_min, sum_max}))
) u_sum_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(sum_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({sum_write, sum_ctx, sum_stamp, sum_exact, sum_min, sum_max})
);
