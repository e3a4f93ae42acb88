// =============================================================================
// qm_fifo_count_sva.sv : queue occupancy against its pushes and pops
// =============================================================================

module qm_fifo_count_sva #(
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic [CNT_W-1:0] clear_count,
    input logic             push,
    input logic             pop,
    input logic [CNT_W-1:0] count
);

  // Shadow count
  // One bit wider than the design count, so a wrap in the design shows as a
  // mismatch rather than being hidden by the same wrap here.
  logic [CNT_W:0] shadow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) shadow_q <= '0;
    else if (clear) shadow_q <= {1'b0, clear_count};
    else shadow_q <= shadow_q + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
  end

  // Occupancy
  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, count} == shadow_q)
  else $error("count %0d, pushes minus pops %0d", count, shadow_q);

  // Push and pop limits
  // A push into a full queue is allowed in the cycle of a pop, because the
  // slot being read is the one written.
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      !clear && push && !pop |-> count < DEPTH);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !clear && pop |-> count != '0);

endmodule
