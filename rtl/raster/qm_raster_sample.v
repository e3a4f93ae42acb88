// =============================================================================
// qm_raster_sample.v : sample coverage and depth of one stamp
// =============================================================================

module qm_raster_sample (
    clk,
    en,
    inbox_s5,
    outside_s5,
    depth_row_s5,
    depth_col_s5,
    out_load,
    out_from_skid,
    skid_load,
    mask_s7,
    out_depth
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../raster/qm_raster_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire en;
  input wire [RA_STAMP_PIX-1:0] inbox_s5;
  input wire [3*QM_STAMP_MASK_W-1:0] outside_s5;
  input wire [RA_ZROW_W-1:0] depth_row_s5;
  input wire [RA_ZROW_W-1:0] depth_col_s5;
  input wire out_load;
  input wire out_from_skid;
  input wire skid_load;
  output reg [QM_STAMP_MASK_W-1:0] mask_s7;
  output wire [QM_STAMP_MASK_W*QM_Z_W-1:0] out_depth;

  localparam integer NS = QM_STAMP_MASK_W;
  localparam integer ZW = QM_ZP_W;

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

  integer px;
  integer py;
  integer sm;
  always @(*) begin
    for (py = 0; py < 4; py = py + 1) begin
      for (px = 0; px < 4; px = px + 1) begin
        for (sm = 0; sm < 4; sm = sm + 1) begin
          s5_mask[bit_of(px, py, sm)] = inbox_s5[4*py+px] && !outside_s5[bit_of(px, py, sm)] &&
              !outside_s5[NS+bit_of(px, py, sm)] && !outside_s5[2*NS+bit_of(px, py, sm)];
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

  // ---------------------------------------------------------------------------
  // Depth field of the output slice
  // ---------------------------------------------------------------------------
  // The stamp keeps the rest of the slice and its control. Holding this field
  // here keeps its 1,536 bits from passing into the stamp and out again.
  reg [QM_Z_W-1:0] out_q[0:NS-1];
  reg [QM_Z_W-1:0] skid_q[0:NS-1];

  integer ko;
  always @(posedge clk) begin
    for (ko = 0; ko < NS; ko = ko + 1) begin
      if (out_load) out_q[ko] <= out_from_skid ? skid_q[ko] : z_q[ko];
      if (skid_load) skid_q[ko] <= z_q[ko];
    end
  end

  genvar gz;
  generate
    for (gz = 0; gz < NS; gz = gz + 1) begin : gen_depth
      assign out_depth[gz*QM_Z_W+:QM_Z_W] = out_q[gz];
    end
  endgenerate

endmodule
