// =============================================================================
// qm_prim_in_port_bind.sv : cull pipeline valid checkers
// =============================================================================

// The cull pipeline has no ready in either direction. Its valids are stage
// flags, so only the known rules of the handshake checker apply.
bind qm_prim_in_cull qm_hs_sva #(
    .WIDTH($bits({in_kind, in_verts, in_seq, in_state}))
) u_in_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(1'b1),
    .flush(flush),
    .data ({in_kind, in_verts, in_seq, in_state})
);

bind qm_prim_in_cull qm_hs_sva #(
    .WIDTH($bits({out_keep, out_cull, out_rec}))
) u_out_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(1'b1),
    .flush(flush),
    .data ({out_keep, out_cull, out_rec})
);
