// =============================================================================
// qm_fifo_sva.sv : FIFO occupancy and ordering rules
// =============================================================================

module qm_fifo_sva #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4,
    parameter integer CNT_W = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  wire push = in_valid && in_ready;
  wire pop  = out_valid && out_ready;

  a_bounded : assert property (@(posedge clk) disable iff (!rst_n)
      count <= DEPTH);

  a_no_push_full : assert property (@(posedge clk) disable iff (!rst_n)
      count == DEPTH |-> !in_ready);

  a_no_pop_empty : assert property (@(posedge clk) disable iff (!rst_n)
      count == 0 |-> !out_valid);

  a_count_step : assert property (@(posedge clk) disable iff (!rst_n)
      1 |=> count == $past(count) + ($past(push) ? 1 : 0) - ($past(pop) ? 1 : 0));

  a_out_held : assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule
