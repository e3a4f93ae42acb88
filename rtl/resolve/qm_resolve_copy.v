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
    samp_valid,
    samp_pop,
    samp_first,
    samp_last,
    samp_tile_last,
    samp_addr,
    samp_data,
    zs_valid,
    zs_pop,
    zs_first,
    zs_last,
    zs_tile_last,
    zs_addr,
    zs_data,
    free_valid,
    free_cslot,
    ctx_done,
    ctx_done_id,
    copy_idle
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
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire hand_valid;
  output wire hand_ready;
  input wire [QM_CTX_W-1:0] hand_ctx;
  input wire [QM_CSLOT_W-1:0] hand_cslot;
  input wire [QM_TILE_IDX_W-1:0] hand_tile;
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
  output wire samp_valid;
  input wire samp_pop;
  output wire samp_first;
  output wire samp_last;
  output wire samp_tile_last;
  output wire [QM_ADDR_W-1:0] samp_addr;
  output wire [QM_DATA_W-1:0] samp_data;
  output wire zs_valid;
  input wire zs_pop;
  output wire zs_first;
  output wire zs_last;
  output wire zs_tile_last;
  output wire [QM_ADDR_W-1:0] zs_addr;
  output wire [QM_DATA_W-1:0] zs_data;
  output reg free_valid;
  output reg [QM_CSLOT_W-1:0] free_cslot;
  output wire ctx_done;
  output wire [QM_CTX_W-1:0] ctx_done_id;
  output wire copy_idle;

  localparam [1:0] E_IDLE = 2'd0;
  localparam [1:0] E_BASE = 2'd1;
  localparam [1:0] E_RUN = 2'd2;

  localparam integer HAND_DEPTH = 2;
  localparam integer SAMP_TILE_W = QM_CSLOT_W + 2 * QM_TCOORD_W;
  localparam integer ZS_TILE_W = QM_CTX_W + 2 * QM_TCOORD_W;
  localparam integer CQ_DEPTH = 8;
  localparam integer CQ_CNT_W = 4;
  localparam integer CQ_W = 3 + QM_ADDR_W + QM_DATA_W;
  localparam [CQ_CNT_W-1:0] CQ_READ_MAX = 4'd6;  // room for both beats of a read
  localparam [QM_STAMP_W:0] Z_END = RS_ZS_STAMPS[QM_STAMP_W:0];
  localparam [QM_STAMP_W:0] Z_LAST = Z_END - 1'b1;

  // ---------------------------------------------------------------------------
  // Tiles from the resolve engine
  // ---------------------------------------------------------------------------
  // A tile enters the sample queue, the D24S8 queue or both in one cycle
  wire samp_tile_room;
  wire zs_tile_room;
  wire samp_tile_valid;
  wire zs_tile_valid;
  reg samp_tile_pop;
  reg zs_tile_pop;
  wire [SAMP_TILE_W-1:0] samp_tile_data;
  wire [ZS_TILE_W-1:0] zs_tile_data;

  assign hand_ready = (!hand_samp || samp_tile_room) && (!hand_zs || zs_tile_room);

  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(SAMP_TILE_W),
      .DEPTH(HAND_DEPTH)
  ) u_samp_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (hand_valid && hand_samp && hand_ready && !ax_abort),
      .in_ready (samp_tile_room),
      .in_data  ({hand_tile, hand_cslot}),
      .out_valid(samp_tile_valid),
      .out_ready(samp_tile_pop || ax_abort),
      .out_data (samp_tile_data),
      .count    ()
  );

  qm_fifo_clr #(
      .WIDTH(ZS_TILE_W),
      .DEPTH(HAND_DEPTH)
  ) u_zs_tiles (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (hand_valid && hand_zs && hand_ready && !ax_abort),
      .in_ready (zs_tile_room),
      .in_data  ({hand_tile, hand_ctx}),
      .out_valid(zs_tile_valid),
      .out_ready(zs_tile_pop || ax_abort),
      .out_data (zs_tile_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Sample engine
  // ---------------------------------------------------------------------------
  reg [1:0] s_state_q;
  reg [QM_CSLOT_W-1:0] s_slot_q;
  reg [2*QM_TCOORD_W-1:0] s_tile_q;
  reg [QM_ADDR_W-1:0] s_base_q;
  reg [8:0] sindex_q;
  reg sv_p1;
  reg samp_hold_q;

  wire fmt16 = ax_cfg_format == QM_FMT_RGBA16F[0];
  wire sample_last = rd_grant && (sindex_q == (fmt16 ? 9'd511 : 9'd255));

  // A sample read still in flight takes its address from this tile's base
  always @(*)
    samp_tile_pop = (s_state_q == E_IDLE) && samp_tile_valid && !sv_p1 && !samp_hold_q && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_state_q  <= E_IDLE;
      s_slot_q   <= {QM_CSLOT_W{1'b0}};
      s_tile_q   <= {2 * QM_TCOORD_W{1'b0}};
      sindex_q   <= 9'd0;
      free_valid <= 1'b0;
      free_cslot <= {QM_CSLOT_W{1'b0}};
    end else if (ax_abort) begin
      s_state_q  <= E_IDLE;
      free_valid <= 1'b0;
    end else begin
      free_valid <= 1'b0;
      case (s_state_q)
        E_IDLE: begin
          if (samp_tile_pop) begin
            {s_tile_q, s_slot_q} <= samp_tile_data;
            s_state_q <= E_BASE;
          end
        end
        E_BASE: begin
          sindex_q  <= 9'd0;
          s_state_q <= E_RUN;
        end
        default: begin
          if (rd_grant) sindex_q <= sindex_q + 1'b1;
          if (sample_last) begin
            free_valid <= 1'b1;
            free_cslot <= s_slot_q;
            s_state_q  <= E_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (s_state_q == E_BASE)
      s_base_q <= ax_cfg_samp_addr +
          (fmt16 ? ({{(QM_ADDR_W - 16) {1'b0}}, s_tile_q} << RS_TILE16_LOG2) :
                   ({{(QM_ADDR_W - 16) {1'b0}}, s_tile_q} << RS_TILE8_LOG2));
  end

  // ---------------------------------------------------------------------------
  // D24S8 engine
  // ---------------------------------------------------------------------------
  reg [1:0] z_state_q;
  reg [QM_CTX_W-1:0] z_ctx_q;
  reg [2*QM_TCOORD_W-1:0] z_tile_q;
  reg [QM_ADDR_W-1:0] z_base_q;
  wire zs_finished;

  always @(*) zs_tile_pop = (z_state_q == E_IDLE) && zs_tile_valid && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_state_q <= E_IDLE;
      z_ctx_q   <= {QM_CTX_W{1'b0}};
      z_tile_q  <= {2 * QM_TCOORD_W{1'b0}};
    end else if (ax_abort) begin
      z_state_q <= E_IDLE;
    end else begin
      case (z_state_q)
        E_IDLE: begin
          if (zs_tile_pop) begin
            {z_tile_q, z_ctx_q} <= zs_tile_data;
            z_state_q <= E_BASE;
          end
        end
        E_BASE: z_state_q <= E_RUN;
        default: begin
          if (zs_finished) z_state_q <= E_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (z_state_q == E_BASE)
      z_base_q <= ax_cfg_zs_addr + ({{(QM_ADDR_W - 16) {1'b0}}, z_tile_q} << RS_TILE8_LOG2);
  end

  // ---------------------------------------------------------------------------
  // Sample reads
  // ---------------------------------------------------------------------------
  wire [CQ_CNT_W-1:0] cq_count;

  // A read yields two beats on consecutive cycles, so reads are a cycle apart
  assign rd_request = (s_state_q == E_RUN) && !sv_p1 &&
      (cq_count + {3'd0, samp_hold_q} <= CQ_READ_MAX) && !ax_abort;
  assign rd_cslot = s_slot_q;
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

  genvar g;
  genvar h;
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
  wire samp_elem_end = samp_elem == {fmt16, 9'h1ff};
  wire [QM_DATA_W-1:0] push_data = sv_p1 ? (fmt16 ? samp16[0] : samp8[0]) : samp_beat_q;
  wire [QM_ADDR_W-1:0] push_addr = s_base_q + {{(QM_ADDR_W - 15) {1'b0}}, samp_elem, 5'd0};

  always @(posedge clk) begin
    if (sv_p1) begin
      samp_beat_q <= fmt16 ? samp16[1] : samp8[1];
      samp_elem_q <= samp_elem0 + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // D24S8 reads, one stamp buffered
  // ---------------------------------------------------------------------------
  reg [QM_STAMP_W:0] zsent_q;
  reg [QM_STAMP_W:0] zdata_q;
  reg zbuf_full_q;
  reg [QM_ZS_STAMP_W-1:0] zbuf_q;
  reg [QM_STAMP_W-1:0] zstamp_q;
  reg [2:0] zbeat_q;

  wire z_active = z_state_q == E_RUN;
  wire [QM_STAMP_W:0] z_ahead = zsent_q - zdata_q;
  assign zcmd_valid = z_active && (zsent_q != Z_END) && (z_ahead < 7'd2) && !ax_abort;
  assign zcmd_ctx = z_ctx_q;
  assign zcmd_stamp = zsent_q[QM_STAMP_W-1:0];
  assign zs_rs_rdata_ready = (z_active && !zbuf_full_q) || ax_abort;

  wire z_fire = zs_rs_rdata_valid && zs_rs_rdata_ready && z_active && !ax_abort;
  wire [2:0] z_part = {zbeat_q[2], zbeat_q[0], zbeat_q[1]};
  wire z_push = zs_pop && !ax_abort;
  wire [RS_TILE8_LOG2-1:0] z_off = {zstamp_q[5:3], zbeat_q[2:1], zstamp_q[2:0], zbeat_q[0], 5'd0};
  assign zs_finished = (zdata_q == Z_END) && !zbuf_full_q;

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
  assign ctx_done    = z_fire && (zdata_q == Z_LAST);
  assign ctx_done_id = z_ctx_q;

  // The stamp buffer holds whole bursts, so it feeds the store port directly
  assign zs_valid = zbuf_full_q;
  assign zs_first = !zbeat_q[0];
  assign zs_last  = zbeat_q[0];
  assign zs_tile_last = (zdata_q == Z_END) && (zbeat_q == 3'd7);
  assign zs_addr  = z_base_q + {{(QM_ADDR_W - RS_TILE8_LOG2) {1'b0}}, z_off};
  assign zs_data  = zbuf_q[QM_DATA_W*z_part+:QM_DATA_W];

  // ---------------------------------------------------------------------------
  // Sample beat queue
  // ---------------------------------------------------------------------------
  wire cq_valid;
  wire [CQ_W-1:0] cq_head;
  wire [CQ_W-1:0] cq_in = {
    samp_elem[1:0] == 2'd0, samp_elem[1:0] == 2'd3, samp_elem_end, push_addr, push_data
  };

  // Reads reserve room for their beats
  /* verilator lint_off PINCONNECTEMPTY */
  qm_fifo_clr #(
      .WIDTH(CQ_W),
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (samp_push),
      .in_ready (),
      .in_data  (cq_in),
      .out_valid(cq_valid),
      .out_ready(samp_pop || ax_abort),
      .out_data (cq_head),
      .count    (cq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A burst is offered only when all of its beats are queued, so the store
  // port is never held by a sample burst waiting for a slot read.
  assign samp_first = cq_head[CQ_W-1];
  assign samp_last = cq_head[CQ_W-2];
  assign samp_tile_last = cq_head[CQ_W-3];
  assign samp_addr = cq_head[QM_DATA_W+:QM_ADDR_W];
  assign samp_data = cq_head[QM_DATA_W-1:0];
  assign samp_valid = cq_valid && (!samp_first || (cq_count >= 4'd4));

  assign copy_idle = (s_state_q == E_IDLE) && (z_state_q == E_IDLE) && !samp_tile_valid &&
      !zs_tile_valid && !sv_p1 && !samp_hold_q && !cq_valid && !free_valid;

endmodule
