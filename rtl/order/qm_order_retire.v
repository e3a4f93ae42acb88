// =============================================================================
// qm_order_retire.v : ready tags, retire choice and retire stage
// =============================================================================

module qm_order_retire #(
    parameter integer TAG_BITS = 8,
    parameter integer POS_BITS = 8,
    parameter integer CTX_BITS = 2
) (
    clk,
    rst_n,
    flush,
    abort_any,
    rt_ready,
    accept_quad,
    new_tag,
    zs_or_data,
    ret_live,
    ret_tag_in,
    ret_discard_in,
    ret_tag_s1,
    ret_pay_s1,
    head_vec,
    ctx_vec,
    ret_head,
    ret_ctx,
    ret_pos,
    ret_succ_valid,
    ret_succ,
    pick_ctx,
    pick_pos,
    pick_succ_valid,
    pick_succ,
    bound_q,
    cslot_q,
    tflags_vec,
    end_any,
    end_ctx,
    late_valid,
    late_pass,
    replay_wait,
    pick_load,
    pick_next,
    sel_quad,
    take_fresh,
    sel_ctx,
    take_end,
    input_hold_q,
    ctx_ready,
    rt_valid_s2,
    rt_tag_s2,
    rt_ctx_s2,
    rt_free,
    rt_end_fire,
    or_rt_valid,
    or_rt_data
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire abort_any;
  input wire rt_ready;
  input wire accept_quad;
  input wire [TAG_BITS-1:0] new_tag;
  input wire [QM_ZQ_W-1:0] zs_or_data;
  input wire ret_live;
  input wire [TAG_BITS-1:0] ret_tag_in;
  input wire [QM_QUAD_PIX-1:0] ret_discard_in;
  input wire [TAG_BITS-1:0] ret_tag_s1;
  input wire [QM_QR_TAG_LSB-1:0] ret_pay_s1;
  input wire [(1<<TAG_BITS)-1:0] head_vec;
  input wire [(1<<TAG_BITS)*CTX_BITS-1:0] ctx_vec;
  input wire ret_head;
  input wire [CTX_BITS-1:0] ret_ctx;
  input wire [POS_BITS-1:0] ret_pos;
  input wire ret_succ_valid;
  input wire [TAG_BITS-1:0] ret_succ;
  input wire [CTX_BITS-1:0] pick_ctx;
  input wire [POS_BITS-1:0] pick_pos;
  input wire pick_succ_valid;
  input wire [TAG_BITS-1:0] pick_succ;
  input wire [(1<<CTX_BITS)-1:0] bound_q;
  input wire [(1<<CTX_BITS)-1:0] cslot_q;
  input wire [(1<<CTX_BITS)*QM_PR_FLAGS_W-1:0] tflags_vec;
  input wire end_any;
  input wire [CTX_BITS-1:0] end_ctx;
  input wire late_valid;
  input wire [QM_QUAD_MASK_W-1:0] late_pass;
  input wire replay_wait;
  output wire pick_load;
  output wire [TAG_BITS-1:0] pick_next;
  output wire sel_quad;
  output wire take_fresh;
  output wire [CTX_BITS-1:0] sel_ctx;
  output wire take_end;
  output reg input_hold_q;
  output reg [(1<<CTX_BITS)-1:0] ctx_ready;
  output reg rt_valid_s2;
  output reg [TAG_BITS-1:0] rt_tag_s2;
  output reg [CTX_BITS-1:0] rt_ctx_s2;
  output wire rt_free;
  output wire rt_end_fire;
  output wire or_rt_valid;
  output wire [QM_RT_W-1:0] or_rt_data;

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CTXS = 1 << CTX_BITS;
  localparam integer TAG_PAD = QM_TAG_W - TAG_BITS;

  // Fresh returns passed over queued work before new quads are held back
  localparam integer WAIT_BITS = 4;
  localparam integer WAIT_MAX = (1 << WAIT_BITS) - 1;

  // Retire stage advances a promoted quad sits out, so qm_blend never parks it
  localparam integer COOL_DEPTH = 9;

  // Cycles from the retire handshake of a late-tested quad to the cooling
  // decision of its successor, one past its late result
  localparam integer SOFT_DEPTH = QM_LATE_LAT + 1;

  // Pixels of a quad
  localparam integer PIXELS = QM_QUAD_MASK_W / QM_SAMPLES;

  // Per-tag retire attributes
  localparam integer META_STATE_LSB = 0;
  localparam integer META_FRONT = 8;
  localparam integer META_LATE = 9;
  localparam integer META_MASK_LSB = 10;
  localparam integer META_W = 26;

  // Return beat payload
  localparam integer PAY_W = QM_QR_TAG_LSB;

  integer                  i;
  integer                  c;

  // ---------------------------------------------------------------------------
  // Ready tags and round-robin pick
  // ---------------------------------------------------------------------------
  // A tag is ready when it has returned at the head of its chain. The pick
  // for the next cycle is registered, and the pick of this cycle is masked
  // out, so a tag taken now is never offered twice.
  reg     [      TAGS-1:0] returned_q;
  reg     [      TAGS-1:0] cool_q;
  reg     [COOL_DEPTH-1:0] cool_valid_q;
  reg     [  TAG_BITS-1:0] cool_tag_q   [0:COOL_DEPTH-1];
  reg                      pick_valid_q;
  reg     [  TAG_BITS-1:0] pick_tag_q;
  reg     [      TAGS-1:0] ready_vec;
  reg     [      TAGS-1:0] pick_vec;
  wire                     pick_any;

  // Successors awaiting late results
  reg     [      TAGS-1:0] soft_q;
  reg     [  SOFT_DEPTH:1] soft_valid_q;
  reg     [  TAG_BITS-1:0] soft_tag_q   [  1:SOFT_DEPTH];
  reg                      soft_pass_q;
  reg                      ret_soft_s1;
  reg                      ret_cool_s1;
  reg                      ret_line_s1;
  wire                     soft_drop;
  wire                     soft_mark;
  wire                     rt_late;
  integer                  k;

  // Contexts with a ready tag
  reg     [      CTXS-1:0] ctx_any;

  always @* begin
    for (i = 0; i < TAGS; i = i + 1) begin
      ready_vec[i] = returned_q[i] && head_vec[i] && !cool_q[i] && !soft_q[i] &&
          !(cool_valid_q[0] && (cool_tag_q[0] == i[TAG_BITS-1:0]));
      pick_vec[i]  = ready_vec[i] && bound_q[ctx_vec[i*CTX_BITS+:CTX_BITS]] &&
          !(pick_valid_q && (pick_tag_q == i[TAG_BITS-1:0]));
    end
    for (c = 0; c < CTXS; c = c + 1) begin
      ctx_any[c] = 1'b0;
      for (i = 0; i < TAGS; i = i + 1) begin
        if (ready_vec[i] && (ctx_vec[i*CTX_BITS+:CTX_BITS] == c[CTX_BITS-1:0])) begin
          ctx_any[c] = 1'b1;
        end
      end
    end
  end

  // Registered so that head_vec does not run through the block to a port.
  // qm_order pairs it with the slot bits of the same cycle, so the clear
  // follows flush, not ax_abort, to keep the slot-wait flag of a cycle with
  // ax_abort alone.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ctx_ready <= {CTXS{1'b0}};
    else if (flush) ctx_ready <= {CTXS{1'b0}};
    else ctx_ready <= ctx_any;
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
  reg                      rt_quad_s2;
  reg                      rt_byp_s2;
  reg  [     POS_BITS-1:0] rt_pos_s2;
  reg                      rt_cslot_s2;
  reg  [QM_PR_FLAGS_W-1:0] rt_flags_s2;
  reg  [        PAY_W-1:0] rt_pay_s2;
  reg  [    WAIT_BITS-1:0] queued_wait_q;
  reg                      end_turn_q;

  wire                     rt_fire = rt_valid_s2 && rt_ready && !abort_any;
  wire                     rt_adv = (!rt_valid_s2 || rt_ready) && !abort_any;

  assign rt_free     = rt_fire && rt_quad_s2;
  assign rt_end_fire = rt_fire && !rt_quad_s2;

  // A return at the head of its chain with a slot retires ahead of queued work
  // (the pick and tile ends). After queued work has been passed over WAIT_MAX
  // times, new quads are held at the input until it has drained.
  wire ret_cool = ret_cool_s1 || ret_line_s1 || ret_soft_s1;
  wire fresh_req = ret_live && ret_head && !ret_cool && bound_q[ret_ctx];
  wire queued_req = end_any || pick_valid_q;
  wire queued_due = (queued_wait_q == WAIT_MAX[WAIT_BITS-1:0]);

  // qm_blend replays a parked quad only in a cycle without a retire beat, so
  // queued work gives way to it. Fresh returns do not, but they count against
  // the wait limit. The request is registered because it comes from qm_blend.
  reg  replay_wait_q;
  wire queued_go = queued_req && !replay_wait_q;
  wire passed_req = queued_req || replay_wait_q;
  wire replay_served = rt_adv && !take_fresh && replay_wait_q;

  assign take_fresh = fresh_req;

  assign take_end   = !take_fresh && !replay_wait_q && end_any && (!pick_valid_q || end_turn_q);
  wire take_pick = !take_fresh && !replay_wait_q && !take_end && pick_valid_q;

  wire sel_fresh = rt_adv && take_fresh;
  wire sel_pick = rt_adv && take_pick;

  wire sel_end = rt_adv && take_end;
  assign sel_quad = sel_fresh || sel_pick;

  wire [TAG_BITS-1:0] sel_tag = take_fresh ? ret_tag_s1 : pick_tag_q;

  // Both candidates are read, the choice comes after
  wire [POS_BITS-1:0] sel_pos = take_fresh ? ret_pos : pick_pos;
  wire sel_succ_valid = take_fresh ? ret_succ_valid : pick_succ_valid;

  assign sel_ctx = take_fresh ? ret_ctx : pick_ctx;

  wire [TAG_BITS-1:0] sel_succ = take_fresh ? ret_succ : pick_succ;

  // Successor promotion
  wire promo = sel_quad && sel_succ_valid;

  // ---------------------------------------------------------------------------
  // Quads with nothing to write
  // ---------------------------------------------------------------------------
  // A quad whose covered pixels were all discarded writes nothing, so its
  // successor is promoted without cooling. The coverage kept per tag is read
  // with the arriving return beat, to keep load off the registered return tag.
  // A quad killed by the late test is not known here, so its successor cools.
  reg [PIXELS-1:0] cover_q[0:TAGS-1];
  reg [TAGS-1:0] empty_q;
  wire [PIXELS-1:0] in_cover;

  genvar g;
  generate
    for (g = 0; g < PIXELS; g = g + 1) begin : gen_cover
      assign in_cover[g] = |zs_or_data[QM_ZQ_MASK_LSB+g*QM_SAMPLES+:QM_SAMPLES];
    end
  endgenerate

  reg  ret_empty_s1;
  wire sel_empty = take_fresh ? ret_empty_s1 : empty_q[pick_tag_q];
  wire promo_cool = promo && !sel_empty;

  always @(posedge clk) begin
    if (accept_quad) cover_q[new_tag] <= in_cover;
    ret_empty_s1 <= (cover_q[ret_tag_in] & ~ret_discard_in) == {PIXELS{1'b0}};
    if (ret_live) empty_q[ret_tag_s1] <= ret_empty_s1;
  end

  // The chain table loads its copy of the pick under the same condition
  assign pick_load = !flush && (!pick_valid_q || sel_pick) && pick_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q  <= 1'b0;
      pick_tag_q    <= {TAG_BITS{1'b0}};
      queued_wait_q <= {WAIT_BITS{1'b0}};
      input_hold_q  <= 1'b0;
      end_turn_q    <= 1'b0;
      replay_wait_q <= 1'b0;
    end else if (flush) begin
      pick_valid_q  <= 1'b0;
      queued_wait_q <= {WAIT_BITS{1'b0}};
      input_hold_q  <= 1'b0;
      end_turn_q    <= 1'b0;
      replay_wait_q <= 1'b0;
    end else begin
      replay_wait_q <= replay_wait;
      if (!pick_valid_q || sel_pick) begin
        pick_valid_q <= pick_any;
        if (pick_any) pick_tag_q <= pick_next;
      end

      if (sel_end || sel_pick || replay_served) queued_wait_q <= {WAIT_BITS{1'b0}};
      else if (sel_fresh && passed_req && !queued_due) queued_wait_q <= queued_wait_q + 1'b1;

      if (queued_due) input_hold_q <= 1'b1;
      else if (!passed_req) input_hold_q <= 1'b0;

      if (sel_end && pick_valid_q) end_turn_q <= 1'b0;
      else if (sel_pick && end_any) end_turn_q <= 1'b1;
    end
  end

  // Returned and queued, cleared when picked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      returned_q <= {TAGS{1'b0}};
    end else if (flush) begin
      returned_q <= {TAGS{1'b0}};
    end else begin
      if (ret_live) returned_q[ret_tag_s1] <= !sel_fresh;
      if (sel_pick) returned_q[pick_tag_q] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Promotion cool-down
  // ---------------------------------------------------------------------------
  // A promoted quad is kept from retire until the stage has advanced
  // COOL_DEPTH + 1 times after its predecessor was selected, to cover the read
  // in s1 and the write in s10 of qm_blend. The mark is set as the tag leaves
  // the first stage, so the per-tag write decode hangs off a register.
  reg [COOL_DEPTH-1:0] cool_kept;

  always @* begin
    for (k = 0; k < COOL_DEPTH; k = k + 1) begin
      cool_kept[k] = cool_valid_q[k] && !(soft_drop && (cool_tag_q[k] == soft_tag_q[SOFT_DEPTH]));
    end
  end

  wire cool_done = rt_adv && cool_kept[COOL_DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cool_valid_q <= {COOL_DEPTH{1'b0}};
      cool_q       <= {TAGS{1'b0}};
    end else if (flush) begin
      cool_valid_q <= {COOL_DEPTH{1'b0}};
      cool_q       <= {TAGS{1'b0}};
    end else begin
      if (rt_adv) begin
        cool_valid_q <= {cool_kept[COOL_DEPTH-2:0], promo_cool};
        if (cool_done) cool_q[cool_tag_q[COOL_DEPTH-1]] <= 1'b0;
        if (cool_valid_q[0] && !rt_late) cool_q[cool_tag_q[0]] <= 1'b1;
      end else begin
        cool_valid_q <= cool_kept;
      end
      if (soft_mark) cool_q[soft_tag_q[SOFT_DEPTH]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rt_adv) begin
      cool_tag_q[0] <= sel_succ;
      for (i = 1; i < COOL_DEPTH; i = i + 1) cool_tag_q[i] <= cool_tag_q[i-1];
    end
  end

  // The cooling bit and the first-stage match of a return are read at the
  // incoming tag with the updates of this cycle forwarded, and registered
  // with the tag, so the fresh-return choice starts at flops rather than at
  // a 256-way multiplexer behind ret_tag_s1
  wire ret_succ_hit = take_fresh ? (ret_succ == ret_tag_in) : (pick_succ == ret_tag_in);
  wire ret_cool_set = (rt_adv && cool_valid_q[0] && !rt_late && (cool_tag_q[0] == ret_tag_in)) ||
      (soft_mark && (soft_tag_q[SOFT_DEPTH] == ret_tag_in));
  wire ret_cool_clear = cool_done && (cool_tag_q[COOL_DEPTH-1] == ret_tag_in);
  wire ret_line_next = rt_adv ? (promo_cool && ret_succ_hit) :
      (cool_kept[0] && (cool_tag_q[0] == ret_tag_in));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_cool_s1 <= 1'b0;
      ret_line_s1 <= 1'b0;
    end else if (flush) begin
      ret_cool_s1 <= 1'b0;
      ret_line_s1 <= 1'b0;
    end else begin
      ret_cool_s1 <= ret_cool_set || (cool_q[ret_tag_in] && !ret_cool_clear);
      ret_line_s1 <= ret_line_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Attribute and payload RAMs
  // ---------------------------------------------------------------------------
  wire [META_W-1:0] in_meta;
  assign in_meta[META_STATE_LSB+:QM_STATE_W]    = zs_or_data[QM_ZQ_STATE_LSB+:QM_STATE_W];
  assign in_meta[META_FRONT]                    = zs_or_data[QM_ZQ_FRONT_LSB];
  assign in_meta[META_LATE]                     = zs_or_data[QM_ZQ_LATE_LSB];
  assign in_meta[META_MASK_LSB+:QM_QUAD_MASK_W] = zs_or_data[QM_ZQ_MASK_LSB+:QM_QUAD_MASK_W];

  // Only the attribute fields are kept here
  /* verilator lint_off UNUSEDSIGNAL */
  wire in_spare = |zs_or_data;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [META_W-1:0] meta_rd_data;
  wire [PAY_W-1:0] pay_rd_data;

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
      rt_valid_s2 <= fresh_req || queued_go;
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
      rt_flags_s2 <= tflags_vec[rt_sel_ctx*QM_PR_FLAGS_W+:QM_PR_FLAGS_W];
    end
    if (sel_fresh) rt_pay_s2 <= ret_pay_s1;
  end

  wire [ PAY_W-1:0] rt_pay = rt_byp_s2 ? rt_pay_s2 : pay_rd_data;
  wire [META_W-1:0] rt_meta = rt_quad_s2 ? meta_rd_data : {META_W{1'b0}};
  wire [ PAY_W-1:0] rt_pay_q = rt_quad_s2 ? rt_pay : {PAY_W{1'b0}};

  assign rt_late = rt_meta[META_LATE];

  wire [QM_QPOS_W-1:0] rt_qpos = {{(QM_QPOS_W - POS_BITS) {1'b0}}, rt_pos_s2};
  wire [ QM_CTX_W-1:0] rt_ctx = {{(QM_CTX_W - CTX_BITS) {1'b0}}, rt_ctx_s2};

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
  // Successors of late-tested quads
  // ---------------------------------------------------------------------------
  // The late result of a quad comes QM_LATE_LAT cycles after its retire, so
  // its successor follows the handshake down this line unmarked. It may retire
  // as a fresh return but not from the pick, and is marked only if the quad
  // writes and it has not been selected. qm_blend parks one that went early.
  reg  [QM_QUAD_MASK_W-1:0] soft_keep_q  [1:QM_LATE_LAT];
  reg  [      SOFT_DEPTH:1] soft_taken_q;
  reg  [      SOFT_DEPTH:1] soft_taken;
  wire [QM_QUAD_MASK_W-1:0] rt_keep;

  generate
    for (g = 0; g < QM_QUAD_MASK_W; g = g + 1) begin : gen_keep
      assign rt_keep[g] = rt_meta[META_MASK_LSB+g] && !rt_pay_q[QM_QR_DISCARD_LSB+g/QM_SAMPLES];
    end
  endgenerate

  // Selected once it sits in the retire stage
  always @* begin
    for (k = 1; k <= SOFT_DEPTH; k = k + 1) begin
      soft_taken[k] = soft_taken_q[k] ||
          (rt_valid_s2 && rt_quad_s2 && (rt_tag_s2 == soft_tag_q[k]));
    end
  end

  wire soft_enter = rt_adv && cool_valid_q[0] && rt_late;
  wire soft_kill = late_valid && ((soft_keep_q[QM_LATE_LAT] & late_pass) == {QM_QUAD_MASK_W{1'b0}});
  wire soft_last = soft_valid_q[SOFT_DEPTH];

  assign soft_mark = soft_last && soft_pass_q && !soft_taken[SOFT_DEPTH];
  assign soft_drop = soft_last && !soft_mark;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_q       <= {TAGS{1'b0}};
      soft_valid_q <= {SOFT_DEPTH{1'b0}};
      soft_taken_q <= {SOFT_DEPTH{1'b0}};
      soft_pass_q  <= 1'b0;
      ret_soft_s1  <= 1'b0;
    end else if (flush) begin
      soft_q       <= {TAGS{1'b0}};
      soft_valid_q <= {SOFT_DEPTH{1'b0}};
      soft_taken_q <= {SOFT_DEPTH{1'b0}};
      soft_pass_q  <= 1'b0;
      ret_soft_s1  <= 1'b0;
    end else begin
      soft_valid_q <= {soft_valid_q[SOFT_DEPTH-1:1], soft_enter};
      soft_taken_q <= {soft_taken[SOFT_DEPTH-1:1], 1'b0};
      soft_pass_q <= !soft_kill;
      ret_soft_s1  <= soft_valid_q[SOFT_DEPTH-1] && !soft_kill &&
          (soft_tag_q[SOFT_DEPTH-1] == ret_tag_in);
      if (soft_last) soft_q[soft_tag_q[SOFT_DEPTH]] <= 1'b0;
      if (soft_enter) soft_q[cool_tag_q[0]] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    soft_tag_q[1]  <= cool_tag_q[0];
    soft_keep_q[1] <= rt_keep;
    for (k = 2; k <= SOFT_DEPTH; k = k + 1) soft_tag_q[k] <= soft_tag_q[k-1];
    for (k = 2; k <= QM_LATE_LAT; k = k + 1) soft_keep_q[k] <= soft_keep_q[k-1];
  end

endmodule
