// =============================================================================
// qm_axi_regs_wr.v : write arbitration, data buffers and B routing
// =============================================================================

// Layout block boundary
(* keep_hierarchy *)
module qm_axi_regs_wr #(
    parameter integer CLIENTS = 3
) (
    clk,
    rst_n,
    flush,
    stop,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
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
    err_resp,
    aw_pending,
    idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire stop;
  input wire [CLIENTS-1:0] aw_valid;
  output wire [CLIENTS-1:0] aw_ready;
  input wire [CLIENTS*QM_ADDR_W-1:0] aw_addr;
  input wire [CLIENTS*QM_LEN_W-1:0] aw_len;
  input wire [CLIENTS-1:0] w_valid;
  output wire [CLIENTS-1:0] w_ready;
  input wire [CLIENTS*QM_DATA_W-1:0] w_data;
  input wire [CLIENTS*QM_STRB_W-1:0] w_strb;
  input wire [CLIENTS-1:0] w_last;
  output wire [CLIENTS-1:0] b_valid;
  output wire [CLIENTS*QM_RESP_W-1:0] b_resp;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [QM_AXI_ID_W-1:0] m_axi_awid;
  output wire [QM_ADDR_W-1:0] m_axi_awaddr;
  output wire [QM_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [QM_AXI_SIZE_W-1:0] m_axi_awsize;
  output wire [QM_AXI_BURST_W-1:0] m_axi_awburst;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [QM_DATA_W-1:0] m_axi_wdata;
  output wire [QM_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [QM_AXI_ID_W-1:0] m_axi_bid;
  input wire [QM_RESP_W-1:0] m_axi_bresp;
  output wire err_valid;
  output wire [QM_CLS_W-1:0] err_class;
  output wire [QM_ADDR_W-1:0] err_addr;
  output wire [QM_RESP_W-1:0] err_resp;
  output wire aw_pending;
  output wire idle;

  // Clients 0 and 1 write bins, client 2 stores tiles
  localparam integer AW_D = 2;
  localparam integer W_D = 8;
  localparam integer W_CNT_W = 4;
  localparam integer W_W = QM_DATA_W + QM_STRB_W + 1;
  localparam integer ORDER_D = 4;
  localparam integer B_D = 16;
  localparam integer SRC_W = 2;
  localparam [4:0] BQ_LIMIT = 5'd15;
  localparam [2:0] AXSIZE_32B = 3'd5;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [1:0] RESP_OKAY = 2'b00;

  integer i;
  genvar g;

  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Client buffers
  // ---------------------------------------------------------------------------
  wire [CLIENTS-1:0] awq_valid;
  wire [CLIENTS-1:0] awq_pop;
  wire [       41:0] awq_data  [0:CLIENTS-1];
  wire [CLIENTS-1:0] wq_valid;
  wire [CLIENTS-1:0] wq_pop;
  wire [    W_W-1:0] wq_data   [0:CLIENTS-1];
  reg  [W_CNT_W-1:0] full_q    [0:CLIENTS-1];

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_client
      wire [1:0] awq_count;
      wire [3:0] wq_count;

      qm_fifo_clr #(
          .WIDTH(42),
          .DEPTH(AW_D)
      ) u_awq (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flush),
          .in_valid (aw_valid[g] && ready_q),
          .in_ready (aw_ready[g]),
          .in_data  ({aw_len[2*g+:2], aw_addr[40*g+:40]}),
          .out_valid(awq_valid[g]),
          .out_ready(awq_pop[g]),
          .out_data (awq_data[g]),
          .count    (awq_count)
      );

      qm_fifo_clr #(
          .WIDTH(W_W),
          .DEPTH(W_D)
      ) u_wq (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flush),
          .in_valid (w_valid[g] && ready_q),
          .in_ready (w_ready[g]),
          .in_data  ({w_last[g], w_strb[32*g+:32], w_data[256*g+:256]}),
          .out_valid(wq_valid[g]),
          .out_ready(wq_pop[g]),
          .out_data (wq_data[g]),
          .count    (wq_count)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire count_spare = |{awq_count, wq_count};
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Address arbitration
  // ---------------------------------------------------------------------------
  reg                aw_valid_q;
  reg  [  SRC_W-1:0] aw_src_q;
  reg  [       41:0] aw_data_q;
  reg  [  SRC_W-1:0] rr_q;

  wire [        2:0] order_count;
  wire               order_valid;
  wire [  SRC_W-1:0] order_src;
  wire [        4:0] bq_count                                                               [0:1];

  wire               aw_load = !aw_valid_q || m_axi_awready;
  wire               order_room = ({1'b0, order_count} + {3'd0, aw_valid_q}) < ORDER_D[3:0];

  reg  [CLIENTS-1:0] eligible;
  reg  [  SRC_W-1:0] grant_idx;
  reg  [  SRC_W-1:0] grant_lo_idx;
  reg  [  SRC_W-1:0] grant_hi_idx;
  reg                grant_hi;

  always @* begin
    for (i = 0; i < CLIENTS; i = i + 1) begin
      eligible[i] = awq_valid[i] && (full_q[i] != {W_CNT_W{1'b0}}) && order_room &&
          (bq_count[(i == CLIENTS - 1) ? 1 : 0] < BQ_LIMIT) && !flush && !stop;
    end
    grant_hi     = 1'b0;
    grant_lo_idx = {SRC_W{1'b0}};
    grant_hi_idx = {SRC_W{1'b0}};
    for (i = CLIENTS - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) grant_lo_idx = i[SRC_W-1:0];
      if (eligible[i] && (i[SRC_W-1:0] > rr_q)) begin
        grant_hi_idx = i[SRC_W-1:0];
        grant_hi     = 1'b1;
      end
    end
    grant_idx = grant_hi ? grant_hi_idx : grant_lo_idx;
  end

  wire grant = aw_load && (|eligible);
  wire grant_store = (grant_idx == 2'd2);

  wire [CLIENTS-1:0] drop_last;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_pop
      assign awq_pop[g] = (grant && (grant_idx == g)) || drop_last[g];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      rr_q       <= {SRC_W{1'b0}};
    end else if (flush) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load) begin
      aw_valid_q <= grant;
      if (grant) rr_q <= grant_idx;
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      aw_src_q  <= grant_idx;
      aw_data_q <= awq_data[grant_idx];
    end
  end

  wire aw_fire = m_axi_awvalid && m_axi_awready;

  assign m_axi_awvalid = aw_valid_q;
  assign aw_pending    = aw_valid_q && !m_axi_awready;
  assign m_axi_awid    = (aw_src_q == 2'd2) ? {1'b0, QM_CLS_TSTORE} : {1'b0, QM_CLS_BWRITE};
  assign m_axi_awaddr  = aw_data_q[39:0];
  assign m_axi_awlen   = {6'd0, aw_data_q[41:40]};
  assign m_axi_awsize  = AXSIZE_32B;
  assign m_axi_awburst = BURST_INCR;

  // ---------------------------------------------------------------------------
  // Complete bursts held per client
  // ---------------------------------------------------------------------------
  wire [CLIENTS-1:0] w_in_last;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_full
      assign w_in_last[g] = w_valid[g] && w_ready[g] && w_last[g] && ready_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CLIENTS; i = i + 1) full_q[i] <= {W_CNT_W{1'b0}};
    end else if (flush) begin
      for (i = 0; i < CLIENTS; i = i + 1) full_q[i] <= {W_CNT_W{1'b0}};
    end else begin
      for (i = 0; i < CLIENTS; i = i + 1) begin
        if (w_in_last[i] && !awq_pop[i]) full_q[i] <= full_q[i] + 1'b1;
        else if (!w_in_last[i] && awq_pop[i]) full_q[i] <= full_q[i] - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data in address order
  // ---------------------------------------------------------------------------
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire [W_W-1:0] w_head = wq_data[order_src];
  wire order_in_ready;

  qm_fifo_clr #(
      .WIDTH(SRC_W),
      .DEPTH(ORDER_D)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (aw_fire),
      .in_ready (order_in_ready),
      .in_data  (aw_src_q),
      .out_valid(order_valid),
      .out_ready(w_fire && m_axi_wlast),
      .out_data (order_src),
      .count    (order_count)
  );

  assign m_axi_wvalid = order_valid && wq_valid[order_src];
  assign m_axi_wdata  = w_head[QM_DATA_W-1:0];
  assign m_axi_wstrb  = w_head[QM_DATA_W+:QM_STRB_W];
  assign m_axi_wlast  = w_head[W_W-1];

  // ---------------------------------------------------------------------------
  // Bursts dropped after the issue stop
  // ---------------------------------------------------------------------------
  // Once every issued burst has sent its data, queued bursts are discarded,
  // each with a local OKAY so that its client's count of open bursts drains. A
  // local response gives way to a B beat from the port, because a client takes
  // one response per cycle.
  wire               drop_on = stop && !aw_valid_q && !order_valid && !m_axi_bvalid;
  wire [CLIENTS-1:0] drop_beat;

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_drop
      assign drop_beat[g] = drop_on && awq_valid[g] && wq_valid[g];
      assign drop_last[g] = drop_beat[g] && wq_data[g][W_W-1];
    end
  endgenerate

  generate
    for (g = 0; g < CLIENTS; g = g + 1) begin : gen_wpop
      assign wq_pop[g] = (w_fire && (order_src == g)) || drop_beat[g];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------
  // Queue 0 holds bin writes with their client, queue 1 tile stores
  wire [1:0] bq_valid;
  wire [40:0] bq_data[0:1];
  wire [1:0] bq_in_ready;
  wire b_fire = m_axi_bvalid && ready_q;
  wire b_store = (m_axi_bid[2:0] == QM_CLS_TSTORE);

  generate
    for (g = 0; g < 2; g = g + 1) begin : gen_bq
      qm_fifo_clr #(
          .WIDTH(41),
          .DEPTH(B_D)
      ) u_bq (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flush),
          .in_valid (grant && (grant_store == g)),
          .in_ready (bq_in_ready[g]),
          .in_data  ({grant_idx[0], awq_data[grant_idx][39:0]}),
          .out_valid(bq_valid[g]),
          .out_ready(b_fire && (b_store == g)),
          .out_data (bq_data[g]),
          .count    (bq_count[g])
      );
    end
  endgenerate

  assign m_axi_bready = ready_q;

  reg [CLIENTS-1:0] b_valid_q;
  reg [1:0] b_resp_q;
  reg err_valid_q;
  reg [2:0] err_class_q;
  reg [39:0] err_addr_q;
  reg [1:0] err_resp_q;

  wire [40:0] b_head = b_store ? bq_data[1] : bq_data[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q   <= {CLIENTS{1'b0}};
      err_valid_q <= 1'b0;
    end else begin
      b_valid_q[0] <= (b_fire && !b_store && !b_head[40]) || drop_last[0];
      b_valid_q[1] <= (b_fire && !b_store && b_head[40]) || drop_last[1];
      b_valid_q[2] <= (b_fire && b_store) || drop_last[2];
      err_valid_q  <= b_fire && m_axi_bresp[1];
    end
  end

  always @(posedge clk) begin
    b_resp_q    <= m_axi_bvalid ? m_axi_bresp : RESP_OKAY;
    err_class_q <= b_store ? QM_CLS_TSTORE : QM_CLS_BWRITE;
    err_addr_q  <= b_head[39:0];
    err_resp_q  <= m_axi_bresp;
  end

  assign b_valid   = b_valid_q;
  assign b_resp    = {CLIENTS{b_resp_q}};
  assign err_valid = err_valid_q;
  assign err_class = err_class_q;
  assign err_addr  = err_addr_q;
  assign err_resp  = err_resp_q;

  reg any_full;

  always @* begin
    any_full = 1'b0;
    for (i = 0; i < CLIENTS; i = i + 1) begin
      if (full_q[i] != {W_CNT_W{1'b0}}) any_full = 1'b1;
    end
  end

  assign idle = !aw_valid_q && !order_valid && !any_full && !(|bq_valid) && !b_fire &&
      !(|drop_last);

  // Queue depths cover every burst the arbiter admits
  /* verilator lint_off UNUSEDSIGNAL */
  wire depth_spare = order_in_ready | (|bq_in_ready) | (|m_axi_bid[3]);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
