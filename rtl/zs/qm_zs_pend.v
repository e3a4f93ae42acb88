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

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../zs/qm_zs_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // Abort flop
  // ax_abort drives this flop only, and every context registers its own
  // copies of it. ax_abort clears every pipeline in its own cycle, so no
  // count moves in the two cycles before the copies clear the counters.
  reg abort_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else abort_q <= ax_abort;
  end

  // ---------------------------------------------------------------------------
  // Contexts
  // ---------------------------------------------------------------------------
  wire [ZS_QUADS*QM_CTXS-1:0] ctx_busy;
  wire [QM_CTXS-1:0] ctx_block_busy;
  wire [QM_CTXS-1:0] ctx_any;
  wire [QM_CTXS-1:0] ctx_dec_at_zero;

  genvar gx;
  generate
    for (gx = 0; gx < QM_CTXS; gx = gx + 1) begin : gen_ctx
      qm_zs_pend_ctx #(
          .CTX(gx)
      ) u_ctx (
          .clk            (clk),
          .rst_n          (rst_n),
          .abort_q        (abort_q),
          .look_ctx       (look_ctx),
          .look_stamp     (look_stamp),
          .inc_ctx        (inc_ctx),
          .inc_stamp      (inc_stamp),
          .inc_valid      (inc_valid),
          .inc_quads      (inc_quads),
          .dec_valid      (dec_valid),
          .dec_ctx        (dec_ctx),
          .dec_qpos       (dec_qpos),
          .look_busy      (ctx_busy[gx*ZS_QUADS+:ZS_QUADS]),
          .look_block_busy(ctx_block_busy[gx]),
          .pend_any       (ctx_any[gx]),
          .dec_at_zero    (ctx_dec_at_zero[gx])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Lookup one stage ahead
  // ---------------------------------------------------------------------------
  // The stamp is looked up while in stage 1 and used in stage 2. The stamp
  // ahead of it adds its late quads in the same cycle, so a match on it is
  // merged in. A decrement missed this way only sends a quad late.
  reg [ZS_QUADS-1:0] look_pos;
  integer x;

  always @(*) begin
    look_pos = {ZS_QUADS{1'b0}};
    for (x = 0; x < QM_CTXS; x = x + 1) look_pos = look_pos | ctx_busy[x*ZS_QUADS+:ZS_QUADS];
  end

  wire same_look = (inc_ctx == look_ctx) && (inc_stamp == look_stamp);
  wire same_look_block = (inc_ctx == look_ctx) && (inc_stamp[5:4] == look_stamp[5:4]) &&
                         (inc_stamp[2:1] == look_stamp[2:1]);

  reg [ZS_QUADS-1:0] busy_q;
  reg idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {ZS_QUADS{1'b0}};
      idle_q <= 1'b0;
    end else begin
      busy_q <= look_pos | ({ZS_QUADS{inc_valid && same_look}} & inc_quads);
      idle_q <= !(|ctx_block_busy) && !(inc_valid && same_look_block);
    end
  end

  assign pend_busy = busy_q;
  assign block_late_idle = idle_q;
  assign pend_any = |ctx_any;

  // Zero-count retire for the checker
  wire dec_at_zero = |ctx_dec_at_zero;
  wire unused_check = &{1'b0, dec_at_zero};

endmodule
