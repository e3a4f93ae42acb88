// =============================================================================
// qm_order_sva.sv : qm_order handshakes, tag life and retire order
// =============================================================================

module qm_order_sva #(
    parameter integer TAG_BITS = 8,
    parameter integer POS_BITS = 8,
    parameter integer CTX_BITS = 2
) (
    input logic         clk,
    input logic         rst_n,
    input logic         ax_abort,
    input logic         zs_or_valid,
    input logic         zs_or_ready,
    input logic [ 94:0] zs_or_data,
    input logic [  7:0] or_zs_tag,
    input logic         m_quad_tvalid,
    input logic         m_quad_tready,
    input logic [ 95:0] m_quad_tdata,
    input logic         s_ret_tvalid,
    input logic         s_ret_tready,
    input logic [383:0] s_ret_tdata,
    input logic         or_rt_valid,
    input logic         zs_rt_ready,
    input logic         bl_rt_ready,
    input logic [411:0] or_rt_data,
    input logic         rs_or_bind_valid,
    input logic [  1:0] rs_or_bind_ctx,
    input logic         or_idle,
    input logic         or_ax_stray,
    input logic         or_ax_slot_wait
);

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CTXS = 1 << CTX_BITS;
  localparam integer CHAIN_BITS = CTX_BITS + POS_BITS;

  localparam logic [1:0] S_FREE = 2'd0;
  localparam logic [1:0] S_ACC = 2'd1;
  localparam logic [1:0] S_DISP = 2'd2;
  localparam logic [1:0] S_RET = 2'd3;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  wire rt_ready = zs_rt_ready && bl_rt_ready;
  wire acc = zs_or_valid && zs_or_ready && !ax_abort && (zs_or_data[2:0] == 3'd0);
  wire [TAG_BITS-1:0] acc_tag = or_zs_tag[TAG_BITS-1:0];
  wire [CHAIN_BITS-1:0] acc_chain = {zs_or_data[3+:CTX_BITS], zs_or_data[70+:POS_BITS]};
  wire disp = m_quad_tvalid && m_quad_tready;
  wire [TAG_BITS-1:0] disp_tag = m_quad_tdata[TAG_BITS-1:0];
  wire ret = s_ret_tvalid && s_ret_tready;
  wire [7:0] ret_tag_full = s_ret_tdata[356+:8];
  wire [TAG_BITS-1:0] ret_tag = ret_tag_full[TAG_BITS-1:0];
  wire rt = or_rt_valid && rt_ready;
  wire rt_quad = rt && (or_rt_data[2:0] == 3'd0);
  wire rt_end = rt && (or_rt_data[2:0] == 3'd2);
  wire [TAG_BITS-1:0] rt_tag = or_rt_data[3+:TAG_BITS];
  wire [CTX_BITS-1:0] rt_ctx = or_rt_data[11+:CTX_BITS];

  // ---------------------------------------------------------------------------
  // Shadow of every tag
  // ---------------------------------------------------------------------------
  logic [1:0] st[TAGS];
  logic [CHAIN_BITS-1:0] ch[TAGS];
  logic [TAGS-1:0] older[TAGS];
  logic [CTXS-1:0] bound;
  logic [1:0] stray_pipe;

  logic ret_in_flight;
  logic acc_ok;
  logic disp_ok;
  logic rt_ok;
  logic order_ok;
  logic end_ok;
  logic any_disp;
  logic all_free;
  logic disp_order_ok;

  always_comb begin
    ret_in_flight = ((ret_tag_full >> TAG_BITS) == 8'd0) && ((st[ret_tag] == S_DISP) ||
        (disp && (disp_tag == ret_tag)));
    acc_ok = (st[acc_tag] == S_FREE);
    disp_ok = ax_abort || (st[disp_tag] == S_ACC);
    rt_ok = (st[rt_tag] == S_RET);
    order_ok = 1'b1;
    end_ok = 1'b1;
    any_disp = 1'b0;
    all_free = 1'b1;
    disp_order_ok = 1'b1;
    for (int j = 0; j < TAGS; j++) begin
      if (st[j] != S_FREE && ch[j] == ch[rt_tag] && older[j][rt_tag]) order_ok = 1'b0;
      if (st[j] != S_FREE && ch[j][CHAIN_BITS-1:POS_BITS] == rt_ctx) end_ok = 1'b0;
      if (st[j] == S_DISP) any_disp = 1'b1;
      if (st[j] != S_FREE) all_free = 1'b0;
      if (st[j] == S_ACC && older[j][disp_tag]) disp_order_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < TAGS; j++) begin
        st[j]    <= S_FREE;
        older[j] <= '0;
      end
      bound      <= '0;
      stray_pipe <= '0;
    end else begin
      stray_pipe <= {stray_pipe[0], ret && !ret_in_flight};

      if (ax_abort) begin
        for (int j = 0; j < TAGS; j++) begin
          if (st[j] != S_DISP) st[j] <= S_FREE;
        end
        bound <= '0;
      end else begin
        if (rt_quad) st[rt_tag] <= S_FREE;
        if (rt_end) bound[rt_ctx] <= 1'b0;
        if (rs_or_bind_valid) bound[rs_or_bind_ctx[CTX_BITS-1:0]] <= 1'b1;
      end

      if (disp) st[disp_tag] <= S_DISP;
      if (ret && ret_in_flight) st[ret_tag] <= ax_abort ? S_FREE : S_RET;
      if (acc) begin
        st[acc_tag] <= S_ACC;
        ch[acc_tag] <= acc_chain;
        for (int j = 0; j < TAGS; j++) begin
          older[j][acc_tag] <= (st[j] != S_FREE) && !(rt_quad && rt_tag == j[TAG_BITS-1:0]);
        end
        older[acc_tag] <= '0;
      end
    end
  end

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Proof properties, one expression each
  // ---------------------------------------------------------------------------
  f_order :
  assert property (@(posedge clk) !rst_n || !rt_quad || order_ok);
  f_retire_once :
  assert property (@(posedge clk) !rst_n || !rt_quad || rt_ok);
  f_retire_bound :
  assert property (@(posedge clk) !rst_n || !rt_quad || bound[rt_ctx]);
  f_end_last :
  assert property (@(posedge clk) !rst_n || !rt_end || end_ok);
  f_tag_unique :
  assert property (@(posedge clk) !rst_n || !acc || acc_ok);
  f_disp_once :
  assert property (@(posedge clk) !rst_n || !disp || disp_ok);
  f_stray :
  assert property (@(posedge clk) !rst_n || (or_ax_stray == stray_pipe[1]));
  f_abort_quiet :
  assert property (@(posedge clk) !rst_n || !ax_abort || !or_rt_valid);
  f_disp_order :
  assert property (@(posedge clk) !rst_n || !disp || ax_abort || disp_order_ok);
  f_idle_clean :
  assert property (@(posedge clk) !rst_n || !or_idle || all_free);
`else
  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_quad_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_quad_tvalid && !m_quad_tready |=> m_quad_tvalid && $stable(
      m_quad_tdata
  ));

  a_rt_held :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort)
      or_rt_valid && !rt_ready |=> ax_abort || (or_rt_valid && $stable(
      or_rt_data
  )));

  a_ret_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      or_ax_stray
  ) |-> s_ret_tready);

  // ---------------------------------------------------------------------------
  // Tag life and order
  // ---------------------------------------------------------------------------
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) rt_quad |-> order_ok);

  a_retire_once :
  assert property (@(posedge clk) disable iff (!rst_n) rt_quad |-> rt_ok);

  a_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rt_quad |-> bound[rt_ctx]);

  a_end_last :
  assert property (@(posedge clk) disable iff (!rst_n) rt_end |-> end_ok && bound[rt_ctx]);

  a_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n) acc |-> acc_ok);

  a_disp_once :
  assert property (@(posedge clk) disable iff (!rst_n) disp |-> disp_ok);

  a_stray :
  assert property (@(posedge clk) disable iff (!rst_n) or_ax_stray == stray_pipe[1]);

  a_abort_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ax_abort |-> !or_rt_valid);

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) or_idle |-> !any_disp);

  a_disp_order :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort) disp |-> disp_order_ok);

  a_idle_clean :
  assert property (@(posedge clk) disable iff (!rst_n) or_idle |-> all_free);

  // ---------------------------------------------------------------------------
  // Slot wait
  // ---------------------------------------------------------------------------
  // A returned quad waits while no earlier quad of its chain is pending. The
  // ready bits of the retire block trail the shadow by one cycle. Its
  // context must have no slot in that cycle, and the flag follows two cycles
  // later, one cycle behind the unsplit unit. Checks start six cycles after
  // reset or an abort.
  localparam integer SLOT_CALM = 6;

  logic [CTXS-1:0] slot_head_sh;
  logic [CTXS-1:0] slot_wait_p1;
  logic [CTXS-1:0] slot_wait_p2;
  logic [CTXS-1:0] slot_wait_p3;
  logic [2:0] slot_calm;
  logic slot_head;

  always_comb begin
    slot_head_sh = '0;
    slot_head = 1'b0;
    for (int j = 0; j < TAGS; j++) begin
      if (st[j] == S_RET) begin
        slot_head = 1'b1;
        for (int k = 0; k < TAGS; k++) begin
          if (st[k] != S_FREE && ch[k] == ch[j] && older[k][j]) slot_head = 1'b0;
        end
        if (slot_head) slot_head_sh[ch[j][CHAIN_BITS-1:POS_BITS]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wait_p1 <= '0;
      slot_wait_p2 <= '0;
      slot_wait_p3 <= '0;
      slot_calm    <= '0;
    end else begin
      slot_wait_p1 <= slot_head_sh;
      slot_wait_p2 <= slot_wait_p1 & ~bound;
      slot_wait_p3 <= slot_wait_p2;
      if (ax_abort) slot_calm <= '0;
      else if (slot_calm != 3'(SLOT_CALM)) slot_calm <= slot_calm + 3'd1;
    end
  end

  a_slot_wait :
  assert property (@(posedge clk) disable iff (!rst_n || ax_abort || slot_calm != 3'(SLOT_CALM))
      or_ax_slot_wait == |slot_wait_p3);
`endif

endmodule
