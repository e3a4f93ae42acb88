// =============================================================================
// qm_raster_edge.v : sample coverage of one stamp edge
// =============================================================================

module qm_raster_edge (
    clk,
    en,
    x_in,
    y_in,
    c_in,
    sx_s1,
    sy_s1,
    outside_s5
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [RA_TERM_W-1:0] x_in;
  input wire [RA_TERM_W-1:0] y_in;
  input wire [RA_TERM_W-1:0] c_in;
  input wire [RA_SXY_W-1:0] sx_s1;
  input wire [RA_SXY_W-1:0] sy_s1;
  output reg [QM_STAMP_MASK_W-1:0] outside_s5;

  localparam integer EW = RA_ER_W;

  // Mask bit of pixel (px, py) of the stamp and sample s
  function automatic integer bit_of(input integer px, input integer py, input integer s);
    bit_of = 16 * (2 * (py / 2) + px / 2) + 4 * (2 * (py % 2) + px % 2) + s;
  endfunction

  // ---------------------------------------------------------------------------
  // Stages 1 to 5: rows and column offsets
  // ---------------------------------------------------------------------------
  wire [RA_EROW_W-1:0] row_s5;
  wire [RA_EROW_W-1:0] col_s5;

  qm_raster_term #(
      .EDGE(1)
  ) u_term (
      .clk   (clk),
      .en    (en),
      .x_in  (x_in),
      .y_in  (y_in),
      .c_in  (c_in),
      .sx_s1 (sx_s1),
      .sy_s1 (sy_s1),
      .row_s5(row_s5),
      .col_s5(col_s5)
  );

  // ---------------------------------------------------------------------------
  // Samples outside the edge, in mask bit order
  // ---------------------------------------------------------------------------
  reg [EW-1:0] value;

  integer px;
  integer py;
  integer sm;
  always @(*) begin
    for (py = 0; py < 4; py = py + 1) begin
      for (px = 0; px < 4; px = px + 1) begin
        for (sm = 0; sm < 4; sm = sm + 1) begin
          value = row_s5[(4*py+sm)*EW+:EW] + col_s5[(4*px+sm)*EW+:EW];
          outside_s5[bit_of(px, py, sm)] = value[EW-1];
        end
      end
    end
  end

endmodule
