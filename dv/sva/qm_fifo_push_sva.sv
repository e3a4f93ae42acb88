// =============================================================================
// qm_fifo_push_sva.sv : producer pushes only into a queue with room
// =============================================================================

module qm_fifo_push_sva (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);

endmodule
