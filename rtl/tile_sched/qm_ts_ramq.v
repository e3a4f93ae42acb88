// =============================================================================
// qm_ts_ramq.v : RAM-backed queue with a two-entry output buffer
// =============================================================================

module qm_ts_ramq #(
    parameter integer WIDTH  = 64,
    parameter integer DEPTH  = 128,
    parameter integer BYPASS = 0,
    parameter integer CNT_W  = $clog2(DEPTH + 3)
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

  localparam integer PTR_W = $clog2(DEPTH);

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_cnt_q;
  reg [CNT_W-1:0] count_q;
  reg rd_pend_q;
  reg [WIDTH-1:0] buf_q[0:1];
  reg [1:0] buf_cnt_q;
  reg buf_head_q;
  wire [WIDTH-1:0] rd_data;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  // Read into free buffer space
  wire rd_go = (ram_cnt_q != {CNT_W{1'b0}}) &&
               (({1'b0, buf_cnt_q} + {2'b00, rd_pend_q}) - {2'b00, pop} < 3'd2);

  // With BYPASS set, a push into an otherwise empty RAM path goes straight to
  // the output buffer, so the entry is at the head in the next cycle as in a
  // flop queue. The read data of the fetch port depends on that.
  wire byp_room = (buf_cnt_q != 2'd2) || pop;
  wire byp = (BYPASS != 0) && push && (ram_cnt_q == {CNT_W{1'b0}}) && !rd_pend_q && byp_room;
  wire ram_push = push && !byp;

  qm_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .MASK_W(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_push),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .wr_mask(1'b1),
      .rd_en  (rd_go),
      .rd_addr(rd_ptr_q),
      .rd_data(rd_data)
  );

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------
  wire buf_fill = rd_pend_q || byp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {PTR_W{1'b0}};
      rd_ptr_q   <= {PTR_W{1'b0}};
      ram_cnt_q  <= {CNT_W{1'b0}};
      count_q    <= {CNT_W{1'b0}};
      rd_pend_q  <= 1'b0;
      buf_cnt_q  <= 2'd0;
      buf_head_q <= 1'b0;
    end else if (clear) begin
      wr_ptr_q   <= {PTR_W{1'b0}};
      rd_ptr_q   <= {PTR_W{1'b0}};
      ram_cnt_q  <= {CNT_W{1'b0}};
      count_q    <= {CNT_W{1'b0}};
      rd_pend_q  <= 1'b0;
      buf_cnt_q  <= 2'd0;
      buf_head_q <= 1'b0;
    end else begin
      if (ram_push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (rd_go) rd_ptr_q <= rd_ptr_q + 1'b1;
      if (ram_push && !rd_go) ram_cnt_q <= ram_cnt_q + 1'b1;
      else if (rd_go && !ram_push) ram_cnt_q <= ram_cnt_q - 1'b1;
      if (push && !pop) count_q <= count_q + 1'b1;
      else if (pop && !push) count_q <= count_q - 1'b1;
      rd_pend_q <= rd_go;
      if (buf_fill && !pop) buf_cnt_q <= buf_cnt_q + 2'd1;
      else if (pop && !buf_fill) buf_cnt_q <= buf_cnt_q - 2'd1;
      if (pop) buf_head_q <= !buf_head_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Output buffer
  // ---------------------------------------------------------------------------
  wire buf_tail = buf_head_q ^ buf_cnt_q[0];

  always @(posedge clk) begin
    if (buf_fill) buf_q[buf_tail] <= (BYPASS != 0 && !rd_pend_q) ? in_data : rd_data;
  end

  assign in_ready  = (count_q < DEPTH[CNT_W-1:0]);
  assign out_valid = (buf_cnt_q != 2'd0);
  assign out_data  = buf_q[buf_head_q];
  assign count     = count_q;

endmodule
