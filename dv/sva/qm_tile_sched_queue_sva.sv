// =============================================================================
// qm_tile_sched_queue_sva.sv : internal queue and credit rules
// =============================================================================

module qm_tile_sched_queue_sva #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 4,
    parameter int CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  // Every producer checks room before it pushes, so no push is refused.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) || clear);

endmodule
