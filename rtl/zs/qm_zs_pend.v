// =============================================================================
// qm_zs_pend.v : pending late quads per position and per block
// =============================================================================

module qm_zs_pend (
    clk,
    rst_n,
    ax_abort,
    look_ctx,
    look_stamp,
    inc_ctx,
    inc_stamp,
    pend_busy,
    block_late_idle,
    inc_valid,
    inc_quads,
    dec_valid,
    dec_ctx,
    dec_qpos,
    pend_any
);

  // Shared definitions, not all used here
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ENTRIES = 1 << ZS_POS_AW;
  localparam integer BLOCKS = QM_CTXS * 16;

  input wire clk;
  input wire rst_n;
  input wire ax_abort;
  input wire [QM_CTX_W-1:0] look_ctx;
  input wire [QM_STAMP_W-1:0] look_stamp;
  input wire [QM_CTX_W-1:0] inc_ctx;
  input wire [QM_STAMP_W-1:0] inc_stamp;
  output wire [ZS_QUADS-1:0] pend_busy;
  output wire block_late_idle;
  input wire inc_valid;
  input wire [ZS_QUADS-1:0] inc_quads;
  input wire dec_valid;
  input wire [QM_CTX_W-1:0] dec_ctx;
  input wire [QM_QPOS_W-1:0] dec_qpos;
  output wire pend_any;

  // One bank per quad parity {qy[0], qx[0]}, entry {ctx, sy, sx}
  reg  [ZS_PEND_W-1:0] pos0_q                                                    [0:ENTRIES-1];
  reg  [ZS_PEND_W-1:0] pos1_q                                                    [0:ENTRIES-1];
  reg  [ZS_PEND_W-1:0] pos2_q                                                    [0:ENTRIES-1];
  reg  [ZS_PEND_W-1:0] pos3_q                                                    [0:ENTRIES-1];
  reg  [ZS_PEND_W-1:0] block_q                                                   [ 0:BLOCKS-1];

  wire [ZS_POS_AW-1:0] look_index = {look_ctx, look_stamp};
  wire [          5:0] look_block = {look_ctx, look_stamp[5:4], look_stamp[2:1]};
  wire [ZS_POS_AW-1:0] inc_index = {inc_ctx, inc_stamp};
  wire [          5:0] inc_block = {inc_ctx, inc_stamp[5:4], inc_stamp[2:1]};
  wire [ZS_POS_AW-1:0] dec_index = {dec_ctx, dec_qpos[7:5], dec_qpos[3:1]};
  wire [          1:0] dec_quad = {dec_qpos[4], dec_qpos[0]};
  wire [          5:0] dec_block = {dec_ctx, dec_qpos[7:6], dec_qpos[3:2]};

  // ===========================================================================
  // Lookup one stage ahead
  // ===========================================================================
  // The stamp is looked up while in stage 1 and used in stage 2. The stamp
  // ahead of it adds its late quads in the same cycle, so a match on it is
  // merged in. A decrement missed this way only sends a quad late.
  reg  [ ZS_QUADS-1:0] busy_q;
  reg                  idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {ZS_QUADS{1'b0}};
      idle_q <= 1'b0;
    end else begin
      busy_q[0] <= (pos0_q[look_index] != {ZS_PEND_W{1'b0}}) ||
                   (inc_valid && inc_quads[0] && (inc_index == look_index));
      busy_q[1] <= (pos1_q[look_index] != {ZS_PEND_W{1'b0}}) ||
                   (inc_valid && inc_quads[1] && (inc_index == look_index));
      busy_q[2] <= (pos2_q[look_index] != {ZS_PEND_W{1'b0}}) ||
                   (inc_valid && inc_quads[2] && (inc_index == look_index));
      busy_q[3] <= (pos3_q[look_index] != {ZS_PEND_W{1'b0}}) ||
                   (inc_valid && inc_quads[3] && (inc_index == look_index));
      idle_q <= (block_q[look_block] == {ZS_PEND_W{1'b0}}) &&
                !(inc_valid && (inc_block == look_block));
    end
  end

  assign pend_busy = busy_q;
  assign block_late_idle = idle_q;

  // ===========================================================================
  // Count update
  // ===========================================================================
  function automatic [ZS_PEND_W-1:0] step(input [ZS_PEND_W-1:0] value, input up, input down);
    step = value + {{(ZS_PEND_W - 1) {1'b0}}, up} - {{(ZS_PEND_W - 1) {1'b0}}, down};
  endfunction

  wire [2:0] inc_total = {2'b00, inc_quads[0]} + {2'b00, inc_quads[1]} +
                         {2'b00, inc_quads[2]} + {2'b00, inc_quads[3]};
  wire inc0 = inc_valid && inc_quads[0];
  wire inc1 = inc_valid && inc_quads[1];
  wire inc2 = inc_valid && inc_quads[2];
  wire inc3 = inc_valid && inc_quads[3];
  wire dec0 = dec_valid && (dec_quad == 2'd0);
  wire dec1 = dec_valid && (dec_quad == 2'd1);
  wire dec2 = dec_valid && (dec_quad == 2'd2);
  wire dec3 = dec_valid && (dec_quad == 2'd3);
  wire same = (dec_index == inc_index);
  wire same_block = (dec_block == inc_block);

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        pos0_q[i] <= {ZS_PEND_W{1'b0}};
        pos1_q[i] <= {ZS_PEND_W{1'b0}};
        pos2_q[i] <= {ZS_PEND_W{1'b0}};
        pos3_q[i] <= {ZS_PEND_W{1'b0}};
      end
      for (i = 0; i < BLOCKS; i = i + 1) block_q[i] <= {ZS_PEND_W{1'b0}};
    end else if (ax_abort) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        pos0_q[i] <= {ZS_PEND_W{1'b0}};
        pos1_q[i] <= {ZS_PEND_W{1'b0}};
        pos2_q[i] <= {ZS_PEND_W{1'b0}};
        pos3_q[i] <= {ZS_PEND_W{1'b0}};
      end
      for (i = 0; i < BLOCKS; i = i + 1) block_q[i] <= {ZS_PEND_W{1'b0}};
    end else begin
      if (inc0 || (dec0 && same)) pos0_q[inc_index] <= step(pos0_q[inc_index], inc0, dec0 && same);
      if (dec0 && !same) pos0_q[dec_index] <= step(pos0_q[dec_index], 1'b0, 1'b1);
      if (inc1 || (dec1 && same)) pos1_q[inc_index] <= step(pos1_q[inc_index], inc1, dec1 && same);
      if (dec1 && !same) pos1_q[dec_index] <= step(pos1_q[dec_index], 1'b0, 1'b1);
      if (inc2 || (dec2 && same)) pos2_q[inc_index] <= step(pos2_q[inc_index], inc2, dec2 && same);
      if (dec2 && !same) pos2_q[dec_index] <= step(pos2_q[dec_index], 1'b0, 1'b1);
      if (inc3 || (dec3 && same)) pos3_q[inc_index] <= step(pos3_q[inc_index], inc3, dec3 && same);
      if (dec3 && !same) pos3_q[dec_index] <= step(pos3_q[dec_index], 1'b0, 1'b1);

      if (inc_valid || (dec_valid && same_block)) begin
        block_q[inc_block] <= block_q[inc_block] +
                               (inc_valid ? {{(ZS_PEND_W - 3) {1'b0}}, inc_total} :
                                            {ZS_PEND_W{1'b0}}) -
                               {{(ZS_PEND_W - 1) {1'b0}}, dec_valid && same_block};
      end
      if (dec_valid && !same_block) block_q[dec_block] <= step(block_q[dec_block], 1'b0, 1'b1);
    end
  end

  reg any;
  integer j;
  always @(*) begin
    any = 1'b0;
    for (j = 0; j < BLOCKS; j = j + 1) begin
      if (block_q[j] != {ZS_PEND_W{1'b0}}) any = 1'b1;
    end
  end

  assign pend_any = any;

  // For the bound checker: a retire with no late quad counted
  wire dec_at_zero = dec_valid && (block_q[dec_block] == {ZS_PEND_W{1'b0}});
  wire unused_check = &{1'b0, dec_at_zero};

endmodule
