// =============================================================================
// qm_resolve_prep.v : depth and color preparation, tile loads
// =============================================================================

module qm_resolve_prep (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_format,
    ax_cfg_flags,
    ax_cfg_samp_addr,
    ax_cfg_zs_addr,
    ax_cfg_clear_depth,
    ax_cfg_clear_stencil,
    ts_rs_valid,
    ts_rs_ready,
    ts_rs_data,
    rs_ts_ctx_ready,
    rs_ts_ctx_ready_ctx,
    rs_or_bind_valid,
    rs_or_bind_ctx,
    rs_or_bind_cslot,
    rs_ra_hiz_valid,
    rs_ra_hiz_ctx,
    rs_ra_hiz_min,
    rs_ra_hiz_max,
    zcmd_valid,
    zcmd_ready,
    zcmd_op,
    zcmd_ctx,
    zcmd_stamp,
    zcmd_wdata,
    rs_ml_ar_valid,
    rs_ml_ar_ready,
    rs_ml_ar_addr,
    rs_ml_ar_len,
    rs_ml_r_valid,
    rs_ml_r_ready,
    rs_ml_r_data,
    rs_ml_r_last,
    rs_bl_init_valid,
    rs_bl_init_cslot,
    rs_bl_init_clear,
    rs_bl_wr_valid,
    rs_bl_wr_cslot,
    rs_bl_wr_addr,
    rs_bl_wr_bank,
    rs_bl_wr_half,
    rs_bl_wr_data,
    slot_free_mask,
    tile_table,
    prep_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire ax_cfg_format;
  input wire [QM_PR_FLAGS_W-1:0] ax_cfg_flags;
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire [QM_Z_W-1:0] ax_cfg_clear_depth;
  input wire [QM_S_W-1:0] ax_cfg_clear_stencil;
  input wire ts_rs_valid;
  output wire ts_rs_ready;
  input wire [QM_TC_W-1:0] ts_rs_data;
  output reg rs_ts_ctx_ready;
  output reg [QM_CTX_W-1:0] rs_ts_ctx_ready_ctx;
  output reg rs_or_bind_valid;
  output reg [QM_CTX_W-1:0] rs_or_bind_ctx;
  output reg [QM_CSLOT_W-1:0] rs_or_bind_cslot;
  output reg rs_ra_hiz_valid;
  output reg [QM_CTX_W-1:0] rs_ra_hiz_ctx;
  output reg [QM_Z_W-1:0] rs_ra_hiz_min;
  output reg [QM_Z_W-1:0] rs_ra_hiz_max;
  output wire zcmd_valid;
  input wire zcmd_ready;
  output wire [QM_ZSOP_W-1:0] zcmd_op;
  output wire [QM_CTX_W-1:0] zcmd_ctx;
  output wire [QM_STAMP_W-1:0] zcmd_stamp;
  output wire [QM_ZS_STAMP_W-1:0] zcmd_wdata;
  output wire rs_ml_ar_valid;
  input wire rs_ml_ar_ready;
  output wire [QM_ADDR_W-1:0] rs_ml_ar_addr;
  output wire [QM_LEN_W-1:0] rs_ml_ar_len;
  input wire rs_ml_r_valid;
  output wire rs_ml_r_ready;
  input wire [QM_DATA_W-1:0] rs_ml_r_data;
  input wire rs_ml_r_last;
  output reg rs_bl_init_valid;
  output reg [QM_CSLOT_W-1:0] rs_bl_init_cslot;
  output reg rs_bl_init_clear;
  output wire rs_bl_wr_valid;
  output wire [QM_CSLOT_W-1:0] rs_bl_wr_cslot;
  output wire [QM_QPOS_W-1:0] rs_bl_wr_addr;
  output wire [QM_QUAD_MASK_W-1:0] rs_bl_wr_bank;
  output wire [QM_SLOT_HALF_W-1:0] rs_bl_wr_half;
  output wire [RS_WORD_W-1:0] rs_bl_wr_data;
  input wire [QM_CSLOTS-1:0] slot_free_mask;
  output wire [QM_CTXS*RS_TILE_W-1:0] tile_table;
  output wire prep_idle;

  localparam integer TILE_W = 2 * QM_TCOORD_W + QM_PR_FLAGS_W;  // {flags, ty, tx}

  localparam [1:0] D_IDLE = 2'd0;
  localparam [1:0] D_CLEAR = 2'd1;
  localparam [1:0] D_LOAD = 2'd2;
  localparam [1:0] D_READY = 2'd3;
  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_LOAD = 2'd1;
  localparam [1:0] C_BIND = 2'd2;
  localparam integer CQ_W = QM_CTX_W + TILE_W;
  localparam integer REQ_W = 9;
  localparam integer BEAT_W = 11;
  localparam [QM_STAMP_W-1:0] LAST_STAMP = 6'd63;
  localparam [REQ_W-1:0] ZS_LAST_REQ = 9'd255;
  localparam [BEAT_W-1:0] ZS_LAST_BEAT = 11'd511;
  localparam [REQ_W-1:0] C16_LAST_REQ = 9'd255;
  localparam [REQ_W-1:0] C8_LAST_REQ = 9'd127;
  localparam [BEAT_W-1:0] C16_LAST_BEAT = 11'd1023;
  localparam [BEAT_W-1:0] C8_LAST_BEAT = 11'd511;

  // ---------------------------------------------------------------------------
  // Tile commands
  // ---------------------------------------------------------------------------
  wire cmd_valid;
  reg cmd_pop;
  wire [QM_TC_W-1:0] cmd_data;

  // Occupancy of the command queue is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(QM_TC_W),
      .DEPTH(2)
  ) u_cmd (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ts_rs_valid && !ax_abort),
      .in_ready (ts_rs_ready),
      .in_data  (ts_rs_data),
      .out_valid(cmd_valid),
      .out_ready(cmd_pop || ax_abort),
      .out_data (cmd_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [QM_CTX_W-1:0] cmd_ctx = cmd_data[QM_TC_CTX_LSB+:QM_CTX_W];
  wire [QM_PR_FLAGS_W-1:0] cmd_flags = cmd_data[QM_TC_FLAGS_LSB+:QM_PR_FLAGS_W];
  wire cmd_zs_load = cmd_flags[QM_TF_ZS_LOAD] || ax_cfg_flags[RS_CF_ZS_LOAD];

  // ---------------------------------------------------------------------------
  // Load port ownership
  // ---------------------------------------------------------------------------
  reg [1:0] ld_owner_q;
  reg [REQ_W-1:0] ar_count_q;
  reg [BEAT_W-1:0] r_count_q;
  reg [REQ_W-1:0] ar_total;
  reg [BEAT_W-1:0] r_total;
  reg ar_done_q;
  reg [REQ_W-1:0] rd_out_q;
  reg d_fetched_q;

  // ---------------------------------------------------------------------------
  // Depth engine
  // ---------------------------------------------------------------------------
  reg [1:0] d_state_q;
  reg [QM_CTX_W-1:0] d_ctx_q;
  reg [2*QM_TCOORD_W-1:0] d_tile_q;  // {ty, tx}
  reg [TILE_W-1:0] tiles_q[0:QM_CTXS-1];
  reg d_loaded_q;
  reg [QM_ZS_STAMP_W-1:0] stamp_q;
  reg stamp_full_q;
  reg [QM_STAMP_W-1:0] stamp_index_q;
  reg clear_pending_q;
  wire cq_in_ready;

  wire depth_owns = ld_owner_q == RS_LD_DEPTH;
  wire color_owns = ld_owner_q == RS_LD_COLOR;
  wire r_fire = rs_ml_r_valid && rs_ml_r_ready;
  wire load_done = ar_done_q && r_fire && (r_count_q == r_total);

  assign zcmd_valid = clear_pending_q || stamp_full_q;
  assign zcmd_op = clear_pending_q ? QM_ZSOP_CLEAR : QM_ZSOP_WRITE;
  assign zcmd_ctx = d_ctx_q;
  assign zcmd_stamp = stamp_index_q;
  assign zcmd_wdata = clear_pending_q ?
      {{(QM_ZS_STAMP_W - QM_ZS_SAMPLE_W) {1'b0}}, ax_cfg_clear_stencil, ax_cfg_clear_depth} : stamp_q;

  // Beat of a D24S8 row pair lands at 512 (2 (r / 2) + b) + 256 (r % 2) in the stamp
  wire [2:0] zs_beat = r_count_q[2:0];
  wire [2:0] zs_part = {zs_beat[2], zs_beat[0], zs_beat[1]};

  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_state_q           <= D_IDLE;
      d_ctx_q             <= {QM_CTX_W{1'b0}};
      d_tile_q            <= {2 * QM_TCOORD_W{1'b0}};
      d_loaded_q          <= 1'b0;
      stamp_full_q        <= 1'b0;
      stamp_index_q       <= {QM_STAMP_W{1'b0}};
      clear_pending_q     <= 1'b0;
      rs_ts_ctx_ready     <= 1'b0;
      rs_ts_ctx_ready_ctx <= {QM_CTX_W{1'b0}};
      rs_ra_hiz_valid     <= 1'b0;
      rs_ra_hiz_ctx       <= {QM_CTX_W{1'b0}};
      rs_ra_hiz_min       <= {QM_Z_W{1'b0}};
      rs_ra_hiz_max       <= {QM_Z_W{1'b0}};
      for (t = 0; t < QM_CTXS; t = t + 1) tiles_q[t] <= {TILE_W{1'b0}};
    end else if (ax_abort) begin
      d_state_q       <= D_IDLE;
      stamp_full_q    <= 1'b0;
      clear_pending_q <= 1'b0;
      rs_ts_ctx_ready <= 1'b0;
      rs_ra_hiz_valid <= 1'b0;
    end else begin
      rs_ts_ctx_ready <= 1'b0;
      rs_ra_hiz_valid <= 1'b0;
      case (d_state_q)
        D_IDLE: begin
          if (cmd_valid) begin
            d_ctx_q <= cmd_ctx;
            d_tile_q <= cmd_data[QM_TC_TX_LSB+:2*QM_TCOORD_W];
            d_loaded_q <= cmd_zs_load;
            stamp_index_q <= {QM_STAMP_W{1'b0}};
            tiles_q[cmd_ctx] <= {cmd_flags, cmd_data[QM_TC_TX_LSB+:2*QM_TCOORD_W]};
            clear_pending_q <= !cmd_zs_load;
            d_state_q <= cmd_zs_load ? D_LOAD : D_CLEAR;
          end
        end
        D_CLEAR: begin
          if (zcmd_ready) begin
            clear_pending_q <= 1'b0;
            d_state_q <= D_READY;
          end
        end
        D_LOAD: begin
          if (depth_owns && r_fire && (zs_beat == 3'd7)) stamp_full_q <= 1'b1;
          if (stamp_full_q && zcmd_ready) begin
            stamp_full_q  <= 1'b0;
            stamp_index_q <= stamp_index_q + 1'b1;
            if (stamp_index_q == LAST_STAMP) d_state_q <= D_READY;
          end
        end
        default: begin
          if (cq_in_ready) begin
            rs_ts_ctx_ready     <= 1'b1;
            rs_ts_ctx_ready_ctx <= d_ctx_q;
            rs_ra_hiz_valid     <= 1'b1;
            rs_ra_hiz_ctx       <= d_ctx_q;
            rs_ra_hiz_min       <= d_loaded_q ? {QM_Z_W{1'b0}} : ax_cfg_clear_depth;
            rs_ra_hiz_max       <= d_loaded_q ? RS_Z_MAX : ax_cfg_clear_depth;
            d_state_q           <= D_IDLE;
          end
        end
      endcase
    end
  end

  // The stamp buffer stays out of the reset block, so the reset does not gate its enables
  always @(posedge clk) begin
    if ((d_state_q == D_LOAD) && depth_owns && r_fire && !ax_abort)
      stamp_q[256*zs_part+:QM_DATA_W] <= rs_ml_r_data;
  end

  always @(*) cmd_pop = (d_state_q == D_IDLE) && cmd_valid && !ax_abort;

  // ---------------------------------------------------------------------------
  // Color queue
  // ---------------------------------------------------------------------------
  wire cq_valid;
  reg cq_pop;
  wire [CQ_W-1:0] cq_data;

  // Occupancy of the color queue is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(CQ_W),
      .DEPTH(QM_CTXS)
  ) u_color_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid ((d_state_q == D_READY) && !ax_abort),
      .in_ready (cq_in_ready),
      .in_data  ({tiles_q[d_ctx_q], d_ctx_q}),
      .out_valid(cq_valid),
      .out_ready(cq_pop || ax_abort),
      .out_data (cq_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [QM_CTX_W-1:0] cq_ctx = cq_data[QM_CTX_W-1:0];
  wire [QM_TCOORD_W-1:0] cq_tx = cq_data[QM_CTX_W+:QM_TCOORD_W];
  wire [QM_TCOORD_W-1:0] cq_ty = cq_data[QM_CTX_W+QM_TCOORD_W+:QM_TCOORD_W];
  wire [QM_PR_FLAGS_W-1:0] cq_flags = cq_data[QM_CTX_W+2*QM_TCOORD_W+:QM_PR_FLAGS_W];
  wire cq_load = cq_flags[QM_TF_COLOR_LOAD] || ax_cfg_flags[RS_CF_COLOR_LOAD];

  // ---------------------------------------------------------------------------
  // Color engine
  // ---------------------------------------------------------------------------
  reg [1:0] c_state_q;
  reg [QM_CTX_W-1:0] c_ctx_q;
  reg [QM_CSLOT_W-1:0] c_slot_q;
  reg [QM_CSLOTS-1:0] slot_busy_q;
  reg [QM_ADDR_W-1:0] c_base_q;
  wire slot_free_any = !slot_busy_q[0] || !slot_busy_q[1];
  wire [QM_CSLOT_W-1:0] slot_pick = slot_busy_q[0] ? 1'b1 : 1'b0;
  wire fmt16 = ax_cfg_format == QM_FMT_RGBA16F[0];
  wire [QM_ADDR_W-1:0] samp_offset = fmt16 ? ({{(QM_ADDR_W - 16) {1'b0}}, cq_ty, cq_tx} << RS_TILE16_LOG2) :
      ({{(QM_ADDR_W - 16) {1'b0}}, cq_ty, cq_tx} << RS_TILE8_LOG2);

  always @(*) cq_pop = (c_state_q == C_IDLE) && cq_valid && slot_free_any && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_state_q        <= C_IDLE;
      c_ctx_q          <= {QM_CTX_W{1'b0}};
      c_slot_q         <= {QM_CSLOT_W{1'b0}};
      c_base_q         <= {QM_ADDR_W{1'b0}};
      slot_busy_q      <= {QM_CSLOTS{1'b0}};
      rs_bl_init_valid <= 1'b0;
      rs_bl_init_cslot <= {QM_CSLOT_W{1'b0}};
      rs_bl_init_clear <= 1'b0;
      rs_or_bind_valid <= 1'b0;
      rs_or_bind_ctx   <= {QM_CTX_W{1'b0}};
      rs_or_bind_cslot <= {QM_CSLOT_W{1'b0}};
    end else if (ax_abort) begin
      c_state_q        <= C_IDLE;
      slot_busy_q      <= {QM_CSLOTS{1'b0}};
      rs_bl_init_valid <= 1'b0;
      rs_or_bind_valid <= 1'b0;
    end else begin
      rs_bl_init_valid <= 1'b0;
      rs_or_bind_valid <= 1'b0;
      slot_busy_q <= slot_busy_q & ~slot_free_mask;
      case (c_state_q)
        C_IDLE: begin
          if (cq_pop) begin
            c_ctx_q <= cq_ctx;
            c_slot_q <= slot_pick;
            c_base_q <= ax_cfg_samp_addr + samp_offset;
            slot_busy_q[slot_pick] <= 1'b1;
            rs_bl_init_valid <= 1'b1;
            rs_bl_init_cslot <= slot_pick;
            rs_bl_init_clear <= !cq_load;
            c_state_q <= cq_load ? C_LOAD : C_BIND;
          end
        end
        C_LOAD: begin
          if (color_owns && load_done) c_state_q <= C_BIND;
        end
        default: begin
          rs_or_bind_valid <= 1'b1;
          rs_or_bind_ctx <= c_ctx_q;
          rs_or_bind_cslot <= c_slot_q;
          c_state_q <= C_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Load requests
  // ---------------------------------------------------------------------------
  wire depth_wants = (d_state_q == D_LOAD) && !d_fetched_q;
  wire color_wants = (c_state_q == C_LOAD) && !ar_done_q;
  wire [QM_ADDR_W-1:0] zs_base = ax_cfg_zs_addr +
      ({{(QM_ADDR_W - 16) {1'b0}}, d_tile_q} << RS_TILE8_LOG2);
  wire [13:0] zs_offset = {ar_count_q[7:5], ar_count_q[1:0], ar_count_q[4:2], 6'd0};

  assign rs_ml_ar_valid = (depth_owns || color_owns) && !ar_done_q && !ax_abort;
  assign rs_ml_ar_addr = depth_owns ? zs_base + {{(QM_ADDR_W - 14) {1'b0}}, zs_offset} :
      c_base_q + ({{(QM_ADDR_W - REQ_W) {1'b0}}, ar_count_q} << 7);
  assign rs_ml_ar_len = depth_owns ? RS_LEN_TWO : RS_LEN_FOUR;
  assign rs_ml_r_ready = color_owns || (depth_owns && !stamp_full_q) || (ld_owner_q == RS_LD_NONE) ||
      ax_abort;

  always @(*) begin
    ar_total = depth_owns ? ZS_LAST_REQ : (fmt16 ? C16_LAST_REQ : C8_LAST_REQ);
    r_total  = depth_owns ? ZS_LAST_BEAT : (fmt16 ? C16_LAST_BEAT : C8_LAST_BEAT);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_owner_q <= RS_LD_NONE;
      ar_count_q <= {REQ_W{1'b0}};
      r_count_q <= {BEAT_W{1'b0}};
      ar_done_q <= 1'b0;
      rd_out_q <= {REQ_W{1'b0}};
      d_fetched_q <= 1'b0;
    end else begin
      if (rs_ml_ar_valid && rs_ml_ar_ready && !(r_fire && rs_ml_r_last))
        rd_out_q <= rd_out_q + 1'b1;
      else if (!(rs_ml_ar_valid && rs_ml_ar_ready) && r_fire && rs_ml_r_last)
        rd_out_q <= rd_out_q - 1'b1;
      if (d_state_q == D_IDLE || ax_abort) d_fetched_q <= 1'b0;
      else if (depth_owns && load_done) d_fetched_q <= 1'b1;
      if (ld_owner_q == RS_LD_NONE) begin
        ar_count_q <= {REQ_W{1'b0}};
        r_count_q  <= {BEAT_W{1'b0}};
        ar_done_q  <= 1'b0;
        if (!ax_abort && depth_wants) ld_owner_q <= RS_LD_DEPTH;
        else if (!ax_abort && color_wants) ld_owner_q <= RS_LD_COLOR;
      end else begin
        if (rs_ml_ar_valid && rs_ml_ar_ready) begin
          ar_count_q <= ar_count_q + 1'b1;
          if (ar_count_q == ar_total) ar_done_q <= 1'b1;
        end
        if (r_fire) r_count_q <= r_count_q + 1'b1;
        // An abort keeps the port until every issued burst has returned
        if (load_done || (ax_abort && rd_out_q == {REQ_W{1'b0}})) ld_owner_q <= RS_LD_NONE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Color load writes
  // ---------------------------------------------------------------------------
  wire [4:0] ld_y16 = r_count_q[9:5];
  wire [4:0] ld_x16 = r_count_q[4:0];
  wire [4:0] ld_y8 = r_count_q[8:4];
  wire [3:0] ld_qx8 = r_count_q[3:0];
  wire [1:0] ld_pix16 = {ld_y16[0], ld_x16[0]};

  assign rs_bl_wr_valid = color_owns && r_fire && !ax_abort;
  assign rs_bl_wr_cslot = c_slot_q;
  assign rs_bl_wr_addr = fmt16 ? {ld_y16[4:1], ld_x16[4:1]} : {1'b0, ld_y8[4:1], ld_qx8[3:1]};
  assign rs_bl_wr_bank = fmt16 ? (16'h000f << {ld_pix16, 2'b00}) : (16'h00ff << {ld_y8[0], 3'b000});
  assign rs_bl_wr_half = fmt16 ? 2'b11 : (ld_qx8[0] ? 2'b10 : 2'b01);

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : gen_wr8
      wire [QM_COLOR_W/2-1:0] smp = rs_ml_r_data[32*g+:32];
      wire [  QM_COLOR_W-1:0] word8 = {smp, smp};
      wire [  QM_COLOR_W-1:0] word16 = rs_ml_r_data[QM_COLOR_W*(g%4)+:QM_COLOR_W];
      assign rs_bl_wr_data[QM_COLOR_W*g+:QM_COLOR_W] = fmt16 ? word16 : word8;
      assign rs_bl_wr_data[QM_COLOR_W*(g+8)+:QM_COLOR_W] = fmt16 ? word16 : word8;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  generate
    for (g = 0; g < QM_CTXS; g = g + 1) begin : gen_table
      assign tile_table[TILE_W*g+:TILE_W] = tiles_q[g];
    end
  endgenerate

  assign prep_idle = (d_state_q == D_IDLE) && (c_state_q == C_IDLE) && !cmd_valid && !cq_valid &&
      (ld_owner_q == RS_LD_NONE) && (rd_out_q == {REQ_W{1'b0}});

endmodule
