// =============================================================================
// qm_tile_sched_port_bind.sv : list entry stream checkers
// =============================================================================

// Each list bin has its own entry stream, emptied by the clear of that bin.
bind qm_ts_lists qm_hs_sva #(
    .WIDTH(TS_EN_W)
) u_bin0_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid[0]),
    .ready(out_ready[0]),
    .flush(clear[0]),
    .data (out_data[0+:TS_EN_W])
);

bind qm_ts_lists qm_hs_sva #(
    .WIDTH(TS_EN_W)
) u_bin1_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid[1]),
    .ready(out_ready[1]),
    .flush(clear[1]),
    .data (out_data[TS_EN_W+:TS_EN_W])
);
