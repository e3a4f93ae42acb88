// =============================================================================
// qm_skid.v : registered valid/ready slice with skid entry
// =============================================================================

module qm_skid #(
    parameter integer WIDTH = 32
) (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;

  wire             in_fire = in_valid && !skid_valid_q;
  wire             out_fire = out_valid_q && out_ready;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (!out_valid_q || out_fire) begin
        out_valid_q  <= in_fire || skid_valid_q;
        skid_valid_q <= 1'b0;
      end else if (in_fire) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!out_valid_q || out_fire) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_fire && out_valid_q && !out_ready) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
