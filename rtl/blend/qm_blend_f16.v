// =============================================================================
// qm_blend_f16.v : RGBA16F blend of one sample in fp32
// =============================================================================

module qm_blend_f16 (
    clk,
    src_s1,
    const_s1,
    dst_s2,
    srcc_s3,
    dstc_s3,
    srca_s3,
    dsta_s3,
    opc_s5,
    opa_s5,
    opc_s8,
    opa_s8,
    opc_s9,
    opa_s9,
    blend_en_s9,
    wmask_s9,
    result_s10
);

  // Shared definitions
  /* verilator lint_off UNUSEDPARAM */
  `include "qm_defs.vh"
  `include "../blend/qm_blend_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire [QM_COLOR_W-1:0] src_s1;
  input wire [QM_COLOR_W-1:0] const_s1;
  input wire [QM_COLOR_W-1:0] dst_s2;
  input wire [QM_BF_W-1:0] srcc_s3;
  input wire [QM_BF_W-1:0] dstc_s3;
  input wire [QM_BF_W-1:0] srca_s3;
  input wire [QM_BF_W-1:0] dsta_s3;
  input wire [QM_BO_W-1:0] opc_s5;
  input wire [QM_BO_W-1:0] opa_s5;
  input wire [QM_BO_W-1:0] opc_s8;
  input wire [QM_BO_W-1:0] opa_s8;
  input wire [QM_BO_W-1:0] opc_s9;
  input wire [QM_BO_W-1:0] opa_s9;
  input wire blend_en_s9;
  input wire [QM_WMASK_W-1:0] wmask_s9;
  output wire [QM_COLOR_W-1:0] result_s10;

  // Function temporaries are wider than the bits they return
  /* verilator lint_off UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Conversions
  // ---------------------------------------------------------------------------
  function automatic [BL_F32_W-1:0] f16_to_f32;
    input [BL_F16_W-1:0] h;
    reg [4:0] msb;
    reg [22:0] frac;
    integer i;
    begin
      msb  = 5'd0;
      frac = 23'd0;
      for (i = 0; i < 10; i = i + 1) if (h[i]) msb = i[4:0];
      if (h[14:10] == 5'd31) f16_to_f32 = {h[15], 8'hff, h[9:0], 13'd0};
      else if (h[14:10] != 5'd0)
        f16_to_f32 = {h[15], {3'd0, h[14:10]} + BL_F16_REBIAS, h[9:0], 13'd0};
      else if (h[9:0] == 10'd0) f16_to_f32 = {h[15], 31'd0};
      else begin
        frac = {h[9:0], 13'd0} << (5'd10 - msb);
        f16_to_f32 = {h[15], {3'd0, msb} + BL_F16_SUB_EXP, frac};
      end
    end
  endfunction

  // Leading one of 10 bits
  function automatic [3:0] msb10;
    input [9:0] v;
    integer i;
    begin
      msb10 = 4'd0;
      for (i = 0; i < 10; i = i + 1) if (v[i]) msb10 = i[3:0];
    end
  endfunction

  // 1 - h as {guard, truncated fp32}, taken apart by the fp16 exponent so that
  // no add is wider than the fp16 significand. Every result fits in 24 bits
  // except 1 + |h| for a subnormal h, which keeps one guard bit and never a
  // sticky bit.
  function automatic [BL_INV_W-1:0] inv_split;
    input [BL_F16_W-1:0] h;
    reg [ 4:0] exp;
    reg [ 9:0] frac;
    reg [10:0] sig;
    reg [ 3:0] shift;
    reg [23:0] near;
    reg [ 3:0] place;
    reg [16:0] step;
    reg [16:0] far;
    reg [ 9:0] low;
    reg [ 3:0] low_msb;
    reg [ 9:0] low_norm;
    reg [ 7:0] far_exp;
    reg [22:0] far_mant;
    begin
      exp   = h[14:10];
      frac  = h[9:0];
      sig   = {exp != 5'd0, frac};
      shift = (exp == 5'd0) ? 4'd0 : exp[3:0] - 4'd1;

      // Below one, 1 + |h| or 1 - h on the fixed grid of 2^-24
      near  = (h[15] ? {13'd0, sig} : {13'h1fff, 11'd0 - sig}) << shift;

      // From one up, |h| + 1 or |h| - 1 on the grid of h, from bit 8 of the
      // fp32 fraction up. The one is 2^place, added or as its negation.
      place = 4'd14 - exp[3:0];
      step  = h[15] ? 17'd1 << place : {17{1'b1}} << place;
      far   = {1'b0, sig, 5'd0} + step;
      if (far[16]) begin
        far_exp  = {3'd0, exp} + 8'd113;
        far_mant = {far[15:0], 7'd0};
      end else if (far[15]) begin
        far_exp  = {3'd0, exp} + 8'd112;
        far_mant = {far[14:0], 8'd0};
      end else begin
        far_exp  = {3'd0, exp} + 8'd111;
        far_mant = {far[13:0], 9'd0};
      end

      // 1 - h for h in (1/2, 1) and h - 1 for h in (1, 2)
      low      = (exp == 5'd14) ? 10'd0 - frac : frac;
      low_msb  = msb10(low);
      low_norm = low << (4'd9 - low_msb);

      if (exp == 5'd31 && frac != 10'd0) inv_split = {1'b0, BL_F32_NAN};
      else if (exp == 5'd31) inv_split = {1'b0, ~h[15], 8'hff, 23'd0};
      else if (h[14:0] == 15'd0) inv_split = {1'b0, BL_F32_ONE};
      else if (exp <= 5'd14 && h[15]) inv_split = {near[0], 1'b0, 8'd127, near[23:1]};
      else if (exp <= 5'd13 || (exp == 5'd14 && frac == 10'd0))
        inv_split = {1'b0, 1'b0, 8'd126, near[22:0]};
      else if (exp == 5'd15 && frac == 10'd0 && !h[15]) inv_split = {1'b0, 32'd0};
      else if (exp <= 5'd15 && !h[15])
        inv_split = {
          1'b0, exp[0], {4'd0, low_msb} + (exp[0] ? 8'd117 : 8'd116), low_norm[8:0], 14'd0
        };
      else inv_split = {1'b0, !h[15], far_exp, far_mant};
    end
  endfunction

  // Only a subnormal h rounds, and then the fraction is below 2^10
  function automatic [BL_F32_W-1:0] inv_round;
    input [BL_INV_W-1:0] rec;
    inv_round = {rec[31:11], rec[10:0] + {10'd0, rec[32] & rec[0]}};
  endfunction

  function automatic [BL_F16_W-1:0] f32_to_f16;
    input [BL_F32_W-1:0] x;
    reg signed [9:0] exp;
    reg signed [9:0] neg_exp;
    reg [14:0] body;
    reg [47:0] ext;
    reg [5:0] shift;
    reg inc;
    begin
      exp = {2'd0, x[30:23]} - 10'sd127;
      body = 15'd0;
      inc = 1'b0;
      ext = 48'd0;
      shift = 6'd0;
      neg_exp = -10'sd1 - exp;
      if (exp >= -10'sd14) begin
        body = {exp[4:0] + 5'd15, x[22:13]};
        inc  = x[12] & ((|x[11:0]) | x[13]);
      end else begin
        shift = (exp < -10'sd48) ? 6'd47 : neg_exp[5:0];
        ext   = {1'b1, x[22:0], 24'd0} >> shift;
        body  = {5'd0, ext[33:24]};
        inc   = ext[23] & ((|ext[22:0]) | ext[24]);
      end
      if (x[30:23] == 8'hff && x[22:0] != 23'd0) f32_to_f16 = BL_F16_NAN;
      else if (x[30:23] == 8'hff || exp > 10'sd15) f32_to_f16 = {x[31], 15'h7c00};
      else if (x[30:23] == 8'd0) f32_to_f16 = {x[31], 15'd0};
      else f32_to_f16 = {x[31], body + {14'd0, inc}};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Compare and factor select
  // ---------------------------------------------------------------------------
  function automatic f32_is_nan;
    input [BL_F32_W-1:0] x;
    f32_is_nan = (x[30:23] == 8'hff) && (x[22:0] != 23'd0);
  endfunction

  function automatic f32_lt;
    input [BL_F32_W-1:0] a;
    input [BL_F32_W-1:0] b;
    begin
      if (f32_is_nan(a) || f32_is_nan(b)) f32_lt = 1'b0;
      else if (a[30:0] == 31'd0 && b[30:0] == 31'd0) f32_lt = 1'b0;
      else if (a[31] != b[31]) f32_lt = a[31];
      else if (a[31]) f32_lt = a[30:0] > b[30:0];
      else f32_lt = a[30:0] < b[30:0];
    end
  endfunction

  // Source alpha below 1 - da on exact values. Rounding 1 - da never steps
  // over an fp32 value, so the compare need not wait for the rounding. An alpha
  // equal to the truncated 1 - da lies below it when the guard bit is set.
  function automatic sat_lt;
    input [BL_F32_W-1:0] sa;
    input [BL_INV_W-1:0] inv;
    sat_lt = f32_lt(sa, inv[31:0]) || (inv[32] && sa == inv[31:0]);
  endfunction

  // The code picks the source-only factors at once. A destination factor
  // leaves a one-hot select and a zero value, so the late destination 1 - x
  // passes only an AND-OR.
  function automatic [BL_PRE_W-1:0] presel;
    input [3:0] code;
    input [BL_F32_W-1:0] s;
    input [BL_F32_W-1:0] s_inv;
    input [BL_F32_W-1:0] sa;
    input [BL_F32_W-1:0] sa_inv;
    input [BL_F32_W-1:0] c;
    input [BL_F32_W-1:0] c_inv;
    input [BL_F32_W-1:0] ca;
    input [BL_F32_W-1:0] ca_inv;
    input is_alpha;
    input sat_src;
    begin
      case (code)
        QM_BF_ONE: presel = {BL_SEL_PRE, BL_F32_ONE};
        QM_BF_SRC_COLOR: presel = {BL_SEL_PRE, s};
        QM_BF_INV_SRC_COLOR: presel = {BL_SEL_PRE, s_inv};
        QM_BF_DST_COLOR: presel = {BL_SEL_D, 32'd0};
        QM_BF_INV_DST_COLOR: presel = {BL_SEL_DINV, 32'd0};
        QM_BF_SRC_ALPHA: presel = {BL_SEL_PRE, sa};
        QM_BF_INV_SRC_ALPHA: presel = {BL_SEL_PRE, sa_inv};
        QM_BF_DST_ALPHA: presel = {BL_SEL_DA, 32'd0};
        QM_BF_INV_DST_ALPHA: presel = {BL_SEL_DAINV, 32'd0};
        QM_BF_CONST_COLOR: presel = {BL_SEL_PRE, c};
        QM_BF_INV_CONST_COLOR: presel = {BL_SEL_PRE, c_inv};
        QM_BF_CONST_ALPHA: presel = {BL_SEL_PRE, ca};
        QM_BF_INV_CONST_ALPHA: presel = {BL_SEL_PRE, ca_inv};
        QM_BF_SRC_ALPHA_SAT:
        if (is_alpha) presel = {BL_SEL_PRE, BL_F32_ONE};
        else if (sat_src) presel = {BL_SEL_PRE, sa};
        else presel = {BL_SEL_DAINV, 32'd0};
        default: presel = {BL_SEL_PRE, 32'd0};
      endcase
    end
  endfunction

  function automatic [BL_F32_W-1:0] factor;
    input [BL_PRE_W-1:0] pre;
    input [BL_F32_W-1:0] d;
    input [BL_F32_W-1:0] d_inv;
    input [BL_F32_W-1:0] da;
    input [BL_F32_W-1:0] da_inv;
    factor = pre[31:0] | ({32{pre[32]}} & d) | ({32{pre[33]}} & d_inv) | ({32{pre[34]}} & da) |
        ({32{pre[35]}} & da_inv);
  endfunction


  // ---------------------------------------------------------------------------
  // Multiply and add
  // ---------------------------------------------------------------------------
  // The fp16 operand has 11 significant bits, so its fp32 fraction ends in
  // 13 zeros. The product is formed in two parts over two stages.
  function automatic [BL_TOP_W-1:0] mul_top;
    input [BL_F32_W-1:0] a;
    input [BL_F32_W-1:0] f;
    reg [1:0] cls;
    begin
      if (f32_is_nan(a) || f32_is_nan(f)) cls = BL_CLS_NAN;
      else if ((a[30:23] == 8'hff && f[30:0] == 31'd0) || (f[30:23] == 8'hff && a[30:0] == 31'd0))
        cls = BL_CLS_NAN;
      else if (a[30:23] == 8'hff || f[30:23] == 8'hff) cls = BL_CLS_INF;
      else if (a[30:0] == 31'd0 || f[30:0] == 31'd0) cls = BL_CLS_ZERO;
      else cls = BL_CLS_FIN;
      mul_top = {cls, a[31] ^ f[31], {1'b0, a[30:23]} + {1'b0, f[30:23]}};
    end
  endfunction

  function automatic [BL_LO_W-1:0] mul_lo;
    input [BL_F32_W-1:0] a;
    input [BL_F32_W-1:0] f;
    mul_lo = {6'd0, 1'b1, f[22:0]} * {24'd0, a[18:13]};
  endfunction

  function automatic [BL_HI_W-1:0] mul_hi;
    input [BL_F32_W-1:0] a;
    input [BL_F32_W-1:0] f;
    mul_hi = {5'd0, 1'b1, f[22:0]} * {24'd0, 1'b1, a[22:19]};
  endfunction

  // Magnitude of an unrounded product, for ordering only
  function automatic [BL_KEY_W-1:0] mul_key;
    input [BL_PROD_W-1:0] raw;
    begin
      if (raw[34]) mul_key = {1'b0, raw[43:35] + 9'd1, raw[33:0]};
      else mul_key = {1'b0, raw[43:35], raw[32:0], 1'b0};
    end
  endfunction

  function automatic [BL_F32_W-1:0] mul_round;
    input [BL_PROD_W-1:0] raw;
    reg [34:0] prod;
    reg [8:0] exp;
    reg [23:0] mant;
    reg guard;
    reg sticky;
    reg [30:0] body;
    begin
      prod = raw[34:0];
      if (prod[34]) begin
        mant   = prod[34:11];
        guard  = prod[10];
        sticky = |prod[9:0];
        exp    = raw[43:35] - 9'd126;
      end else begin
        mant   = prod[33:10];
        guard  = prod[9];
        sticky = |prod[8:0];
        exp    = raw[43:35] - 9'd127;
      end
      body = {exp[7:0], mant[22:0]} + {30'd0, guard & (sticky | mant[0])};
      case (raw[BL_PROD_W-1-:2])
        BL_CLS_NAN:  mul_round = BL_F32_NAN;
        BL_CLS_INF:  mul_round = {raw[44], 8'hff, 23'd0};
        BL_CLS_ZERO: mul_round = {raw[44], 31'd0};
        default:     mul_round = {raw[44], body};
      endcase
    end
  endfunction

  // Operand signs are already set for the operation. The swap comes from the
  // unrounded products, because rounding never reverses their order.
  function automatic [BL_ALIGN_W-1:0] add_align;
    input [BL_F32_W-1:0] a;
    input [BL_F32_W-1:0] b;
    input swap;
    reg [BL_F32_W-1:0] greater;
    reg [BL_F32_W-1:0] lesser;
    reg [7:0] diff;
    reg [26:0] greater_m;
    reg [26:0] lesser_full;
    reg [26:0] lesser_m;
    reg [1:0] cls;
    reg [BL_F32_W-1:0] pass;
    begin
      if (swap) begin
        greater = b;
        lesser  = a;
      end else begin
        greater = a;
        lesser  = b;
      end
      diff = greater[30:23] - lesser[30:23];
      greater_m = {1'b1, greater[22:0], 3'd0};
      lesser_full = {1'b1, lesser[22:0], 3'd0};
      if (diff >= 8'd27) lesser_m = 27'd1;
      else lesser_m = (lesser_full >> diff) | {26'd0, |(lesser_full & ~({27{1'b1}} << diff))};
      pass = 32'd0;
      if (f32_is_nan(a) || f32_is_nan(b)) cls = BL_CLS_NAN;
      else if (a[30:23] == 8'hff && b[30:23] == 8'hff && a[31] != b[31]) cls = BL_CLS_NAN;
      else if (a[30:23] == 8'hff || b[30:23] == 8'hff) cls = BL_CLS_PASS;
      else if (a[30:0] == 31'd0 && b[30:0] == 31'd0) cls = BL_CLS_PASS;
      else if (a[30:0] == 31'd0 || b[30:0] == 31'd0) cls = BL_CLS_PASS;
      else cls = BL_CLS_FIN;
      if (a[30:23] == 8'hff) pass = a;
      else if (b[30:23] == 8'hff) pass = b;
      else if (a[30:0] == 31'd0 && b[30:0] == 31'd0) pass = {a[31] & b[31], 31'd0};
      else if (a[30:0] == 31'd0) pass = b;
      else pass = a;
      add_align = {
        cls, pass, greater[31], greater[30:23], greater[31] ^ lesser[31], greater_m, lesser_m
      };
    end
  endfunction

  // Sum and normalization
  function automatic [BL_ANORM_W-1:0] add_norm;
    input [BL_ALIGN_W-1:0] rec;
    reg [27:0] sum;
    reg [26:0] norm;
    reg [8:0] exp;
    reg [4:0] msb;
    integer i;
    begin
      if (rec[AL_SUB]) sum = {1'b0, rec[AL_GM_LSB+:27]} - {1'b0, rec[AL_LM_LSB+:27]};
      else sum = {1'b0, rec[AL_GM_LSB+:27]} + {1'b0, rec[AL_LM_LSB+:27]};
      msb = 5'd0;
      for (i = 0; i < 27; i = i + 1) if (sum[i]) msb = i[4:0];
      if (sum[27]) begin
        norm = sum[27:1] | {26'd0, sum[0]};
        exp  = {1'b0, rec[AL_EXP_LSB+:8]} + 9'd1;
      end else begin
        norm = sum[26:0] << (5'd26 - msb);
        exp  = {1'b0, rec[AL_EXP_LSB+:8]} - {4'd0, 5'd26 - msb};
      end
      add_norm = {rec[AL_CLS_LSB+:2], rec[AL_PASS_LSB+:32], rec[AL_SIGN], sum == 28'd0, exp, norm};
    end
  endfunction

  function automatic [BL_F32_W-1:0] add_round;
    input [BL_ANORM_W-1:0] rec;
    reg [26:0] norm;
    reg [ 8:0] exp;
    reg [30:0] body;
    begin
      norm = rec[AN_NORM_LSB+:27];
      exp  = rec[AN_EXP_LSB+:9];
      body = {exp[7:0], norm[25:3]} + {30'd0, norm[2] & ((|norm[1:0]) | norm[3])};
      case (rec[AN_CLS_LSB+:2])
        BL_CLS_NAN:  add_round = BL_F32_NAN;
        BL_CLS_PASS: add_round = rec[AN_PASS_LSB+:32];
        default:     add_round = rec[AN_ZERO] ? 32'd0 : {rec[AN_SIGN], body};
      endcase
    end
  endfunction

  // The fp16 order is that of the fp32 values, so no conversion is needed
  function automatic f16_is_nan;
    input [BL_F16_W-1:0] h;
    f16_is_nan = (h[14:10] == 5'd31) && (h[9:0] != 10'd0);
  endfunction

  function automatic f16_lt;
    input [BL_F16_W-1:0] a;
    input [BL_F16_W-1:0] b;
    begin
      if (f16_is_nan(a) || f16_is_nan(b)) f16_lt = 1'b0;
      else if (a[14:0] == 15'd0 && b[14:0] == 15'd0) f16_lt = 1'b0;
      else if (a[15] != b[15]) f16_lt = a[15];
      else if (a[15]) f16_lt = a[14:0] > b[14:0];
      else f16_lt = a[14:0] < b[14:0];
    end
  endfunction

  function automatic [BL_F16_W-1:0] min_max;
    input [2:0] op;
    input [BL_F16_W-1:0] s;
    input [BL_F16_W-1:0] d;
    reg [15:0] pick;
    begin
      if (op == QM_BO_MIN) pick = f16_lt(s, d) ? s : d;
      else pick = f16_lt(d, s) ? s : d;
      min_max = f16_is_nan(pick) ? BL_F16_NAN : pick;
    end
  endfunction


  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------
  reg [QM_COLOR_W-1:0] src_s2;
  reg [QM_COLOR_W-1:0] src_s3;
  reg [QM_COLOR_W-1:0] src_s4;
  reg [QM_COLOR_W-1:0] src_s5;
  reg [QM_COLOR_W-1:0] src_s6;
  reg [QM_COLOR_W-1:0] src_s7;
  reg [QM_COLOR_W-1:0] src_s8;
  reg [QM_COLOR_W-1:0] src_s9;
  reg [QM_COLOR_W-1:0] dst_s3;
  reg [QM_COLOR_W-1:0] dst_s4;
  reg [QM_COLOR_W-1:0] dst_s5;
  reg [QM_COLOR_W-1:0] dst_s6;
  reg [QM_COLOR_W-1:0] dst_s7;
  reg [QM_COLOR_W-1:0] dst_s8;
  reg [QM_COLOR_W-1:0] dst_s9;
  reg [BL_F32_W-1:0] s32_s2[0:3];
  reg [BL_F32_W-1:0] c32_s2[0:3];
  reg [QM_COLOR_W-1:0] const_s2;
  reg [BL_F32_W-1:0] s32_s3[0:3];
  reg [BL_F32_W-1:0] c32_s3[0:3];
  reg [BL_INV_W-1:0] sinv_s3[0:3];
  reg [BL_INV_W-1:0] cinv_s3[0:3];
  reg [BL_F32_W-1:0] d32_s3[0:3];
  reg [BL_F32_W-1:0] s32_s4[0:3];
  reg [BL_F32_W-1:0] d32_s4[0:3];
  reg [BL_F32_W-1:0] fs_s4[0:3];
  reg [BL_F32_W-1:0] fd_s4[0:3];
  reg [BL_TOP_W-1:0] ps_top_s5[0:3];
  reg [BL_TOP_W-1:0] pd_top_s5[0:3];
  reg [BL_LO_W-1:0] ps_lo_s5[0:3];
  reg [BL_LO_W-1:0] pd_lo_s5[0:3];
  reg [BL_HI_W-1:0] ps_hi_s5[0:3];
  reg [BL_HI_W-1:0] pd_hi_s5[0:3];
  reg [BL_F32_W-1:0] ps_s6[0:3];
  reg [BL_F32_W-1:0] pd_s6[0:3];
  reg [3:0] swap_s6;
  reg [3:0] ps_sign_s6;
  reg [3:0] pd_sign_s6;
  reg [BL_ALIGN_W-1:0] align_s7[0:3];
  reg [BL_ANORM_W-1:0] norm_s8[0:3];
  reg [BL_F32_W-1:0] r32_s9[0:3];
  reg [BL_F16_W-1:0] pick_s9[0:3];
  reg [QM_COLOR_W-1:0] result_q;

  // ---------------------------------------------------------------------------
  // Source and constant unpack
  // ---------------------------------------------------------------------------
  // Every 1 - x starts from a registered copy of its input. The constant and
  // the destination come late from RAM, and abc maps the logic behind a port
  // as if the input arrived at the clock edge.
  always @(posedge clk) begin : step1
    integer ch;
    src_s2   <= src_s1;
    const_s2 <= const_s1;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s32_s2[ch] <= f16_to_f32(src_s1[BL_F16_W*ch+:BL_F16_W]);
      c32_s2[ch] <= f16_to_f32(const_s1[BL_F16_W*ch+:BL_F16_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Destination unpack, source and constant 1 - x
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step2
    integer ch;
    src_s3 <= src_s2;
    dst_s3 <= dst_s2;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s32_s3[ch]  <= s32_s2[ch];
      c32_s3[ch]  <= c32_s2[ch];
      sinv_s3[ch] <= inv_split(src_s2[BL_F16_W*ch+:BL_F16_W]);
      cinv_s3[ch] <= inv_split(const_s2[BL_F16_W*ch+:BL_F16_W]);
      d32_s3[ch]  <= f16_to_f32(dst_s2[BL_F16_W*ch+:BL_F16_W]);
    end
  end

  // ---------------------------------------------------------------------------
  // Destination 1 - x, factors
  // ---------------------------------------------------------------------------
  reg [BL_INV_W-1:0] dinv_s3[0:3];

  always @(*) begin : inverse3
    integer ch;
    for (ch = 0; ch < 4; ch = ch + 1) dinv_s3[ch] = inv_split(dst_s3[BL_F16_W*ch+:BL_F16_W]);
  end

  wire sat_src_s3 = sat_lt(s32_s3[3], dinv_s3[3]);

  always @(posedge clk) begin : step3
    integer ch;
    src_s4 <= src_s3;
    dst_s4 <= dst_s3;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      s32_s4[ch] <= s32_s3[ch];
      d32_s4[ch] <= d32_s3[ch];
      fs_s4[ch] <= factor(
          presel(
              (ch == 3) ? srca_s3 : srcc_s3,
              s32_s3[ch],
              inv_round(
                  sinv_s3[ch]
              ),
              s32_s3[3],
              inv_round(
                  sinv_s3[3]
              ),
              c32_s3[ch],
              inv_round(
                  cinv_s3[ch]
              ),
              c32_s3[3],
              inv_round(
                  cinv_s3[3]
              ),
              ch == 3,
              sat_src_s3
          ),
          d32_s3[ch],
          inv_round(
              dinv_s3[ch]
          ),
          d32_s3[3],
          inv_round(
              dinv_s3[3])
      );
      fd_s4[ch] <= factor(
          presel(
              (ch == 3) ? dsta_s3 : dstc_s3,
              s32_s3[ch],
              inv_round(
                  sinv_s3[ch]
              ),
              s32_s3[3],
              inv_round(
                  sinv_s3[3]
              ),
              c32_s3[ch],
              inv_round(
                  cinv_s3[ch]
              ),
              c32_s3[3],
              inv_round(
                  cinv_s3[3]
              ),
              ch == 3,
              sat_src_s3
          ),
          d32_s3[ch],
          inv_round(
              dinv_s3[ch]
          ),
          d32_s3[3],
          inv_round(
              dinv_s3[3])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step4
    integer ch;
    src_s5 <= src_s4;
    dst_s5 <= dst_s4;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      ps_top_s5[ch] <= mul_top(s32_s4[ch], fs_s4[ch]);
      pd_top_s5[ch] <= mul_top(d32_s4[ch], fd_s4[ch]);
      ps_lo_s5[ch]  <= mul_lo(s32_s4[ch], fs_s4[ch]);
      pd_lo_s5[ch]  <= mul_lo(d32_s4[ch], fd_s4[ch]);
      ps_hi_s5[ch]  <= mul_hi(s32_s4[ch], fs_s4[ch]);
      pd_hi_s5[ch]  <= mul_hi(d32_s4[ch], fd_s4[ch]);
    end
  end

  // ---------------------------------------------------------------------------
  // Products rounded, operand order and signs
  // ---------------------------------------------------------------------------
  reg [BL_PROD_W-1:0] ps_raw_s5[0:3];
  reg [BL_PROD_W-1:0] pd_raw_s5[0:3];

  always @(*) begin : product5
    integer ch;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      ps_raw_s5[ch] = {ps_top_s5[ch], {5'd0, ps_lo_s5[ch]} + {ps_hi_s5[ch], 6'd0}};
      pd_raw_s5[ch] = {pd_top_s5[ch], {5'd0, pd_lo_s5[ch]} + {pd_hi_s5[ch], 6'd0}};
    end
  end

  always @(posedge clk) begin : step5
    integer ch;
    src_s6 <= src_s5;
    dst_s6 <= dst_s5;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      ps_s6[ch]      <= mul_round(ps_raw_s5[ch]);
      pd_s6[ch]      <= mul_round(pd_raw_s5[ch]);
      swap_s6[ch]    <= mul_key(ps_raw_s5[ch]) < mul_key(pd_raw_s5[ch]);
      ps_sign_s6[ch] <= ps_raw_s5[ch][44] ^ (((ch == 3) ? opa_s5 : opc_s5) == QM_BO_REV_SUB);
      pd_sign_s6[ch] <= pd_raw_s5[ch][44] ^ (((ch == 3) ? opa_s5 : opc_s5) == QM_BO_SUB);
    end
  end

  // ---------------------------------------------------------------------------
  // Operand alignment, sum and normalization
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step6
    integer ch;
    src_s7 <= src_s6;
    dst_s7 <= dst_s6;
    src_s8 <= src_s7;
    dst_s8 <= dst_s7;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      align_s7[ch] <= add_align(
          {ps_sign_s6[ch], ps_s6[ch][30:0]}, {pd_sign_s6[ch], pd_s6[ch][30:0]}, swap_s6[ch]
      );
      norm_s8[ch] <= add_norm(align_s7[ch]);
    end
  end

  // ---------------------------------------------------------------------------
  // fp32 rounding, min and max
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step8
    integer ch;
    src_s9 <= src_s8;
    dst_s9 <= dst_s8;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      r32_s9[ch] <= add_round(norm_s8[ch]);
      pick_s9[ch] <= min_max(
          (ch == 3) ? opa_s8 : opc_s8, src_s8[BL_F16_W*ch+:BL_F16_W], dst_s8[BL_F16_W*ch+:BL_F16_W]
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Round to fp16 and merge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin : step9
    integer ch;
    for (ch = 0; ch < 4; ch = ch + 1) begin
      if (!wmask_s9[ch]) result_q[BL_F16_W*ch+:BL_F16_W] <= dst_s9[BL_F16_W*ch+:BL_F16_W];
      else if (!blend_en_s9) result_q[BL_F16_W*ch+:BL_F16_W] <= src_s9[BL_F16_W*ch+:BL_F16_W];
      else if (((ch == 3) ? opa_s9 : opc_s9) == QM_BO_MIN || ((ch == 3) ? opa_s9 : opc_s9) == QM_BO_MAX)
        result_q[BL_F16_W*ch+:BL_F16_W] <= pick_s9[ch];
      else result_q[BL_F16_W*ch+:BL_F16_W] <= f32_to_f16(r32_s9[ch]);
    end
  end

  assign result_s10 = result_q;

endmodule
