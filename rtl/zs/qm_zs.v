// =============================================================================
// qm_zs.v : D24S8 tile buffer with early and late tests
// =============================================================================

module qm_zs (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_clear_depth,
    ax_cfg_clear_stencil,
    ax_st_valid,
    ax_st_index,
    ax_st_data,
    ra_zs_valid,
    ra_zs_ready,
    ra_zs_data,
    zs_or_valid,
    zs_or_ready,
    zs_or_data,
    or_zs_tag,
    or_rt_valid,
    zs_rt_ready,
    bl_rt_ready,
    or_rt_data,
    zs_bl_late_valid,
    zs_bl_late_pass,
    zs_ra_hiz_valid,
    zs_ra_hiz_ctx,
    zs_ra_hiz_blk,
    zs_ra_hiz_narrow,
    zs_ra_hiz_min,
    zs_ra_hiz_max,
    rs_zs_cmd_valid,
    rs_zs_cmd_ready,
    rs_zs_cmd_op,
    rs_zs_cmd_ctx,
    rs_zs_cmd_stamp,
    rs_zs_cmd_wdata,
    zs_rs_rdata_valid,
    zs_rs_rdata_ready,
    zs_rs_rdata_data,
    zs_idle,
    zs_ax_early_kill
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  `include "../zs/qm_zs_hot.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_Z_W-1:0] ax_cfg_clear_depth;
  input wire [QM_S_W-1:0] ax_cfg_clear_stencil;
  input wire ax_st_valid;
  input wire [QM_STATE_W-1:0] ax_st_index;
  input wire [QM_STE_W-1:0] ax_st_data;
  input wire ra_zs_valid;
  output wire ra_zs_ready;
  input wire [QM_ST_W-1:0] ra_zs_data;
  output wire zs_or_valid;
  input wire zs_or_ready;
  output wire [QM_ZQ_W-1:0] zs_or_data;
  input wire [QM_TAG_W-1:0] or_zs_tag;
  input wire or_rt_valid;
  output wire zs_rt_ready;
  input wire bl_rt_ready;
  input wire [QM_RT_W-1:0] or_rt_data;
  output wire zs_bl_late_valid;
  output wire [QM_QUAD_MASK_W-1:0] zs_bl_late_pass;
  output wire zs_ra_hiz_valid;
  output wire [QM_CTX_W-1:0] zs_ra_hiz_ctx;
  output wire [QM_HIZ_BLK_W-1:0] zs_ra_hiz_blk;
  output wire zs_ra_hiz_narrow;
  output wire [QM_Z_W-1:0] zs_ra_hiz_min;
  output wire [QM_Z_W-1:0] zs_ra_hiz_max;
  input wire rs_zs_cmd_valid;
  output wire rs_zs_cmd_ready;
  input wire [QM_ZSOP_W-1:0] rs_zs_cmd_op;
  input wire [QM_CTX_W-1:0] rs_zs_cmd_ctx;
  input wire [QM_STAMP_W-1:0] rs_zs_cmd_stamp;
  input wire [QM_ZS_STAMP_W-1:0] rs_zs_cmd_wdata;
  output wire zs_rs_rdata_valid;
  input wire zs_rs_rdata_ready;
  output wire [QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;
  output wire zs_idle;
  output wire [ZS_QUADS-1:0] zs_ax_early_kill;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer CTX_QUADS = 64 * ZS_QUADS;
  localparam integer QCW = ZS_QUEUE_AW + 1;
  localparam integer RCW = $clog2(ZS_RDATA_DEPTH + 1);

  // The clear value is registered before it reaches the sample tests. It is
  // job configuration and holds while any operation is in flight.
  reg [SW-1:0] clear_word;
  always @(posedge clk) begin
    clear_word <= {ax_cfg_clear_stencil, ax_cfg_clear_depth};
  end

  // Ready outputs stay low until the first cycle out of reset
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // State tables, one per test path
  // ---------------------------------------------------------------------------
  wire [ZS_ST_W-1:0] st_wr_data;
  assign st_wr_data[ZS_ST_ZTEST] = ax_st_data[QM_STE_ZTEST];
  assign st_wr_data[ZS_ST_ZFUNC_LSB+:3] = ax_st_data[QM_STE_ZFUNC_LSB+:3];
  assign st_wr_data[ZS_ST_ZWRITE] = ax_st_data[QM_STE_ZWRITE];
  assign st_wr_data[ZS_ST_STEN_EN] = ax_st_data[QM_STE_STEN_EN];
  assign st_wr_data[ZS_ST_FRONT_LSB+:QM_SF_W] = ax_st_data[QM_STE_SFRONT_LSB+:QM_SF_W];
  assign st_wr_data[ZS_ST_BACK_LSB+:QM_SF_W] = ax_st_data[QM_STE_SBACK_LSB+:QM_SF_W];
  assign st_wr_data[ZS_ST_DISCARD] = ax_st_data[QM_STE_DISCARD];
  assign st_wr_data[ZS_ST_ZOUT] = ax_st_data[QM_STE_ZOUT];

  wire unused_st = &{1'b0, ax_st_data[QM_STE_ZTEST-1:0], ax_st_data[QM_STE_W-1:QM_STE_ZOUT+1]};

  wire [ZS_ST_W-1:0] early_st;
  wire [ZS_ST_W-1:0] late_st;
  wire early_st_rd;
  wire [QM_STATE_W-1:0] early_st_index;
  wire rt_fire;

  qm_ram_1r1w #(
      .DEPTH (QM_STATES),
      .WIDTH (ZS_ST_W),
      .MASK_W(1)
  ) u_state_early (
      .clk    (clk),
      .wr_en  (ax_st_valid),
      .wr_addr(ax_st_index),
      .wr_data(st_wr_data),
      .wr_mask(1'b1),
      .rd_en  (early_st_rd),
      .rd_addr(early_st_index),
      .rd_data(early_st)
  );

  qm_ram_1r1w #(
      .DEPTH (QM_STATES),
      .WIDTH (ZS_ST_W),
      .MASK_W(1)
  ) u_state_late (
      .clk    (clk),
      .wr_en  (ax_st_valid),
      .wr_addr(ax_st_index),
      .wr_data(st_wr_data),
      .wr_mask(1'b1),
      .rd_en  (rt_fire),
      .rd_addr(or_rt_data[QM_RT_STATE_LSB+:QM_STATE_W]),
      .rd_data(late_st)
  );

  // ---------------------------------------------------------------------------
  // Arbitration, late test first, then resolve, then stamps
  // ---------------------------------------------------------------------------
  wire [QM_QPOS_W-1:0] rt_qpos = or_rt_data[QM_RT_QPOS_LSB+:QM_QPOS_W];
  wire [QM_CTX_W-1:0] rt_ctx = or_rt_data[QM_RT_CTX_LSB+:QM_CTX_W];
  wire rt_tri = (or_rt_data[QM_RT_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  wire rt_late = or_rt_data[QM_RT_LATE_LSB];
  wire late_read = rt_fire && rt_tri && rt_late;

  // A late quad holds its bank while offered, whether or not qm_blend takes
  // it, so that bl_rt_ready has no path to the input readies.
  wire late_offer = or_rt_valid && zs_rt_ready && rt_tri && rt_late;
  wire [1:0] late_bank = {rt_qpos[5], rt_qpos[1]};
  wire [1:0] late_quad = {rt_qpos[4], rt_qpos[0]};
  wire [ZS_BANK_AW-1:0] late_addr = {rt_ctx, rt_qpos[7:6], rt_qpos[3:2]};

  assign zs_rt_ready = run_q && !ax_abort;
  assign rt_fire = or_rt_valid && zs_rt_ready && bl_rt_ready;

  wire [1:0] queue_inflight;
  wire [1:0] read_inflight;
  wire [QCW-1:0] queue_count;
  wire [RCW-1:0] rdata_count;
  wire push_valid;
  wire read_valid;
  wire clear_busy;

  wire [QCW+1:0] queue_used = {2'b00, queue_count} + {{QCW{1'b0}}, queue_inflight} +
                              {{(QCW + 1) {1'b0}}, push_valid};
  wire [RCW+1:0] read_used = {2'b00, rdata_count} + {{RCW{1'b0}}, read_inflight} +
                             {{(RCW + 1) {1'b0}}, read_valid};
  wire queue_room = (queue_used < ZS_QUEUE_DEPTH[QCW+1:0]);
  wire read_room = (read_used < ZS_RDATA_DEPTH[RCW+1:0]);

  wire [1:0] rs_bank = {rs_zs_cmd_stamp[3], rs_zs_cmd_stamp[0]};
  wire rs_uses_bank = (rs_zs_cmd_op == QM_ZSOP_READ) || (rs_zs_cmd_op == QM_ZSOP_WRITE);
  assign rs_zs_cmd_ready = run_q && !ax_abort && !clear_busy &&
                           !(rs_uses_bank && late_offer && (rs_bank == late_bank)) &&
                           ((rs_zs_cmd_op != QM_ZSOP_READ) || read_room);
  wire rs_fire = rs_zs_cmd_valid && rs_zs_cmd_ready;

  wire [QM_STAMP_W-1:0] st_stamp = ra_zs_data[QM_ST_STAMP_LSB+:QM_STAMP_W];
  wire [QM_CTX_W-1:0] st_ctx = ra_zs_data[QM_ST_CTX_LSB+:QM_CTX_W];
  wire [1:0] st_bank = {st_stamp[3], st_stamp[0]};
  wire st_tri = (ra_zs_data[QM_ST_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  assign ra_zs_ready = run_q && !ax_abort && !clear_busy && !rs_fire && queue_room &&
                       !(st_tri && late_offer && (st_bank == late_bank));
  wire st_fire = ra_zs_valid && ra_zs_ready;

  wire [QM_CTX_W-1:0] acc_ctx = rs_fire ? rs_zs_cmd_ctx : st_ctx;
  wire [QM_STAMP_W-1:0] acc_stamp = rs_fire ? rs_zs_cmd_stamp : st_stamp;

  // ---------------------------------------------------------------------------
  // Cleared bits, one per quad {ctx, stamp, quad}
  // ---------------------------------------------------------------------------
  // Lookups and updates go through one-hot stamp decodes, so no address bit
  // fans out across the whole array.

  reg [QM_CTXS*CTX_QUADS-1:0] cleared_q;

  wire early_wr;
  wire [QM_ZS_STAMP_W-1:0] early_wr_data;
  wire [ZS_QUADS-1:0] early_wr_mask;
  wire [QM_CTX_W-1:0] early_wr_ctx;
  wire [QM_STAMP_W-1:0] early_wr_stamp;
  wire clear_valid;
  wire [QM_CTX_W-1:0] clear_ctx;
  wire late_wr;
  wire [ZS_QUAD_W-1:0] late_wr_data;
  wire [QM_CTX_W-1:0] late_wr_ctx;
  wire [QM_QPOS_W-1:0] late_wr_qpos;
  wire [QM_CTX_W-1:0] s0_ctx;
  wire [QM_STAMP_W-1:0] s0_stamp;
  wire [QM_CTX_W-1:0] l1_ctx;
  wire [QM_QPOS_W-1:0] l1_qpos;

  wire [63:0] s0_hot = zs_hot64(s0_stamp);
  wire [63:0] l1_hot = zs_hot64({l1_qpos[7:5], l1_qpos[3:1]});
  wire [63:0] early_wr_hot = zs_hot64(early_wr_stamp);
  wire [63:0] late_wr_hot = zs_hot64({late_wr_qpos[7:5], late_wr_qpos[3:1]});
  wire [1:0] l1_quad = {l1_qpos[4], l1_qpos[0]};
  wire [1:0] late_wr_quad = {late_wr_qpos[4], late_wr_qpos[0]};

  reg [QM_CTXS*ZS_QUADS-1:0] s0_hit;
  reg [QM_CTXS*ZS_QUADS-1:0] l1_hit;
  integer c;
  integer s;
  integer q;
  always @(*) begin
    for (c = 0; c < QM_CTXS; c = c + 1) begin
      for (q = 0; q < ZS_QUADS; q = q + 1) begin
        s0_hit[c*ZS_QUADS+q] = 1'b0;
        l1_hit[c*ZS_QUADS+q] = 1'b0;
        for (s = 0; s < 64; s = s + 1) begin
          s0_hit[c*ZS_QUADS+q] = s0_hit[c*ZS_QUADS+q] ||
                                 (s0_hot[s] && cleared_q[c*CTX_QUADS+s*ZS_QUADS+q]);
          l1_hit[c*ZS_QUADS+q] = l1_hit[c*ZS_QUADS+q] ||
                                 (l1_hot[s] && cleared_q[c*CTX_QUADS+s*ZS_QUADS+q]);
        end
      end
    end
  end

  wire [ZS_QUADS-1:0] s0_cleared = s0_hit[s0_ctx*ZS_QUADS+:ZS_QUADS];
  wire l1_cleared = l1_hit[{l1_ctx, l1_quad}];

  // A write in the cycle of a clear wins
  reg [QM_CTXS*CTX_QUADS-1:0] cleared_next;
  always @(*) begin
    for (c = 0; c < QM_CTXS; c = c + 1) begin
      for (s = 0; s < 64; s = s + 1) begin
        for (q = 0; q < ZS_QUADS; q = q + 1) begin
          cleared_next[c*CTX_QUADS+s*ZS_QUADS+q] =
              (cleared_q[c*CTX_QUADS+s*ZS_QUADS+q] ||
               (clear_valid && (clear_ctx == c[QM_CTX_W-1:0]))) &&
              !(early_wr && early_wr_mask[q] && (early_wr_ctx == c[QM_CTX_W-1:0]) &&
                early_wr_hot[s]) &&
              !(late_wr && (late_wr_quad == q[1:0]) && (late_wr_ctx == c[QM_CTX_W-1:0]) &&
                late_wr_hot[s]);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared_q <= {(QM_CTXS * CTX_QUADS) {1'b0}};
    else cleared_q <= cleared_next;
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Both pipelines read one cycle after their handshakes and write four
  // cycles after them, so the input check against the offered late quad
  // keeps them apart at both bank ports.
  wire early_rd = (rs_fire && (rs_zs_cmd_op == QM_ZSOP_READ)) || (st_fire && st_tri);
  wire [1:0] early_bank = {acc_stamp[3], acc_stamp[0]};
  wire [ZS_BANK_AW-1:0] early_addr = {acc_ctx, acc_stamp[5:4], acc_stamp[2:1]};
  wire early_wr_next;
  wire [1:0] early_wr_bank;
  wire [ZS_BANK_AW-1:0] early_wr_addr;
  wire [ZS_QUADS-1:0] early_wr_next_mask;
  wire late_wr_next;
  wire [1:0] late_wr_bank;
  wire [1:0] late_wr_next_quad;
  wire [ZS_BANK_AW-1:0] late_wr_addr;
  wire [ZS_BANKS*QM_ZS_STAMP_W-1:0] bank_rd;

  genvar gb;
  generate
    for (gb = 0; gb < ZS_BANKS; gb = gb + 1) begin : gen_bank
      qm_zs_bank #(
          .BANK(gb)
      ) u_bank (
          .clk               (clk),
          .rst_n             (rst_n),
          .early_rd_next     (early_rd),
          .early_rd_bank_next(early_bank),
          .early_rd_addr_next(early_addr),
          .late_rd_next      (late_read),
          .late_rd_bank_next (late_bank),
          .late_rd_quad_next (late_quad),
          .late_rd_addr_next (late_addr),
          .early_wr_next     (early_wr_next),
          .early_wr_bank_next(early_wr_bank),
          .early_wr_addr_next(early_wr_addr),
          .early_wr_mask_next(early_wr_next_mask),
          .late_wr_next      (late_wr_next),
          .late_wr_bank_next (late_wr_bank),
          .late_wr_quad_next (late_wr_next_quad),
          .late_wr_addr_next (late_wr_addr),
          .early_wr_data     (early_wr_data),
          .late_wr_data      (late_wr_data),
          .rd_data           (bank_rd[gb*QM_ZS_STAMP_W+:QM_ZS_STAMP_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Late quad pick, one column of the quad each
  // ---------------------------------------------------------------------------
  localparam integer PICK_W = 64;
  localparam integer PICK_COLS = ZS_QUAD_W / PICK_W;

  wire late_from_bank;
  wire [ZS_BANK_W+ZS_QUAD_SEL_W-1:0] late_source;
  wire late_from3;
  wire late_from4;
  wire late_from5;
  wire late_from_clear;
  wire [QM_ZS_SAMPLE_W-1:0] late_clear;
  wire [ZS_QUAD_W-1:0] late_old;
  wire [ZS_QUAD_W-1:0] late_l3_data;
  wire [ZS_QUAD_W-1:0] late_l5_data;

  genvar gp;
  generate
    for (gp = 0; gp < PICK_COLS; gp = gp + 1) begin : gen_pick
      // Column gp of each of the 16 quads, bank 3 quad 3 first
      qm_zs_pick u_pick (
          .clk(clk),
          .from_bank_next(late_from_bank),
          .source_next(late_source),
          .from3_next(late_from3),
          .from4_next(late_from4),
          .from5_next(late_from5),
          .from_clear_next(late_from_clear),
          .rd_data({
            bank_rd[3*QM_ZS_STAMP_W+3*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[3*QM_ZS_STAMP_W+2*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[3*QM_ZS_STAMP_W+1*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[3*QM_ZS_STAMP_W+0*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[2*QM_ZS_STAMP_W+3*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[2*QM_ZS_STAMP_W+2*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[2*QM_ZS_STAMP_W+1*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[2*QM_ZS_STAMP_W+0*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[1*QM_ZS_STAMP_W+3*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[1*QM_ZS_STAMP_W+2*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[1*QM_ZS_STAMP_W+1*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[1*QM_ZS_STAMP_W+0*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[0*QM_ZS_STAMP_W+3*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[0*QM_ZS_STAMP_W+2*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[0*QM_ZS_STAMP_W+1*ZS_QUAD_W+gp*PICK_W+:PICK_W],
            bank_rd[0*QM_ZS_STAMP_W+0*ZS_QUAD_W+gp*PICK_W+:PICK_W]
          }),
          .from3_data(late_l3_data[gp*PICK_W+:PICK_W]),
          .from4_data(late_wr_data[gp*PICK_W+:PICK_W]),
          .from5_data(late_l5_data[gp*PICK_W+:PICK_W]),
          .clear_word(late_clear),
          .old_data(late_old[gp*PICK_W+:PICK_W])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Early test
  // ---------------------------------------------------------------------------
  wire [2:0] acc_op = !rs_fire ? (st_tri ? ZS_OP_STAMP : ZS_OP_TOKEN) :
                      (rs_zs_cmd_op == QM_ZSOP_READ) ? ZS_OP_READ :
                      (rs_zs_cmd_op == QM_ZSOP_WRITE) ? ZS_OP_WRITE : ZS_OP_CLEAR;
  // The stamp header and mask are taken as they are, and qm_zs_early clears
  // them for resolve commands a stage later, so rs_fire selects few bits.
  wire [ZS_QE_HDR_W-1:0] acc_hdr = ra_zs_data[ZS_QE_HDR_W-1:0];

  wire [ZS_BANK_W-1:0] s0_bank;
  wire s0_bypass;
  wire [QM_CTX_W-1:0] s1_ctx;
  wire [QM_STAMP_W-1:0] s1_stamp;
  wire [ZS_QUADS-1:0] s1_from3;
  wire [ZS_QUADS-1:0] s1_from4;
  wire [ZS_QUADS-1:0] s1_from5;
  wire [ZS_QUADS-1:0] s1_from_clear;
  wire [QM_SF_W-1:0] s1_face;
  wire [QM_CTX_W-1:0] s2_ctx;
  wire [QM_STAMP_W-1:0] s2_stamp;
  wire [NS-1:0] s2_tested;
  wire [NS-1:0] s2_pass;
  wire [ZS_QUADS-1:0] pend_busy;
  wire block_late_idle;
  wire pend_inc_valid;
  wire [ZS_QUADS-1:0] pend_inc_quads;
  wire stage_wr_next;
  wire [ZS_QE_W-1:0] push_entry;
  wire [NS*QM_Z_W-1:0] push_depth;
  wire sum_valid;
  wire sum_write;
  wire [QM_CTX_W-1:0] sum_ctx;
  wire [QM_STAMP_W-1:0] sum_stamp;
  wire sum_exact;
  wire rng_valid;
  wire rng_write;
  wire [QM_CTX_W-1:0] rng_ctx;
  wire [QM_STAMP_W-1:0] rng_stamp;
  wire rng_exact;
  wire [QM_Z_W-1:0] rng_min;
  wire [QM_Z_W-1:0] rng_max;
  wire range_busy;
  wire early_busy;

  qm_zs_early u_early (
      .clk            (clk),
      .rst_n          (rst_n),
      .ax_abort       (ax_abort),
      .acc_valid      (rs_fire || st_fire),
      .acc_op         (acc_op),
      .acc_hdr        (acc_hdr),
      .acc_ctx        (acc_ctx),
      .acc_stamp      (acc_stamp),
      .acc_mask       (ra_zs_data[QM_ST_MASK_LSB+:NS]),
      .s0_ctx         (s0_ctx),
      .s0_stamp       (s0_stamp),
      .s0_state_rd    (early_st_rd),
      .s0_state       (early_st_index),
      .s0_cleared     (s0_cleared),
      .s0_bank        (s0_bank),
      .s0_bypass      (s0_bypass),
      .st_data        (early_st),
      .s1_ctx         (s1_ctx),
      .s1_stamp       (s1_stamp),
      .s2_ctx         (s2_ctx),
      .s2_stamp       (s2_stamp),
      .s1_from3       (s1_from3),
      .s1_from4       (s1_from4),
      .s1_from5       (s1_from5),
      .s1_from_clear  (s1_from_clear),
      .s1_face        (s1_face),
      .s2_tested      (s2_tested),
      .s2_pass        (s2_pass),
      .pend_busy      (pend_busy),
      .block_late_idle(block_late_idle),
      .pend_inc_valid (pend_inc_valid),
      .pend_inc_quads (pend_inc_quads),
      .wr_next_valid  (early_wr_next),
      .wr_next_bank   (early_wr_bank),
      .wr_next_addr   (early_wr_addr),
      .wr_next_mask   (early_wr_next_mask),
      .wr_valid       (early_wr),
      .wr_mask        (early_wr_mask),
      .wr_ctx         (early_wr_ctx),
      .wr_stamp       (early_wr_stamp),
      .clear_valid    (clear_valid),
      .clear_ctx      (clear_ctx),
      .stage_wr_next  (stage_wr_next),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .read_valid     (read_valid),
      .sum_valid      (sum_valid),
      .sum_write      (sum_write),
      .sum_ctx        (sum_ctx),
      .sum_stamp      (sum_stamp),
      .sum_exact      (sum_exact),
      .inflight_queue (queue_inflight),
      .inflight_read  (read_inflight),
      .clear_busy     (clear_busy),
      .early_busy     (early_busy),
      .early_kill     (zs_ax_early_kill)
  );

  // ---------------------------------------------------------------------------
  // Early test data, one slice per quad
  // ---------------------------------------------------------------------------
  localparam integer QUAD_DEPTH_W = QM_QUAD_MASK_W * QM_Z_W;

  genvar gq;
  generate
    for (gq = 0; gq < ZS_QUADS; gq = gq + 1) begin : gen_quad
      qm_zs_quad u_quad (
          .clk(clk),
          .acc_depth(ra_zs_data[QM_ST_DEPTH_LSB+gq*QUAD_DEPTH_W+:QUAD_DEPTH_W]),
          .acc_wdata(rs_zs_cmd_wdata[gq*ZS_QUAD_W+:ZS_QUAD_W]),
          .s0_bank(s0_bank),
          .s0_bypass(s0_bypass),
          .s1_from3(s1_from3[gq]),
          .s1_from4(s1_from4[gq]),
          .s1_from5(s1_from5[gq]),
          .s1_from_clear(s1_from_clear[gq]),
          .rd_data({
            bank_rd[3*QM_ZS_STAMP_W+gq*ZS_QUAD_W+:ZS_QUAD_W],
            bank_rd[2*QM_ZS_STAMP_W+gq*ZS_QUAD_W+:ZS_QUAD_W],
            bank_rd[1*QM_ZS_STAMP_W+gq*ZS_QUAD_W+:ZS_QUAD_W],
            bank_rd[0*QM_ZS_STAMP_W+gq*ZS_QUAD_W+:ZS_QUAD_W]
          }),
          .clear_cfg({ax_cfg_clear_stencil, ax_cfg_clear_depth}),
          .st_ztest(early_st[ZS_ST_ZTEST]),
          .st_zfunc(early_st[ZS_ST_ZFUNC_LSB+:3]),
          .st_zwrite(early_st[ZS_ST_ZWRITE]),
          .st_sten(early_st[ZS_ST_STEN_EN]),
          .s1_face(s1_face),
          .s2_tested(s2_tested[gq*QM_QUAD_MASK_W+:QM_QUAD_MASK_W]),
          .s2_pass(s2_pass[gq*QM_QUAD_MASK_W+:QM_QUAD_MASK_W]),
          .s3_data(early_wr_data[gq*ZS_QUAD_W+:ZS_QUAD_W]),
          .s3_depth(push_depth[gq*QUAD_DEPTH_W+:QUAD_DEPTH_W])
      );
    end
  endgenerate

  // The range tree takes the depths of the stage 3 data. They are selected in
  // the port connection and not through a wire of their own, so that the
  // layout block of this level makes no port of them.
  function automatic [NS*QM_Z_W-1:0] stamp_depths(input [QM_ZS_STAMP_W-1:0] stamp);
    integer i;
    begin
      for (i = 0; i < NS; i = i + 1) stamp_depths[i*QM_Z_W+:QM_Z_W] = stamp[i*SW+:QM_Z_W];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pending late quads
  // ---------------------------------------------------------------------------
  wire dec_valid;
  wire [QM_CTX_W-1:0] dec_ctx;
  wire [QM_QPOS_W-1:0] dec_qpos;
  wire pend_any;

  qm_zs_pend u_pend (
      .clk            (clk),
      .rst_n          (rst_n),
      .ax_abort       (ax_abort),
      .look_ctx       (s1_ctx),
      .look_stamp     (s1_stamp),
      .inc_ctx        (s2_ctx),
      .inc_stamp      (s2_stamp),
      .pend_busy      (pend_busy),
      .block_late_idle(block_late_idle),
      .inc_valid      (pend_inc_valid),
      .inc_quads      (pend_inc_quads),
      .dec_valid      (dec_valid),
      .dec_ctx        (dec_ctx),
      .dec_qpos       (dec_qpos),
      .pend_any       (pend_any)
  );

  wire unused_pend = &{1'b0, pend_any};

  // ---------------------------------------------------------------------------
  // Output queue and kept sample depths
  // ---------------------------------------------------------------------------
  wire keep_wr_valid;
  wire [QM_TAG_W-1:0] keep_wr_tag;
  wire [ZS_KEEP_W-1:0] keep_wr_data;
  wire [ZS_KEEP_W-1:0] keep_rd;

  qm_zs_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .ax_abort     (ax_abort),
      .stage_wr_next(stage_wr_next),
      .push_valid   (push_valid),
      .push_entry   (push_entry),
      .push_depth   (push_depth),
      .zs_or_valid  (zs_or_valid),
      .zs_or_ready  (zs_or_ready),
      .zs_or_data   (zs_or_data),
      .or_zs_tag    (or_zs_tag),
      .keep_wr_valid(keep_wr_valid),
      .keep_wr_tag  (keep_wr_tag),
      .keep_wr_data (keep_wr_data),
      .queue_count  (queue_count)
  );

  qm_ram_1r1w #(
      .DEPTH (QM_TAGS),
      .WIDTH (ZS_KEEP_W),
      .MASK_W(1)
  ) u_keep (
      .clk    (clk),
      .wr_en  (keep_wr_valid),
      .wr_addr(keep_wr_tag),
      .wr_data(keep_wr_data),
      .wr_mask(1'b1),
      .rd_en  (late_read),
      .rd_addr(or_rt_data[QM_RT_TAG_LSB+:QM_TAG_W]),
      .rd_data(keep_rd)
  );

  // ---------------------------------------------------------------------------
  // Late test
  // ---------------------------------------------------------------------------
  wire late_busy;

  qm_zs_late u_late (
      .clk             (clk),
      .rst_n           (rst_n),
      .ax_abort        (ax_abort),
      .clear_word      (clear_word),
      .rt_valid        (rt_fire && rt_tri),
      .rt_late         (rt_late),
      .rt_front        (or_rt_data[QM_RT_FRONT_LSB]),
      .rt_ctx          (rt_ctx),
      .rt_qpos         (rt_qpos),
      .rt_mask         (or_rt_data[QM_RT_MASK_LSB+:QM_QUAD_MASK_W]),
      .rt_discard      (or_rt_data[QM_RT_DISCARD_LSB+:4]),
      .rt_depth        (or_rt_data[QM_RT_DEPTH_LSB+:4*QM_Z_W]),
      .l1_ctx          (l1_ctx),
      .l1_qpos         (l1_qpos),
      .l1_cleared      (l1_cleared),
      .l1_from_bank    (late_from_bank),
      .l1_source       (late_source),
      .l1_from3        (late_from3),
      .l1_from4        (late_from4),
      .l1_from5        (late_from5),
      .l1_from_clear   (late_from_clear),
      .l2_clear        (late_clear),
      .l2_old          (late_old),
      .l3_data         (late_l3_data),
      .l5_data         (late_l5_data),
      .keep_data       (keep_rd),
      .st_data         (late_st),
      .wr_next_valid   (late_wr_next),
      .wr_next_bank    (late_wr_bank),
      .wr_next_quad    (late_wr_next_quad),
      .wr_next_addr    (late_wr_addr),
      .wr_valid        (late_wr),
      .wr_data         (late_wr_data),
      .wr_ctx          (late_wr_ctx),
      .wr_qpos         (late_wr_qpos),
      .dec_valid       (dec_valid),
      .dec_ctx         (dec_ctx),
      .dec_qpos        (dec_qpos),
      .zs_bl_late_valid(zs_bl_late_valid),
      .zs_bl_late_pass (zs_bl_late_pass),
      .late_busy       (late_busy)
  );

  wire unused_rt = &{1'b0, or_rt_data[QM_RT_CSLOT_LSB], or_rt_data[QM_RT_COLOR_LSB+:QM_RT_DEPTH_LSB-QM_RT_COLOR_LSB],
                     or_rt_data[QM_RT_W-1:QM_RT_FLAGS_LSB]};

  // ---------------------------------------------------------------------------
  // HiZ narrowing
  // ---------------------------------------------------------------------------
  qm_zs_range u_range (
      .clk         (clk),
      .rst_n       (rst_n),
      .ax_abort    (ax_abort),
      .in_valid    (sum_valid),
      .in_write    (sum_write),
      .in_ctx      (sum_ctx),
      .in_stamp    (sum_stamp),
      .in_exact    (sum_exact),
      .in_depth    (stamp_depths(early_wr_data)),
      .poison_valid(late_wr),
      .poison_ctx  (late_wr_ctx),
      .poison_qpos (late_wr_qpos),
      .sum_valid   (rng_valid),
      .sum_write   (rng_write),
      .sum_ctx     (rng_ctx),
      .sum_stamp   (rng_stamp),
      .sum_exact   (rng_exact),
      .sum_min     (rng_min),
      .sum_max     (rng_max),
      .range_busy  (range_busy)
  );

  wire report_busy;

  qm_zs_hiz u_hiz (
      .clk             (clk),
      .rst_n           (rst_n),
      .ax_abort        (ax_abort),
      .clear_depth     (clear_word[QM_Z_W-1:0]),
      .sum_valid       (rng_valid),
      .sum_write       (rng_write),
      .sum_ctx         (rng_ctx),
      .sum_stamp       (rng_stamp),
      .sum_exact       (rng_exact),
      .sum_min         (rng_min),
      .sum_max         (rng_max),
      .poison_valid    (late_wr),
      .poison_ctx      (late_wr_ctx),
      .poison_qpos     (late_wr_qpos),
      .clear_valid     (clear_valid),
      .clear_ctx       (clear_ctx),
      .zs_ra_hiz_valid (zs_ra_hiz_valid),
      .zs_ra_hiz_ctx   (zs_ra_hiz_ctx),
      .zs_ra_hiz_blk   (zs_ra_hiz_blk),
      .zs_ra_hiz_narrow(zs_ra_hiz_narrow),
      .zs_ra_hiz_min   (zs_ra_hiz_min),
      .zs_ra_hiz_max   (zs_ra_hiz_max),
      .report_busy     (report_busy)
  );

  // ---------------------------------------------------------------------------
  // Resolve read data
  // ---------------------------------------------------------------------------
  // The queue is split into 64-bit lanes that move together, so no read
  // pointer selects more than one lane. Room is reserved at accept, so the
  // queue never refuses a read.
  localparam integer RDATA_LANE_W = 64;
  localparam integer RDATA_LANES = QM_ZS_STAMP_W / RDATA_LANE_W;

  wire [RDATA_LANES-1:0] rdata_in_ready;
  wire [RDATA_LANES-1:0] rdata_out_valid;
  wire [RDATA_LANES*RCW-1:0] rdata_lane_count;

  genvar gr;
  generate
    for (gr = 0; gr < RDATA_LANES; gr = gr + 1) begin : gen_rdata
      qm_fifo_clr #(
          .WIDTH(RDATA_LANE_W),
          .DEPTH(ZS_RDATA_DEPTH)
      ) u_rdata (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (1'b0),
          .in_valid (read_valid),
          .in_ready (rdata_in_ready[gr]),
          .in_data  (early_wr_data[gr*RDATA_LANE_W+:RDATA_LANE_W]),
          .out_valid(rdata_out_valid[gr]),
          .out_ready(zs_rs_rdata_ready),
          .out_data (zs_rs_rdata_data[gr*RDATA_LANE_W+:RDATA_LANE_W]),
          .count    (rdata_lane_count[gr*RCW+:RCW])
      );
    end
  endgenerate

  assign zs_rs_rdata_valid = rdata_out_valid[0];
  assign rdata_count = rdata_lane_count[0+:RCW];

  // Lane agreement for the checker
  wire rdata_lanes_agree = (rdata_out_valid == {RDATA_LANES{rdata_out_valid[0]}}) &&
                           (rdata_lane_count == {RDATA_LANES{rdata_count}});

  wire unused_rdata = &{1'b0, rdata_in_ready, rdata_out_valid[RDATA_LANES-1:1],
                        rdata_lane_count[RDATA_LANES*RCW-1:RCW], rdata_lanes_agree};

  assign zs_idle = run_q && !early_busy && !late_busy && !range_busy && !report_busy && (queue_count == {QCW{1'b0}}) &&
                   !zs_rs_rdata_valid;

endmodule
