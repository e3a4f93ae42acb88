// =============================================================================
// qm_order_formal.sv : proof harness for qm_order at a small size
// =============================================================================

module qm_order_formal (
    input logic       clk,
    input logic       rst_n,
    input logic       zs_or_valid,
    input logic [2:0] zs_kind,
    input logic [1:0] zs_ctx,
    input logic [7:0] zs_qpos,
    input logic       zs_last,
    input logic       m_quad_tready,
    input logic       s_ret_tvalid,
    input logic [7:0] s_ret_tag,
    input logic       zs_rt_ready,
    input logic       bl_rt_ready,
    input logic       rs_or_bind_valid,
    input logic [1:0] rs_or_bind_ctx,
    input logic [0:0] rs_or_bind_cslot,
    input logic       ax_abort
);

`ifdef QM_ORDER_SMALL
  localparam integer TAG_BITS = 2;
`else
  localparam integer TAG_BITS = 3;
`endif
  localparam integer POS_BITS = 1;
  localparam integer CTX_BITS = 1;
  localparam integer CTXS = 1 << CTX_BITS;

  // Only the fields that steer ordering are free, the rest is zero
  logic [ 94:0] zs_or_data;
  logic [383:0] s_ret_tdata;

  always_comb begin
    zs_or_data           = '0;
    zs_or_data[2:0]      = zs_kind;
    zs_or_data[4:3]      = zs_ctx;
    zs_or_data[62]       = zs_last;
    zs_or_data[77:70]    = zs_qpos;
    s_ret_tdata          = '0;
    s_ret_tdata[363:356] = s_ret_tag;
  end

  logic         zs_or_ready;
  logic [  7:0] or_zs_tag;
  logic         m_quad_tvalid;
  logic [ 95:0] m_quad_tdata;
  logic         s_ret_tready;
  logic         or_rt_valid;
  logic [411:0] or_rt_data;
  logic         or_idle;
  logic         or_ax_stray;
  logic         or_ax_slot_wait;

  qm_order #(
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS),
      .CTX_BITS(CTX_BITS)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .zs_or_valid     (zs_or_valid),
      .zs_or_ready     (zs_or_ready),
      .zs_or_data      (zs_or_data),
      .or_zs_tag       (or_zs_tag),
      .m_quad_tvalid   (m_quad_tvalid),
      .m_quad_tready   (m_quad_tready),
      .m_quad_tdata    (m_quad_tdata),
      .s_ret_tvalid    (s_ret_tvalid),
      .s_ret_tready    (s_ret_tready),
      .s_ret_tdata     (s_ret_tdata),
      .or_rt_valid     (or_rt_valid),
      .zs_rt_ready     (zs_rt_ready),
      .bl_rt_ready     (bl_rt_ready),
      .or_rt_data      (or_rt_data),
      .rs_or_bind_valid(rs_or_bind_valid),
      .rs_or_bind_ctx  (rs_or_bind_ctx),
      .rs_or_bind_cslot(rs_or_bind_cslot),
      .ax_abort        (ax_abort),
      .or_idle         (or_idle),
      .or_ax_stray     (or_ax_stray),
      .or_ax_slot_wait (or_ax_slot_wait)
  );

  qm_order_sva #(
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS),
      .CTX_BITS(CTX_BITS)
  ) u_sva (
      .clk             (clk),
      .rst_n           (rst_n),
      .ax_abort        (ax_abort),
      .zs_or_valid     (zs_or_valid),
      .zs_or_ready     (zs_or_ready),
      .zs_or_data      (zs_or_data),
      .or_zs_tag       (or_zs_tag),
      .m_quad_tvalid   (m_quad_tvalid),
      .m_quad_tready   (m_quad_tready),
      .m_quad_tdata    (m_quad_tdata),
      .s_ret_tvalid    (s_ret_tvalid),
      .s_ret_tready    (s_ret_tready),
      .s_ret_tdata     (s_ret_tdata),
      .or_rt_valid     (or_rt_valid),
      .zs_rt_ready     (zs_rt_ready),
      .bl_rt_ready     (bl_rt_ready),
      .or_rt_data      (or_rt_data),
      .rs_or_bind_valid(rs_or_bind_valid),
      .rs_or_bind_ctx  (rs_or_bind_ctx),
      .or_idle         (or_idle),
      .or_ax_stray     (or_ax_stray)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  logic                init = 1'b1;
  logic [    CTXS-1:0] env_bound = '0;
  logic [    CTXS-1:0] env_end = '0;
  logic                abort_q = 1'b0;

  wire  [         2:0] in_kind = zs_or_data[2:0];
  wire  [CTX_BITS-1:0] in_ctx = zs_or_data[3+:CTX_BITS];
  wire                 in_take = zs_or_valid && zs_or_ready && !ax_abort;
  wire                 rt_take = or_rt_valid && zs_rt_ready && bl_rt_ready;
  wire                 rt_end = rt_take && (or_rt_data[2:0] == 3'd2);
  wire  [CTX_BITS-1:0] rt_ctx = or_rt_data[11+:CTX_BITS];
  wire  [CTX_BITS-1:0] bind_ctx = rs_or_bind_ctx[CTX_BITS-1:0];

  always_ff @(posedge clk) begin
    init    <= 1'b0;
    abort_q <= ax_abort;
    if (!rst_n || ax_abort) begin
      env_bound <= '0;
      env_end   <= '0;
    end else begin
      if (rt_end) begin
        env_bound[rt_ctx] <= 1'b0;
        env_end[rt_ctx]   <= 1'b0;
      end
      if (rs_or_bind_valid) env_bound[bind_ctx] <= 1'b1;
      if (in_take && in_kind == 3'd2) env_end[in_ctx] <= 1'b1;
    end
  end

  // Reset once at the start
  m_reset :
  assume property (@(posedge clk) rst_n == !init);

  // A context is bound once per tile and reused only after its tile end retires
  m_bind :
  assume property (@(posedge clk)
      !rs_or_bind_valid || (!env_bound[bind_ctx] && !ax_abort && rs_or_bind_ctx[1] == 1'b0));
  m_ctx_reuse :
  assume property (@(posedge clk)
      !zs_or_valid || !env_end[in_ctx] || (in_kind != 3'd0 && in_kind != 3'd2));

  // Abort holds until the unit is idle
  m_abort_hold :
  assume property (@(posedge clk) !abort_q || ax_abort || or_idle);

`ifdef QM_ORDER_NARROW
  // Returns only of quads at the shader, and no abort
  logic [7:0] at_shader = '0;

  always_ff @(posedge clk) begin
    if (!rst_n) at_shader <= '0;
    else begin
      if (m_quad_tvalid && m_quad_tready) at_shader[m_quad_tdata[2:0]] <= 1'b1;
      if (s_ret_tvalid && s_ret_tready) at_shader[s_ret_tdata[358:356]] <= 1'b0;
    end
  end

  m_no_abort :
  assume property (@(posedge clk) !ax_abort);
  m_ret_known :
  assume property (@(posedge clk)
      !s_ret_tvalid || (s_ret_tdata[363:359] == '0 && at_shader[s_ret_tdata[358:356]]));
`endif

`ifdef QM_ORDER_PROGRESS
  m_rt_ready :
  assume property (@(posedge clk) zs_rt_ready && bl_rt_ready && !ax_abort);
`endif

endmodule
