// =============================================================================
// qm_fifo_clr.v : flop queue with synchronous clear
// =============================================================================

module qm_fifo_clr #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = $clog2(DEPTH + 1)
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];

  reg [WIDTH-1:0] mem_q   [0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else if (clear) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push) wr_ptr_q <= (wr_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= (rd_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (push) mem_q[wr_ptr_q] <= in_data;
  end

  assign in_ready  = (count_q != DEPTH[CNT_W-1:0]);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign out_data  = mem_q[rd_ptr_q];
  assign count     = count_q;

endmodule
