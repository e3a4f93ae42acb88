// =============================================================================
// qm_resolve_store.v : tile resolve, sample and D24S8 stores
// =============================================================================

module qm_resolve_store (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_width,
    ax_cfg_height,
    ax_cfg_format,
    ax_cfg_flags,
    ax_cfg_color_addr,
    ax_cfg_color_pitch,
    ax_cfg_samp_addr,
    ax_cfg_zs_addr,
    bl_rs_done_valid,
    bl_rs_done_ctx,
    bl_rs_done_cslot,
    tile_table,
    rs_bl_rd_valid,
    rs_bl_rd_cslot,
    rs_bl_rd_addr,
    bl_rs_rd_data,
    zcmd_valid,
    zcmd_ready,
    zcmd_ctx,
    zcmd_stamp,
    zs_rs_rdata_valid,
    zs_rs_rdata_ready,
    zs_rs_rdata_data,
    rs_ms_aw_valid,
    rs_ms_aw_ready,
    rs_ms_aw_addr,
    rs_ms_aw_len,
    rs_ms_w_valid,
    rs_ms_w_ready,
    rs_ms_w_data,
    rs_ms_w_strb,
    rs_ms_w_last,
    rs_ms_b_valid,
    slot_free_mask,
    rs_ts_ctx_free,
    rs_ts_ctx_free_ctx,
    rs_ts_stores_idle,
    store_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_PCOORD_W-1:0] ax_cfg_width;
  input wire [QM_PCOORD_W-1:0] ax_cfg_height;
  input wire ax_cfg_format;
  input wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  input wire [QM_ADDR_W-1:0] ax_cfg_color_addr;
  input wire [QM_CFG_WORD_W-1:0] ax_cfg_color_pitch;
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire bl_rs_done_valid;
  input wire [QM_CTX_W-1:0] bl_rs_done_ctx;
  input wire [QM_CSLOT_W-1:0] bl_rs_done_cslot;
  input wire [QM_CTXS*RS_TILE_W-1:0] tile_table;
  output wire rs_bl_rd_valid;
  output wire [QM_CSLOT_W-1:0] rs_bl_rd_cslot;
  output wire [QM_QPOS_W-1:0] rs_bl_rd_addr;
  input wire [RS_WORD_W-1:0] bl_rs_rd_data;
  output wire zcmd_valid;
  input wire zcmd_ready;
  output wire [QM_CTX_W-1:0] zcmd_ctx;
  output wire [QM_STAMP_W-1:0] zcmd_stamp;
  input wire zs_rs_rdata_valid;
  output wire zs_rs_rdata_ready;
  input wire [QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;
  output wire rs_ms_aw_valid;
  input wire rs_ms_aw_ready;
  output wire [QM_ADDR_W-1:0] rs_ms_aw_addr;
  output wire [QM_LEN_W-1:0] rs_ms_aw_len;
  output wire rs_ms_w_valid;
  input wire rs_ms_w_ready;
  output wire [QM_DATA_W-1:0] rs_ms_w_data;
  output wire [QM_STRB_W-1:0] rs_ms_w_strb;
  output wire rs_ms_w_last;
  input wire rs_ms_b_valid;
  output wire [QM_CSLOTS-1:0] slot_free_mask;
  output reg rs_ts_ctx_free;
  output reg [QM_CTX_W-1:0] rs_ts_ctx_free_ctx;
  output wire rs_ts_stores_idle;
  output wire store_idle;

  localparam integer TILE_W = 2 * QM_TCOORD_W + QM_PR_FLAGS_W;

  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_SETUP = 3'd1;
  localparam [2:0] T_BASE = 3'd2;
  localparam [2:0] T_RESOLVE = 3'd3;
  localparam [2:0] T_HAND = 3'd4;

  localparam integer ROWQ_DEPTH = 12;
  localparam integer AWQ_DEPTH = 4;
  localparam integer WQ_DEPTH = 8;
  localparam integer AW_W = QM_ADDR_W + QM_LEN_W;
  localparam integer W_W = QM_DATA_W + QM_STRB_W + 1;
  localparam integer ROW_W = 3 + QM_LEN_W + QM_ADDR_W + QM_STRB_W + QM_DATA_W;
  localparam integer CNT_W = 4;
  localparam integer RD_LAT = 7;  // slot read plus filter
  localparam integer OUT_W = 10;
  localparam integer AHEAD_W = 4;  // a one-beat burst per W entry

  localparam [1:0] PORT_RESOLVE = 2'd0;
  localparam [1:0] PORT_SAMP = 2'd1;
  localparam [1:0] PORT_ZS = 2'd2;

  // ---------------------------------------------------------------------------
  // Finished tiles
  // ---------------------------------------------------------------------------
  wire done_valid;
  reg done_pop;
  wire [QM_CTX_W+QM_CSLOT_W-1:0] done_data;

  // At most one tile per color slot is done, so the queue never fills
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(QM_CTX_W + QM_CSLOT_W),
      .DEPTH(QM_CSLOTS)
  ) u_done (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (bl_rs_done_valid && !ax_abort),
      .in_ready (),
      .in_data  ({bl_rs_done_ctx, bl_rs_done_cslot}),
      .out_valid(done_valid),
      .out_ready(done_pop || ax_abort),
      .out_data (done_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [QM_CTX_W-1:0] done_ctx = done_data[QM_CSLOT_W+:QM_CTX_W];
  wire [TILE_W-1:0] done_tile = tile_table[TILE_W*done_ctx+:TILE_W];

  // ---------------------------------------------------------------------------
  // Resolve controller
  // ---------------------------------------------------------------------------
  reg [2:0] t_state_q;
  reg [QM_CTX_W-1:0] t_ctx_q;
  reg [QM_CSLOT_W-1:0] t_slot_q;
  reg [QM_TCOORD_W-1:0] t_tx_q;
  reg [QM_TCOORD_W-1:0] t_ty_q;
  reg t_samp_q;
  reg t_zs_q;
  reg t_resolve_q;
  reg t_freed_q;
  reg [39:0] t_row_off_q;  // 32 ty pitch
  reg [QM_ADDR_W-1:0] t_col_q;  // color_addr + tile column
  reg [QM_ADDR_W-1:0] t_color_base_q;
  reg [5:0] t_vw_q;
  reg [5:0] t_vh_q;
  reg [7:0] index_q;  // slot read index
  reg slot_free_valid;
  reg [QM_CSLOT_W-1:0] slot_free_cslot;
  wire copy_free_valid;
  wire [QM_CSLOT_W-1:0] copy_free_cslot;

  wire fmt16 = ax_cfg_format == QM_FMT_RGBA16F[0];
  wire [QM_PR_FLAGS_W-1:0] done_flags = done_tile[2*QM_TCOORD_W+:QM_PR_FLAGS_W];
  wire [QM_TCOORD_W-1:0] done_tx = done_tile[0+:QM_TCOORD_W];
  wire [QM_TCOORD_W-1:0] done_ty = done_tile[QM_TCOORD_W+:QM_TCOORD_W];
  wire [QM_PCOORD_W-1:0] tile_x0 = {1'b0, done_tx, 5'd0};
  wire [QM_PCOORD_W-1:0] tile_y0 = {1'b0, done_ty, 5'd0};
  wire [QM_PCOORD_W-1:0] width_left = ax_cfg_width - tile_x0;
  wire [QM_PCOORD_W-1:0] height_left = ax_cfg_height - tile_y0;

  wire resolve_rd;
  wire resolve_last = resolve_rd && (index_q == (fmt16 ? 8'd255 : 8'd127));
  wire hand_ready;
  wire hand_copy = t_samp_q || t_zs_q;
  wire hand_go = (t_state_q == T_HAND) && (!hand_copy || hand_ready) && !ax_abort;
  wire copies_behind;

  // Without a D24S8 store the context is no longer needed
  wire setup_free = (t_state_q == T_SETUP) && !t_zs_q && !ax_abort;

  always @(*) done_pop = (t_state_q == T_IDLE) && done_valid && !copies_behind && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_state_q       <= T_IDLE;
      t_ctx_q         <= {QM_CTX_W{1'b0}};
      t_slot_q        <= {QM_CSLOT_W{1'b0}};
      t_tx_q          <= {QM_TCOORD_W{1'b0}};
      t_ty_q          <= {QM_TCOORD_W{1'b0}};
      t_samp_q        <= 1'b0;
      t_zs_q          <= 1'b0;
      t_resolve_q     <= 1'b0;
      t_freed_q       <= 1'b0;
      t_vw_q          <= 6'd0;
      t_vh_q          <= 6'd0;
      index_q         <= 8'd0;
      slot_free_valid <= 1'b0;
      slot_free_cslot <= {QM_CSLOT_W{1'b0}};
    end else if (ax_abort) begin
      t_state_q       <= T_IDLE;
      slot_free_valid <= 1'b0;
    end else begin
      slot_free_valid <= 1'b0;
      case (t_state_q)
        T_IDLE: begin
          if (done_pop) begin
            t_ctx_q <= done_ctx;
            t_slot_q <= done_data[QM_CSLOT_W-1:0];
            t_tx_q <= done_tx;
            t_ty_q <= done_ty;
            t_resolve_q <= ax_cfg_flags[RS_CF_STORE_COLOR] && !done_flags[QM_TF_PARTIAL];
            t_samp_q <= ax_cfg_flags[RS_CF_STORE_SAMP] || done_flags[QM_TF_STORE_SAMP];
            t_zs_q <= ax_cfg_flags[RS_CF_STORE_ZS] || done_flags[QM_TF_STORE_SAMP];
            t_vw_q <= (width_left > 14'd32) ? 6'd32 : width_left[5:0];
            t_vh_q <= (height_left > 14'd32) ? 6'd32 : height_left[5:0];
            t_freed_q <= 1'b0;
            t_state_q <= T_SETUP;
          end
        end
        T_SETUP: t_state_q <= T_BASE;
        T_BASE: begin
          index_q   <= 8'd0;
          t_state_q <= t_resolve_q ? T_RESOLVE : T_HAND;
        end
        T_RESOLVE: begin
          if (resolve_rd) index_q <= index_q + 1'b1;
          if (resolve_last) t_state_q <= T_HAND;
        end
        default: begin
          // Without sample stores the slot has had its last read
          if (!t_samp_q && !t_freed_q) begin
            slot_free_valid <= 1'b1;
            slot_free_cslot <= t_slot_q;
            t_freed_q <= 1'b1;
          end
          if (hand_go) t_state_q <= T_IDLE;
        end
      endcase
    end
  end

  // Tile bases, computed over the setup cycles
  always @(posedge clk) begin
    t_row_off_q <= ({8'd0, ax_cfg_color_pitch} * {32'd0, t_ty_q}) << 5;
    t_col_q <= ax_cfg_color_addr +
        (fmt16 ? {{(QM_ADDR_W - 16) {1'b0}}, t_tx_q, 8'd0} : {{(QM_ADDR_W - 15) {1'b0}}, t_tx_q, 7'd0});
    if (t_state_q == T_BASE) t_color_base_q <= t_col_q + t_row_off_q;
  end

  // ---------------------------------------------------------------------------
  // Sample and D24S8 stores
  // ---------------------------------------------------------------------------
  wire copy_rd_request;
  wire copy_rd_grant;
  wire [QM_CSLOT_W-1:0] copy_rd_cslot;
  wire [RS_WADDR_W-1:0] copy_rd_addr;
  wire samp_valid;
  wire samp_pop;
  wire samp_first;
  wire samp_last;
  wire samp_tile_last;
  wire [QM_ADDR_W-1:0] samp_addr;
  wire [QM_DATA_W-1:0] samp_data;
  wire zs_valid;
  wire zs_pop;
  wire zs_first;
  wire zs_last;
  wire zs_tile_last;
  wire [QM_ADDR_W-1:0] zs_addr;
  wire [QM_DATA_W-1:0] zs_data;
  wire ctx_done;
  wire [QM_CTX_W-1:0] ctx_done_id;
  wire copy_idle;

  qm_resolve_copy u_copy (
      .clk              (clk),
      .rst_n            (rst_n),
      .ax_abort         (ax_abort),
      .ax_cfg_format    (ax_cfg_format),
      .ax_cfg_samp_addr (ax_cfg_samp_addr),
      .ax_cfg_zs_addr   (ax_cfg_zs_addr),
      .hand_valid       ((t_state_q == T_HAND) && hand_copy),
      .hand_ready       (hand_ready),
      .hand_ctx         (t_ctx_q),
      .hand_cslot       (t_slot_q),
      .hand_tile        ({t_ty_q, t_tx_q}),
      .hand_samp        (t_samp_q),
      .hand_zs          (t_zs_q),
      .rd_request       (copy_rd_request),
      .rd_grant         (copy_rd_grant),
      .rd_cslot         (copy_rd_cslot),
      .rd_addr          (copy_rd_addr),
      .bl_rs_rd_data    (bl_rs_rd_data),
      .zcmd_valid       (zcmd_valid),
      .zcmd_ready       (zcmd_ready),
      .zcmd_ctx         (zcmd_ctx),
      .zcmd_stamp       (zcmd_stamp),
      .zs_rs_rdata_valid(zs_rs_rdata_valid),
      .zs_rs_rdata_ready(zs_rs_rdata_ready),
      .zs_rs_rdata_data (zs_rs_rdata_data),
      .samp_valid       (samp_valid),
      .samp_pop         (samp_pop),
      .samp_first       (samp_first),
      .samp_last        (samp_last),
      .samp_tile_last   (samp_tile_last),
      .samp_addr        (samp_addr),
      .samp_data        (samp_data),
      .zs_valid         (zs_valid),
      .zs_pop           (zs_pop),
      .zs_first         (zs_first),
      .zs_last          (zs_last),
      .zs_tile_last     (zs_tile_last),
      .zs_addr          (zs_addr),
      .zs_data          (zs_data),
      .free_valid       (copy_free_valid),
      .free_cslot       (copy_free_cslot),
      .ctx_done         (ctx_done),
      .ctx_done_id      (ctx_done_id),
      .copy_idle        (copy_idle)
  );

  // ---------------------------------------------------------------------------
  // Copy window
  // ---------------------------------------------------------------------------
  // The resolve engine takes the next tile only when every copy still owed
  // belongs to the tile it has just handed off. Its resolved rows can then
  // pass the copies of one earlier tile but never those of two.
  reg [1:0] samp_owed_q;
  reg [1:0] zs_owed_q;
  reg prev_samp_q;
  reg prev_zs_q;
  wire samp_tile_done = samp_pop && samp_tile_last;
  wire zs_tile_done = zs_pop && zs_tile_last;
  wire samp_handed = hand_go && t_samp_q;
  wire zs_handed = hand_go && t_zs_q;

  assign copies_behind = (samp_owed_q > {1'b0, prev_samp_q}) || (zs_owed_q > {1'b0, prev_zs_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      samp_owed_q <= 2'd0;
      zs_owed_q   <= 2'd0;
      prev_samp_q <= 1'b0;
      prev_zs_q   <= 1'b0;
    end else if (ax_abort) begin
      samp_owed_q <= 2'd0;
      zs_owed_q   <= 2'd0;
      prev_samp_q <= 1'b0;
      prev_zs_q   <= 1'b0;
    end else begin
      samp_owed_q <= samp_owed_q + {1'b0, samp_handed} - {1'b0, samp_tile_done};
      zs_owed_q   <= zs_owed_q + {1'b0, zs_handed} - {1'b0, zs_tile_done};
      if (hand_go) begin
        prev_samp_q <= t_samp_q;
        prev_zs_q   <= t_zs_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Context release
  // ---------------------------------------------------------------------------
  // Both engines can finish with a context in one cycle, so releases wait in
  // a mask and leave one per cycle, lowest first.
  reg [QM_CTXS-1:0] ctx_owed_q;
  wire [QM_CTXS-1:0] ctx_owed_pick = ctx_owed_q & ~(ctx_owed_q - 1'b1);
  wire [QM_CTXS-1:0] ctx_owed_set = ({{(QM_CTXS - 1) {1'b0}}, setup_free} << t_ctx_q) |
      ({{(QM_CTXS - 1) {1'b0}}, ctx_done} << ctx_done_id);
  reg [QM_CTX_W-1:0] ctx_owed_id;
  integer c;

  always @(*) begin
    ctx_owed_id = {QM_CTX_W{1'b0}};
    for (c = QM_CTXS - 1; c >= 0; c = c - 1) if (ctx_owed_q[c]) ctx_owed_id = c[QM_CTX_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_owed_q         <= {QM_CTXS{1'b0}};
      rs_ts_ctx_free     <= 1'b0;
      rs_ts_ctx_free_ctx <= {QM_CTX_W{1'b0}};
    end else if (ax_abort) begin
      ctx_owed_q     <= {QM_CTXS{1'b0}};
      rs_ts_ctx_free <= 1'b0;
    end else begin
      ctx_owed_q     <= (ctx_owed_q & ~ctx_owed_pick) | ctx_owed_set;
      rs_ts_ctx_free <= |ctx_owed_q;
      if (|ctx_owed_q) rs_ts_ctx_free_ctx <= ctx_owed_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot reads, resolve first
  // ---------------------------------------------------------------------------
  wire [CNT_W-1:0] row0_count;
  wire [CNT_W-1:0] row1_count;
  reg [CNT_W-1:0] inflight_q;
  wire [CNT_W:0] row0_room = {1'b0, row0_count} + {1'b0, inflight_q};
  wire [CNT_W:0] row1_room = {1'b0, row1_count} + {1'b0, inflight_q};
  wire pair_ok = (row0_room < ROWQ_DEPTH[CNT_W:0]) && (row1_room < ROWQ_DEPTH[CNT_W:0]);

  assign resolve_rd = (t_state_q == T_RESOLVE) && (index_q[0] || pair_ok) && !ax_abort;
  assign copy_rd_grant = copy_rd_request && !resolve_rd;

  assign rs_bl_rd_valid = resolve_rd || copy_rd_grant;
  assign rs_bl_rd_cslot = resolve_rd ? t_slot_q : copy_rd_cslot;
  assign rs_bl_rd_addr = resolve_rd ? index_q : copy_rd_addr;

  reg [RD_LAT:1] rv_q;
  reg [7:0] ri_q[1:RD_LAT];
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rv_q <= {RD_LAT{1'b0}};
    else rv_q <= ax_abort ? {RD_LAT{1'b0}} : {rv_q[RD_LAT-1:1], resolve_rd};
  end

  always @(posedge clk) begin
    ri_q[1] <= index_q;
    for (n = 2; n <= RD_LAT; n = n + 1) ri_q[n] <= ri_q[n-1];
  end

  // ---------------------------------------------------------------------------
  // Box filter and row beats
  // ---------------------------------------------------------------------------
  wire [RS_HALF_BEAT_W-1:0] row0_s7;
  wire [RS_HALF_BEAT_W-1:0] row1_s7;

  qm_resolve_filter u_filter (
      .clk    (clk),
      .fmt16  (fmt16),
      .word_s1(bl_rs_rd_data),
      .row0_s7(row0_s7),
      .row1_s7(row1_s7)
  );

  wire [7:0] out_index = ri_q[RD_LAT];
  wire [3:0] out_qy = fmt16 ? out_index[7:4] : out_index[6:3];
  wire [2:0] out_beat = fmt16 ? out_index[3:1] : {1'b0, out_index[2:1]};
  wire out_odd = out_index[0];
  wire out_row_end = out_odd && (out_beat == (fmt16 ? 3'd7 : 3'd3));
  wire out_first = rv_q[RD_LAT] && (out_index == 8'd0);

  reg [QM_ADDR_W-1:0] row0_addr_q;
  reg [QM_ADDR_W-1:0] row1_addr_q;
  reg [3:0] p_beats_q;  // kept beats per row
  reg [8:0] p_bytes_q;  // kept bytes per row
  reg [5:0] p_rows_q;
  reg [RS_HALF_BEAT_W-1:0] hold0_q;
  reg [RS_HALF_BEAT_W-1:0] hold1_q;

  wire [8:0] tile_bytes = fmt16 ? {t_vw_q, 3'd0} : {1'b0, t_vw_q, 2'd0};
  wire [5:0] out_row0 = {1'b0, out_qy, 1'b0};
  wire in_row = {1'b0, out_beat} < p_beats_q;
  wire keep0 = (out_row0 < p_rows_q) && in_row;
  wire keep1 = (out_row0 + 6'd1 < p_rows_q) && in_row;
  wire [8:0] beat_bytes = p_bytes_q - {1'b0, out_beat, 5'd0};
  wire [QM_STRB_W-1:0] beat_strb = (beat_bytes >= 9'd32) ? {QM_STRB_W{1'b1}} :
      ({QM_STRB_W{1'b1}} >> (6'd32 - beat_bytes[5:0]));
  wire beat_first = out_beat[1:0] == 2'd0;
  wire row_last_beat = {1'b0, out_beat} == p_beats_q - 1'b1;
  wire beat_last = (out_beat[1:0] == 2'd3) || row_last_beat;
  wire [3:0] beats_after = p_beats_q - 1'b1 - {1'b0, out_beat};
  wire [QM_LEN_W-1:0] beat_len = (beats_after > 4'd3) ? RS_LEN_FOUR : beats_after[QM_LEN_W-1:0];
  wire [QM_ADDR_W-1:0] beat_off = {{(QM_ADDR_W - 8) {1'b0}}, out_beat, 5'd0};
  wire row1_kept = (out_row0 + 6'd1 < p_rows_q);

  wire push0 = rv_q[RD_LAT] && out_odd && keep0;
  wire push1 = rv_q[RD_LAT] && out_odd && keep1;
  // The merge alternates rows at every burst end, so no row waits for a whole other row
  wire [ROW_W-1:0] entry0 = {
    beat_last && row1_kept,
    beat_last,
    beat_first,
    beat_len,
    row0_addr_q + beat_off,
    beat_strb,
    row0_s7,
    hold0_q
  };
  wire [ROW_W-1:0] entry1 = {
    beat_last, beat_last, beat_first, beat_len, row1_addr_q + beat_off, beat_strb, row1_s7, hold1_q
  };

  always @(posedge clk) begin
    if (rv_q[RD_LAT] && !out_odd) begin
      hold0_q <= row0_s7;
      hold1_q <= row1_s7;
    end
    if (out_first) begin
      p_beats_q <= tile_bytes[8:5] + {3'd0, |tile_bytes[4:0]};
      p_bytes_q <= tile_bytes;
      p_rows_q <= t_vh_q;
      row0_addr_q <= t_color_base_q;
      row1_addr_q <= t_color_base_q + {{(QM_ADDR_W - 32) {1'b0}}, ax_cfg_color_pitch};
    end else if (rv_q[RD_LAT] && out_row_end) begin
      row0_addr_q <= row0_addr_q + {{(QM_ADDR_W - 33) {1'b0}}, ax_cfg_color_pitch, 1'b0};
      row1_addr_q <= row1_addr_q + {{(QM_ADDR_W - 33) {1'b0}}, ax_cfg_color_pitch, 1'b0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight_q <= {CNT_W{1'b0}};
    else if (ax_abort) inflight_q <= {CNT_W{1'b0}};
    else if ((resolve_rd && !index_q[0]) && !(rv_q[RD_LAT] && out_odd))
      inflight_q <= inflight_q + 1'b1;
    else if (!(resolve_rd && !index_q[0]) && (rv_q[RD_LAT] && out_odd))
      inflight_q <= inflight_q - 1'b1;
  end


  // ---------------------------------------------------------------------------
  // Row queues and merge
  // ---------------------------------------------------------------------------
  wire row0_valid;
  wire row1_valid;
  wire [ROW_W-1:0] row0_head;
  wire [ROW_W-1:0] row1_head;
  reg merge_row_q;
  wire wq_in_ready;
  wire awq_in_ready;
  wire [ROW_W-1:0] head = merge_row_q ? row1_head : row0_head;
  wire head_valid = merge_row_q ? row1_valid : row0_valid;
  wire head_first = head[ROW_W-3];

  // Store port owner: a burst keeps the port from its first beat to its
  // last. At a burst boundary resolve goes first, and samples and D24S8
  // take turns behind it.
  reg [1:0] beats_left_q;
  reg [1:0] port_owner_q;
  reg zs_next_q;
  wire burst_open = beats_left_q != 2'd0;
  wire resolve_turn = burst_open ? (port_owner_q == PORT_RESOLVE) : head_valid;
  wire samp_turn = burst_open ? (port_owner_q == PORT_SAMP) :
      (!head_valid && !(zs_next_q && zs_valid));
  wire zs_turn = burst_open ? (port_owner_q == PORT_ZS) : (!head_valid && (zs_next_q || !samp_valid));

  wire merge_go = resolve_turn && head_valid && wq_in_ready && (!head_first || awq_in_ready) &&
      !ax_abort;
  assign samp_pop = samp_turn && samp_valid && wq_in_ready && (!samp_first || awq_in_ready) &&
      !ax_abort;
  assign zs_pop = zs_turn && zs_valid && wq_in_ready && (!zs_first || awq_in_ready) && !ax_abort;

  // Read credits reserve room before a pair is read
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(ROW_W),
      .DEPTH(ROWQ_DEPTH)
  ) u_row0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push0 && !ax_abort),
      .in_ready (),
      .in_data  (entry0),
      .out_valid(row0_valid),
      .out_ready((merge_go && !merge_row_q) || ax_abort),
      .out_data (row0_head),
      .count    (row0_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read credits reserve room before a pair is read
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(ROW_W),
      .DEPTH(ROWQ_DEPTH)
  ) u_row1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (push1 && !ax_abort),
      .in_ready (),
      .in_data  (entry1),
      .out_valid(row1_valid),
      .out_ready((merge_go && merge_row_q) || ax_abort),
      .out_data (row1_head),
      .count    (row1_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_row_q <= 1'b0;
    else if (ax_abort) merge_row_q <= 1'b0;
    else if (merge_go && head[ROW_W-1]) merge_row_q <= !merge_row_q;
  end

  wire merge_idle = !row0_valid && !row1_valid && (inflight_q == {CNT_W{1'b0}}) &&
      (rv_q == {RD_LAT{1'b0}}) && !merge_row_q;

  // ---------------------------------------------------------------------------
  // Write beat and address queues
  // ---------------------------------------------------------------------------
  wire filler = ax_abort && burst_open && wq_in_ready;

  reg wq_push;
  reg awq_push;
  reg [QM_DATA_W-1:0] wq_data;
  reg [QM_STRB_W-1:0] wq_strb;
  reg wq_last;
  reg [QM_ADDR_W-1:0] awq_addr;
  reg [QM_LEN_W-1:0] awq_len;

  always @(*) begin
    wq_push  = 1'b0;
    awq_push = 1'b0;
    wq_data  = {QM_DATA_W{1'b0}};
    wq_strb  = {QM_STRB_W{1'b0}};
    wq_last  = 1'b0;
    awq_addr = {QM_ADDR_W{1'b0}};
    awq_len  = RS_LEN_ONE;
    if (filler) begin
      wq_push = 1'b1;
      wq_last = beats_left_q == 2'd1;
    end else if (merge_go) begin
      wq_push  = 1'b1;
      awq_push = head_first;
      wq_data  = head[QM_DATA_W-1:0];
      wq_strb  = head[QM_DATA_W+:QM_STRB_W];
      awq_addr = head[QM_DATA_W+QM_STRB_W+:QM_ADDR_W];
      awq_len  = head[QM_DATA_W+QM_STRB_W+QM_ADDR_W+:QM_LEN_W];
      wq_last  = head[ROW_W-2];
    end else if (samp_pop) begin
      wq_push  = 1'b1;
      awq_push = samp_first;
      wq_data  = samp_data;
      wq_strb  = {QM_STRB_W{1'b1}};
      awq_addr = samp_addr;
      awq_len  = RS_LEN_FOUR;
      wq_last  = samp_last;
    end else if (zs_pop) begin
      wq_push  = 1'b1;
      awq_push = zs_first;
      wq_data  = zs_data;
      wq_strb  = {QM_STRB_W{1'b1}};
      awq_addr = zs_addr;
      awq_len  = RS_LEN_TWO;
      wq_last  = zs_last;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) zs_next_q <= 1'b0;
    else if (samp_pop && samp_first) zs_next_q <= 1'b1;
    else if (zs_pop && zs_first) zs_next_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_left_q <= 2'd0;
      port_owner_q <= PORT_RESOLVE;
    end else if (wq_push && awq_push) begin
      beats_left_q <= awq_len;
      port_owner_q <= samp_pop ? PORT_SAMP : (zs_pop ? PORT_ZS : PORT_RESOLVE);
    end else if (wq_push && burst_open) begin
      beats_left_q <= beats_left_q - 1'b1;
    end
  end

  wire awq_valid;
  wire wq_valid;
  wire [AW_W-1:0] awq_head;
  wire [W_W-1:0] wq_head;
  reg [AHEAD_W-1:0] aw_ahead_q;
  reg [OUT_W-1:0] b_pending_q;
  wire aw_fire = rs_ms_aw_valid && rs_ms_aw_ready;
  wire w_fire = rs_ms_w_valid && rs_ms_w_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(AW_W),
      .DEPTH(AWQ_DEPTH)
  ) u_awq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (awq_push),
      .in_ready (awq_in_ready),
      .in_data  ({awq_len, awq_addr}),
      .out_valid(awq_valid),
      .out_ready(rs_ms_aw_ready),
      .out_data (awq_head),
      .count    ()
  );

  qm_fifo_clr #(
      .WIDTH(W_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (wq_push),
      .in_ready (wq_in_ready),
      .in_data  ({wq_last, wq_strb, wq_data}),
      .out_valid(wq_valid),
      .out_ready(rs_ms_w_ready && (aw_ahead_q != {AHEAD_W{1'b0}})),
      .out_data (wq_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Store port
  // ---------------------------------------------------------------------------
  assign rs_ms_aw_valid = awq_valid;
  assign rs_ms_aw_addr  = awq_head[QM_ADDR_W-1:0];
  assign rs_ms_aw_len   = awq_head[QM_ADDR_W+:QM_LEN_W];
  assign rs_ms_w_valid  = wq_valid && (aw_ahead_q != {AHEAD_W{1'b0}});
  assign rs_ms_w_data   = wq_head[QM_DATA_W-1:0];
  assign rs_ms_w_strb   = wq_head[QM_DATA_W+:QM_STRB_W];
  assign rs_ms_w_last   = wq_head[W_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead_q  <= {AHEAD_W{1'b0}};
      b_pending_q <= {OUT_W{1'b0}};
    end else begin
      aw_ahead_q <= aw_ahead_q + {{(AHEAD_W - 1) {1'b0}}, aw_fire} -
          {{(AHEAD_W - 1) {1'b0}}, w_fire && rs_ms_w_last};
      b_pending_q <= b_pending_q + {{(OUT_W - 1) {1'b0}}, aw_fire} -
          {{(OUT_W - 1) {1'b0}}, rs_ms_b_valid};
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign slot_free_mask = ({{(QM_CSLOTS - 1) {1'b0}}, slot_free_valid} << slot_free_cslot) |
      ({{(QM_CSLOTS - 1) {1'b0}}, copy_free_valid} << copy_free_cslot);

  assign store_idle = (t_state_q == T_IDLE) && !done_valid && merge_idle && copy_idle &&
      !burst_open && (ctx_owed_q == {QM_CTXS{1'b0}}) && !slot_free_valid;
  assign rs_ts_stores_idle = store_idle && !awq_valid && !wq_valid && (b_pending_q == {OUT_W{1'b0}});

endmodule
