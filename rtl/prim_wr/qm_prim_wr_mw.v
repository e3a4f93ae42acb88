// =============================================================================
// qm_prim_wr_mw.v : closed block queue and bin write port
// =============================================================================

module qm_prim_wr_mw (
    clk,
    rst_n,
    abort,
    push,
    push_block,
    push_image,
    space,
    drained,
    aw_valid,
    aw_ready,
    aw_addr,
    aw_len,
    w_valid,
    w_ready,
    w_data,
    w_strb,
    w_last,
    b_valid
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire abort;
  input wire push;
  input wire [QM_BLOCK_AW-1:0] push_block;
  input wire [QM_BLOCK_W-1:0] push_image;
  output wire space;
  output wire drained;
  output wire aw_valid;
  input wire aw_ready;
  output wire [QM_ADDR_W-1:0] aw_addr;
  output wire [QM_LEN_W-1:0] aw_len;
  output wire w_valid;
  input wire w_ready;
  output wire [QM_DATA_W-1:0] w_data;
  output wire [QM_STRB_W-1:0] w_strb;
  output wire w_last;
  input wire b_valid;

  localparam integer IMAGE_W = QM_BLOCK_BYTES * 8;
  localparam integer BLOCK_W = QM_ADDR_W - 7;
  localparam integer BOUT_W = 4;
  localparam [1:0] LEN_BLOCK = 2'd3;
  localparam [BOUT_W-1:0] BOUT_MAX = {BOUT_W{1'b1}};

  // ---------------------------------------------------------------------------
  // Two-entry queue with separate AW and W read pointers
  // ---------------------------------------------------------------------------
  reg  [IMAGE_W-1:0] image_q                        [0:1];
  reg  [BLOCK_W-1:0] block_q                        [0:1];
  reg                wr_q;
  reg                aw_ptr_q;
  reg                rd_q;
  reg  [        1:0] cnt_q;
  reg  [        1:0] aw_cnt_q;
  reg  [        1:0] beat_q;
  reg                aw_hold_q;
  reg  [ BOUT_W-1:0] bout_q;

  wire               aw_fire = aw_valid && aw_ready;
  wire               w_fire = w_valid && w_ready;
  wire               w_done = w_fire && w_last;

  // An address already presented is held through an abort, the others are dropped
  wire               aw_drop = abort && !aw_hold_q;

  assign aw_valid = (aw_cnt_q != 2'd0) && (!abort || aw_hold_q) && (bout_q != BOUT_MAX);
  assign aw_addr  = {block_q[aw_ptr_q], 7'd0};
  assign aw_len   = LEN_BLOCK;

  // Data follows its address
  assign w_valid  = (cnt_q != aw_cnt_q);
  assign w_data   = image_q[rd_q][beat_q*QM_DATA_W+:QM_DATA_W];
  assign w_strb   = {QM_STRB_W{1'b1}};
  assign w_last   = (beat_q == LEN_BLOCK);

  assign space    = (cnt_q != 2'd2);
  assign drained  = (cnt_q == 2'd0) && (bout_q == {BOUT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q      <= 1'b0;
      aw_ptr_q  <= 1'b0;
      rd_q      <= 1'b0;
      cnt_q     <= 2'd0;
      aw_cnt_q  <= 2'd0;
      beat_q    <= 2'd0;
      aw_hold_q <= 1'b0;
      bout_q    <= {BOUT_W{1'b0}};
    end else begin
      aw_hold_q <= aw_valid && !aw_ready;

      if (w_fire) beat_q <= beat_q + 2'd1;
      if (w_done) rd_q <= !rd_q;
      if (aw_fire) aw_ptr_q <= !aw_ptr_q;

      if (aw_drop) begin
        wr_q     <= aw_ptr_q;
        aw_cnt_q <= 2'd0;
        cnt_q    <= cnt_q - aw_cnt_q - {1'b0, w_done};
      end else begin
        if (push) wr_q <= !wr_q;
        aw_cnt_q <= aw_cnt_q + {1'b0, push} - {1'b0, aw_fire};
        cnt_q    <= cnt_q + {1'b0, push} - {1'b0, w_done};
      end

      bout_q <= bout_q + {{(BOUT_W - 1) {1'b0}}, aw_fire} - {{(BOUT_W - 1) {1'b0}}, b_valid};
    end
  end

  // The free entry at the write pointer follows the open block in every cycle,
  // so the enable of the 1024 image flops does not wait for the close decision.
  always @(posedge clk) begin
    if (space && !abort) begin
      image_q[wr_q] <= push_image;
      block_q[wr_q] <= push_block;
    end
  end

endmodule
