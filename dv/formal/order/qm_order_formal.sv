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
    input logic       zs_late,
    input logic       zs_cover,
    input logic       m_quad_tready,
    input logic       s_ret_tvalid,
    input logic [7:0] s_ret_tag,
    input logic       zs_rt_ready,
    input logic       bl_rt_ready,
    input logic       zs_bl_late_valid,
    input logic       zs_bl_late_pass,
    input logic       bl_or_replay,
    input logic       rs_or_bind_valid,
    input logic [1:0] rs_or_bind_ctx,
    input logic [0:0] rs_or_bind_cslot,
    input logic       ax_abort
);

`ifdef QM_ORDER_TINY
  localparam integer TAG_BITS = 1;
`elsif QM_ORDER_SMALL
  localparam integer TAG_BITS = 2;
`else
  localparam integer TAG_BITS = 3;
`endif
  localparam integer POS_BITS = 1;
  localparam integer CTX_BITS = 1;
  localparam integer CTXS = 1 << CTX_BITS;
`ifdef QM_ORDER_SHORT_QUEUE
  localparam integer OUT_DEPTH = 2;
`else
  localparam integer OUT_DEPTH = 4;
`endif

  // Only the fields that steer ordering or cooling are free, the rest is
  // zero. One sample of the mask and the late flag reach the cooling line.
  logic [ 94:0] zs_or_data;
  logic [383:0] s_ret_tdata;

  always_comb begin
    zs_or_data           = '0;
    zs_or_data[2:0]      = zs_kind;
    zs_or_data[4:3]      = zs_ctx;
    zs_or_data[62]       = zs_last;
    zs_or_data[77:70]    = zs_qpos;
    zs_or_data[78]       = zs_cover;
    zs_or_data[94]       = zs_late;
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
      .TAG_BITS (TAG_BITS),
      .POS_BITS (POS_BITS),
      .CTX_BITS (CTX_BITS),
      .OUT_DEPTH(OUT_DEPTH)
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
      .zs_bl_late_valid(zs_bl_late_valid),
      .zs_bl_late_pass ({15'd0, zs_bl_late_pass}),
      .bl_or_replay    (bl_or_replay),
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
      .or_ax_stray     (or_ax_stray),
      .or_ax_slot_wait (or_ax_slot_wait)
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


`ifdef QM_ORDER_LEMMAS
  // ---------------------------------------------------------------------------
  // Lemmas for the induction: the shadow of the checker against the design
  // ---------------------------------------------------------------------------
  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CHAIN_BITS = CTX_BITS + POS_BITS;
  localparam integer CHAINS = 1 << CHAIN_BITS;
  localparam integer TAG_CNT_W = TAG_BITS + 2;

  localparam logic [1:0] S_FREE = 2'd0;
  localparam logic [1:0] S_ACC = 2'd1;
  localparam logic [1:0] S_DISP = 2'd2;
  localparam logic [1:0] S_RET = 2'd3;

  // Where each tag is in the design
  logic [TAGS-1:0] at_link;
  logic [TAGS-1:0] at_queue;
  logic [TAGS-1:0] at_s1;
  logic [TAGS-1:0] at_s2;
  logic [TAGS-1:0] live;
  logic [TAGS-1:0] unused;
  logic [TAG_CNT_W-1:0] places[TAGS];
  logic [CHAIN_BITS-1:0] chain[TAGS];
  logic [TAG_BITS-1:0] q_tag[OUT_DEPTH];
  logic [TAG_CNT_W-1:0] inflight_n;
  logic [TAG_CNT_W-1:0] unused_n;
  logic [TAG_CNT_W-1:0] ctx_n[CTXS];
  logic [TAG_BITS-1:0] ring_idx;
  logic [TAG_BITS-1:0] q_idx;

  // Lemma results
  logic lm_inflight_cnt;
  logic lm_disp;
  logic lm_shown;
  logic lm_queue_tags;
  logic lm_stray;
  logic lm_queue_ptr;
  logic lm_quad_valid;
  logic lm_abort_state;
  logic lm_acc;
  logic lm_ret;
  logic lm_places;
  logic lm_fresh;
  logic lm_ring_ptr;
  logic lm_alloc_cnt;
  logic lm_chain;
  logic lm_link_young;
  logic lm_older;
  logic lm_queue_order;
  logic lm_head;
  logic lm_succ;
  logic lm_tail_valid;
  logic lm_tail_ram;
  logic lm_twr;
  logic lm_link_tail;
  logic lm_ctx_cnt;
  logic lm_end;
  logic lm_end_clean;
  logic lm_bound;
  logic lm_s2;
  logic lm_pick;
  logic lm_pick_rd;
  logic lm_ret_read;

  wire normal = !u_dut.abort_q;

  // Youngest live tag of a chain: live, in the chain, older than every other
  function automatic logic youngest(input logic [TAG_BITS-1:0] t, input logic [CHAIN_BITS-1:0] c);
    youngest = live[t] && (chain[t] == c);
    for (int u = 0; u < TAGS; u++) begin
      if (live[u] && u != t && chain[u] == c && u_sva.older[t][u]) youngest = 1'b0;
    end
  endfunction

  always_comb begin
    // Design view of every tag
    for (int k = 0; k < OUT_DEPTH; k++) begin
      q_idx = u_dut.out_rd_q + k[TAG_BITS-1:0];
      q_tag[k] = u_dut.out_q[q_idx % OUT_DEPTH][TAG_BITS-1:0];
    end
    inflight_n = '0;
    unused_n = '0;
    for (int t = 0; t < TAGS; t++) begin
      at_link[t] = u_dut.link_valid_s1 && (u_dut.link_tag_s1 == t[TAG_BITS-1:0]);
      at_queue[t] = 1'b0;
      places[t] = '0;
      for (int k = 0; k < OUT_DEPTH; k++) begin
        if (k < u_dut.out_cnt_q && q_tag[k] == t[TAG_BITS-1:0]) begin
          at_queue[t] = 1'b1;
          places[t] = places[t] + 1'b1;
        end
      end
      at_s1[t] = u_dut.ret_valid_s1 && u_dut.ret_tag_ok_s1 && (u_dut.ret_tag_s1 == t[TAG_BITS-1:0]);
      at_s2[t] = u_dut.u_retire.rt_valid_s2 && u_dut.u_retire.rt_quad_s2 &&
          (u_dut.u_retire.rt_tag_s2 == t[TAG_BITS-1:0]);
      live[t] = at_queue[t] || u_dut.inflight_q[t] || u_dut.u_retire.returned_q[t];
      unused[t] = !u_dut.u_alloc.fresh_done_q && (t[TAG_BITS-1:0] >= u_dut.u_alloc.fresh_q);
      chain[t] = {u_dut.u_chain.tag_ctx_q[t], u_dut.u_chain.tag_pos_q[t]};
      places[t] = places[t] + unused[t] + at_link[t] + u_dut.inflight_q[t] +
          u_dut.u_retire.returned_q[t] + at_s2[t];
      for (int k = 0; k < TAGS; k++) begin
        ring_idx = u_dut.u_alloc.ring_rd_q + k[TAG_BITS-1:0];
        if (k < u_dut.u_alloc.ring_cnt_q && u_dut.u_alloc.ring_q[ring_idx] == t[TAG_BITS-1:0])
          places[t] = places[t] + 1'b1;
      end
      for (int k = 0; k < 4; k++) begin
        if (u_dut.u_alloc.fdel_valid_q[k] && u_dut.u_alloc.fdel_tag_q[k] == t[TAG_BITS-1:0])
          places[t] = places[t] + 1'b1;
      end
      inflight_n = inflight_n + u_dut.inflight_q[t];
      unused_n = unused_n + unused[t];
    end
    for (int c = 0; c < CTXS; c++) begin
      ctx_n[c] = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (u_dut.u_chain.tag_ctx_q[t] == c[CTX_BITS-1:0] &&
            (at_link[t] || at_queue[t] || u_dut.inflight_q[t] || u_dut.u_retire.returned_q[t]))
          ctx_n[c] = ctx_n[c] + 1'b1;
      end
    end

    // Always
    lm_inflight_cnt = (u_dut.inflight_cnt_q == inflight_n[TAG_BITS:0]);
    lm_disp = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if ((u_sva.st[t] == S_DISP) != (u_dut.inflight_q[t] && !at_s1[t])) lm_disp = 1'b0;
    end
    lm_shown = !u_dut.out_shown_q || (u_dut.out_cnt_q != '0);
    lm_queue_tags = !u_dut.link_valid_s1 || (!u_dut.inflight_q[u_dut.link_tag_s1] &&
        u_dut.link_beat_s1[TAG_BITS-1:0] == u_dut.link_tag_s1);
    for (int k = 0; k < OUT_DEPTH; k++) begin
      if (k < u_dut.out_cnt_q) begin
        if (u_dut.inflight_q[q_tag[k]]) lm_queue_tags = 1'b0;
        if (u_dut.link_valid_s1 && u_dut.link_tag_s1 == q_tag[k]) lm_queue_tags = 1'b0;
        for (int l = k + 1; l < OUT_DEPTH; l++) begin
          if (l < u_dut.out_cnt_q && q_tag[k] == q_tag[l]) lm_queue_tags = 1'b0;
        end
      end
    end
    lm_stray = (u_sva.stray_pipe[0] == (u_dut.ret_valid_s1 && !u_dut.ret_known)) &&
        (u_dut.stray_q == u_sva.stray_pipe[1]);
    lm_queue_ptr = (u_dut.out_cnt_q + u_dut.link_valid_s1 <= OUT_DEPTH) &&
        (u_dut.out_wr_q == u_dut.out_rd_q + u_dut.out_cnt_q[$clog2(OUT_DEPTH)-1:0]);
    lm_quad_valid = !u_dut.u_retire.rt_quad_s2 || u_dut.u_retire.rt_valid_s2;
    lm_abort_state = !u_dut.abort_q || ((u_sva.bound == '0) && (env_bound == '0) &&
        (env_end == '0) && (abort_q == u_dut.abort_q));
    for (int t = 0; t < TAGS; t++) begin
      if (u_dut.abort_q && (u_sva.st[t] == S_ACC || u_sva.st[t] == S_RET)) lm_abort_state = 1'b0;
    end

    // Outside an abort: tag places and states
    lm_acc = 1'b1;
    lm_ret = 1'b1;
    lm_places = 1'b1;
    lm_chain = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if ((u_sva.st[t] == S_ACC) != (at_link[t] || at_queue[t])) lm_acc = 1'b0;
      if ((u_sva.st[t] == S_RET) != ((at_s1[t] && u_dut.inflight_q[t]) ||
          u_dut.u_retire.returned_q[t] || at_s2[t])) lm_ret = 1'b0;
      if (places[t] != 1) lm_places = 1'b0;
      if (u_sva.st[t] != S_FREE && u_sva.ch[t] != chain[t]) lm_chain = 1'b0;
    end
    lm_fresh = !u_dut.u_alloc.fresh_done_q || (u_dut.u_alloc.fresh_q == '0);
    lm_ring_ptr = (u_dut.u_alloc.ring_cnt_q <= TAGS) &&
        (u_dut.u_alloc.ring_wr_q ==
         u_dut.u_alloc.ring_rd_q + u_dut.u_alloc.ring_cnt_q[TAG_BITS-1:0]);
    lm_alloc_cnt = ({1'b0, u_dut.u_alloc.alloc_cnt_q} + unused_n[TAG_BITS:0] +
        u_dut.u_alloc.ring_cnt_q == TAGS);

    // Accept order
    lm_link_young = !u_dut.link_valid_s1 || (u_dut.link_chain_s1 == chain[u_dut.link_tag_s1]);
    lm_older = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      if (u_sva.st[i] != S_FREE && u_sva.older[i][i]) lm_older = 1'b0;
      if (at_link[i]) begin
        for (int j = 0; j < TAGS; j++) begin
          if (j != i && u_sva.st[j] != S_FREE && (!u_sva.older[j][i] || u_sva.older[i][j]))
            lm_link_young = 1'b0;
        end
      end
      for (int j = 0; j < TAGS; j++) begin
        if (i != j && u_sva.st[i] != S_FREE && u_sva.st[j] != S_FREE &&
            u_sva.older[i][j] == u_sva.older[j][i]) lm_older = 1'b0;
        for (int k = 0; k < TAGS; k++) begin
          if (u_sva.st[i] != S_FREE && u_sva.st[j] != S_FREE && u_sva.st[k] != S_FREE &&
              u_sva.older[i][j] && u_sva.older[j][k] && !u_sva.older[i][k]) lm_older = 1'b0;
        end
      end
    end
    lm_queue_order = 1'b1;
    for (int k = 0; k < OUT_DEPTH; k++) begin
      for (int l = k + 1; l < OUT_DEPTH; l++) begin
        if (l < u_dut.out_cnt_q && !u_sva.older[q_tag[k]][q_tag[l]]) lm_queue_order = 1'b0;
      end
    end

    // Chains
    lm_head = 1'b1;
    lm_succ = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (live[t]) begin
        logic has_older;
        logic has_younger;
        has_older = 1'b0;
        has_younger = 1'b0;
        for (int u = 0; u < TAGS; u++) begin
          if (u != t && live[u] && chain[u] == chain[t] && u_sva.older[u][t]) has_older = 1'b1;
          if (u != t && live[u] && chain[u] == chain[t] && u_sva.older[t][u]) has_younger = 1'b1;
        end
        if (u_dut.u_chain.head_q[t] == has_older) lm_head = 1'b0;
        if (u_dut.u_chain.succ_valid_q[t] != has_younger) lm_succ = 1'b0;
        if (u_dut.u_chain.succ_valid_q[t]) begin
          if (!live[u_dut.u_chain.succ_q[t]] || chain[u_dut.u_chain.succ_q[t]] != chain[t] ||
              !u_sva.older[t][u_dut.u_chain.succ_q[t]] ||
              u_dut.u_chain.succ_q[t] == t[TAG_BITS-1:0])
            lm_succ = 1'b0;
          for (int w = 0; w < TAGS; w++) begin
            if (live[w] && chain[w] == chain[t] && u_sva.older[t][w] &&
                u_sva.older[w][u_dut.u_chain.succ_q[t]] && w != u_dut.u_chain.succ_q[t])
              lm_succ = 1'b0;
          end
        end
      end
    end

    lm_tail_valid = 1'b1;
    lm_tail_ram = 1'b1;
    for (int c = 0; c < CHAINS; c++) begin
      logic any_live;
      any_live = 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (live[t] && chain[t] == c[CHAIN_BITS-1:0]) any_live = 1'b1;
      end
      if (u_dut.u_chain.tail_valid_q[c] != any_live) lm_tail_valid = 1'b0;
      if (u_dut.u_chain.tail_valid_q[c] &&
          !youngest(u_dut.u_chain.u_tail_ram.mem[c], c[CHAIN_BITS-1:0]))
        lm_tail_ram = 1'b0;
    end
    lm_twr = !u_dut.u_chain.twr_valid_q ||
        youngest(u_dut.u_chain.twr_tag_q, u_dut.u_chain.twr_chain_q);
    lm_link_tail = !u_dut.link_valid_s1 || !u_dut.u_chain.tail_valid_q[u_dut.link_chain_s1] ||
        youngest(u_dut.u_chain.link_tail, u_dut.link_chain_s1);

    // Contexts and tile ends
    lm_ctx_cnt = 1'b1;
    lm_end = 1'b1;
    for (int c = 0; c < CTXS; c++) begin
      if (u_dut.ctx_cnt_q[c] != ctx_n[c][TAG_BITS:0]) lm_ctx_cnt = 1'b0;
      if (env_end[c] != (u_dut.end_pend_q[c] ||
          (u_dut.u_retire.rt_valid_s2 && !u_dut.u_retire.rt_quad_s2 &&
           u_dut.u_retire.rt_ctx_s2 == c[CTX_BITS-1:0]))) lm_end = 1'b0;
      if (u_dut.end_pend_q[c] && u_dut.u_retire.rt_valid_s2 && !u_dut.u_retire.rt_quad_s2 &&
          u_dut.u_retire.rt_ctx_s2 == c[CTX_BITS-1:0]) lm_end = 1'b0;
    end
    lm_end_clean = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (u_dut.u_retire.rt_valid_s2 && !u_dut.u_retire.rt_quad_s2 && u_sva.st[t] != S_FREE &&
          u_sva.ch[t][CHAIN_BITS-1:POS_BITS] == u_dut.u_retire.rt_ctx_s2) lm_end_clean = 1'b0;
    end
    lm_bound = (u_dut.bound_q == u_sva.bound) && (u_sva.bound == env_bound) &&
        (!u_dut.u_retire.rt_valid_s2 || u_dut.bound_q[u_dut.u_retire.rt_ctx_s2]);

    // Retire stage and pick
    lm_s2 = 1'b1;
    if (u_dut.u_retire.rt_valid_s2 && u_dut.u_retire.rt_quad_s2) begin
      if (u_dut.u_retire.rt_ctx_s2 != u_dut.u_chain.tag_ctx_q[u_dut.u_retire.rt_tag_s2])
        lm_s2 = 1'b0;
      for (int j = 0; j < TAGS; j++) begin
        if (j != u_dut.u_retire.rt_tag_s2 && u_sva.st[j] != S_FREE &&
            u_sva.ch[j] == chain[u_dut.u_retire.rt_tag_s2] &&
            u_sva.older[j][u_dut.u_retire.rt_tag_s2])
          lm_s2 = 1'b0;
      end
    end
    lm_pick = !u_dut.u_retire.pick_valid_q ||
        (u_dut.u_retire.returned_q[u_dut.u_retire.pick_tag_q] &&
         u_dut.u_chain.head_q[u_dut.u_retire.pick_tag_q] &&
         u_dut.bound_q[u_dut.u_chain.tag_ctx_q[u_dut.u_retire.pick_tag_q]]);
    lm_pick_rd = (u_dut.u_chain.pick_rd_q == u_dut.u_retire.pick_tag_q) &&
        (u_dut.u_chain.ret_tag_s1 == u_dut.ret_tag_s1);
    lm_ret_read = (u_dut.ret_inflight_s1 == u_dut.inflight_q[u_dut.ret_tag_s1]) &&
        (u_dut.u_chain.ret_head_s1 == u_dut.u_chain.head_q[u_dut.u_chain.ret_tag_s1]) &&
        (u_dut.u_chain.ret_ctx_s1 == u_dut.u_chain.tag_ctx_q[u_dut.u_chain.ret_tag_s1]) &&
        (u_dut.u_retire.ret_cool_s1 == u_dut.u_retire.cool_q[u_dut.ret_tag_s1]) &&
        (u_dut.u_retire.ret_line_s1 == (u_dut.u_retire.cool_valid_q[0] &&
         u_dut.u_retire.cool_tag_q[0] == u_dut.ret_tag_s1));
  end

  m_reset_quiet :
  assume property (@(posedge clk) !init || !ax_abort);

  l_inflight_cnt :
  assert property (@(posedge clk) !rst_n || lm_inflight_cnt);
  l_disp :
  assert property (@(posedge clk) !rst_n || lm_disp);
  l_shown :
  assert property (@(posedge clk) !rst_n || lm_shown);
  l_queue_tags :
  assert property (@(posedge clk) !rst_n || lm_queue_tags);
  l_stray :
  assert property (@(posedge clk) !rst_n || lm_stray);
  l_queue_ptr :
  assert property (@(posedge clk) !rst_n || lm_queue_ptr);
  l_quad_valid :
  assert property (@(posedge clk) !rst_n || lm_quad_valid);
  l_abort_state :
  assert property (@(posedge clk) !rst_n || lm_abort_state);
  l_acc :
  assert property (@(posedge clk) !rst_n || !normal || lm_acc);
  l_ret :
  assert property (@(posedge clk) !rst_n || !normal || lm_ret);
  l_places :
  assert property (@(posedge clk) !rst_n || !normal || lm_places);
  l_chain :
  assert property (@(posedge clk) !rst_n || !normal || lm_chain);
  l_fresh :
  assert property (@(posedge clk) !rst_n || !normal || lm_fresh);
  l_ring_ptr :
  assert property (@(posedge clk) !rst_n || !normal || lm_ring_ptr);
  l_alloc_cnt :
  assert property (@(posedge clk) !rst_n || !normal || lm_alloc_cnt);
  l_link_young :
  assert property (@(posedge clk) !rst_n || !normal || lm_link_young);
  l_older :
  assert property (@(posedge clk) !rst_n || !normal || lm_older);
  l_queue_order :
  assert property (@(posedge clk) !rst_n || !normal || lm_queue_order);
  l_head :
  assert property (@(posedge clk) !rst_n || !normal || lm_head);
  l_succ :
  assert property (@(posedge clk) !rst_n || !normal || lm_succ);
  l_tail_valid :
  assert property (@(posedge clk) !rst_n || !normal || lm_tail_valid);
  l_tail_ram :
  assert property (@(posedge clk) !rst_n || !normal || lm_tail_ram);
  l_twr :
  assert property (@(posedge clk) !rst_n || !normal || lm_twr);
  l_link_tail :
  assert property (@(posedge clk) !rst_n || !normal || lm_link_tail);
  l_ctx_cnt :
  assert property (@(posedge clk) !rst_n || !normal || lm_ctx_cnt);
  l_end :
  assert property (@(posedge clk) !rst_n || !normal || lm_end);
  l_end_clean :
  assert property (@(posedge clk) !rst_n || !normal || lm_end_clean);
  l_bound :
  assert property (@(posedge clk) !rst_n || !normal || lm_bound);
  l_s2 :
  assert property (@(posedge clk) !rst_n || !normal || lm_s2);
  l_pick :
  assert property (@(posedge clk) !rst_n || !normal || lm_pick);
  l_pick_rd :
  assert property (@(posedge clk) !rst_n || lm_pick_rd);
  l_ret_read :
  assert property (@(posedge clk) !rst_n || lm_ret_read);
`endif

endmodule
