// =============================================================================
// qm_order.v : dispatch scoreboard and ordered retire
// =============================================================================

module qm_order #(
    parameter integer TAG_BITS  = 8,
    parameter integer POS_BITS  = 8,
    parameter integer CTX_BITS  = 2,
    parameter integer OUT_DEPTH = 4
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         zs_or_valid,
    output wire         zs_or_ready,
    input  wire [ 94:0] zs_or_data,
    output wire [  7:0] or_zs_tag,
    output wire         m_quad_tvalid,
    input  wire         m_quad_tready,
    output wire [ 95:0] m_quad_tdata,
    input  wire         s_ret_tvalid,
    output wire         s_ret_tready,
    input  wire [383:0] s_ret_tdata,
    output wire         or_rt_valid,
    input  wire         zs_rt_ready,
    input  wire         bl_rt_ready,
    output wire [411:0] or_rt_data,
    input  wire         rs_or_bind_valid,
    input  wire [  1:0] rs_or_bind_ctx,
    input  wire [  0:0] rs_or_bind_cslot,
    input  wire         ax_abort,
    output wire         or_idle,
    output wire         or_ax_stray,
    output wire         or_ax_slot_wait,
    output wire         or_ax_tag_wait
);

  // The shared definitions hold constants of every unit
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CTXS = 1 << CTX_BITS;
  localparam integer CHAIN_BITS = CTX_BITS + POS_BITS;
  localparam integer CHAINS = 1 << CHAIN_BITS;
  localparam integer CNT_W = TAG_BITS + 1;
  localparam integer OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer FREE_DELAY = QM_LATE_LAT + 1;
  localparam integer TAG_PAD = QM_TAG_W - TAG_BITS;

  // Fresh returns passed over queued work before new quads are held back
  localparam integer WAIT_BITS = 4;
  localparam integer WAIT_MAX = (1 << WAIT_BITS) - 1;

  // Retire stage advances a promoted quad sits out, so qm_blend never parks it
  localparam integer COOL_DEPTH = 9;

  // Per-tag attributes kept for the retire beat
  localparam integer META_STATE_LSB = 0;
  localparam integer META_FRONT = 8;
  localparam integer META_LATE = 9;
  localparam integer META_MASK_LSB = 10;
  localparam integer META_W = 26;

  // Return payload: color, depth and discard bits of the return beat
  localparam integer PAY_W = QM_QR_TAG_LSB;

  // Dispatch queue entry: beat and the hold-tile marker
  localparam integer DQ_HOLD = QM_QD_W;
  localparam integer DQ_W = QM_QD_W + 1;

  integer i;
  integer c;

  // ---------------------------------------------------------------------------
  // Reset release and abort flush
  // ---------------------------------------------------------------------------
  // The abort is registered before it reaches any state, so the clear runs
  // one cycle behind ax_abort. The handshakes are closed from ax_abort itself.
  reg ready_q;
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      abort_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      abort_q <= ax_abort;
    end
  end

  wire flush = abort_q;
  wire abort_any = ax_abort || abort_q;
  wire rt_ready = zs_rt_ready && bl_rt_ready;

  // ---------------------------------------------------------------------------
  // Per-tag state
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] inflight_q;
  reg [TAGS-1:0] returned_q;
  reg [TAGS-1:0] head_q;
  reg [TAGS-1:0] succ_valid_q;
  reg [TAG_BITS-1:0] succ_q[0:TAGS-1];
  reg [CTX_BITS-1:0] tag_ctx_q[0:TAGS-1];
  reg [POS_BITS-1:0] tag_pos_q[0:TAGS-1];
  reg [TAGS-1:0] cool_q;
  reg [CNT_W-1:0] inflight_cnt_q;
  reg [CNT_W-1:0] alloc_cnt_q;

  // ---------------------------------------------------------------------------
  // Per-context state
  // ---------------------------------------------------------------------------
  reg [CTXS-1:0] bound_q;
  reg [CTXS-1:0] cslot_q;
  reg [CTXS-1:0] end_pend_q;
  reg [CNT_W-1:0] ctx_cnt_q[0:CTXS-1];
  reg [QM_PR_FLAGS_W-1:0] tflags_q[0:CTXS-1];
  reg last_active_q;
  reg [CTX_BITS-1:0] last_ctx_q;

  // ---------------------------------------------------------------------------
  // Tag allocator
  // ---------------------------------------------------------------------------
  // Tags come from a counter until every tag has been handed out once, then
  // from the ring of retired tags.
  reg [TAG_BITS-1:0] fresh_q;
  reg fresh_done_q;
  reg [TAG_BITS-1:0] ring_q[0:TAGS-1];
  reg [TAG_BITS-1:0] ring_wr_q;
  reg [TAG_BITS-1:0] ring_rd_q;
  reg [CNT_W-1:0] ring_cnt_q;

  reg [FREE_DELAY-1:0] fdel_valid_q;
  reg [TAG_BITS-1:0] fdel_tag_q[0:FREE_DELAY-1];

  wire ring_nonempty = (ring_cnt_q != {CNT_W{1'b0}});
  wire tag_avail = !fresh_done_q || ring_nonempty;
  wire [TAG_BITS-1:0] new_tag = fresh_done_q ? ring_q[ring_rd_q] : fresh_q;
  wire ring_push = fdel_valid_q[FREE_DELAY-1];
  wire [TAG_BITS-1:0] ring_push_tag = fdel_tag_q[FREE_DELAY-1];

  // ---------------------------------------------------------------------------
  // Input decode
  // ---------------------------------------------------------------------------
  wire [QM_KIND_W-1:0] in_kind = zs_or_data[QM_ZQ_KIND_LSB+:QM_KIND_W];
  wire in_quad = (in_kind == QM_KIND_TRI);
  wire in_start = (in_kind == QM_KIND_TILE_START);
  wire in_end = (in_kind == QM_KIND_TILE_END);
  wire [CTX_BITS-1:0] in_ctx = zs_or_data[QM_ZQ_CTX_LSB+:CTX_BITS];
  wire [POS_BITS-1:0] in_pos = zs_or_data[QM_ZQ_QPOS_LSB+:POS_BITS];
  wire [CHAIN_BITS-1:0] in_chain = {in_ctx, in_pos};
  wire [QM_PR_FLAGS_W-1:0] in_flags = zs_or_data[QM_ZQ_FLAGS_LSB+:QM_PR_FLAGS_W];

  reg link_valid_s1;
  reg [OUT_CNT_W-1:0] out_cnt_q;

  wire [OUT_CNT_W:0] out_used = {1'b0, out_cnt_q} + {{OUT_CNT_W{1'b0}}, link_valid_s1};
  wire out_room = (out_used < OUT_DEPTH[OUT_CNT_W:0]);

  // Input is taken and dropped while ax_abort is high, and held in the
  // cycle after it falls, while the registered clear is still running
  reg input_hold_q;

  assign zs_or_ready = ready_q &&
      (ax_abort || (!abort_q && (!in_quad || (tag_avail && out_room && !input_hold_q))));

  wire accept = zs_or_valid && zs_or_ready && !abort_any;
  wire accept_quad = accept && in_quad;
  wire accept_start = accept && in_start;
  wire accept_end = accept && in_end;

  assign or_zs_tag = {{TAG_PAD{1'b0}}, new_tag};

  // Dispatch beat
  wire [QM_QD_W-1:0] in_beat;
  assign in_beat[QM_QD_TAG_LSB+:QM_TAG_W]        = {{TAG_PAD{1'b0}}, new_tag};
  assign in_beat[QM_QD_SEQ_LSB+:QM_SEQ_W]        = zs_or_data[QM_ZQ_SEQ_LSB+:QM_SEQ_W];
  assign in_beat[QM_QD_STATE_LSB+:QM_STATE_W]    = zs_or_data[QM_ZQ_STATE_LSB+:QM_STATE_W];
  assign in_beat[QM_QD_TX_LSB+:QM_TCOORD_W]      = zs_or_data[QM_ZQ_TX_LSB+:QM_TCOORD_W];
  assign in_beat[QM_QD_TY_LSB+:QM_TCOORD_W]      = zs_or_data[QM_ZQ_TY_LSB+:QM_TCOORD_W];
  assign in_beat[QM_QD_QPOS_LSB+:QM_QPOS_W]      = zs_or_data[QM_ZQ_QPOS_LSB+:QM_QPOS_W];
  assign in_beat[QM_QD_MASK_LSB+:QM_QUAD_MASK_W] = zs_or_data[QM_ZQ_MASK_LSB+:QM_QUAD_MASK_W];
  assign in_beat[QM_QD_FRONT_LSB]                = zs_or_data[QM_ZQ_FRONT_LSB];
  assign in_beat[QM_QD_W-1:QM_QD_FRONT_LSB+1]    = {(QM_QD_W - QM_QD_FRONT_LSB - 1) {1'b0}};

  wire [META_W-1:0] in_meta;
  assign in_meta[META_STATE_LSB+:QM_STATE_W]    = zs_or_data[QM_ZQ_STATE_LSB+:QM_STATE_W];
  assign in_meta[META_FRONT]                    = zs_or_data[QM_ZQ_FRONT_LSB];
  assign in_meta[META_LATE]                     = zs_or_data[QM_ZQ_LATE_LSB];
  assign in_meta[META_MASK_LSB+:QM_QUAD_MASK_W] = zs_or_data[QM_ZQ_MASK_LSB+:QM_QUAD_MASK_W];

  wire                  in_hold = last_active_q && (in_ctx == last_ctx_q);

  // ---------------------------------------------------------------------------
  // Chain tails
  // ---------------------------------------------------------------------------
  reg  [    CHAINS-1:0] tail_valid_q;
  wire [  TAG_BITS-1:0] tail_rd_data;
  reg  [  TAG_BITS-1:0] link_tag_s1;
  reg  [CHAIN_BITS-1:0] link_chain_s1;
  reg  [   QM_QD_W-1:0] link_beat_s1;
  reg                   link_hold_s1;
  reg                   twr_valid_q;
  reg  [CHAIN_BITS-1:0] twr_chain_q;
  reg  [  TAG_BITS-1:0] twr_tag_q;

  wire                  link = link_valid_s1 && !flush;

  qm_ram_1r1w #(
      .DEPTH (CHAINS),
      .WIDTH (TAG_BITS),
      .MASK_W(1)
  ) u_tail_ram (
      .clk    (clk),
      .wr_en  (link),
      .wr_addr(link_chain_s1),
      .wr_data(link_tag_s1),
      .wr_mask(1'b1),
      .rd_en  (accept_quad),
      .rd_addr(in_chain),
      .rd_data(tail_rd_data)
  );

  // The RAM returns old data for a chain written in the read cycle
  wire [TAG_BITS-1:0] link_tail = (twr_valid_q && (twr_chain_q == link_chain_s1)) ?
      twr_tag_q : tail_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      twr_valid_q <= 1'b0;
    end else begin
      twr_valid_q <= link;
    end
  end

  always @(posedge clk) begin
    twr_chain_q <= link_chain_s1;
    twr_tag_q   <= link_tag_s1;
  end

  // ---------------------------------------------------------------------------
  // Tag metadata RAM
  // ---------------------------------------------------------------------------
  wire                sel_quad;
  wire [TAG_BITS-1:0] sel_tag;
  wire [  META_W-1:0] meta_rd_data;

  qm_ram_1r1w #(
      .DEPTH (TAGS),
      .WIDTH (META_W),
      .MASK_W(1)
  ) u_meta_ram (
      .clk    (clk),
      .wr_en  (accept_quad),
      .wr_addr(new_tag),
      .wr_data(in_meta),
      .wr_mask(1'b1),
      .rd_en  (sel_quad),
      .rd_addr(sel_tag),
      .rd_data(meta_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Return capture
  // ---------------------------------------------------------------------------
  reg                ret_valid_s1;
  reg                ret_tag_ok_s1;
  reg [TAG_BITS-1:0] ret_tag_s1;
  reg [   PAY_W-1:0] ret_pay_s1;
  reg                stray_q;

  assign s_ret_tready = ready_q;

  wire [QM_TAG_W-1:0] ret_tag_full = s_ret_tdata[QM_QR_TAG_LSB+:QM_TAG_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_valid_s1 <= 1'b0;
    end else begin
      ret_valid_s1 <= s_ret_tvalid && ready_q;
    end
  end

  generate
    if (TAG_PAD > 0) begin : gen_tag_hi
      always @(posedge clk) begin
        ret_tag_ok_s1 <= (ret_tag_full[QM_TAG_W-1:TAG_BITS] == {TAG_PAD{1'b0}});
      end
    end else begin : gen_tag_full
      always @(posedge clk) begin
        ret_tag_ok_s1 <= 1'b1;
      end
    end
  endgenerate

  always @(posedge clk) begin
    ret_tag_s1 <= ret_tag_full[TAG_BITS-1:0];
    ret_pay_s1 <= s_ret_tdata[PAY_W-1:0];
  end

  // Bits above the tag are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire ret_spare = |s_ret_tdata[QM_QR_W-1:QM_QR_TAG_LSB+QM_TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire ret_known = ret_valid_s1 && ret_tag_ok_s1 && inflight_q[ret_tag_s1];
  wire ret_live = ret_known && !flush;
  wire ret_stray = ret_valid_s1 && !ret_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stray_q <= 1'b0;
    else stray_q <= ret_stray;
  end

  assign or_ax_stray = stray_q;

  // ---------------------------------------------------------------------------
  // Ready tags and round-robin pick
  // ---------------------------------------------------------------------------
  // A tag is ready when it has returned at the head of its chain. The pick
  // for the next cycle is registered, and the pick of this cycle is masked
  // out, so a tag taken now is never offered twice.
  reg                      pick_valid_q;
  reg  [     TAG_BITS-1:0] pick_tag_q;
  reg  [         TAGS-1:0] ready_vec;
  reg  [         TAGS-1:0] pick_vec;
  reg  [         CTXS-1:0] ctx_ready;
  wire                     pick_any;
  wire [     TAG_BITS-1:0] pick_next;

  always @* begin
    for (i = 0; i < TAGS; i = i + 1) begin
      ready_vec[i] = returned_q[i] && head_q[i] && !cool_q[i];
      pick_vec[i]  = ready_vec[i] && bound_q[tag_ctx_q[i]] &&
          !(pick_valid_q && (pick_tag_q == i[TAG_BITS-1:0]));
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      ctx_ready[c] = 1'b0;
      for (i = 0; i < TAGS; i = i + 1) begin
        if (ready_vec[i] && (tag_ctx_q[i] == c[CTX_BITS-1:0])) ctx_ready[c] = 1'b1;
      end
    end
  end

  qm_order_pick #(
      .TAG_BITS(TAG_BITS)
  ) u_pick (
      .ready_vec(pick_vec),
      .last_tag (pick_tag_q),
      .pick_any (pick_any),
      .pick_tag (pick_next)
  );

  // ---------------------------------------------------------------------------
  // Retire select
  // ---------------------------------------------------------------------------
  reg                      rt_valid_s2;
  reg                      rt_quad_s2;
  reg                      rt_byp_s2;
  reg  [     TAG_BITS-1:0] rt_tag_s2;
  reg  [     CTX_BITS-1:0] rt_ctx_s2;
  reg  [     POS_BITS-1:0] rt_pos_s2;
  reg                      rt_cslot_s2;
  reg  [QM_PR_FLAGS_W-1:0] rt_flags_s2;
  reg  [        PAY_W-1:0] rt_pay_s2;
  reg  [    WAIT_BITS-1:0] queued_wait_q;
  reg                      end_turn_q;

  wire                     rt_fire = rt_valid_s2 && rt_ready && !abort_any;
  wire                     rt_adv = (!rt_valid_s2 || rt_ready) && !abort_any;

  reg  [         CTXS-1:0] end_req;
  reg                      end_any;
  reg  [     CTX_BITS-1:0] end_ctx;

  always @* begin
    for (i = 0; i < CTXS; i = i + 1) begin
      end_req[i] = end_pend_q[i] && bound_q[i] && (ctx_cnt_q[i] == {CNT_W{1'b0}});
    end

    end_any = |end_req;
    end_ctx = {CTX_BITS{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (end_req[i]) end_ctx = i[CTX_BITS-1:0];
    end
  end

  // A return at the head of its chain with a slot goes straight to retire,
  // ahead of queued work (the pick and tile ends), and never loses the port to
  // it. Once queued work has been passed over WAIT_MAX times, new quads are
  // held at the input until no queued work is left, so the returns run out
  // and the queued work drains in the free cycles.
  wire [CTX_BITS-1:0] ret_ctx = tag_ctx_q[ret_tag_s1];
  wire fresh_req = ret_live && head_q[ret_tag_s1] && !cool_q[ret_tag_s1] && bound_q[ret_ctx];
  wire queued_req = end_any || pick_valid_q;
  wire queued_due = (queued_wait_q == WAIT_MAX[WAIT_BITS-1:0]);

  wire take_fresh = fresh_req;
  wire take_end = !take_fresh && end_any && (!pick_valid_q || end_turn_q);
  wire take_pick = !take_fresh && !take_end && pick_valid_q;

  wire sel_fresh = rt_adv && take_fresh;
  wire sel_end = rt_adv && take_end;
  wire sel_pick = rt_adv && take_pick;

  assign sel_quad = sel_fresh || sel_pick;
  assign sel_tag  = take_fresh ? ret_tag_s1 : pick_tag_q;

  // Both candidates are read, the choice comes after
  wire [CTX_BITS-1:0] pick_ctx = tag_ctx_q[pick_tag_q];
  wire [CTX_BITS-1:0] sel_ctx = take_fresh ? ret_ctx : pick_ctx;
  wire [POS_BITS-1:0] sel_pos = take_fresh ? tag_pos_q[ret_tag_s1] : tag_pos_q[pick_tag_q];
  wire sel_succ_valid = take_fresh ? succ_valid_q[ret_tag_s1] : succ_valid_q[pick_tag_q];
  wire [TAG_BITS-1:0] sel_succ = take_fresh ? succ_q[ret_tag_s1] : succ_q[pick_tag_q];
  wire [CHAIN_BITS-1:0] sel_chain = {sel_ctx, sel_pos};

  // Successor promotion
  wire promo = sel_quad && sel_succ_valid;
  wire tail_clear = sel_quad && !sel_succ_valid;

  // Link against the tail, seeing a tail retired in this cycle as gone
  wire link_tail_valid = tail_valid_q[link_chain_s1] &&
      !(tail_clear && (sel_chain == link_chain_s1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_tag_q    <= {TAG_BITS{1'b0}};
      queued_wait_q <= {WAIT_BITS{1'b0}};
      input_hold_q  <= 1'b0;
      end_turn_q    <= 1'b0;
    end else if (flush) begin
      pick_valid_q  <= 1'b0;
      queued_wait_q <= {WAIT_BITS{1'b0}};
      input_hold_q  <= 1'b0;
      end_turn_q    <= 1'b0;
    end else begin
      if (!pick_valid_q || sel_pick) begin
        pick_valid_q <= pick_any;
        if (pick_any) pick_tag_q <= pick_next;
      end

      if (sel_end || sel_pick) queued_wait_q <= {WAIT_BITS{1'b0}};
      else if (sel_fresh && queued_req && !queued_due) queued_wait_q <= queued_wait_q + 1'b1;

      if (queued_due) input_hold_q <= 1'b1;
      else if (!queued_req) input_hold_q <= 1'b0;

      if (sel_end && pick_valid_q) end_turn_q <= 1'b0;
      else if (sel_pick && end_any) end_turn_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Promotion cool-down
  // ---------------------------------------------------------------------------
  // qm_blend reads a quad's destination in s1 and writes it in s10, and parks
  // a quad that meets an older one at its position in s1 to s9. A promoted
  // quad is therefore kept from retire until the stage has advanced
  // COOL_DEPTH + 1 times after its predecessor was selected. The line moves
  // with the stage, so backpressure cannot close the gap.
  reg [COOL_DEPTH-1:0] cool_valid_q;
  reg [  TAG_BITS-1:0] cool_tag_q   [0:COOL_DEPTH-1];

  wire                 cool_done = rt_adv && cool_valid_q[COOL_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cool_valid_q <= {COOL_DEPTH{1'b0}};
      cool_q       <= {TAGS{1'b0}};
    end else if (flush) begin
      cool_valid_q <= {COOL_DEPTH{1'b0}};
      cool_q       <= {TAGS{1'b0}};
    end else if (rt_adv) begin
      cool_valid_q <= {cool_valid_q[COOL_DEPTH-2:0], promo};
      if (cool_done) cool_q[cool_tag_q[COOL_DEPTH-1]] <= 1'b0;
      if (promo) cool_q[sel_succ] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rt_adv) begin
      cool_tag_q[0] <= sel_succ;
      for (i = 1; i < COOL_DEPTH; i = i + 1) cool_tag_q[i] <= cool_tag_q[i-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Chain and tag state update
  // ---------------------------------------------------------------------------
  wire disp_fire;
  wire [TAG_BITS-1:0] disp_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q     <= {TAGS{1'b0}};
      returned_q     <= {TAGS{1'b0}};
      head_q         <= {TAGS{1'b0}};
      succ_valid_q   <= {TAGS{1'b0}};
      tail_valid_q   <= {CHAINS{1'b0}};
      inflight_cnt_q <= {CNT_W{1'b0}};
    end else begin
      // In flight from dispatch to return, kept through an abort
      if (disp_fire) inflight_q[disp_tag] <= 1'b1;
      if (ret_known) inflight_q[ret_tag_s1] <= 1'b0;
      if (disp_fire && !ret_known) inflight_cnt_q <= inflight_cnt_q + 1'b1;
      else if (!disp_fire && ret_known) inflight_cnt_q <= inflight_cnt_q - 1'b1;

      if (flush) begin
        returned_q   <= {TAGS{1'b0}};
        tail_valid_q <= {CHAINS{1'b0}};
      end else begin
        if (ret_live) returned_q[ret_tag_s1] <= !sel_fresh;
        if (sel_pick) returned_q[pick_tag_q] <= 1'b0;
        if (promo) head_q[sel_succ] <= 1'b1;
        if (tail_clear) tail_valid_q[sel_chain] <= 1'b0;
        if (link) begin
          head_q[link_tag_s1]         <= !link_tail_valid;
          succ_valid_q[link_tag_s1]   <= 1'b0;
          tail_valid_q[link_chain_s1] <= 1'b1;
          if (link_tail_valid) succ_valid_q[link_tail] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (link && link_tail_valid) succ_q[link_tail] <= link_tag_s1;
    if (accept_quad) begin
      tag_ctx_q[new_tag] <= in_ctx;
      tag_pos_q[new_tag] <= in_pos;
    end
  end

  // ---------------------------------------------------------------------------
  // Link stage
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_s1 <= 1'b0;
    end else begin
      link_valid_s1 <= accept_quad;
    end
  end

  always @(posedge clk) begin
    if (accept_quad) begin
      link_tag_s1   <= new_tag;
      link_chain_s1 <= in_chain;
      link_beat_s1  <= in_beat;
      link_hold_s1  <= in_hold;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag allocator update
  // ---------------------------------------------------------------------------
  wire alloc_fresh = accept_quad && !fresh_done_q;
  wire alloc_ring = accept_quad && fresh_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= {TAG_BITS{1'b0}};
      fresh_done_q <= 1'b0;
      ring_wr_q    <= {TAG_BITS{1'b0}};
      ring_rd_q    <= {TAG_BITS{1'b0}};
      ring_cnt_q   <= {CNT_W{1'b0}};
      fdel_valid_q <= {FREE_DELAY{1'b0}};
      alloc_cnt_q  <= {CNT_W{1'b0}};
    end else if (flush) begin
      fresh_q      <= {TAG_BITS{1'b0}};
      fresh_done_q <= 1'b0;
      ring_wr_q    <= {TAG_BITS{1'b0}};
      ring_rd_q    <= {TAG_BITS{1'b0}};
      ring_cnt_q   <= {CNT_W{1'b0}};
      fdel_valid_q <= {FREE_DELAY{1'b0}};
      alloc_cnt_q  <= {CNT_W{1'b0}};
    end else begin
      if (alloc_fresh) begin
        fresh_q <= fresh_q + 1'b1;
        if (fresh_q == {TAG_BITS{1'b1}}) fresh_done_q <= 1'b1;
      end
      if (alloc_ring) ring_rd_q <= ring_rd_q + 1'b1;
      if (ring_push) ring_wr_q <= ring_wr_q + 1'b1;
      if (ring_push && !alloc_ring) ring_cnt_q <= ring_cnt_q + 1'b1;
      else if (!ring_push && alloc_ring) ring_cnt_q <= ring_cnt_q - 1'b1;
      if (accept_quad && !ring_push) alloc_cnt_q <= alloc_cnt_q + 1'b1;
      else if (!accept_quad && ring_push) alloc_cnt_q <= alloc_cnt_q - 1'b1;
      fdel_valid_q <= {fdel_valid_q[FREE_DELAY-2:0], rt_fire && rt_quad_s2};
    end
  end

  // A retired tag is reused only after qm_zs has read its late depths
  always @(posedge clk) begin
    if (ring_push) ring_q[ring_wr_q] <= ring_push_tag;
    fdel_tag_q[0] <= rt_tag_s2;
    for (i = 1; i < FREE_DELAY; i = i + 1) fdel_tag_q[i] <= fdel_tag_q[i-1];
  end

  // ---------------------------------------------------------------------------
  // Context bookkeeping
  // ---------------------------------------------------------------------------
  wire rt_end_fire = rt_fire && !rt_quad_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q       <= {CTXS{1'b0}};
      cslot_q       <= {CTXS{1'b0}};
      end_pend_q    <= {CTXS{1'b0}};
      last_active_q <= 1'b0;
      last_ctx_q    <= {CTX_BITS{1'b0}};
      for (i = 0; i < CTXS; i = i + 1) begin
        ctx_cnt_q[i] <= {CNT_W{1'b0}};
        tflags_q[i]  <= {QM_PR_FLAGS_W{1'b0}};
      end
    end else if (flush) begin
      bound_q       <= {CTXS{1'b0}};
      end_pend_q    <= {CTXS{1'b0}};
      last_active_q <= 1'b0;
      for (i = 0; i < CTXS; i = i + 1) ctx_cnt_q[i] <= {CNT_W{1'b0}};

      // A binding may arrive once ax_abort has fallen, in the last clear cycle
      if (rs_or_bind_valid && !ax_abort) begin
        bound_q[rs_or_bind_ctx[CTX_BITS-1:0]] <= 1'b1;
        cslot_q[rs_or_bind_ctx[CTX_BITS-1:0]] <= rs_or_bind_cslot[0];
      end
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        if (accept_quad && (in_ctx == i[CTX_BITS-1:0]) &&
            !(sel_quad && (sel_ctx == i[CTX_BITS-1:0]))) begin
          ctx_cnt_q[i] <= ctx_cnt_q[i] + 1'b1;
        end else if (!(accept_quad && (in_ctx == i[CTX_BITS-1:0])) &&
                     sel_quad && (sel_ctx == i[CTX_BITS-1:0])) begin
          ctx_cnt_q[i] <= ctx_cnt_q[i] - 1'b1;
        end
      end

      if (sel_end) end_pend_q[end_ctx] <= 1'b0;
      if (accept_end) end_pend_q[in_ctx] <= 1'b1;

      if (rt_end_fire) begin
        bound_q[rt_ctx_s2] <= 1'b0;
        if (last_active_q && (last_ctx_q == rt_ctx_s2)) last_active_q <= 1'b0;
      end
      if (rs_or_bind_valid) begin
        bound_q[rs_or_bind_ctx[CTX_BITS-1:0]] <= 1'b1;
        cslot_q[rs_or_bind_ctx[CTX_BITS-1:0]] <= rs_or_bind_cslot[0];
      end

      if (accept_start) begin
        tflags_q[in_ctx] <= in_flags;
        if (in_flags[QM_TF_LAST]) begin
          last_active_q <= 1'b1;
          last_ctx_q    <= in_ctx;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch queue
  // ---------------------------------------------------------------------------
  reg [DQ_W-1:0] out_q[0:OUT_DEPTH-1];
  reg [OUT_PTR_W-1:0] out_wr_q;
  reg [OUT_PTR_W-1:0] out_rd_q;
  reg out_shown_q;

  wire [DQ_W-1:0] out_head = out_q[out_rd_q];
  wire out_nonempty = (out_cnt_q != {OUT_CNT_W{1'b0}});
  wire hold_en = last_active_q && !bound_q[last_ctx_q];

  // Hold back the newest quad of the last tile until that tile has a slot
  wire hold_block = hold_en && out_head[DQ_HOLD] && !link_valid_s1 &&
      (out_cnt_q == {{(OUT_CNT_W - 1) {1'b0}}, 1'b1});

  assign m_quad_tvalid = abort_any ? out_shown_q : (out_nonempty && !hold_block);
  assign m_quad_tdata  = out_head[QM_QD_W-1:0];
  assign disp_fire     = m_quad_tvalid && m_quad_tready;
  assign disp_tag      = out_head[QM_QD_TAG_LSB+:TAG_BITS];

  wire out_push = link;
  wire out_pop = disp_fire;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_q    <= {OUT_PTR_W{1'b0}};
      out_rd_q    <= {OUT_PTR_W{1'b0}};
      out_cnt_q   <= {OUT_CNT_W{1'b0}};
      out_shown_q <= 1'b0;
    end else begin
      out_shown_q <= m_quad_tvalid && !m_quad_tready;
      if (flush) begin
        // A beat already offered to the shader stays until it is taken
        out_wr_q <= out_rd_q + 1'b1;
        if (out_pop || !out_shown_q) begin
          out_cnt_q <= {OUT_CNT_W{1'b0}};
          out_rd_q  <= out_rd_q + 1'b1;
        end else begin
          out_cnt_q <= {{(OUT_CNT_W - 1) {1'b0}}, 1'b1};
        end
      end else begin
        if (out_push) out_wr_q <= out_wr_q + 1'b1;
        if (out_pop) out_rd_q <= out_rd_q + 1'b1;
        if (out_push && !out_pop) out_cnt_q <= out_cnt_q + 1'b1;
        else if (!out_push && out_pop) out_cnt_q <= out_cnt_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_push) out_q[out_wr_q] <= {link_hold_s1, link_beat_s1};
  end

  // ---------------------------------------------------------------------------
  // Payload RAM
  // ---------------------------------------------------------------------------
  wire [PAY_W-1:0] pay_rd_data;

  qm_ram_1r1w #(
      .DEPTH (TAGS),
      .WIDTH (PAY_W),
      .MASK_W(1)
  ) u_pay_ram (
      .clk    (clk),
      .wr_en  (ret_live),
      .wr_addr(ret_tag_s1),
      .wr_data(ret_pay_s1),
      .wr_mask(1'b1),
      .rd_en  (sel_pick),
      .rd_addr(pick_tag_q),
      .rd_data(pay_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Retire stage
  // ---------------------------------------------------------------------------
  wire [CTX_BITS-1:0] rt_sel_ctx = take_end ? end_ctx : sel_ctx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_valid_s2 <= 1'b0;
      rt_quad_s2  <= 1'b0;
    end else if (flush) begin
      rt_valid_s2 <= 1'b0;
      rt_quad_s2  <= 1'b0;
    end else if (rt_adv) begin
      rt_valid_s2 <= fresh_req || queued_req;
      rt_quad_s2  <= take_fresh || take_pick;
    end
  end

  always @(posedge clk) begin
    if (rt_adv) begin
      rt_byp_s2   <= take_fresh;
      rt_tag_s2   <= sel_tag;
      rt_ctx_s2   <= rt_sel_ctx;
      rt_pos_s2   <= sel_pos;
      rt_cslot_s2 <= cslot_q[rt_sel_ctx];
      rt_flags_s2 <= tflags_q[rt_sel_ctx];
    end
    if (sel_fresh) rt_pay_s2 <= ret_pay_s1;
  end

  wire [PAY_W-1:0] rt_pay = rt_byp_s2 ? rt_pay_s2 : pay_rd_data;
  wire [META_W-1:0] rt_meta = rt_quad_s2 ? meta_rd_data : {META_W{1'b0}};
  wire [PAY_W-1:0] rt_pay_q = rt_quad_s2 ? rt_pay : {PAY_W{1'b0}};

  wire [QM_QPOS_W-1:0] rt_qpos = {{(QM_QPOS_W - POS_BITS) {1'b0}}, rt_pos_s2};
  wire [QM_CTX_W-1:0] rt_ctx = {{(QM_CTX_W - CTX_BITS) {1'b0}}, rt_ctx_s2};

  assign or_rt_valid = rt_valid_s2 && !abort_any;
  assign or_rt_data[QM_RT_KIND_LSB+:QM_KIND_W] = rt_quad_s2 ? QM_KIND_TRI : QM_KIND_TILE_END;
  assign or_rt_data[QM_RT_TAG_LSB+:QM_TAG_W] = rt_quad_s2 ? {{TAG_PAD{1'b0}}, rt_tag_s2} :
      {QM_TAG_W{1'b0}};
  assign or_rt_data[QM_RT_CTX_LSB+:QM_CTX_W] = rt_ctx;
  assign or_rt_data[QM_RT_CSLOT_LSB] = rt_cslot_s2;
  assign or_rt_data[QM_RT_QPOS_LSB+:QM_QPOS_W] = rt_quad_s2 ? rt_qpos : {QM_QPOS_W{1'b0}};
  assign or_rt_data[QM_RT_STATE_LSB+:QM_STATE_W] = rt_meta[META_STATE_LSB+:QM_STATE_W];
  assign or_rt_data[QM_RT_FRONT_LSB] = rt_meta[META_FRONT];
  assign or_rt_data[QM_RT_LATE_LSB] = rt_meta[META_LATE];
  assign or_rt_data[QM_RT_MASK_LSB+:QM_QUAD_MASK_W] = rt_meta[META_MASK_LSB+:QM_QUAD_MASK_W];
  assign or_rt_data[QM_RT_DISCARD_LSB+:4] = rt_pay_q[QM_QR_DISCARD_LSB+:4];
  assign or_rt_data[QM_RT_COLOR_LSB+:256] = rt_pay_q[QM_QR_COLOR_LSB+:256];
  assign or_rt_data[QM_RT_DEPTH_LSB+:96] = rt_pay_q[QM_QR_DEPTH_LSB+:96];
  assign or_rt_data[QM_RT_FLAGS_LSB+:QM_PR_FLAGS_W] = rt_flags_s2;

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  reg slot_wait_q;
  reg [CTXS-1:0] ctx_waiting;

  always @* begin
    for (i = 0; i < CTXS; i = i + 1) begin
      ctx_waiting[i] = !bound_q[i] && ctx_ready[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_wait_q <= 1'b0;
    else slot_wait_q <= |ctx_waiting && !flush;
  end

  assign or_ax_slot_wait = slot_wait_q;

  // A quad at the input finds no free tag
  reg tag_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_wait_q <= 1'b0;
    else tag_wait_q <= zs_or_valid && in_quad && !tag_avail && ready_q && !flush;
  end

  assign or_ax_tag_wait = tag_wait_q;

  assign or_idle = ready_q && (inflight_cnt_q == {CNT_W{1'b0}}) &&
      (alloc_cnt_q == {CNT_W{1'b0}}) && !(|end_pend_q) && !link_valid_s1 &&
      !out_nonempty && !rt_valid_s2 && !ret_valid_s1 && !(|fdel_valid_q);

endmodule
