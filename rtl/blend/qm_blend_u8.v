// =============================================================================
// qm_blend_u8.v : RGBA8 blend of one sample in integers
// =============================================================================

module qm_blend_u8 (
    clk,
    src_s1,
    const_s1,
    dst_s3,
    srcc_s4,
    dstc_s4,
    srca_s4,
    dsta_s4,
    opc_s4,
    opa_s4,
    blend_en_s4,
    wmask_s4,
    result_s10
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [QM_COLOR_W-1:0] src_s1;
  input wire [QM_COLOR_W-1:0] const_s1;
  input wire [QM_RGBA8_W-1:0] dst_s3;
  input wire [QM_BF_W-1:0] srcc_s4;
  input wire [QM_BF_W-1:0] dstc_s4;
  input wire [QM_BF_W-1:0] srca_s4;
  input wire [QM_BF_W-1:0] dsta_s4;
  input wire [QM_BO_W-1:0] opc_s4;
  input wire [QM_BO_W-1:0] opa_s4;
  input wire blend_en_s4;
  input wire [QM_WMASK_W-1:0] wmask_s4;
  output wire [QM_RGBA8_W-1:0] result_s10;

  localparam [7:0] U8_ONE = 8'd255;
  localparam integer U8_SCALED_W = 34;

  // Function temporaries are wider than the bits they return
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // fp16 to unorm8, round to nearest even, over two stages
  // ---------------------------------------------------------------------------
  // {to zero, to one, 255 x value in units of 2^-24}
  function automatic [U8_SCALED_W-1:0] u8_scale;
    input [15:0] h;
    reg [23:0] fix;
    begin
      if (h[14:10] == 5'd0) fix = {14'd0, h[9:0]};
      else fix = {13'd0, 1'b1, h[9:0]} << (h[14:10] - 5'd1);
      u8_scale = {
        (h[14:10] == 5'd31 && h[9:0] != 10'd0) || h[15],
        h[14:10] >= 5'd15,
        {fix, 8'd0} - {8'd0, fix}
      };
    end
  endfunction

  function automatic [7:0] u8_round;
    input [U8_SCALED_W-1:0] scaled;
    reg [31:0] rounded;
    begin
      rounded = scaled[31:0] + 32'h007f_ffff + {31'd0, scaled[24]};
      if (scaled[33]) u8_round = 8'd0;
      else if (scaled[32]) u8_round = U8_ONE;
      else u8_round = rounded[31:24];
    end
  endfunction

  function automatic [7:0] factor;
    input [3:0] code;
    input [7:0] s;
    input [7:0] sa;
    input [7:0] d;
    input [7:0] da;
    input [7:0] c;
    input [7:0] ca;
    input is_alpha;
    begin
      case (code)
        QM_BF_ONE:             factor = U8_ONE;
        QM_BF_SRC_COLOR:       factor = s;
        QM_BF_INV_SRC_COLOR:   factor = U8_ONE - s;
        QM_BF_DST_COLOR:       factor = d;
        QM_BF_INV_DST_COLOR:   factor = U8_ONE - d;
        QM_BF_SRC_ALPHA:       factor = sa;
        QM_BF_INV_SRC_ALPHA:   factor = U8_ONE - sa;
        QM_BF_DST_ALPHA:       factor = da;
        QM_BF_INV_DST_ALPHA:   factor = U8_ONE - da;
        QM_BF_CONST_COLOR:     factor = c;
        QM_BF_INV_CONST_COLOR: factor = U8_ONE - c;
        QM_BF_CONST_ALPHA:     factor = ca;
        QM_BF_INV_CONST_ALPHA: factor = U8_ONE - ca;
        QM_BF_SRC_ALPHA_SAT:   factor = is_alpha ? U8_ONE : ((sa < U8_ONE - da) ? sa : U8_ONE - da);
        default:               factor = 8'd0;
      endcase
    end
  endfunction

  // v / 255 rounded, exact for v up to 65535 and saturating above
  function automatic [7:0] div255;
    input [16:0] v;
    reg [17:0] biased;
    reg [17:0] quot;
    begin
      biased = {1'b0, v} + 18'd128;
      quot   = (biased + {8'd0, biased[17:8]}) >> 8;
      div255 = (quot > 18'd255) ? U8_ONE : quot[7:0];
    end
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  reg [U8_SCALED_W-1:0] s_s2[0:3];
  reg [63:0] const_s2;
  reg [7:0] s_s3[0:3];
  reg [U8_SCALED_W-1:0] c_s3[0:3];
  reg [7:0] s_s4[0:3];
  reg [7:0] c_s4[0:3];
  reg [7:0] d_s4[0:3];
  reg [7:0] s_s5[0:3];
  reg [7:0] d_s5[0:3];
  reg [7:0] fs_s5[0:3];
  reg [7:0] fd_s5[0:3];
  reg [7:0] s_s6[0:3];
  reg [7:0] d_s6[0:3];
  reg [15:0] ps_s6[0:3];
  reg [15:0] pd_s6[0:3];
  reg [7:0] s_s7[0:3];
  reg [7:0] d_s7[0:3];
  reg [16:0] sum_s7[0:3];
  reg [31:0] result_s8;
  reg [31:0] result_s9;
  reg [31:0] result_q;
  reg [2:0] op_s5[0:3];
  reg [2:0] op_s6[0:3];
  reg [2:0] op_s7[0:3];
  reg [3:0] wmask_s5;
  reg [3:0] wmask_s6;
  reg [3:0] wmask_s7;
  reg blend_en_s5;
  reg blend_en_s6;
  reg blend_en_s7;


  // ---------------------------------------------------------------------------
  // Unpack
  // ---------------------------------------------------------------------------
  // The constant is registered raw and converted one stage behind the source,
  // because the state table read leaves no room for the scale in s1.
  always @(posedge clk) begin : step1
    integer ch;
    const_s2 <= const_s1;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s_s2[ch] <= u8_scale(src_s1[16*ch+:16]);
      s_s3[ch] <= u8_round(s_s2[ch]);
      c_s3[ch] <= u8_scale(const_s2[16*ch+:16]);
      s_s4[ch] <= s_s3[ch];
      c_s4[ch] <= u8_round(c_s3[ch]);
      d_s4[ch] <= dst_s3[8*ch+:8];
    end
  end

  // ---------------------------------------------------------------------------
  // Factors and products
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step2
    integer ch;
    wmask_s5    <= wmask_s4;
    blend_en_s5 <= blend_en_s4;
    wmask_s6    <= wmask_s5;
    blend_en_s6 <= blend_en_s5;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s_s5[ch] <= s_s4[ch];
      d_s5[ch] <= d_s4[ch];
      op_s5[ch] <= (ch == 3) ? opa_s4 : opc_s4;
      fs_s5[ch] <= factor(
          (ch == 3) ? srca_s4 : srcc_s4,
          s_s4[ch],
          s_s4[3],
          d_s4[ch],
          d_s4[3],
          c_s4[ch],
          c_s4[3],
          ch == 3
      );
      fd_s5[ch] <= factor(
          (ch == 3) ? dsta_s4 : dstc_s4,
          s_s4[ch],
          s_s4[3],
          d_s4[ch],
          d_s4[3],
          c_s4[ch],
          c_s4[3],
          ch == 3
      );
      s_s6[ch] <= s_s5[ch];
      d_s6[ch] <= d_s5[ch];
      op_s6[ch] <= op_s5[ch];
      ps_s6[ch] <= s_s5[ch] * fs_s5[ch];
      pd_s6[ch] <= d_s5[ch] * fd_s5[ch];
    end
  end

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step3
    integer ch;
    wmask_s7    <= wmask_s6;
    blend_en_s7 <= blend_en_s6;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s_s7[ch]  <= s_s6[ch];
      d_s7[ch]  <= d_s6[ch];
      op_s7[ch] <= op_s6[ch];
      case (op_s6[ch])
        QM_BO_SUB: sum_s7[ch] <= (ps_s6[ch] > pd_s6[ch]) ? {1'b0, ps_s6[ch] - pd_s6[ch]} : 17'd0;
        QM_BO_REV_SUB:
        sum_s7[ch] <= (pd_s6[ch] > ps_s6[ch]) ? {1'b0, pd_s6[ch] - ps_s6[ch]} : 17'd0;
        default: sum_s7[ch] <= {1'b0, ps_s6[ch]} + {1'b0, pd_s6[ch]};
      endcase
    end
  end

  always @(posedge clk) begin : step4
    integer ch;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      if (!wmask_s7[ch]) result_s8[8*ch+:8] <= d_s7[ch];
      else if (!blend_en_s7) result_s8[8*ch+:8] <= s_s7[ch];
      else if (op_s7[ch] == QM_BO_MIN)
        result_s8[8*ch+:8] <= (s_s7[ch] < d_s7[ch]) ? s_s7[ch] : d_s7[ch];
      else if (op_s7[ch] == QM_BO_MAX)
        result_s8[8*ch+:8] <= (s_s7[ch] > d_s7[ch]) ? s_s7[ch] : d_s7[ch];
      else result_s8[8*ch+:8] <= div255(sum_s7[ch]);
    end
    result_s9 <= result_s8;
    result_q  <= result_s9;
  end

  assign result_s10 = result_q;

endmodule
