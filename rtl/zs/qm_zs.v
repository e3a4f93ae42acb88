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

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer SW = QM_ZS_SAMPLE_W;
  localparam integer CTX_QUADS = 64 * ZS_QUADS;
  localparam integer QCW = ZS_QUEUE_AW + 1;
  localparam integer RCW = $clog2(ZS_RDATA_DEPTH + 1);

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
  input wire [1:0] rs_zs_cmd_op;
  input wire [QM_CTX_W-1:0] rs_zs_cmd_ctx;
  input wire [QM_STAMP_W-1:0] rs_zs_cmd_stamp;
  input wire [QM_ZS_STAMP_W-1:0] rs_zs_cmd_wdata;
  output wire zs_rs_rdata_valid;
  input wire zs_rs_rdata_ready;
  output wire [QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;
  output wire zs_idle;
  output wire [ZS_QUADS-1:0] zs_ax_early_kill;

  wire [SW-1:0] clear_word = {ax_cfg_clear_stencil, ax_cfg_clear_depth};

  // Ready outputs stay low until the first cycle out of reset
  reg run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_q <= 1'b0;
    else run_q <= 1'b1;
  end

  // ===========================================================================
  // State tables, one per test path
  // ===========================================================================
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
  wire st_fire;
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
      .rd_en  (st_fire),
      .rd_addr(ra_zs_data[QM_ST_STATE_LSB+:QM_STATE_W]),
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

  // ===========================================================================
  // Arbitration, late test first, then resolve, then stamps
  // ===========================================================================
  wire [QM_QPOS_W-1:0] rt_qpos = or_rt_data[QM_RT_QPOS_LSB+:QM_QPOS_W];
  wire [QM_CTX_W-1:0] rt_ctx = or_rt_data[QM_RT_CTX_LSB+:QM_CTX_W];
  wire rt_tri = (or_rt_data[QM_RT_KIND_LSB+:QM_KIND_W] == QM_KIND_TRI);
  wire rt_late = or_rt_data[QM_RT_LATE_LSB];
  wire late_read = rt_fire && rt_tri && rt_late;

  // A late quad holds its bank while offered, whether or not qm_blend takes
  // it, so that bl_rt_ready has no path to the input readies.
  wire late_offer = or_rt_valid && zs_rt_ready && rt_tri && rt_late;
  wire [1:0] late_bank = {rt_qpos[5], rt_qpos[1]};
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
  wire queue_room = (queue_used < (QCW + 2)'(ZS_QUEUE_DEPTH));
  wire read_room = (read_used < (RCW + 2)'(ZS_RDATA_DEPTH));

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
  assign st_fire = ra_zs_valid && ra_zs_ready;

  // ===========================================================================
  // Cleared bits, one per quad {ctx, stamp, quad}
  // ===========================================================================
  reg [QM_CTXS*CTX_QUADS-1:0] cleared_q;

  wire [QM_CTX_W-1:0] acc_ctx = rs_fire ? rs_zs_cmd_ctx : st_ctx;
  wire [QM_STAMP_W-1:0] acc_stamp = rs_fire ? rs_zs_cmd_stamp : st_stamp;
  wire [ZS_QUADS-1:0] acc_cleared = cleared_q[{acc_ctx, acc_stamp, 2'b00}+:ZS_QUADS];
  wire late_cleared = cleared_q[{rt_ctx, rt_qpos[7:5], rt_qpos[3:1], rt_qpos[4], rt_qpos[0]}];

  wire early_wr;
  wire [1:0] early_wr_bank;
  wire [ZS_BANK_AW-1:0] early_wr_addr;
  wire [QM_ZS_STAMP_W-1:0] early_wr_data;
  wire [ZS_QUADS-1:0] early_wr_mask;
  wire [QM_CTX_W-1:0] early_wr_ctx;
  wire [QM_STAMP_W-1:0] early_wr_stamp;
  wire clear_valid;
  wire [QM_CTX_W-1:0] clear_ctx;
  wire late_wr;
  wire [1:0] late_wr_bank;
  wire [ZS_BANK_AW-1:0] late_wr_addr;
  wire [QM_ZS_STAMP_W-1:0] late_wr_data;
  wire [ZS_QUADS-1:0] late_wr_mask;
  wire [QM_CTX_W-1:0] late_wr_ctx;
  wire [QM_QPOS_W-1:0] late_wr_qpos;

  wire [9:0] late_clr_index = {
    late_wr_ctx, late_wr_qpos[7:5], late_wr_qpos[3:1], late_wr_qpos[4], late_wr_qpos[0]
  };

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleared_q <= {(QM_CTXS * CTX_QUADS) {1'b0}};
    end else begin
      if (clear_valid) begin
        for (c = 0; c < QM_CTXS; c = c + 1) begin
          if (clear_ctx == c[QM_CTX_W-1:0]) cleared_q[c*CTX_QUADS+:CTX_QUADS] <= {CTX_QUADS{1'b1}};
        end
      end
      if (early_wr) begin
        for (c = 0; c < ZS_QUADS; c = c + 1) begin
          if (early_wr_mask[c]) cleared_q[{early_wr_ctx, early_wr_stamp, c[1:0]}] <= 1'b0;
        end
      end
      if (late_wr) cleared_q[late_clr_index] <= 1'b0;
    end
  end

  // ===========================================================================
  // Banks
  // ===========================================================================
  wire early_rd = (rs_fire && rs_uses_bank) || (st_fire && st_tri);
  wire [1:0] early_bank = {acc_stamp[3], acc_stamp[0]};
  wire [ZS_BANK_AW-1:0] early_addr = {acc_ctx, acc_stamp[5:4], acc_stamp[2:1]};
  wire [QM_ZS_STAMP_W-1:0] bank_rd[0:ZS_BANKS-1];

  genvar gb;
  generate
    for (gb = 0; gb < ZS_BANKS; gb = gb + 1) begin : gen_bank
      wire late_rd_here = late_read && (late_bank == gb);
      wire late_wr_here = late_wr && (late_wr_bank == gb);
      qm_ram_1r1w #(
          .DEPTH (ZS_BANK_DEPTH),
          .WIDTH (QM_ZS_STAMP_W),
          .MASK_W(ZS_QUADS)
      ) u_bank (
          .clk    (clk),
          .wr_en  (late_wr_here || (early_wr && (early_wr_bank == gb))),
          .wr_addr(late_wr_here ? late_wr_addr : early_wr_addr),
          .wr_data(late_wr_here ? late_wr_data : early_wr_data),
          .wr_mask(late_wr_here ? late_wr_mask : early_wr_mask),
          .rd_en  (late_rd_here || (early_rd && (early_bank == gb))),
          .rd_addr(late_rd_here ? late_addr : early_addr),
          .rd_data(bank_rd[gb])
      );
    end
  endgenerate

  reg [1:0] early_bank_q;
  reg [1:0] late_bank_q;
  always @(posedge clk) begin
    early_bank_q <= early_bank;
    late_bank_q  <= late_bank;
  end

  // ===========================================================================
  // Early test
  // ===========================================================================
  wire [2:0] acc_op = !rs_fire ? (st_tri ? ZS_OP_STAMP : ZS_OP_TOKEN) :
                      (rs_zs_cmd_op == QM_ZSOP_READ) ? ZS_OP_READ :
                      (rs_zs_cmd_op == QM_ZSOP_WRITE) ? ZS_OP_WRITE : ZS_OP_CLEAR;
  wire [ZS_QE_HDR_W-1:0] acc_hdr;
  assign acc_hdr = rs_fire ? ({{(ZS_QE_HDR_W - QM_CTX_W) {1'b0}}, rs_zs_cmd_ctx} << QM_ST_CTX_LSB) :
                             ra_zs_data[ZS_QE_HDR_W-1:0];

  wire [QM_CTX_W-1:0] s1_ctx;
  wire [QM_STAMP_W-1:0] s1_stamp;
  wire [QM_CTX_W-1:0] s2_ctx;
  wire [QM_STAMP_W-1:0] s2_stamp;
  wire [ZS_QUADS-1:0] pend_busy;
  wire block_late_idle;
  wire pend_inc_valid;
  wire [ZS_QUADS-1:0] pend_inc_quads;
  wire [ZS_QE_W-1:0] push_entry;
  wire [NS*QM_Z_W-1:0] push_depth;
  wire [QM_ZS_STAMP_W-1:0] read_data;
  wire sum_valid;
  wire sum_write;
  wire [QM_CTX_W-1:0] sum_ctx;
  wire [QM_STAMP_W-1:0] sum_stamp;
  wire sum_exact;
  wire [NS*QM_Z_W-1:0] sum_depth;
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
      .clear_word     (clear_word),
      .acc_valid      (rs_fire || st_fire),
      .acc_op         (acc_op),
      .acc_hdr        (acc_hdr),
      .acc_stamp      (acc_stamp),
      .acc_mask       (rs_fire ? {NS{1'b0}} : ra_zs_data[QM_ST_MASK_LSB+:NS]),
      .acc_depth      (ra_zs_data[QM_ST_DEPTH_LSB+:NS*QM_Z_W]),
      .acc_wdata      (rs_zs_cmd_wdata),
      .acc_cleared    (acc_cleared),
      .rd_data        (bank_rd[early_bank_q]),
      .st_data        (early_st),
      .s1_ctx         (s1_ctx),
      .s1_stamp       (s1_stamp),
      .s2_ctx         (s2_ctx),
      .s2_stamp       (s2_stamp),
      .pend_busy      (pend_busy),
      .block_late_idle(block_late_idle),
      .pend_inc_valid (pend_inc_valid),
      .pend_inc_quads (pend_inc_quads),
      .wr_valid       (early_wr),
      .wr_bank        (early_wr_bank),
      .wr_addr        (early_wr_addr),
      .wr_data        (early_wr_data),
      .wr_mask        (early_wr_mask),
      .wr_ctx         (early_wr_ctx),
      .wr_stamp       (early_wr_stamp),
      .clear_valid    (clear_valid),
      .clear_ctx      (clear_ctx),
      .push_valid     (push_valid),
      .push_entry     (push_entry),
      .push_depth     (push_depth),
      .read_valid     (read_valid),
      .read_data      (read_data),
      .sum_valid      (sum_valid),
      .sum_write      (sum_write),
      .sum_ctx        (sum_ctx),
      .sum_stamp      (sum_stamp),
      .sum_exact      (sum_exact),
      .sum_depth      (sum_depth),
      .inflight_queue (queue_inflight),
      .inflight_read  (read_inflight),
      .clear_busy     (clear_busy),
      .early_busy     (early_busy),
      .early_kill     (zs_ax_early_kill)
  );

  // ===========================================================================
  // Pending late quads
  // ===========================================================================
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

  // ===========================================================================
  // Output queue and kept sample depths
  // ===========================================================================
  wire keep_wr_valid;
  wire [QM_TAG_W-1:0] keep_wr_tag;
  wire [ZS_KEEP_W-1:0] keep_wr_data;
  wire [ZS_KEEP_W-1:0] keep_rd;

  qm_zs_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .ax_abort     (ax_abort),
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

  // ===========================================================================
  // Late test
  // ===========================================================================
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
      .rt_cleared      (late_cleared),
      .rd_data         (bank_rd[late_bank_q]),
      .keep_data       (keep_rd),
      .st_data         (late_st),
      .wr_valid        (late_wr),
      .wr_bank         (late_wr_bank),
      .wr_addr         (late_wr_addr),
      .wr_data         (late_wr_data),
      .wr_mask         (late_wr_mask),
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

  // ===========================================================================
  // HiZ narrowing
  // ===========================================================================
  qm_zs_range u_range (
      .clk         (clk),
      .rst_n       (rst_n),
      .ax_abort    (ax_abort),
      .in_valid    (sum_valid),
      .in_write    (sum_write),
      .in_ctx      (sum_ctx),
      .in_stamp    (sum_stamp),
      .in_exact    (sum_exact),
      .in_depth    (sum_depth),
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
      .clear_depth     (ax_cfg_clear_depth),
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

  // ===========================================================================
  // Resolve read data
  // ===========================================================================
  // Room is reserved at accept, so the queue never refuses a read
  wire rdata_in_ready;
  wire unused_rdata = &{1'b0, rdata_in_ready};

  qm_fifo #(
      .WIDTH(QM_ZS_STAMP_W),
      .DEPTH(ZS_RDATA_DEPTH)
  ) u_rdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid),
      .in_ready (rdata_in_ready),
      .in_data  (read_data),
      .out_valid(zs_rs_rdata_valid),
      .out_ready(zs_rs_rdata_ready),
      .out_data (zs_rs_rdata_data),
      .count    (rdata_count)
  );

  assign zs_idle = run_q && !early_busy && !late_busy && !range_busy && !report_busy && (queue_count == {QCW{1'b0}}) &&
                   !zs_rs_rdata_valid;

endmodule
