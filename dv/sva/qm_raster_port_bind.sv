// =============================================================================
// qm_raster_port_bind.sv : handshake checkers of the raster stages
// =============================================================================

// An abort drops all raster state, so every stream below is flushed by
// ax_abort. The state table write and the counter event have no ready and
// carry the known rules only.

// -----------------------------------------------------------------------------
// Primitive stage
// -----------------------------------------------------------------------------
bind qm_raster_prim qm_hs_sva #(
    .WIDTH($bits({ax_st_index, ax_st_data}))
) u_st_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ax_st_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({ax_st_index, ax_st_data})
);

bind qm_raster_prim qm_hs_sva #(
    .WIDTH($bits(su_ra_data))
) u_in_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(su_ra_valid),
    .ready(su_ra_ready),
    .flush(ax_abort),
    .data (su_ra_data)
);

bind qm_raster_prim qm_hs_sva #(
    .WIDTH($bits({prim_job, prim_edge_blks, prim_zlo, prim_zhi, prim_zfunc, prim_can_reject,
                  prim_zwrite, prim_zout}))
) u_out_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(prim_valid),
    .ready(prim_ready),
    .flush(ax_abort),
    .data ({prim_job, prim_edge_blks, prim_zlo, prim_zhi, prim_zfunc, prim_can_reject,
            prim_zwrite, prim_zout})
);

// -----------------------------------------------------------------------------
// Block walk
// -----------------------------------------------------------------------------
// The HiZ stage tests the job against the current block ranges in every
// cycle it is offered, so the block field may change while the job waits.
// Only the fields below it are held.
bind qm_raster_walk qm_hs_sva #(
    .WIDTH(RA_JB_BLKS_LSB)
) u_job_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(job_valid),
    .ready(job_ready),
    .flush(ax_abort),
    .data (job_data[RA_JB_BLKS_LSB-1:0])
);

// walk_enable advances the walk and takes the stamp position, so it serves
// as the ready of the walk stream.
bind qm_raster_walk qm_hs_sva #(
    .WIDTH($bits({walk_job, walk_sx, walk_sy, walk_last}))
) u_walk_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(walk_valid),
    .ready(walk_enable),
    .flush(ax_abort),
    .data ({walk_job, walk_sx, walk_sy, walk_last})
);

// -----------------------------------------------------------------------------
// Stamp stage
// -----------------------------------------------------------------------------
bind qm_raster_stamp qm_hs_sva #(
    .WIDTH($bits({walk_job, walk_sx, walk_sy, walk_last}))
) u_walk_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(walk_valid),
    .ready(walk_enable),
    .flush(ax_abort),
    .data ({walk_job, walk_sx, walk_sy, walk_last})
);

bind qm_raster_stamp qm_hs_sva #(
    .WIDTH($bits({ra_zs_depth, ra_zs_head}))
) u_out_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(ra_zs_valid),
    .ready(ra_zs_ready),
    .flush(ax_abort),
    .data ({ra_zs_depth, ra_zs_head})
);

bind qm_raster_stamp qm_hs_sva #(
    .WIDTH($bits({cnt_ctx, cnt_blk, cnt_sent, cnt_last}))
) u_cnt_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cnt_valid),
    .ready(1'b1),
    .flush(ax_abort),
    .data ({cnt_ctx, cnt_blk, cnt_sent, cnt_last})
);
