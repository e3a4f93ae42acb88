// =============================================================================
// qm_order_alloc.v : tag counter, release delay and retired-tag ring
// =============================================================================

module qm_order_alloc #(
    parameter integer TAG_BITS = 8
) (
    clk,
    rst_n,
    flush,
    accept_quad,
    rt_free,
    rt_tag_s2,
    tag_avail,
    new_tag,
    alloc_idle
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire accept_quad;
  input wire rt_free;
  input wire [TAG_BITS-1:0] rt_tag_s2;
  output wire tag_avail;
  output wire [TAG_BITS-1:0] new_tag;
  output wire alloc_idle;

  localparam integer TAGS = 1 << TAG_BITS;
  localparam integer CNT_W = TAG_BITS + 1;
  localparam integer FREE_DELAY = QM_LATE_LAT + 1;

  integer i;

  // ---------------------------------------------------------------------------
  // Counter and ring
  // ---------------------------------------------------------------------------
  // Tags come from a counter until every tag has been handed out once, then
  // from the ring of retired tags.
  reg [TAG_BITS-1:0] fresh_q;
  reg fresh_done_q;
  reg [TAG_BITS-1:0] ring_q[0:TAGS-1];
  reg [TAG_BITS-1:0] ring_wr_q;
  reg [TAG_BITS-1:0] ring_rd_q;
  reg [CNT_W-1:0] ring_cnt_q;
  reg [CNT_W-1:0] alloc_cnt_q;

  reg [FREE_DELAY-1:0] fdel_valid_q;
  reg [TAG_BITS-1:0] fdel_tag_q[0:FREE_DELAY-1];

  wire ring_nonempty = (ring_cnt_q != {CNT_W{1'b0}});
  wire ring_push = fdel_valid_q[FREE_DELAY-1];
  wire [TAG_BITS-1:0] ring_push_tag = fdel_tag_q[FREE_DELAY-1];

  assign tag_avail  = !fresh_done_q || ring_nonempty;
  assign new_tag    = fresh_done_q ? ring_q[ring_rd_q] : fresh_q;
  assign alloc_idle = (alloc_cnt_q == {CNT_W{1'b0}}) && !(|fdel_valid_q);

  // ---------------------------------------------------------------------------
  // Update
  // ---------------------------------------------------------------------------
  wire alloc_fresh = accept_quad && !fresh_done_q;
  wire alloc_ring = accept_quad && fresh_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q      <= {TAG_BITS{1'b0}};
      fresh_done_q <= 1'b0;
      ring_wr_q    <= {TAG_BITS{1'b0}};
      ring_rd_q    <= {TAG_BITS{1'b0}};
      ring_cnt_q   <= {CNT_W{1'b0}};
      fdel_valid_q <= {FREE_DELAY{1'b0}};
      alloc_cnt_q  <= {CNT_W{1'b0}};
    end else if (flush) begin
      fresh_q      <= {TAG_BITS{1'b0}};
      fresh_done_q <= 1'b0;
      ring_wr_q    <= {TAG_BITS{1'b0}};
      ring_rd_q    <= {TAG_BITS{1'b0}};
      ring_cnt_q   <= {CNT_W{1'b0}};
      fdel_valid_q <= {FREE_DELAY{1'b0}};
      alloc_cnt_q  <= {CNT_W{1'b0}};
    end else begin
      if (alloc_fresh) begin
        fresh_q <= fresh_q + 1'b1;
        if (fresh_q == {TAG_BITS{1'b1}}) fresh_done_q <= 1'b1;
      end
      if (alloc_ring) ring_rd_q <= ring_rd_q + 1'b1;
      if (ring_push) ring_wr_q <= ring_wr_q + 1'b1;
      if (ring_push && !alloc_ring) ring_cnt_q <= ring_cnt_q + 1'b1;
      else if (!ring_push && alloc_ring) ring_cnt_q <= ring_cnt_q - 1'b1;
      if (accept_quad && !ring_push) alloc_cnt_q <= alloc_cnt_q + 1'b1;
      else if (!accept_quad && ring_push) alloc_cnt_q <= alloc_cnt_q - 1'b1;
      fdel_valid_q <= {fdel_valid_q[FREE_DELAY-2:0], rt_free};
    end
  end

  // A retired tag is reused only after qm_zs has read its late depths
  always @(posedge clk) begin
    if (ring_push) ring_q[ring_wr_q] <= ring_push_tag;
    fdel_tag_q[0] <= rt_tag_s2;
    for (i = 1; i < FREE_DELAY; i = i + 1) fdel_tag_q[i] <= fdel_tag_q[i-1];
  end

endmodule
