// =============================================================================
// qm_zs_out.v : tested stamp queue and quad serializer
// =============================================================================

module qm_zs_out (
    clk,
    rst_n,
    ax_abort,
    stage_wr_next,
    push_valid,
    push_entry,
    push_depth,
    zs_or_valid,
    zs_or_ready,
    zs_or_data,
    or_zs_tag,
    keep_wr_valid,
    keep_wr_tag,
    keep_wr_data,
    queue_count
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire stage_wr_next;
  input wire push_valid;
  input wire [ZS_QE_W-1:0] push_entry;
  input wire [QM_STAMP_MASK_W*QM_Z_W-1:0] push_depth;
  output wire zs_or_valid;
  input wire zs_or_ready;
  output wire [QM_ZQ_W-1:0] zs_or_data;
  input wire [QM_TAG_W-1:0] or_zs_tag;
  output wire keep_wr_valid;
  output wire [QM_TAG_W-1:0] keep_wr_tag;
  output wire [ZS_KEEP_W-1:0] keep_wr_data;
  output wire [ZS_QUEUE_CW-1:0] queue_count;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer CW = ZS_QUEUE_AW + 1;
  localparam integer NQ = QM_QUAD_MASK_W;
  localparam integer SLICES = 8;
  localparam integer SLICE_W = ZS_QE_W / SLICES;
  localparam integer COL_W = 64;
  localparam integer STAGE_COLS = NS * QM_Z_W / COL_W;
  localparam integer KEEP_COLS = ZS_KEEP_W / COL_W;

  // ---------------------------------------------------------------------------
  // Queue
  // ---------------------------------------------------------------------------
  reg [ZS_QE_W-1:0] entry_q[0:ZS_QUEUE_DEPTH-1];
  reg [ZS_QUEUE_AW-1:0] tail_q;
  reg [CW-1:0] count_q;
  reg [ZS_QUADS-1:0] sent_q;
  wire pop;

  // The queue is emptied one cycle into an abort, by a registered copy of
  // ax_abort, which keeps the input's fanout small. The head is not offered
  // in that cycle either.
  reg abort_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= ax_abort;
  end

  // Every slice of the entry array has its own copy of the head pointer
  wire [ZS_QE_W-1:0] head;
  wire [SLICES*ZS_QUEUE_AW-1:0] slice_head_all;
  wire [STAGE_COLS*ZS_QUEUE_AW-1:0] stage_head_all;
  wire [STAGE_COLS*ZS_QUEUE_AW-1:0] stage_tail_all;

  genvar gs;
  generate
    for (gs = 0; gs < SLICES; gs = gs + 1) begin : gen_slice
      reg [ZS_QUEUE_AW-1:0] copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) copy_q <= {ZS_QUEUE_AW{1'b0}};
        else if (abort_q) copy_q <= {ZS_QUEUE_AW{1'b0}};
        else if (pop) copy_q <= copy_q + 1'b1;
      end

      assign head[gs*SLICE_W+:SLICE_W] = entry_q[copy_q][gs*SLICE_W+:SLICE_W];
      assign slice_head_all[gs*ZS_QUEUE_AW+:ZS_QUEUE_AW] = copy_q;
    end
  endgenerate

  wire head_valid = (count_q != {CW{1'b0}});
  wire head_token = (head[QM_ST_KIND_LSB+:QM_KIND_W] != QM_KIND_TRI);
  wire [NS-1:0] head_mask = head[ZS_QE_MASK_LSB+:NS];
  wire [QM_STAMP_W-1:0] head_stamp = head[ZS_QE_STAMP_LSB+:QM_STAMP_W];

  reg [ZS_QUADS-1:0] nonzero;
  integer q;
  always @(*) begin
    for (q = 0; q < ZS_QUADS; q = q + 1) nonzero[q] = (head_mask[NQ*q+:NQ] != {NQ{1'b0}});
  end

  // Lowest quad still to send
  wire [ZS_QUADS-1:0] left = nonzero & ~sent_q;
  wire [1:0] quad = left[0] ? 2'd0 : left[1] ? 2'd1 : left[2] ? 2'd2 : 2'd3;
  wire [ZS_QUADS-1:0] quad_bit = 4'b0001 << quad;
  wire last = head_token || ((left & ~quad_bit) == 4'd0);
  wire fire = zs_or_valid && zs_or_ready;
  assign pop = fire && last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q  <= {ZS_QUEUE_AW{1'b0}};
      count_q <= {CW{1'b0}};
      sent_q  <= {ZS_QUADS{1'b0}};
    end else if (abort_q) begin
      tail_q  <= {ZS_QUEUE_AW{1'b0}};
      count_q <= {CW{1'b0}};
      sent_q  <= {ZS_QUADS{1'b0}};
    end else begin
      if (push_valid) tail_q <= tail_q + 1'b1;
      if (push_valid && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push_valid) count_q <= count_q - 1'b1;
      if (pop) sent_q <= {ZS_QUADS{1'b0}};
      else if (fire) sent_q <= sent_q | quad_bit;
    end
  end

  always @(posedge clk) begin
    if (push_valid) entry_q[tail_q] <= push_entry;
  end

  // ---------------------------------------------------------------------------
  // Quad beat
  // ---------------------------------------------------------------------------
  wire [QM_ZQ_W-1:0] beat;
  assign beat[QM_ZQ_KIND_LSB+:ZS_QE_HDR_W] = head[ZS_QE_HDR_LSB+:ZS_QE_HDR_W];
  assign beat[QM_ZQ_QPOS_LSB+:QM_QPOS_W] = head_token ? {QM_QPOS_W{1'b0}} :
      {head_stamp[5:3], quad[1], head_stamp[2:0], quad[0]};
  assign beat[QM_ZQ_MASK_LSB+:QM_QUAD_MASK_W] = head_token ? {QM_QUAD_MASK_W{1'b0}} :
      head_mask[quad*QM_QUAD_MASK_W+:QM_QUAD_MASK_W];
  assign beat[QM_ZQ_LATE_LSB] = !head_token && head[ZS_QE_LATE_LSB+{30'd0, quad}];

  assign zs_or_valid = head_valid && !ax_abort && !abort_q;
  assign zs_or_data = beat;
  assign queue_count = count_q;

  // ---------------------------------------------------------------------------
  // Sample depths of late quads, kept by tag
  // ---------------------------------------------------------------------------
  // The staging RAM is read at the head every cycle, and the slot write comes
  // one cycle after the handshake, with the read data. Every valid stamp writes
  // the tail slot, which only a push adds to the queue, so the write is known a
  // stage early. Each column keeps its own pointers and enable.
  wire [NS*QM_Z_W-1:0] stage_rd;
  reg                  keep_valid_q;
  reg  [ QM_TAG_W-1:0] keep_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) keep_valid_q <= 1'b0;
    else keep_valid_q <= fire && beat[QM_ZQ_LATE_LSB] && !ax_abort;
  end

  always @(posedge clk) begin
    keep_tag_q <= or_zs_tag;
  end

  genvar gc;
  generate
    for (gc = 0; gc < STAGE_COLS; gc = gc + 1) begin : gen_stage
      reg                   wr_en_q;
      reg [ZS_QUEUE_AW-1:0] tail_copy_q;
      reg [ZS_QUEUE_AW-1:0] head_copy_q;

      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_en_q     <= 1'b0;
          tail_copy_q <= {ZS_QUEUE_AW{1'b0}};
          head_copy_q <= {ZS_QUEUE_AW{1'b0}};
        end else if (abort_q) begin
          wr_en_q     <= 1'b0;
          tail_copy_q <= {ZS_QUEUE_AW{1'b0}};
          head_copy_q <= {ZS_QUEUE_AW{1'b0}};
        end else begin
          wr_en_q <= stage_wr_next;
          if (push_valid) tail_copy_q <= tail_copy_q + 1'b1;
          if (pop) head_copy_q <= head_copy_q + 1'b1;
        end
      end

      assign stage_head_all[gc*ZS_QUEUE_AW+:ZS_QUEUE_AW] = head_copy_q;
      assign stage_tail_all[gc*ZS_QUEUE_AW+:ZS_QUEUE_AW] = tail_copy_q;

      qm_ram_1r1w #(
          .DEPTH (ZS_QUEUE_DEPTH),
          .WIDTH (COL_W),
          .MASK_W(1)
      ) u_stage (
          .clk    (clk),
          .wr_en  (wr_en_q),
          .wr_addr(tail_copy_q),
          .wr_data(push_depth[gc*COL_W+:COL_W]),
          .wr_mask(1'b1),
          .rd_en  (1'b1),
          .rd_addr(head_copy_q),
          .rd_data(stage_rd[gc*COL_W+:COL_W])
      );
    end
  endgenerate

  // Quad select, one copy per column of the kept depths
  genvar gk;
  generate
    for (gk = 0; gk < KEEP_COLS; gk = gk + 1) begin : gen_keep
      reg [1:0] quad_q;

      (* keep *)
      always @(posedge clk) begin
        quad_q <= quad;
      end

      assign keep_wr_data[gk*COL_W+:COL_W] = stage_rd[quad_q*ZS_KEEP_W+gk*COL_W+:COL_W];
    end
  endgenerate

  // Pointer copies for the checker
  wire copy_check = (slice_head_all == {SLICES{slice_head_all[0+:ZS_QUEUE_AW]}}) &&
                    (stage_head_all == {STAGE_COLS{slice_head_all[0+:ZS_QUEUE_AW]}}) &&
                    (stage_tail_all == {STAGE_COLS{tail_q}});
  wire unused_check = &{1'b0, copy_check};

  assign keep_wr_valid = keep_valid_q;
  assign keep_wr_tag   = keep_tag_q;

endmodule
