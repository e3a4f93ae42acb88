// =============================================================================
// qm_ts_ctx.v : depth context allocation, tile commands and ts_su output
// =============================================================================

module qm_ts_ctx (
    clk,
    rst_n,
    clear,
    cmd_valid,
    cmd_ready,
    cmd_data,
    ts_rs_valid,
    ts_rs_ready,
    ts_rs_data,
    rs_ts_ctx_ready,
    rs_ts_ctx_ready_ctx,
    rs_ts_ctx_free,
    rs_ts_ctx_free_ctx,
    item_valid,
    item_ready,
    item_data,
    ts_su_valid,
    ts_su_ready,
    ts_su_data,
    all_free
);

  // Shared and unit definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../tile_sched/qm_tile_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire cmd_valid;
  output wire cmd_ready;
  input wire [TS_TL_MSK_LSB-1:0] cmd_data;
  output wire ts_rs_valid;
  input wire ts_rs_ready;
  output wire [QM_TC_W-1:0] ts_rs_data;
  input wire rs_ts_ctx_ready;
  input wire [QM_CTX_W-1:0] rs_ts_ctx_ready_ctx;
  input wire rs_ts_ctx_free;
  input wire [QM_CTX_W-1:0] rs_ts_ctx_free_ctx;
  input wire item_valid;
  output wire item_ready;
  input wire [QM_PR_W-1:0] item_data;
  output wire ts_su_valid;
  input wire ts_su_ready;
  output wire [QM_PR_W-1:0] ts_su_data;
  output wire all_free;

  // ---------------------------------------------------------------------------
  // Context state
  // ---------------------------------------------------------------------------
  reg  [ QM_CTXS-1:0] free_q;
  reg  [ QM_CTXS-1:0] ready_q;
  reg                 rs_valid_q;
  reg  [ QM_TC_W-1:0] rs_q;
  wire                order_in_ready;
  wire                order_valid;
  wire [QM_CTX_W-1:0] order_ctx;
  wire                order_pop;
  wire [         2:0] order_count;

  wire [QM_CTX_W-1:0] pick_ctx = free_q[0] ? 2'd0 : free_q[1] ? 2'd1 : free_q[2] ? 2'd2 : 2'd3;
  wire                rs_free = !rs_valid_q || ts_rs_ready;
  wire                issue = cmd_valid && (free_q != {QM_CTXS{1'b0}}) && rs_free && order_in_ready;
  wire                start_go;

  assign cmd_ready = issue;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q     <= {QM_CTXS{1'b1}};
      ready_q    <= {QM_CTXS{1'b0}};
      rs_valid_q <= 1'b0;
      rs_q       <= {QM_TC_W{1'b0}};
    end else if (clear) begin
      free_q     <= {QM_CTXS{1'b1}};
      ready_q    <= {QM_CTXS{1'b0}};
      rs_valid_q <= 1'b0;
    end else begin
      if (ts_rs_ready) rs_valid_q <= 1'b0;
      if (issue) begin
        rs_valid_q <= 1'b1;
        rs_q <= {
          cmd_data[TS_TL_FLG_LSB+:8], cmd_data[TS_TL_TY_LSB+:8], cmd_data[TS_TL_TX_LSB+:8], pick_ctx
        };
        free_q[pick_ctx] <= 1'b0;
      end
      if (rs_ts_ctx_free) free_q[rs_ts_ctx_free_ctx] <= 1'b1;
      if (rs_ts_ctx_ready) ready_q[rs_ts_ctx_ready_ctx] <= 1'b1;
      if (start_go) ready_q[order_ctx] <= 1'b0;
    end
  end

  assign ts_rs_valid = rs_valid_q;
  assign ts_rs_data  = rs_q;

  // Contexts in tile order
  qm_fifo_clr #(
      .WIDTH(QM_CTX_W),
      .DEPTH(QM_CTXS)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (issue),
      .in_ready (order_in_ready),
      .in_data  (pick_ctx),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_ctx),
      .count    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Primitive stream: a tile's records wait until its context is prepared
  // ---------------------------------------------------------------------------
  reg  [QM_CTX_W-1:0] cur_ctx_q;
  wire                out_in_ready;
  wire                is_start = (item_data[QM_PR_KIND_LSB+:3] == QM_KIND_TILE_START);
  wire                start_ok = order_valid && ready_q[order_ctx];
  wire                pass = item_valid && out_in_ready && (!is_start || start_ok);
  wire [QM_CTX_W-1:0] rec_ctx = is_start ? order_ctx : cur_ctx_q;
  wire [ QM_PR_W-1:0] rec;

  assign start_go = pass && is_start;
  assign order_pop = start_go;
  assign item_ready = pass;
  assign rec = {item_data[QM_PR_W-1:QM_PR_CTX_LSB+QM_CTX_W], rec_ctx, item_data[QM_PR_CTX_LSB-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur_ctx_q <= {QM_CTX_W{1'b0}};
    else if (start_go) cur_ctx_q <= order_ctx;
  end

  // The output stage is a two-entry queue rather than a skid slice so that an
  // abort can empty it.
  wire [1:0] unused_out_count;

  qm_fifo_clr #(
      .WIDTH(QM_PR_W),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pass),
      .in_ready (out_in_ready),
      .in_data  (rec),
      .out_valid(ts_su_valid),
      .out_ready(ts_su_ready),
      .out_data (ts_su_data),
      .count    (unused_out_count)
  );

  wire unused_bits = ^{order_count, item_data[QM_PR_CTX_LSB+:QM_CTX_W]};

  assign all_free = (free_q == {QM_CTXS{1'b1}}) && !rs_valid_q;

endmodule
