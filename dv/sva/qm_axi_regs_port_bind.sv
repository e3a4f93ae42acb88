// =============================================================================
// qm_axi_regs_port_bind.sv : write path and read buffer checkers
// =============================================================================

// -----------------------------------------------------------------------------
// Write path
// -----------------------------------------------------------------------------
bind qm_axi_regs_wr qm_axi_regs_wr_sva #(
    .CLIENTS(CLIENTS)
) u_wr_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .aw_valid     (aw_valid),
    .aw_ready     (aw_ready),
    .aw_addr      (aw_addr),
    .aw_len       (aw_len),
    .w_valid      (w_valid),
    .w_data       (w_data),
    .w_strb       (w_strb),
    .w_last       (w_last),
    .b_valid      (b_valid),
    .b_resp       (b_resp),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .err_valid    (err_valid),
    .err_class    (err_class),
    .err_addr     (err_addr),
    .err_resp     (err_resp)
);

// -----------------------------------------------------------------------------
// Read return buffer
// -----------------------------------------------------------------------------
// Beats are written with no ready, because the issuer reserves room for every
// burst. The flush at the end of an abort empties the buffer.
bind qm_axi_regs_rbuf qm_hs_sva #(
    .WIDTH(WIDTH)
) u_in_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(in_valid),
    .ready(1'b1),
    .flush(flush),
    .data (in_data)
);

bind qm_axi_regs_rbuf qm_hs_sva #(
    .WIDTH(WIDTH)
) u_out_hs_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(out_valid),
    .ready(out_ready),
    .flush(flush),
    .data (out_data)
);

bind qm_axi_regs_rbuf qm_fifo_count_sva #(
    .DEPTH(DEPTH),
    .CNT_W(PTR_W + 1)
) u_ram_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (flush),
    .clear_count('0),
    .push       (in_valid),
    .pop        (rd_en),
    .count      (ram_cnt_q)
);

// The two output registers hold the words read from the RAM.
bind qm_axi_regs_rbuf qm_fifo_count_sva #(
    .DEPTH(2),
    .CNT_W(2)
) u_hold_fifo_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .clear      (flush),
    .clear_count(2'd0),
    .push       (rd_pend_q),
    .pop        (pop),
    .count      (hold_cnt_q)
);
