// =============================================================================
// qm_blend_port_bind.sv : color slot write checker
// =============================================================================

// The slot write command has no ready, so only the known rules apply. The
// write data follows one cycle behind the command and is left out of the
// payload. The read port is a plain RAM read enable.
bind qm_blend_slot qm_hs_sva #(
    .WIDTH($bits({cmd_addr, cmd_bank, cmd_half}))
) u_cmd_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(cmd_valid),
    .ready(1'b1),
    .flush(1'b0),
    .data ({cmd_addr, cmd_bank, cmd_half})
);
