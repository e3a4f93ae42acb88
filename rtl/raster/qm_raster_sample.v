// =============================================================================
// qm_raster_sample.v : sample coverage and depth of one stamp
// =============================================================================

module qm_raster_sample (
    clk,
    en,
    inbox_s5,
    edge_row_s5,
    edge_col_s5,
    depth_row_s5,
    depth_col_s5,
    mask_s7,
    z_s7
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [RA_STAMP_PIX-1:0] inbox_s5;
  input wire [RA_EROWS_W-1:0] edge_row_s5;
  input wire [RA_EROWS_W-1:0] edge_col_s5;
  input wire [RA_ZROW_W-1:0] depth_row_s5;
  input wire [RA_ZROW_W-1:0] depth_col_s5;
  output reg [QM_STAMP_MASK_W-1:0] mask_s7;
  output wire [QM_STAMP_MASK_W*QM_Z_W-1:0] z_s7;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer ZW = QM_ZP_W;
  localparam integer EW = RA_ER_W;

  // Mask bit of pixel (px, py) of the stamp and sample s
  function automatic integer bit_of(input integer px, input integer py, input integer s);
    bit_of = 16 * (2 * (py / 2) + px / 2) + 4 * (2 * (py % 2) + px % 2) + s;
  endfunction

  // z = clamp(floor((t + 2^19) / 2^20)) with t read as a signed 48-bit value
  function automatic [QM_Z_W-1:0] round_depth(input [ZW-1:0] t);
    reg [ZW-QM_ZP_FRAC-1:0] whole;
    reg [  ZW-QM_ZP_FRAC:0] rounded;
    begin
      whole   = t[ZW-1:QM_ZP_FRAC];
      rounded = {whole[ZW-QM_ZP_FRAC-1], whole} + {{(ZW - QM_ZP_FRAC) {1'b0}}, t[QM_ZP_FRAC-1]};
      if (rounded[ZW-QM_ZP_FRAC]) round_depth = {QM_Z_W{1'b0}};
      else if (rounded[ZW-QM_ZP_FRAC-1:QM_Z_W] != {(ZW - QM_ZP_FRAC - QM_Z_W) {1'b0}})
        round_depth = {QM_Z_W{1'b1}};
      else round_depth = rounded[QM_Z_W-1:0];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 6: samples in mask bit order
  // ---------------------------------------------------------------------------
  reg [NS-1:0] mask_s6;
  reg [ZW-1:0] t_s6[0:NS-1];

  reg [NS-1:0] s5_mask;
  reg [ZW-1:0] s5_t[0:NS-1];
  reg [EW-1:0] s5_edge;

  integer px;
  integer py;
  integer sm;
  integer e6;
  always @(*) begin
    for (py = 0; py < 4; py = py + 1) begin
      for (px = 0; px < 4; px = px + 1) begin
        for (sm = 0; sm < 4; sm = sm + 1) begin
          s5_mask[bit_of(px, py, sm)] = inbox_s5[4*py+px];
          for (e6 = 0; e6 < 3; e6 = e6 + 1) begin
            s5_edge = edge_row_s5[(16*e6+4*py+sm)*EW+:EW] + edge_col_s5[(16*e6+4*px+sm)*EW+:EW];
            if (s5_edge[EW-1]) s5_mask[bit_of(px, py, sm)] = 1'b0;
          end
          s5_t[bit_of(px, py, sm)] = depth_row_s5[(4*py+sm)*ZW+:ZW] +
              depth_col_s5[(4*px+sm)*ZW+:ZW];
        end
      end
    end
  end

  integer k6;
  always @(posedge clk) begin
    if (en) begin
      mask_s6 <= s5_mask;
      for (k6 = 0; k6 < NS; k6 = k6 + 1) t_s6[k6] <= s5_t[k6];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 7: sample depth
  // ---------------------------------------------------------------------------
  reg     [QM_Z_W-1:0] z_q[0:NS-1];

  integer              k7;
  always @(posedge clk) begin
    if (en) begin
      mask_s7 <= mask_s6;
      for (k7 = 0; k7 < NS; k7 = k7 + 1) z_q[k7] <= round_depth(t_s6[k7]);
    end
  end

  genvar gz;
  generate
    for (gz = 0; gz < NS; gz = gz + 1) begin : gen_depth
      assign z_s7[gz*QM_Z_W+:QM_Z_W] = z_q[gz];
    end
  endgenerate

endmodule
