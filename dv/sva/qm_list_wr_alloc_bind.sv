// =============================================================================
// qm_list_wr_alloc_bind.sv : bind of the block allocator checker
// =============================================================================

bind qm_list_alloc qm_list_wr_alloc_sva #(
    .BANKS(BANKS),
    .BUF  (BUF),
    .CNT_W(CNT_W)
) u_alloc_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .run_q        (run_q),
    .oom_q        (oom_q),
    .job_abort    (job_abort),
    .job_start    (job_start),
    .epoch_release(epoch_release),
    .cfg_ring_size(cfg_ring_size),
    .free_q       (free_q),
    .used_q       (used_q),
    .buffered_q   (buffered_q),
    .inflight_q   (inflight_q),
    .req          (req),
    .grant        (grant),
    .taken_c      (taken_c),
    .free_cap_q   (free_cap_q)
);
