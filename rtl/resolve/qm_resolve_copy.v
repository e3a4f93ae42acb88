// =============================================================================
// qm_resolve_copy.v : color sample and D24S8 stores behind the resolve
// =============================================================================

module qm_resolve_copy (
    clk,
    rst_n,
    ax_abort,
    ax_cfg_format,
    ax_cfg_samp_addr,
    ax_cfg_zs_addr,
    hand_valid,
    hand_ready,
    hand_ctx,
    hand_cslot,
    hand_tile,
    hand_samp,
    hand_zs,
    rd_request,
    rd_grant,
    rd_cslot,
    rd_addr,
    bl_rs_rd_data,
    zcmd_valid,
    zcmd_ready,
    zcmd_ctx,
    zcmd_stamp,
    zs_rs_rdata_valid,
    zs_rs_rdata_ready,
    zs_rs_rdata_data,
    copy_valid,
    copy_pop,
    copy_first,
    copy_last,
    copy_len,
    copy_addr,
    copy_data,
    free_valid,
    free_cslot,
    ctx_done,
    ctx_done_id,
    copy_idle
);

  // Shared header, most of it unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] C_IDLE = 2'd0;
  localparam [1:0] C_BASE = 2'd1;
  localparam [1:0] C_SAMPLE = 2'd2;
  localparam [1:0] C_ZS = 2'd3;

  localparam integer HAND_DEPTH = 2;
  localparam integer HAND_W = QM_CTX_W + QM_CSLOT_W + 2 * QM_TCOORD_W + 2;
  localparam integer CQ_DEPTH = 8;
  localparam integer CQ_CNT_W = 4;
  localparam integer CQ_W = 2 + QM_LEN_W + QM_ADDR_W + QM_DATA_W;
  localparam [CQ_CNT_W-1:0] CQ_READ_MAX = 4'd6;  // room for both beats of a read

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire ax_cfg_format;
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire hand_valid;
  output wire hand_ready;
  input wire [QM_CTX_W-1:0] hand_ctx;
  input wire [QM_CSLOT_W-1:0] hand_cslot;
  input wire [2*QM_TCOORD_W-1:0] hand_tile;
  input wire hand_samp;
  input wire hand_zs;
  output wire rd_request;
  input wire rd_grant;
  output wire [QM_CSLOT_W-1:0] rd_cslot;
  output wire [RS_WADDR_W-1:0] rd_addr;
  input wire [RS_WORD_W-1:0] bl_rs_rd_data;
  output wire zcmd_valid;
  input wire zcmd_ready;
  output wire [QM_CTX_W-1:0] zcmd_ctx;
  output wire [QM_STAMP_W-1:0] zcmd_stamp;
  input wire zs_rs_rdata_valid;
  output wire zs_rs_rdata_ready;
  input wire [QM_ZS_STAMP_W-1:0] zs_rs_rdata_data;
  output wire copy_valid;
  input wire copy_pop;
  output wire copy_first;
  output wire copy_last;
  output wire [QM_LEN_W-1:0] copy_len;
  output wire [QM_ADDR_W-1:0] copy_addr;
  output wire [QM_DATA_W-1:0] copy_data;
  output reg free_valid;
  output reg [QM_CSLOT_W-1:0] free_cslot;
  output wire ctx_done;
  output wire [QM_CTX_W-1:0] ctx_done_id;
  output wire copy_idle;

  // ---------------------------------------------------------------------------
  // Tiles from the resolve engine
  // ---------------------------------------------------------------------------
  wire tile_valid;
  reg tile_pop;
  wire [HAND_W-1:0] tile_data;

  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(HAND_W),
      .DEPTH(HAND_DEPTH)
  ) u_hand (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (hand_valid && !ax_abort),
      .in_ready (hand_ready),
      .in_data  ({hand_zs, hand_samp, hand_tile, hand_cslot, hand_ctx}),
      .out_valid(tile_valid),
      .out_ready(tile_pop || ax_abort),
      .out_data (tile_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Tile controller
  // ---------------------------------------------------------------------------
  reg [1:0] c_state_q;
  reg [QM_CTX_W-1:0] c_ctx_q;
  reg [QM_CSLOT_W-1:0] c_slot_q;
  reg [2*QM_TCOORD_W-1:0] c_tile_q;
  reg c_samp_q, c_zs_q;
  reg [QM_ADDR_W-1:0] c_samp_base_q, c_zs_base_q;
  reg [8:0] sindex_q;
  reg sv_p1;
  reg samp_hold_q;
  wire zs_finished;

  wire fmt16 = ax_cfg_format == QM_FMT_RGBA16F[0];
  wire sample_last = rd_grant && (sindex_q == (fmt16 ? 9'd511 : 9'd255));

  // A sample read still in flight takes its address from this tile's base
  always @(*) tile_pop = (c_state_q == C_IDLE) && tile_valid && !sv_p1 && !samp_hold_q && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_state_q  <= C_IDLE;
      c_ctx_q    <= {QM_CTX_W{1'b0}};
      c_slot_q   <= {QM_CSLOT_W{1'b0}};
      c_tile_q   <= {2 * QM_TCOORD_W{1'b0}};
      c_samp_q   <= 1'b0;
      c_zs_q     <= 1'b0;
      sindex_q   <= 9'd0;
      free_valid <= 1'b0;
      free_cslot <= {QM_CSLOT_W{1'b0}};
    end else if (ax_abort) begin
      c_state_q  <= C_IDLE;
      free_valid <= 1'b0;
    end else begin
      free_valid <= 1'b0;
      case (c_state_q)
        C_IDLE: begin
          if (tile_pop) begin
            {c_zs_q, c_samp_q, c_tile_q, c_slot_q, c_ctx_q} <= tile_data;
            c_state_q <= C_BASE;
          end
        end
        C_BASE: begin
          sindex_q <= 9'd0;
          if (c_samp_q) c_state_q <= C_SAMPLE;
          else if (c_zs_q) c_state_q <= C_ZS;
          else c_state_q <= C_IDLE;
        end
        C_SAMPLE: begin
          if (rd_grant) sindex_q <= sindex_q + 1'b1;
          if (sample_last) begin
            free_valid <= 1'b1;
            free_cslot <= c_slot_q;
            c_state_q  <= c_zs_q ? C_ZS : C_IDLE;
          end
        end
        default: begin
          if (zs_finished) c_state_q <= C_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (c_state_q == C_BASE) begin
      c_samp_base_q <= ax_cfg_samp_addr +
          (fmt16 ? ({{(QM_ADDR_W - 16) {1'b0}}, c_tile_q} << RS_TILE16_LOG2) :
                   ({{(QM_ADDR_W - 16) {1'b0}}, c_tile_q} << RS_TILE8_LOG2));
      c_zs_base_q <= ax_cfg_zs_addr + ({{(QM_ADDR_W - 16) {1'b0}}, c_tile_q} << RS_TILE8_LOG2);
    end
  end

  // ---------------------------------------------------------------------------
  // Sample reads
  // ---------------------------------------------------------------------------
  wire [CQ_CNT_W-1:0] cq_count;
  wire cq_in_ready;

  // A read yields two beats on consecutive cycles, so reads are a cycle apart
  assign rd_request = (c_state_q == C_SAMPLE) && !sv_p1 &&
      (cq_count + {3'd0, samp_hold_q} <= CQ_READ_MAX) && !ax_abort;
  assign rd_cslot = c_slot_q;
  assign rd_addr = fmt16 ? {sindex_q[8:5], sindex_q[3:0]} : {1'b0, sindex_q[7:4], sindex_q[2:0]};

  reg [8:0] si_p1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_p1       <= 1'b0;
      samp_hold_q <= 1'b0;
    end else begin
      sv_p1       <= rd_grant && !ax_abort;
      samp_hold_q <= sv_p1 && !ax_abort;
    end
  end

  always @(posedge clk) begin
    si_p1 <= sindex_q;
  end

  // Each read holds one half row, two beats of it
  wire s_row = fmt16 ? si_p1[4] : si_p1[3];
  wire [QM_DATA_W-1:0] samp16[0:1];
  wire [QM_DATA_W-1:0] samp8[0:1];
  reg [QM_DATA_W-1:0] samp_beat_q;
  reg [9:0] samp_elem_q;

  genvar g, h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : gen_samp
      assign samp16[h] = bl_rs_rd_data[512*s_row+256*h+:QM_DATA_W];
      for (g = 0; g < 8; g = g + 1) begin : gen_bank
        assign samp8[h][32*g+:32] = bl_rs_rd_data[QM_COLOR_W*(8*s_row+g)+32*h+:32];
      end
    end
  endgenerate

  wire [9:0] samp_elem0 = {si_p1, 1'b0};
  wire samp_push = (sv_p1 || samp_hold_q) && !ax_abort;
  wire [9:0] samp_elem = sv_p1 ? samp_elem0 : samp_elem_q;
  wire [QM_DATA_W-1:0] samp_data = sv_p1 ? (fmt16 ? samp16[0] : samp8[0]) : samp_beat_q;
  wire [QM_ADDR_W-1:0] samp_addr = c_samp_base_q + {{(QM_ADDR_W - 15) {1'b0}}, samp_elem, 5'd0};

  always @(posedge clk) begin
    if (sv_p1) begin
      samp_beat_q <= fmt16 ? samp16[1] : samp8[1];
      samp_elem_q <= samp_elem0 + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // D24S8 reads, one stamp buffered
  // ---------------------------------------------------------------------------
  reg [6:0] zsent_q, zdata_q;
  reg zbuf_full_q;
  reg [QM_ZS_STAMP_W-1:0] zbuf_q;
  reg [QM_STAMP_W-1:0] zstamp_q;
  reg [2:0] zbeat_q;

  wire z_active = c_state_q == C_ZS;
  wire [6:0] z_ahead = zsent_q - zdata_q;
  assign zcmd_valid = z_active && (zsent_q != 7'd64) && (z_ahead < 7'd2) && !ax_abort;
  assign zcmd_ctx = c_ctx_q;
  assign zcmd_stamp = zsent_q[QM_STAMP_W-1:0];
  assign zs_rs_rdata_ready = (z_active && !zbuf_full_q) || ax_abort;

  wire z_fire = zs_rs_rdata_valid && zs_rs_rdata_ready && z_active && !ax_abort;
  wire [2:0] z_part = {zbeat_q[2], zbeat_q[0], zbeat_q[1]};
  wire z_push = zbuf_full_q && cq_in_ready && !samp_push && !ax_abort;
  wire [13:0] z_off = {zstamp_q[5:3], zbeat_q[2:1], zstamp_q[2:0], zbeat_q[0], 5'd0};
  assign zs_finished = (zdata_q == 7'd64) && !zbuf_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zsent_q     <= 7'd0;
      zdata_q     <= 7'd0;
      zbuf_full_q <= 1'b0;
      zbeat_q     <= 3'd0;
      zstamp_q    <= {QM_STAMP_W{1'b0}};
    end else if (!z_active || ax_abort) begin
      zsent_q     <= 7'd0;
      zdata_q     <= 7'd0;
      zbuf_full_q <= 1'b0;
      zbeat_q     <= 3'd0;
    end else begin
      if (zcmd_valid && zcmd_ready) zsent_q <= zsent_q + 1'b1;
      if (z_fire) begin
        zdata_q     <= zdata_q + 1'b1;
        zbuf_full_q <= 1'b1;
        zstamp_q    <= zdata_q[QM_STAMP_W-1:0];
      end else if (z_push) begin
        zbeat_q <= zbeat_q + 1'b1;
        if (zbeat_q == 3'd7) zbuf_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (z_fire) zbuf_q <= zs_rs_rdata_data;
  end

  // Every read of the context is back with the last stamp
  assign ctx_done    = z_fire && (zdata_q == 7'd63);
  assign ctx_done_id = c_ctx_q;

  // ---------------------------------------------------------------------------
  // Copy beat queue
  // ---------------------------------------------------------------------------
  reg cq_first, cq_last;
  reg [ QM_LEN_W-1:0] cq_len;
  reg [QM_ADDR_W-1:0] cq_addr;
  reg [QM_DATA_W-1:0] cq_data;

  always @(*) begin
    if (samp_push) begin
      cq_first = samp_elem[1:0] == 2'd0;
      cq_last  = samp_elem[1:0] == 2'd3;
      cq_len   = RS_LEN_FOUR;
      cq_addr  = samp_addr;
      cq_data  = samp_data;
    end else begin
      cq_first = !zbeat_q[0];
      cq_last  = zbeat_q[0];
      cq_len   = RS_LEN_TWO;
      cq_addr  = c_zs_base_q + {{(QM_ADDR_W - 14) {1'b0}}, z_off};
      cq_data  = zbuf_q[QM_DATA_W*z_part+:QM_DATA_W];
    end
  end

  wire cq_valid;
  wire [CQ_W-1:0] cq_head;

  qm_fifo_clr #(
      .WIDTH(CQ_W),
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (samp_push || z_push),
      .in_ready (cq_in_ready),
      .in_data  ({cq_first, cq_last, cq_len, cq_addr, cq_data}),
      .out_valid(cq_valid),
      .out_ready(copy_pop || ax_abort),
      .out_data (cq_head),
      .count    (cq_count)
  );

  // A burst is offered only when all of its beats are queued, so the store
  // port is never held by a copy burst waiting for a slot read.
  assign copy_first = cq_head[CQ_W-1];
  assign copy_last = cq_head[CQ_W-2];
  assign copy_len = cq_head[QM_ADDR_W+QM_DATA_W+:QM_LEN_W];
  assign copy_addr = cq_head[QM_DATA_W+:QM_ADDR_W];
  assign copy_data = cq_head[QM_DATA_W-1:0];
  assign copy_valid = cq_valid && (!copy_first || (cq_count > {2'd0, copy_len}));

  assign copy_idle = (c_state_q == C_IDLE) && !tile_valid && !sv_p1 && !samp_hold_q && !cq_valid &&
      !free_valid;

endmodule
