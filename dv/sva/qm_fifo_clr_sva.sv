// =============================================================================
// qm_fifo_clr_sva.sv : clearable FIFO occupancy and ordering rules
// =============================================================================

module qm_fifo_clr_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  wire push = in_valid && in_ready && !clear;
  wire pop = out_valid && out_ready && !clear;
  wire [CNT_W-1:0] count_next = count + CNT_W'(push) - CNT_W'(pop);

  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) count == DEPTH |-> !in_ready);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count == 0 |-> !out_valid);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> count == 0);

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) !clear |=> count == $past(count_next));

  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready && !clear |=> out_valid && $stable(
      out_data
  ));

  // Data order: the value pushed into an empty queue is the next one out
  a_first_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      push && count == 0 |=> clear || (out_valid && out_data == $past(
      in_data
  )));

endmodule
