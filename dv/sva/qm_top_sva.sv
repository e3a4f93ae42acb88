// =============================================================================
// qm_top_sva.sv : port rules of one instance
// =============================================================================

module qm_top_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_tri_tvalid,
    input logic         s_tri_tready,
    input logic [255:0] s_tri_tdata,
    input logic         s_tri_tuser,
    input logic         s_tri_tlast,
    input logic         m_quad_tvalid,
    input logic         m_quad_tready,
    input logic [ 95:0] m_quad_tdata,
    input logic         s_ret_tvalid,
    input logic         s_ret_tready,
    input logic [383:0] s_ret_tdata,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic [  3:0] m_axi_arid,
    input logic [ 39:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic [  2:0] m_axi_arsize,
    input logic [  1:0] m_axi_arburst,
    input logic         m_axi_rvalid,
    input logic         m_axi_rready,
    input logic [  3:0] m_axi_rid,
    input logic [255:0] m_axi_rdata,
    input logic [  1:0] m_axi_rresp,
    input logic         m_axi_rlast,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [  3:0] m_axi_awid,
    input logic [ 39:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic [  2:0] m_axi_awsize,
    input logic [  1:0] m_axi_awburst,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [255:0] m_axi_wdata,
    input logic [ 31:0] m_axi_wstrb,
    input logic         m_axi_wlast,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [  3:0] m_axi_bid,
    input logic [  1:0] m_axi_bresp,
    input logic         pready,
    input logic         irq,
    input logic [ 78:0] sb_out,
    input logic         job_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer AXI_LEN_W = 8;
  localparam integer AXI_SIZE_W = 3;
  localparam integer AXI_BURST_W = 2;
  localparam integer AX_W = QM_AXI_ID_W + QM_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W;
  localparam integer R_W = QM_AXI_ID_W + QM_DATA_W + QM_RESP_W + 1;
  localparam integer W_W = QM_DATA_W + QM_STRB_W + 1;
  localparam integer B_W = QM_AXI_ID_W + QM_RESP_W;
  localparam logic [2:0] AXI_SIZE_BEAT = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam integer BEAT_LSB = 5;
  localparam integer BLOCK_LSB = 7;
  localparam integer BEAT_IDX_W = BLOCK_LSB - BEAT_LSB;
  localparam logic [AXI_LEN_W:0] LAST_BEAT_MAX = (AXI_LEN_W + 1)'((1 << QM_LEN_W) - 1);

  // INCR of 32-byte beats that stays inside one 128-byte block
  function automatic logic burst_ok(
      input logic [BLOCK_LSB-1:0] addr, input logic [AXI_LEN_W-1:0] len,
      input logic [AXI_SIZE_W-1:0] size, input logic [AXI_BURST_W-1:0] burst);
    logic [AXI_LEN_W:0] last_beat;
    last_beat = {1'b0, len} + (AXI_LEN_W + 1)'(addr[BEAT_LSB+:BEAT_IDX_W]);
    return size == AXI_SIZE_BEAT && burst == AXI_BURST_INCR && addr[BEAT_LSB-1:0] == '0
        && last_beat <= LAST_BEAT_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and cycles R to R + 2
  // ---------------------------------------------------------------------------
  // Cycle R is the first with rst_n high. The reset synchronizer holds the
  // units through R + 2, and the ports must stay quiet over those cycles too.
  // Checks start after the first edge seen in reset, because flops have no
  // defined value before it.
  logic       armed_q;
  logic [2:0] release_q;

  initial armed_q = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[1:0], 1'b1};
    end
  end

  wire held = !rst_n || !release_q[2];
  wire settling = armed_q && held;

  a_reset_ready_low :
  assert property (@(posedge clk)
      settling |-> !s_tri_tready && !s_ret_tready && !m_axi_rready && !m_axi_bready);

  a_reset_valid_low :
  assert property (@(posedge clk)
      settling |-> !m_quad_tvalid && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid);

  a_reset_apb_low :
  assert property (@(posedge clk) settling |-> !pready && !irq);

  a_reset_sideband_zero :
  assert property (@(posedge clk) settling |-> sb_out == '0);

  // ---------------------------------------------------------------------------
  // Streams, both directions
  // ---------------------------------------------------------------------------
  qm_hs_sva #(
      .WIDTH(QM_TRI_BEAT_W + 2)
  ) u_tri_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_tri_tvalid),
      .ready(s_tri_tready),
      .data ({s_tri_tlast, s_tri_tuser, s_tri_tdata})
  );

  qm_hs_sva #(
      .WIDTH(QM_QD_W)
  ) u_quad_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_quad_tvalid),
      .ready(m_quad_tready),
      .data (m_quad_tdata)
  );

  qm_hs_sva #(
      .WIDTH(QM_QR_W)
  ) u_ret_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_ret_tvalid),
      .ready(s_ret_tready),
      .data (s_ret_tdata)
  );

  a_quad_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_quad_tvalid |-> m_quad_tdata[QM_QD_MASK_LSB+:QM_QUAD_MASK_W] != '0);

  // ---------------------------------------------------------------------------
  // AXI channels
  // ---------------------------------------------------------------------------
  qm_hs_sva #(
      .WIDTH(AX_W)
  ) u_ar_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst})
  );

  qm_hs_sva #(
      .WIDTH(R_W)
  ) u_r_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_rvalid),
      .ready(m_axi_rready),
      .data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast})
  );

  qm_hs_sva #(
      .WIDTH(AX_W)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  qm_hs_sva #(
      .WIDTH(W_W)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  qm_hs_sva #(
      .WIDTH(B_W)
  ) u_b_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_bvalid),
      .ready(m_axi_bready),
      .data ({m_axi_bid, m_axi_bresp})
  );

  // Responses never wait once out of reset
  a_rready_with_rvalid :
  assert property (@(posedge clk) disable iff (held) m_axi_rvalid |-> m_axi_rready);

  a_bready_with_bvalid :
  assert property (@(posedge clk) disable iff (held) m_axi_bvalid |-> m_axi_bready);

  // Burst shape
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> burst_ok(
      m_axi_araddr[BLOCK_LSB-1:0], m_axi_arlen, m_axi_arsize, m_axi_arburst
  ));

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> burst_ok(
      m_axi_awaddr[BLOCK_LSB-1:0], m_axi_awlen, m_axi_awsize, m_axi_awburst
  ));

  // IDs are the traffic classes
  a_ar_read_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arid <= {1'b0, QM_CLS_BREAD});

  a_aw_write_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == {1'b0, QM_CLS_BWRITE}
      || m_axi_awid == {1'b0, QM_CLS_TSTORE});

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  // From the first cycle the bundle shows abort to the write of DESC_LO that
  // starts the next job, no address handshake takes place
  logic abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
    end else if (job_start) begin
      abort_seen_q <= 1'b0;
    end else if (sb_out[QM_SB_ABORT]) begin
      abort_seen_q <= 1'b1;
    end
  end

  a_abort_no_address :
  assert property (@(posedge clk) disable iff (!rst_n)
      sb_out[QM_SB_ABORT] || abort_seen_q |->
      !(m_axi_arvalid && m_axi_arready) && !(m_axi_awvalid && m_axi_awready));

  // ---------------------------------------------------------------------------
  // Render-fetch and tile-load reads
  // ---------------------------------------------------------------------------
  // Writes after a render do not wait for reads of other IDs, so every
  // render-fetch and tile-load read must have its last beat by the render end.
  // That end is the only odd-to-even phase step with active high on both
  // sides, because an abort drops active in the same edge.
  localparam integer READS_W = 7;

  logic [READS_W-1:0] fetch_reads_q;
  logic [READS_W-1:0] load_reads_q;
  logic               bundle_odd_q;
  logic               bundle_active_q;
  logic               ar_held_q;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire fetch_issue = ar_fire && m_axi_arid == {1'b0, QM_CLS_RFETCH};
  wire fetch_end = r_end && m_axi_rid == {1'b0, QM_CLS_RFETCH};
  wire load_issue = ar_fire && m_axi_arid == {1'b0, QM_CLS_TLOAD};
  wire load_end = r_end && m_axi_rid == {1'b0, QM_CLS_TLOAD};
  wire render_end = bundle_active_q && bundle_odd_q && sb_out[QM_SB_ACTIVE] &&
      !sb_out[QM_SB_PHASE_LSB];

  // An address first presented in this cycle, not one held since an earlier one
  wire ar_new = m_axi_arvalid && !ar_held_q;
  wire render_read_new = ar_new && (m_axi_arid == {1'b0, QM_CLS_RFETCH} ||
      m_axi_arid == {1'b0, QM_CLS_TLOAD});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_reads_q   <= '0;
      load_reads_q    <= '0;
      bundle_odd_q    <= 1'b0;
      bundle_active_q <= 1'b0;
      ar_held_q       <= 1'b0;
    end else begin
      fetch_reads_q   <= fetch_reads_q + READS_W'(fetch_issue) - READS_W'(fetch_end);
      load_reads_q    <= load_reads_q + READS_W'(load_issue) - READS_W'(load_end);
      bundle_odd_q    <= sb_out[QM_SB_PHASE_LSB];
      bundle_active_q <= sb_out[QM_SB_ACTIVE];
      ar_held_q       <= m_axi_arvalid && !m_axi_arready;
    end
  end

  a_render_end_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      render_end |-> fetch_reads_q == '0 && load_reads_q == '0);

  // The count above holds only the reads issued before the end, so a read
  // presented after it is caught here. An abort drops active while addresses
  // already presented wait for their handshake, so only new ones are judged.
  a_render_reads_in_render :
  assert property (@(posedge clk) disable iff (!rst_n)
      render_read_new |-> sb_out[QM_SB_ACTIVE] && sb_out[QM_SB_PHASE_LSB]);

endmodule
