// =============================================================================
// qm_hs_sva.sv : valid/ready handshake rules
// =============================================================================

module qm_hs_sva #(
    parameter integer WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic             flush,
    input logic [WIDTH-1:0] data
);

  // Held until taken, unless an abort flushes the stream
  a_valid_held : assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !flush |=> valid || flush);

  a_data_held : assert property (@(posedge clk) disable iff (!rst_n)
      valid && !ready && !flush |=> $stable(data) || flush);

  // Known while valid
  a_valid_known : assert property (@(posedge clk) disable iff (!rst_n)
      !$isunknown(valid));

  a_data_known : assert property (@(posedge clk) disable iff (!rst_n)
      valid |-> !$isunknown(data));

endmodule
