// =============================================================================
// qm_resolve_filter_row.v : box filter for one row of two pixels
// =============================================================================

module qm_resolve_filter_row (
    clk,
    fmt16,
    word_s1,
    row_s7
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../resolve/qm_resolve_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire fmt16;
  input wire [RS_HALF_WORD_W-1:0] word_s1;
  output wire [RS_HALF_BEAT_W-1:0] row_s7;

  localparam integer ROW_W = RS_WORD_W / 2;

  localparam integer FIX_W = 42;  // signed, units of 2^-24
  localparam integer SUM_W = 44;
  localparam integer LANES16 = 8;  // 2 pixels x 4 channels
  localparam integer LANES8 = 16;  // 4 pixels x 4 channels

  // ---------------------------------------------------------------------------
  // Number helpers
  // ---------------------------------------------------------------------------
  function automatic [FIX_W-1:0] f16_fix;
    input [15:0] h;
    reg [FIX_W-1:0] mag;
    begin
      if (h[14:10] == 5'd0) mag = {{(FIX_W - 10) {1'b0}}, h[9:0]};
      else mag = {{(FIX_W - 11) {1'b0}}, 1'b1, h[9:0]} << (h[14:10] - 5'd1);
      if (h[14:10] == 5'd31) mag = {FIX_W{1'b0}};
      f16_fix = h[15] ? ~mag : mag;
    end
  endfunction

  // Sum in units of 2^-26 (a quarter of the exact sum), rounded to fp16. The
  // shifted temporary is wider than the fraction it returns.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [15:0] fix_f16;
    input [SUM_W-1:0] mag;
    input [5:0] msb;
    input sign;
    reg [5:0] shift;
    reg [SUM_W-1:0] mant;
    reg guard;
    reg sticky;
    reg [14:0] body;
    begin
      shift  = (msb >= 6'd12) ? (msb - 6'd10) : 6'd2;
      mant   = mag >> shift;
      guard  = mag[shift-1];
      sticky = |(mag & ~({SUM_W{1'b1}} << (shift - 6'd1)));
      if (msb >= 6'd12) body = {msb[4:0] - 5'd11, mant[9:0]};
      else body = {5'd0, mant[9:0]};
      fix_f16 = {sign, body + {14'd0, guard & (sticky | mant[0])}};
    end
  endfunction

  function automatic [5:0] sum_msb;
    input [SUM_W-1:0] mag;
    integer i;
    begin
      sum_msb = 6'd0;
      for (i = 0; i < SUM_W; i = i + 1) if (mag[i]) sum_msb = i[5:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // RGBA16F lanes, lane 4 p + ch for pixel p
  // ---------------------------------------------------------------------------
  // Negative samples are held in ones' complement, and the missing one is
  // added with the pair sums to keep the negation off the input path.
  reg [FIX_W-1:0] fix_s2[0:LANES16*4-1];
  reg [LANES16*4-1:0] neg_s2;
  reg [LANES16-1:0] nan_s2;
  reg [LANES16-1:0] pinf_s2;
  reg [LANES16-1:0] ninf_s2;
  reg [LANES16-1:0] negz_s2;
  reg [SUM_W-1:0] pair_s3[0:LANES16*2-1];
  reg [LANES16-1:0] nan_s3;
  reg [LANES16-1:0] pinf_s3;
  reg [LANES16-1:0] ninf_s3;
  reg [LANES16-1:0] negz_s3;
  reg [SUM_W-1:0] sum_s4[0:LANES16-1];
  reg [LANES16-1:0] nan_s4;
  reg [LANES16-1:0] pinf_s4;
  reg [LANES16-1:0] ninf_s4;
  reg [LANES16-1:0] negz_s4;
  reg [SUM_W-1:0] mag_s5[0:LANES16-1];
  reg [SUM_W-1:0] mag_s6[0:LANES16-1];
  reg [5:0] msb_s6[0:LANES16-1];
  reg [15:0] value_s5[0:LANES16-1];
  reg [15:0] value_s6[0:LANES16-1];
  reg [LANES16-1:0] sign_s5;
  reg [LANES16-1:0] sign_s6;
  reg [LANES16-1:0] special_s5;
  reg [LANES16-1:0] special_s6;
  reg [15:0] res16_s7[0:LANES16-1];

  // ---------------------------------------------------------------------------
  // RGBA8 lanes, lane 4 (2 h + p) + ch for word half h
  // ---------------------------------------------------------------------------
  reg [9:0] sum8_s2[0:LANES8-1];
  reg [7:0] res8_s3[0:LANES8-1];
  reg [7:0] res8_s4[0:LANES8-1];
  reg [7:0] res8_s5[0:LANES8-1];
  reg [7:0] res8_s6[0:LANES8-1];
  reg [7:0] res8_s7[0:LANES8-1];
  reg fmt16_s2;
  reg fmt16_s3;
  reg fmt16_s4;
  reg fmt16_s5;
  reg fmt16_s6;
  reg fmt16_s7;


  function automatic [15:0] sample16;
    input [ROW_W-1:0] word;
    input integer lane16;
    input integer smp;
    sample16 = word[QM_COLOR_W*(QM_SAMPLES*(lane16/4)+smp)+16*(lane16%4)+:16];
  endfunction

  function automatic [9:0] sum8;
    input [ROW_W-1:0] word;
    input integer lane8;
    integer smp;
    begin
      sum8 = 10'd2;
      for (smp = 0; smp < QM_SAMPLES; smp = smp + 1)
      sum8 = sum8 + {2'd0, word[QM_COLOR_W*(QM_SAMPLES*((lane8/4)%2)+smp)+32*(lane8/8)+8*(lane8%4)+:8]};
    end
  endfunction

  always @(posedge clk) begin : step1
    integer lane;
    integer k;
    fmt16_s2 <= fmt16;
    fmt16_s3 <= fmt16_s2;
    fmt16_s4 <= fmt16_s3;
    fmt16_s5 <= fmt16_s4;
    fmt16_s6 <= fmt16_s5;
    fmt16_s7 <= fmt16_s6;

    // Unpack samples
    for (lane = 0; lane < LANES16; lane = lane + 1) begin
      nan_s2[lane]  <= 1'b0;
      pinf_s2[lane] <= 1'b0;
      ninf_s2[lane] <= 1'b0;
      negz_s2[lane] <= 1'b1;
      for (k = 0; k < QM_SAMPLES; k = k + 1) begin
        fix_s2[lane*4+k] <= f16_fix(sample16(word_s1, lane, k));
        neg_s2[lane*4+k] <= sample16(word_s1, lane, k) >= 16'h8000;
        if (sample16(word_s1, lane, k) > 16'h7c00 && sample16(word_s1, lane, k) < 16'h8000)
          nan_s2[lane] <= 1'b1;
        if (sample16(word_s1, lane, k) > 16'hfc00) nan_s2[lane] <= 1'b1;
        if (sample16(word_s1, lane, k) == 16'h7c00) pinf_s2[lane] <= 1'b1;
        if (sample16(word_s1, lane, k) == 16'hfc00) ninf_s2[lane] <= 1'b1;
        if (sample16(word_s1, lane, k) != 16'h8000) negz_s2[lane] <= 1'b0;
      end
    end

    // Pair sums
    for (lane = 0; lane < LANES16; lane = lane + 1) begin
      pair_s3[2*lane] <= {{2{fix_s2[4*lane][FIX_W-1]}}, fix_s2[4*lane]} +
          {{2{fix_s2[4*lane+1][FIX_W-1]}}, fix_s2[4*lane+1]} +
          {{(SUM_W - 2) {1'b0}}, neg_s2[4*lane] & neg_s2[4*lane+1], neg_s2[4*lane] ^ neg_s2[4*lane+1]};
      pair_s3[2*lane+1] <= {{2{fix_s2[4*lane+2][FIX_W-1]}}, fix_s2[4*lane+2]} +
          {{2{fix_s2[4*lane+3][FIX_W-1]}}, fix_s2[4*lane+3]} +
          {{(SUM_W - 2) {1'b0}}, neg_s2[4*lane+2] & neg_s2[4*lane+3], neg_s2[4*lane+2] ^ neg_s2[4*lane+3]};
    end
    nan_s3  <= nan_s2;
    pinf_s3 <= pinf_s2;
    ninf_s3 <= ninf_s2;
    negz_s3 <= negz_s2;

    // Total of pair sums
    for (lane = 0; lane < LANES16; lane = lane + 1)
    sum_s4[lane] <= pair_s3[2*lane] + pair_s3[2*lane+1];
    nan_s4  <= nan_s3;
    pinf_s4 <= pinf_s3;
    ninf_s4 <= ninf_s3;
    negz_s4 <= negz_s3;

    // Magnitude and special values
    for (lane = 0; lane < LANES16; lane = lane + 1) begin
      mag_s5[lane] <= sum_s4[lane][SUM_W-1] ? (~sum_s4[lane] + 1'b1) : sum_s4[lane];
      sign_s5[lane] <= sum_s4[lane][SUM_W-1];
      special_s5[lane] <= nan_s4[lane] || pinf_s4[lane] || ninf_s4[lane] ||
          (sum_s4[lane] == {SUM_W{1'b0}});
      if (nan_s4[lane] || (pinf_s4[lane] && ninf_s4[lane])) value_s5[lane] <= RS_F16_NAN;
      else if (pinf_s4[lane]) value_s5[lane] <= 16'h7c00;
      else if (ninf_s4[lane]) value_s5[lane] <= 16'hfc00;
      else value_s5[lane] <= {negz_s4[lane], 15'd0};
    end

    // Leading one
    for (lane = 0; lane < LANES16; lane = lane + 1) begin
      mag_s6[lane] <= mag_s5[lane];
      msb_s6[lane] <= sum_msb(mag_s5[lane]);
    end
    sign_s6    <= sign_s5;
    special_s6 <= special_s5;
    for (lane = 0; lane < LANES16; lane = lane + 1) value_s6[lane] <= value_s5[lane];

    // Round the totals
    for (lane = 0; lane < LANES16; lane = lane + 1) begin
      if (special_s6[lane]) res16_s7[lane] <= value_s6[lane];
      else res16_s7[lane] <= fix_f16(mag_s6[lane], msb_s6[lane], sign_s6[lane]);
    end
  end

  // RGBA8 sums
  always @(posedge clk) begin : step2
    integer lane;
    for (lane = 0; lane < LANES8; lane = lane + 1) begin
      sum8_s2[lane] <= sum8(word_s1, lane);
      res8_s3[lane] <= sum8_s2[lane][9:2];
      res8_s4[lane] <= res8_s3[lane];
      res8_s5[lane] <= res8_s4[lane];
      res8_s6[lane] <= res8_s5[lane];
      res8_s7[lane] <= res8_s6[lane];
    end
  end

  // ---------------------------------------------------------------------------
  // Row beat, RGBA8 low half first
  // ---------------------------------------------------------------------------
  wire [RS_HALF_BEAT_W-1:0] row16;
  wire [RS_HALF_BEAT_W-1:0] row8;

  genvar g;
  generate
    for (g = 0; g < LANES16; g = g + 1) begin : gen_row16
      assign row16[16*g+:16] = res16_s7[g];
    end

    for (g = 0; g < LANES8; g = g + 1) begin : gen_row8
      assign row8[8*g+:8] = res8_s7[g];
    end
  endgenerate

  assign row_s7 = fmt16_s7 ? row16 : row8;

endmodule
