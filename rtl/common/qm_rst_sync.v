// =============================================================================
// qm_rst_sync.v : reset synchronizer, asynchronous assert
// =============================================================================

module qm_rst_sync #(
    parameter integer STAGES = 2
) (
    clk,
    rst_n_in,
    rst_n_out
);

  input wire clk;
  input wire rst_n_in;
  output wire rst_n_out;

  reg [STAGES-1:0] sync_q;

  always @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = sync_q[STAGES-1];

endmodule
