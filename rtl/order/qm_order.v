// =============================================================================
// qm_order.v : dispatch scoreboard and ordered retire
// =============================================================================

module qm_order #(
    parameter integer TAG_BITS  = 8,
    parameter integer POS_BITS  = 8,
    parameter integer CTX_BITS  = 2,
    parameter integer OUT_DEPTH = 4
) (
    clk,
    rst_n,
    zs_or_valid,
    zs_or_ready,
    zs_or_data,
    or_zs_tag,
    m_quad_tvalid,
    m_quad_tready,
    m_quad_tdata,
    s_ret_tvalid,
    s_ret_tready,
    s_ret_tdata,
    or_rt_valid,
    zs_rt_ready,
    bl_rt_ready,
    or_rt_data,
    zs_bl_late_valid,
    zs_bl_late_pass,
    bl_or_replay,
    rs_or_bind_valid,
    rs_or_bind_ctx,
    rs_or_bind_cslot,
    ax_abort,
    or_idle,
    or_ax_stray,
    or_ax_slot_wait,
    or_ax_tag_wait
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire zs_or_valid;
  output wire zs_or_ready;
  input wire [QM_ZQ_W-1:0] zs_or_data;
  output wire [QM_TAG_W-1:0] or_zs_tag;
  output wire m_quad_tvalid;
  input wire m_quad_tready;
  output wire [QM_QD_W-1:0] m_quad_tdata;
  input wire s_ret_tvalid;
  output wire s_ret_tready;
  input wire [QM_QR_W-1:0] s_ret_tdata;
  output wire or_rt_valid;
  input wire zs_rt_ready;
  input wire bl_rt_ready;
  output wire [QM_RT_W-1:0] or_rt_data;
  input wire zs_bl_late_valid;
  input wire [QM_QUAD_MASK_W-1:0] zs_bl_late_pass;
  input wire bl_or_replay;
  input wire rs_or_bind_valid;
  input wire [QM_CTX_W-1:0] rs_or_bind_ctx;
  input wire [QM_CSLOT_W-1:0] rs_or_bind_cslot;
  input wire ax_abort;
  output wire or_idle;
  output wire or_ax_stray;
  output wire or_ax_slot_wait;
  output wire or_ax_tag_wait;

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CTXS = 1 << CTX_BITS;
  localparam integer CHAIN_BITS = CTX_BITS + POS_BITS;
  localparam integer CNT_W = TAG_BITS + 1;
  localparam integer OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam integer OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam integer TAG_PAD = QM_TAG_W - TAG_BITS;

  // Return beat payload
  localparam integer PAY_W = QM_QR_TAG_LSB;

  // Dispatch queue entry
  localparam integer DQ_HOLD = QM_QD_W;
  localparam integer DQ_W = QM_QD_W + 1;

  integer i;
  integer j;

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
  // Per-tag and per-context state
  // ---------------------------------------------------------------------------
  reg [TAGS-1:0] inflight_q;
  reg [CNT_W-1:0] inflight_cnt_q;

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
  wire accept_quad;
  wire rt_free;
  wire [TAG_BITS-1:0] rt_tag_s2;
  wire tag_avail;
  wire [TAG_BITS-1:0] new_tag;
  wire alloc_idle;

  // Layout block boundary
  (* keep_hierarchy *)
  qm_order_alloc #(
      .TAG_BITS(TAG_BITS)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .accept_quad(accept_quad),
      .rt_free    (rt_free),
      .rt_tag_s2  (rt_tag_s2),
      .tag_avail  (tag_avail),
      .new_tag    (new_tag),
      .alloc_idle (alloc_idle)
  );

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
  wire input_hold_q;

  assign zs_or_ready = ready_q &&
      (ax_abort || (!abort_q && (!in_quad || (tag_avail && out_room && !input_hold_q))));

  wire accept = zs_or_valid && zs_or_ready && !abort_any;
  assign accept_quad = accept && in_quad;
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

  wire in_hold = last_active_q && (in_ctx == last_ctx_q);

  // ---------------------------------------------------------------------------
  // Link stage
  // ---------------------------------------------------------------------------
  reg [TAG_BITS-1:0] link_tag_s1;
  reg [CHAIN_BITS-1:0] link_chain_s1;
  reg [QM_QD_W-1:0] link_beat_s1;
  reg link_hold_s1;

  wire link = link_valid_s1 && !flush;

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
  // Return capture
  // ---------------------------------------------------------------------------
  reg                ret_valid_s1;
  reg                ret_tag_ok_s1;
  reg [TAG_BITS-1:0] ret_tag_s1;
  reg [   PAY_W-1:0] ret_pay_s1;
  reg                ret_inflight_s1;
  reg                stray_q;

  assign s_ret_tready = ready_q;

  wire [QM_TAG_W-1:0] ret_tag_full = s_ret_tdata[QM_QR_TAG_LSB+:QM_TAG_W];
  wire [TAG_BITS-1:0] ret_tag_in = ret_tag_full[TAG_BITS-1:0];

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
    ret_tag_s1 <= ret_tag_in;
    ret_pay_s1 <= s_ret_tdata[PAY_W-1:0];
  end

  // Bits above the tag are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire ret_spare = |s_ret_tdata[QM_QR_W-1:QM_QR_TAG_LSB+QM_TAG_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire ret_known = ret_valid_s1 && ret_tag_ok_s1 && ret_inflight_s1;
  wire ret_live = ret_known && !flush;
  wire ret_stray = ret_valid_s1 && !ret_known;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stray_q <= 1'b0;
    else stray_q <= ret_stray;
  end

  assign or_ax_stray = stray_q;

  // In flight from dispatch to return, kept through an abort
  wire disp_fire;
  wire [TAG_BITS-1:0] disp_tag;

  // The in-flight bit of a return is read at the incoming tag, with the
  // dispatch and return of this cycle forwarded, so ret_live leaves a flop
  // instead of a 256-way multiplexer on the retire choice
  wire ret_clear_hit = ret_known && (ret_tag_s1 == ret_tag_in);
  wire ret_disp_hit = disp_fire && (disp_tag == ret_tag_in);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_inflight_s1 <= 1'b0;
    end else begin
      ret_inflight_s1 <= !ret_clear_hit && (ret_disp_hit || inflight_q[ret_tag_in]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q     <= {TAGS{1'b0}};
      inflight_cnt_q <= {CNT_W{1'b0}};
    end else begin
      if (disp_fire) inflight_q[disp_tag] <= 1'b1;
      if (ret_known) inflight_q[ret_tag_s1] <= 1'b0;
      if (disp_fire && !ret_known) inflight_cnt_q <= inflight_cnt_q + 1'b1;
      else if (!disp_fire && ret_known) inflight_cnt_q <= inflight_cnt_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Chain table
  // ---------------------------------------------------------------------------
  wire pick_load;
  wire [TAG_BITS-1:0] pick_next;
  wire sel_quad;
  wire take_fresh;
  wire [TAGS-1:0] head_vec;
  wire [TAGS*CTX_BITS-1:0] ctx_vec;
  wire ret_head;
  wire [CTX_BITS-1:0] ret_ctx;
  wire [POS_BITS-1:0] ret_pos;
  wire ret_succ_valid;
  wire [TAG_BITS-1:0] ret_succ;
  wire [CTX_BITS-1:0] pick_ctx;
  wire [POS_BITS-1:0] pick_pos;
  wire pick_succ_valid;
  wire [TAG_BITS-1:0] pick_succ;

  // Layout block boundary
  (* keep_hierarchy *)
  qm_order_chain #(
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS),
      .CTX_BITS(CTX_BITS)
  ) u_chain (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .accept_quad    (accept_quad),
      .new_tag        (new_tag),
      .in_ctx         (in_ctx),
      .in_pos         (in_pos),
      .link           (link),
      .link_tag_s1    (link_tag_s1),
      .link_chain_s1  (link_chain_s1),
      .ret_tag_in     (ret_tag_in),
      .pick_load      (pick_load),
      .pick_next      (pick_next),
      .sel_quad       (sel_quad),
      .take_fresh     (take_fresh),
      .head_vec       (head_vec),
      .ctx_vec        (ctx_vec),
      .ret_head       (ret_head),
      .ret_ctx        (ret_ctx),
      .ret_pos        (ret_pos),
      .ret_succ_valid (ret_succ_valid),
      .ret_succ       (ret_succ),
      .pick_ctx       (pick_ctx),
      .pick_pos       (pick_pos),
      .pick_succ_valid(pick_succ_valid),
      .pick_succ      (pick_succ)
  );

  // ---------------------------------------------------------------------------
  // Retire choice and retire stage
  // ---------------------------------------------------------------------------
  reg [CTXS*QM_PR_FLAGS_W-1:0] tflags_vec;
  reg end_any;
  reg [CTX_BITS-1:0] end_ctx;
  reg [CTXS-1:0] end_req;
  reg [CTXS-1:0] end_first;
  reg [CTXS*CTXS-1:0] end_ahead_q;
  wire [CTX_BITS-1:0] sel_ctx;
  wire take_end;
  wire [CTXS-1:0] ctx_ready;
  wire rt_valid_s2;
  wire [CTX_BITS-1:0] rt_ctx_s2;
  wire rt_end_fire;

  always @* begin
    for (i = 0; i < CTXS; i = i + 1) begin
      tflags_vec[i*QM_PR_FLAGS_W+:QM_PR_FLAGS_W] = tflags_q[i];
      end_req[i] = end_pend_q[i] && bound_q[i] && (ctx_cnt_q[i] == {CNT_W{1'b0}});
    end

    end_any = |end_req;
    end_ctx = {CTX_BITS{1'b0}};
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (end_req[i]) end_ctx = i[CTX_BITS-1:0];
    end

    // Oldest ready tile end. An order word that neither reset nor a tile
    // start produces falls back to the lowest ready context above.
    for (i = 0; i < CTXS; i = i + 1) begin
      end_first[i] = end_req[i];
      for (j = 0; j < CTXS; j = j + 1) begin
        if (end_req[j] && end_ahead_q[CTXS*j+i]) end_first[i] = 1'b0;
      end
    end
    for (i = CTXS - 1; i >= 0; i = i - 1) begin
      if (end_first[i]) end_ctx = i[CTX_BITS-1:0];
    end
  end

  // Tile end order
  // Bit CTXS*i+j is set while context i goes before context j. A context goes
  // to the back at its tile start and a ready tile end ahead of every one not
  // ready, so tile ends leave as they became ready, in tile order within a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CTXS; i = i + 1) begin
        for (j = 0; j < CTXS; j = j + 1) end_ahead_q[CTXS*i+j] <= (i < j);
      end
    end else begin
      for (i = 0; i < CTXS; i = i + 1) begin
        for (j = 0; j < CTXS; j = j + 1) begin
          if (i != j) begin
            if (accept_start && (in_ctx == j[CTX_BITS-1:0])) end_ahead_q[CTXS*i+j] <= 1'b1;
            else if (accept_start && (in_ctx == i[CTX_BITS-1:0])) end_ahead_q[CTXS*i+j] <= 1'b0;
            else if (end_req[i] && !end_req[j]) end_ahead_q[CTXS*i+j] <= 1'b1;
            else if (!end_req[i] && end_req[j]) end_ahead_q[CTXS*i+j] <= 1'b0;
          end
        end
      end
    end
  end

  // Layout block boundary
  (* keep_hierarchy *)
  qm_order_retire #(
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS),
      .CTX_BITS(CTX_BITS)
  ) u_retire (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .abort_any      (abort_any),
      .rt_ready       (rt_ready),
      .accept_quad    (accept_quad),
      .new_tag        (new_tag),
      .zs_or_data     (zs_or_data),
      .ret_live       (ret_live),
      .ret_tag_in     (ret_tag_in),
      .ret_discard_in (s_ret_tdata[QM_QR_DISCARD_LSB+:4]),
      .ret_tag_s1     (ret_tag_s1),
      .ret_pay_s1     (ret_pay_s1),
      .head_vec       (head_vec),
      .ctx_vec        (ctx_vec),
      .ret_head       (ret_head),
      .ret_ctx        (ret_ctx),
      .ret_pos        (ret_pos),
      .ret_succ_valid (ret_succ_valid),
      .ret_succ       (ret_succ),
      .pick_ctx       (pick_ctx),
      .pick_pos       (pick_pos),
      .pick_succ_valid(pick_succ_valid),
      .pick_succ      (pick_succ),
      .bound_q        (bound_q),
      .cslot_q        (cslot_q),
      .tflags_vec     (tflags_vec),
      .end_any        (end_any),
      .end_ctx        (end_ctx),
      .late_valid     (zs_bl_late_valid),
      .late_pass      (zs_bl_late_pass),
      .replay_wait    (bl_or_replay),
      .pick_load      (pick_load),
      .pick_next      (pick_next),
      .sel_quad       (sel_quad),
      .take_fresh     (take_fresh),
      .sel_ctx        (sel_ctx),
      .take_end       (take_end),
      .input_hold_q   (input_hold_q),
      .ctx_ready      (ctx_ready),
      .rt_valid_s2    (rt_valid_s2),
      .rt_tag_s2      (rt_tag_s2),
      .rt_ctx_s2      (rt_ctx_s2),
      .rt_free        (rt_free),
      .rt_end_fire    (rt_end_fire),
      .or_rt_valid    (or_rt_valid),
      .or_rt_data     (or_rt_data)
  );

  // The tile end is taken with a local copy of the stage advance, so the
  // ax_abort and ready inputs reach end_pend_q without crossing into
  // qm_order_retire and back
  wire rt_adv = (!rt_valid_s2 || rt_ready) && !abort_any;
  wire sel_end = rt_adv && take_end;

  // ---------------------------------------------------------------------------
  // Context bookkeeping
  // ---------------------------------------------------------------------------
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
  // Status
  // ---------------------------------------------------------------------------
  reg slot_wait_q;
  reg [CTXS-1:0] bound_lag_q;
  reg [CTXS-1:0] ctx_waiting;

  // The ready contexts arrive a cycle late from qm_order_retire, which clears
  // them on flush. The slot bits are delayed to match, so the flag is that of
  // the unsplit unit one cycle later, binding cycle included.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) bound_lag_q <= {CTXS{1'b0}};
    else bound_lag_q <= bound_q;
  end

  always @* begin
    for (i = 0; i < CTXS; i = i + 1) begin
      ctx_waiting[i] = !bound_lag_q[i] && ctx_ready[i];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_wait_q <= 1'b0;
    else slot_wait_q <= |ctx_waiting;
  end

  assign or_ax_slot_wait = slot_wait_q;

  // No free tag at input
  reg tag_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_wait_q <= 1'b0;
    else tag_wait_q <= zs_or_valid && in_quad && !tag_avail && ready_q && !flush;
  end

  assign or_ax_tag_wait = tag_wait_q;

  assign or_idle = ready_q && (inflight_cnt_q == {CNT_W{1'b0}}) && alloc_idle &&
      !(|end_pend_q) && !link_valid_s1 && !out_nonempty && !rt_valid_s2 && !ret_valid_s1;

endmodule
