// =============================================================================
// qm_common_bind.sv : binds of the shared FIFO and slice checkers
// =============================================================================

bind qm_fifo_clr qm_fifo_clr_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_fifo_clr_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);

bind qm_skid qm_hs_sva #(
    .WIDTH(WIDTH)
) u_out_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .flush(1'b0),
    .data (out_data)
);
