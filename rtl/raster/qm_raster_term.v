// =============================================================================
// qm_raster_term.v : row and column offsets of one stamp term
// =============================================================================

module qm_raster_term #(
    parameter integer EDGE = 1
) (
    clk,
    en,
    x_in,
    y_in,
    c_in,
    sx_s1,
    sy_s1,
    row_s5,
    col_s5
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
  output wire [((EDGE != 0) ? RA_EROW_W : RA_ZROW_W)-1:0] row_s5;
  output wire [((EDGE != 0) ? RA_EROW_W : RA_ZROW_W)-1:0] col_s5;

  localparam integer ZW = QM_ZP_W;
  localparam integer OW = (EDGE != 0) ? RA_ER_W : QM_ZP_W;

  // Shifts to the term's unit: edges in 1/256 pixel, the plane in 1/16 pixel
  localparam integer STAMP_SH = (EDGE != 0) ? 10 : 6;
  localparam integer PIXEL_SH = (EDGE != 0) ? 8 : 4;
  localparam integer SAMPLE_SH = (EDGE != 0) ? 4 : 0;

  // Sample offsets in 1/16 pixel, sample s at bits 4s
  localparam [15:0] SPOS_X = {QM_SPOS_X3, QM_SPOS_X2, QM_SPOS_X1, QM_SPOS_X0};
  localparam [15:0] SPOS_Y = {QM_SPOS_Y3, QM_SPOS_Y2, QM_SPOS_Y1, QM_SPOS_Y0};

  // Multiple of x for the pixel steps 0 to 3 and 4 (sx bit 2)
  function automatic [ZW-1:0] times_step(input [ZW-1:0] x1, input [ZW-1:0] x3, input [1:0] k);
    case (k)
      2'd0:    times_step = {ZW{1'b0}};
      2'd1:    times_step = x1;
      2'd2:    times_step = x1 << 1;
      default: times_step = x3;
    endcase
  endfunction

  // Multiple of x for the sample positions 2, 6, 10 and 14 of the pattern
  function automatic [ZW-1:0] times_pos(input [ZW-1:0] x1, input [ZW-1:0] x3, input [ZW-1:0] x10,
                                        input [ZW-1:0] x14, input [3:0] pos);
    case (pos)
      4'd2:    times_pos = x1 << 1;
      4'd6:    times_pos = x3 << 1;
      4'd10:   times_pos = x10;
      4'd14:   times_pos = x14;
      default: times_pos = {ZW{1'b0}};
    endcase
  endfunction

  // Offset of pixel k and sample position pos
  function automatic [ZW-1:0] offset(input [ZW-1:0] x1, input [ZW-1:0] x3, input [ZW-1:0] x10,
                                     input [ZW-1:0] x14, input [1:0] k, input [3:0] pos);
    offset = (times_step(x1, x3, k) << PIXEL_SH) + (times_pos(x1, x3, x10, x14, pos) << SAMPLE_SH);
  endfunction

  // The edge value is limited to 2^37 in magnitude, which keeps its sign
  // everywhere inside the stamp because the offsets stay below 2^36.
  localparam [ZW-1:0] ORIGIN_LIMIT = {{(ZW - RA_ES_LIMIT - 1) {1'b0}}, 1'b1, {RA_ES_LIMIT{1'b0}}};

  function automatic [ZW-1:0] limit_origin(input [ZW-1:0] v);
    if (v[ZW-1:RA_ES_LIMIT] == {(ZW - RA_ES_LIMIT) {v[ZW-1]}}) limit_origin = v;
    else if (v[ZW-1]) limit_origin = -ORIGIN_LIMIT;
    else limit_origin = ORIGIN_LIMIT;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: three times the term
  // ---------------------------------------------------------------------------
  reg [ZW-1:0] x1_s1;
  reg [ZW-1:0] x3_s1;
  reg [ZW-1:0] y1_s1;
  reg [ZW-1:0] y3_s1;
  reg [ZW-1:0] c_s1;

  always @(posedge clk) begin
    if (en) begin
      x1_s1 <= x_in;
      x3_s1 <= x_in + (x_in << 1);
      y1_s1 <= y_in;
      y3_s1 <= y_in + (y_in << 1);
      c_s1  <= c_in;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: stamp column and row steps
  // ---------------------------------------------------------------------------
  reg [ZW-1:0] col_s2;
  reg [ZW-1:0] rowstep_s2;
  reg [ZW-1:0] c_s2;
  reg [ZW-1:0] x1_s2;
  reg [ZW-1:0] x3_s2;
  reg [ZW-1:0] y1_s2;
  reg [ZW-1:0] y3_s2;

  always @(posedge clk) begin
    if (en) begin
      col_s2 <= times_step(x1_s1, x3_s1, sx_s1[1:0]) + (sx_s1[2] ? (x1_s1 << 2) : {ZW{1'b0}});
      rowstep_s2 <= times_step(y1_s1, y3_s1, sy_s1[1:0]) + (sy_s1[2] ? (y1_s1 << 2) : {ZW{1'b0}});
      c_s2 <= c_s1;
      x1_s2 <= x1_s1;
      x3_s2 <= x3_s1;
      y1_s2 <= y1_s1;
      y3_s2 <= y3_s1;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: value at the stamp origin, sample multiples
  // ---------------------------------------------------------------------------
  reg [ZW-1:0] org_sum_s3;
  reg [ZW-1:0] x1_s3;
  reg [ZW-1:0] x3_s3;
  reg [ZW-1:0] x10_s3;
  reg [ZW-1:0] x14_s3;
  reg [ZW-1:0] y1_s3;
  reg [ZW-1:0] y3_s3;
  reg [ZW-1:0] y10_s3;
  reg [ZW-1:0] y14_s3;

  always @(posedge clk) begin
    if (en) begin
      org_sum_s3 <= c_s2 + (col_s2 << STAMP_SH) + (rowstep_s2 << STAMP_SH);
      x1_s3      <= x1_s2;
      x3_s3      <= x3_s2;
      x10_s3     <= (x1_s2 << 3) + (x1_s2 << 1);
      x14_s3     <= (x1_s2 << 4) - (x1_s2 << 1);
      y1_s3      <= y1_s2;
      y3_s3      <= y3_s2;
      y10_s3     <= (y1_s2 << 3) + (y1_s2 << 1);
      y14_s3     <= (y1_s2 << 4) - (y1_s2 << 1);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: limited origin, row offsets
  // ---------------------------------------------------------------------------
  // Edges need the low RA_ER_W bits only, their sign bit is checked last
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ZW-1:0] org_s4;
  reg [ZW-1:0] dv_full[0:15];
  reg [ZW-1:0] du_full[0:15];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [OW-1:0] dv_s4[0:15];
  reg [ZW-1:0] x1_s4;
  reg [ZW-1:0] x3_s4;
  reg [ZW-1:0] x10_s4;
  reg [ZW-1:0] x14_s4;

  integer k;
  integer s;
  always @(*) begin
    for (k = 0; k < 4; k = k + 1) begin
      for (s = 0; s < 4; s = s + 1) begin
        dv_full[4*k+s] = offset(y1_s3, y3_s3, y10_s3, y14_s3, k[1:0], SPOS_Y[4*s+:4]);
        du_full[4*k+s] = offset(x1_s4, x3_s4, x10_s4, x14_s4, k[1:0], SPOS_X[4*s+:4]);
      end
    end
  end

  integer i4;
  always @(posedge clk) begin
    if (en) begin
      org_s4 <= (EDGE != 0) ? limit_origin(org_sum_s3) : org_sum_s3;
      x1_s4  <= x1_s3;
      x3_s4  <= x3_s3;
      x10_s4 <= x10_s3;
      x14_s4 <= x14_s3;
      for (i4 = 0; i4 < 16; i4 = i4 + 1) dv_s4[i4] <= dv_full[i4][OW-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 5: rows, (row py, sample s) at index 4 py + s, column offsets
  // ---------------------------------------------------------------------------
  reg [OW-1:0] row_q[0:15];
  reg [OW-1:0] col_q[0:15];

  integer i5;
  always @(posedge clk) begin
    if (en) begin
      for (i5 = 0; i5 < 16; i5 = i5 + 1) begin
        row_q[i5] <= org_s4[OW-1:0] + dv_s4[i5];
        col_q[i5] <= du_full[i5][OW-1:0];
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 16; g = g + 1) begin : gen_out
      assign row_s5[g*OW+:OW] = row_q[g];
      assign col_s5[g*OW+:OW] = col_q[g];
    end
  endgenerate

endmodule
