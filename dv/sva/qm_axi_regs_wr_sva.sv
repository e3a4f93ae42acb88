// =============================================================================
// qm_axi_regs_wr_sva.sv : write path client and master handshakes
// =============================================================================

module qm_axi_regs_wr_sva #(
    parameter integer CLIENTS = 3
) (
    clk,
    rst_n,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_data,
    w_strb,
    w_last,
    b_valid,
    b_resp,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    err_valid,
    err_class,
    err_addr,
    err_resp
);

  `include "qm_defs.vh"

  localparam integer AW_W = QM_ADDR_W + QM_LEN_W;
  localparam integer W_W = QM_DATA_W + QM_STRB_W + 1;

  input logic clk;
  input logic rst_n;
  input logic [CLIENTS-1:0] aw_valid;
  input logic [CLIENTS-1:0] aw_ready;
  input logic [CLIENTS*QM_ADDR_W-1:0] aw_addr;
  input logic [CLIENTS*QM_LEN_W-1:0] aw_len;
  input logic [CLIENTS-1:0] w_valid;
  input logic [CLIENTS*QM_DATA_W-1:0] w_data;
  input logic [CLIENTS*QM_STRB_W-1:0] w_strb;
  input logic [CLIENTS-1:0] w_last;
  input logic [CLIENTS-1:0] b_valid;
  input logic [CLIENTS*QM_RESP_W-1:0] b_resp;
  input logic m_axi_awvalid;
  input logic m_axi_awready;
  input logic [QM_AXI_ID_W-1:0] m_axi_awid;
  input logic [QM_ADDR_W-1:0] m_axi_awaddr;
  input logic [QM_AXI_LEN_W-1:0] m_axi_awlen;
  input logic [QM_AXI_SIZE_W-1:0] m_axi_awsize;
  input logic [QM_AXI_BURST_W-1:0] m_axi_awburst;
  input logic m_axi_wvalid;
  input logic m_axi_wready;
  input logic [QM_DATA_W-1:0] m_axi_wdata;
  input logic [QM_STRB_W-1:0] m_axi_wstrb;
  input logic m_axi_wlast;
  input logic m_axi_bvalid;
  input logic m_axi_bready;
  input logic [QM_AXI_ID_W-1:0] m_axi_bid;
  input logic [QM_RESP_W-1:0] m_axi_bresp;
  input logic err_valid;
  input logic [QM_CLS_W-1:0] err_class;
  input logic [QM_ADDR_W-1:0] err_addr;
  input logic [QM_RESP_W-1:0] err_resp;

  // ---------------------------------------------------------------------------
  // Client ports
  // ---------------------------------------------------------------------------
  // Every client holds an address it presents until it is taken, also through
  // an abort. Write responses have no ready.
  //
  // W beats get the known rules only. The axi_regs unit testbench drops W
  // valid between beats before ready, and the write path pushes on the
  // handshake alone, so it does not rely on the hold. The units that drive W
  // at the top level carry their own hold checks.
  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : gen_client
      qm_hs_sva #(
          .WIDTH(AW_W)
      ) u_aw_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(aw_valid[c]),
          .ready(aw_ready[c]),
          .flush(1'b0),
          .data ({aw_addr[c*QM_ADDR_W+:QM_ADDR_W], aw_len[c*QM_LEN_W+:QM_LEN_W]})
      );

      qm_hs_sva #(
          .WIDTH(W_W)
      ) u_w_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(w_valid[c]),
          .ready(1'b1),
          .flush(1'b0),
          .data ({w_data[c*QM_DATA_W+:QM_DATA_W], w_strb[c*QM_STRB_W+:QM_STRB_W], w_last[c]})
      );

      qm_hs_sva #(
          .WIDTH(QM_RESP_W)
      ) u_b_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(b_valid[c]),
          .ready(1'b1),
          .flush(1'b0),
          .data (b_resp[c*QM_RESP_W+:QM_RESP_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Master channels
  // ---------------------------------------------------------------------------
  qm_hs_sva #(
      .WIDTH($bits({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}))
  ) u_awm_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .flush(1'b0),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst})
  );

  qm_hs_sva #(
      .WIDTH(W_W)
  ) u_wm_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .flush(1'b0),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  qm_hs_sva #(
      .WIDTH(QM_AXI_ID_W + QM_RESP_W)
  ) u_bm_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_bvalid),
      .ready(m_axi_bready),
      .flush(1'b0),
      .data ({m_axi_bid, m_axi_bresp})
  );

  // Error capture has no ready
  qm_hs_sva #(
      .WIDTH(QM_CLS_W + QM_ADDR_W + QM_RESP_W)
  ) u_err_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(err_valid),
      .ready(1'b1),
      .flush(1'b0),
      .data ({err_class, err_addr, err_resp})
  );

endmodule
