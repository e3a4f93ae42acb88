// =============================================================================
// qm_resolve_copy.v : color sample and D24S8 stores of one tile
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
    hand_data,
    rd_want,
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
    src_valid,
    src_first,
    src_pop,
    src_data,
    src_addr,
    src_len,
    src_last,
    free_slot,
    free_cslot,
    free_ctx,
    free_ctx_id,
    copy_idle
);

  // Shared header, most of it unused here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HAND_W = QM_CTX_W + QM_CSLOT_W + 2 * QM_TCOORD_W + 2;
  localparam integer SQ_DEPTH = 8;
  localparam integer SQ_CNT_W = 4;
  localparam integer SQ_W = 10 + QM_DATA_W;
  localparam [SQ_CNT_W-1:0] SQ_READ_MAX = 4'd6;  // room for two beats

  localparam [1:0] B_IDLE = 2'd0;
  localparam [1:0] B_BASE = 2'd1;
  localparam [1:0] B_SAMPLE = 2'd2;
  localparam [1:0] B_ZS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire ax_cfg_format;
  input wire [QM_ADDR_W-1:0] ax_cfg_samp_addr;
  input wire [QM_ADDR_W-1:0] ax_cfg_zs_addr;
  input wire hand_valid;
  output wire hand_ready;
  input wire [HAND_W-1:0] hand_data;
  output wire rd_want;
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
  output wire src_valid;
  output wire src_first;
  input wire src_pop;
  output wire [QM_DATA_W-1:0] src_data;
  output wire [QM_ADDR_W-1:0] src_addr;
  output wire [QM_LEN_W-1:0] src_len;
  output wire src_last;
  output wire free_slot;
  output wire [QM_CSLOT_W-1:0] free_cslot;
  output wire free_ctx;
  output wire [QM_CTX_W-1:0] free_ctx_id;
  output wire copy_idle;

  // ---------------------------------------------------------------------------
  // Tile controller
  // ---------------------------------------------------------------------------
  reg [1:0] b_state_q;
  reg [QM_CTX_W-1:0] b_ctx_q;
  reg [QM_CSLOT_W-1:0] b_slot_q;
  reg [15:0] b_index_q;  // {ty, tx}
  reg b_samp_q, b_zs_q;
  reg [QM_ADDR_W-1:0] samp_base_q, zs_base_q;
  reg [8:0] sindex_q;
  reg read_gap_q;
  reg sv_p1;
  reg samp_hold_q;
  wire sq_valid;

  wire fmt16 = ax_cfg_format == QM_FMT_RGBA16F[0];
  wire sample_last = rd_grant && (sindex_q == (fmt16 ? 9'd511 : 9'd255));
  wire zs_finished;

  // A new tile waits until the last one's sample beats have left, because
  // they take their addresses from the base registers.
  assign hand_ready = (b_state_q == B_IDLE) && !sv_p1 && !samp_hold_q && !sq_valid && !ax_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_state_q <= B_IDLE;
      b_ctx_q   <= {QM_CTX_W{1'b0}};
      b_slot_q  <= {QM_CSLOT_W{1'b0}};
      b_index_q <= 16'd0;
      b_samp_q  <= 1'b0;
      b_zs_q    <= 1'b0;
      sindex_q  <= 9'd0;
    end else if (ax_abort) begin
      b_state_q <= B_IDLE;
    end else begin
      case (b_state_q)
        B_IDLE: begin
          if (hand_valid) begin
            {b_zs_q, b_samp_q, b_index_q, b_slot_q, b_ctx_q} <= hand_data;
            b_state_q <= B_BASE;
          end
        end
        B_BASE: begin
          sindex_q <= 9'd0;
          if (b_samp_q) b_state_q <= B_SAMPLE;
          else if (b_zs_q) b_state_q <= B_ZS;
          else b_state_q <= B_IDLE;
        end
        B_SAMPLE: begin
          if (rd_grant) sindex_q <= sindex_q + 1'b1;
          if (sample_last) b_state_q <= b_zs_q ? B_ZS : B_IDLE;
        end
        default: begin
          if (zs_finished) b_state_q <= B_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (b_state_q == B_BASE) begin
      samp_base_q <= ax_cfg_samp_addr +
          (fmt16 ? ({{(QM_ADDR_W - 16) {1'b0}}, b_index_q} << RS_TILE16_LOG2) :
                   ({{(QM_ADDR_W - 16) {1'b0}}, b_index_q} << RS_TILE8_LOG2));
      zs_base_q <= ax_cfg_zs_addr + ({{(QM_ADDR_W - 16) {1'b0}}, b_index_q} << RS_TILE8_LOG2);
    end
  end

  assign free_slot  = sample_last && !ax_abort;
  assign free_cslot = b_slot_q;

  // ---------------------------------------------------------------------------
  // Sample reads, two beats each
  // ---------------------------------------------------------------------------
  wire [SQ_CNT_W-1:0] sq_count;
  reg [8:0] si_p1;
  wire [SQ_CNT_W-1:0] sq_owed = {2'b00, sv_p1, samp_hold_q && !sv_p1};

  // A read yields two beats over two cycles, so reads are a cycle apart
  assign rd_want = (b_state_q == B_SAMPLE) && !read_gap_q && (sq_count + sq_owed <= SQ_READ_MAX) &&
      !ax_abort;
  assign rd_cslot = b_slot_q;
  assign rd_addr = fmt16 ? {sindex_q[8:5], sindex_q[3:0]} : {1'b0, sindex_q[7:4], sindex_q[2:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sv_p1       <= 1'b0;
      samp_hold_q <= 1'b0;
      read_gap_q  <= 1'b0;
    end else begin
      sv_p1       <= rd_grant && !ax_abort;
      samp_hold_q <= sv_p1 && !ax_abort;
      read_gap_q  <= rd_grant && !ax_abort;
    end
  end

  always @(posedge clk) begin
    si_p1 <= sindex_q;
  end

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
  wire sq_push = (sv_p1 || samp_hold_q) && !ax_abort;
  wire [9:0] samp_elem = sv_p1 ? samp_elem0 : samp_elem_q;
  wire [QM_DATA_W-1:0] samp_data = sv_p1 ? (fmt16 ? samp16[0] : samp8[0]) : samp_beat_q;

  always @(posedge clk) begin
    if (sv_p1) begin
      samp_beat_q <= fmt16 ? samp16[1] : samp8[1];
      samp_elem_q <= samp_elem0 + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sample beat queue
  // ---------------------------------------------------------------------------
  wire [SQ_W-1:0] sq_head;
  wire sq_pop;
  wire sq_in_ready;
  wire unused_sq = &{1'b0, sq_in_ready};

  qm_fifo #(
      .WIDTH(SQ_W),
      .DEPTH(SQ_DEPTH)
  ) u_sq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sq_push),
      .in_ready (sq_in_ready),
      .in_data  ({samp_elem, samp_data}),
      .out_valid(sq_valid),
      .out_ready(sq_pop || ax_abort),
      .out_data (sq_head),
      .count    (sq_count)
  );

  wire [9:0] sq_elem = sq_head[QM_DATA_W+:10];

  // A burst is offered only whole, so the write port is never held waiting
  wire sq_burst = sq_valid && ((sq_elem[1:0] != 2'd0) || (sq_count >= 4'd4));

  // ---------------------------------------------------------------------------
  // D24S8 reads, one stamp buffered
  // ---------------------------------------------------------------------------
  reg [6:0] zsent_q, zdata_q;
  reg zbuf_full_q;
  reg [QM_ZS_STAMP_W-1:0] zbuf_q;
  reg [QM_STAMP_W-1:0] zstamp_q;
  reg [2:0] zbeat_q;

  wire z_active = b_state_q == B_ZS;
  wire [6:0] z_ahead = zsent_q - zdata_q;
  assign zcmd_valid = z_active && (zsent_q != 7'd64) && (z_ahead < 7'd2) && !ax_abort;
  assign zcmd_ctx = b_ctx_q;
  assign zcmd_stamp = zsent_q[QM_STAMP_W-1:0];
  assign zs_rs_rdata_ready = (z_active && !zbuf_full_q) || ax_abort;

  wire z_fire = zs_rs_rdata_valid && zs_rs_rdata_ready && z_active && !ax_abort;
  wire [2:0] z_part = {zbeat_q[2], zbeat_q[0], zbeat_q[1]};
  wire z_pop;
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
      end else if (z_pop) begin
        zbeat_q <= zbeat_q + 1'b1;
        if (zbeat_q == 3'd7) zbuf_full_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (z_fire) zbuf_q <= zs_rs_rdata_data;
  end

  assign free_ctx    = z_fire && (zdata_q == 7'd63);
  assign free_ctx_id = b_ctx_q;

  // ---------------------------------------------------------------------------
  // Beat source, samples ahead of D24S8
  // ---------------------------------------------------------------------------
  // The last sample beats can still be queued when the first stamp arrives,
  // so an open D24S8 burst keeps the source until its second beat.
  reg z_open_q;
  wire use_sq = sq_valid && !z_open_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) z_open_q <= 1'b0;
    else if (ax_abort) z_open_q <= 1'b0;
    else if (z_pop) z_open_q <= !zbeat_q[0];
  end

  assign src_valid = use_sq ? sq_burst : zbuf_full_q;
  assign src_first = use_sq ? (sq_elem[1:0] == 2'd0) : !zbeat_q[0];
  assign src_last  = use_sq ? (sq_elem[1:0] == 2'd3) : zbeat_q[0];
  assign src_data  = use_sq ? sq_head[QM_DATA_W-1:0] : zbuf_q[QM_DATA_W*z_part+:QM_DATA_W];
  assign src_addr  = use_sq ? (samp_base_q + {{(QM_ADDR_W - 15) {1'b0}}, sq_elem, 5'd0}) :
      (zs_base_q + {{(QM_ADDR_W - 14) {1'b0}}, z_off});
  assign src_len   = use_sq ? RS_LEN_FOUR : RS_LEN_TWO;
  assign sq_pop    = src_pop && use_sq;
  assign z_pop     = src_pop && !use_sq;

  assign copy_idle = (b_state_q == B_IDLE) && !sv_p1 && !samp_hold_q && !sq_valid;

endmodule
