// =============================================================================
// qm_blend_defs.vh : blend number formats and slot geometry
// =============================================================================

// -----------------------------------------------------------------------------
// Value classes
// -----------------------------------------------------------------------------
localparam [1:0] BL_CLS_FIN      = 2'd0;
localparam [1:0] BL_CLS_ZERO     = 2'd1;
localparam [1:0] BL_CLS_PASS     = 2'd1;         // sum is one operand unchanged
localparam [1:0] BL_CLS_INF      = 2'd2;
localparam [1:0] BL_CLS_NAN      = 2'd3;

// -----------------------------------------------------------------------------
// Floating point
// -----------------------------------------------------------------------------
localparam [31:0] BL_F32_ONE     = 32'h3f80_0000;
localparam [31:0] BL_F32_NAN     = 32'h7fc0_0000;
localparam [15:0] BL_F16_NAN     = 16'h7e00;
localparam [7:0]  BL_F16_REBIAS  = 8'd112;       // 127 - 15
localparam [7:0]  BL_F16_SUB_EXP = 8'd103;       // 127 - 24, fp16 subnormal msb 0

// Exact fixed point in units of 2^-24, wide enough for 1 + 65504
localparam integer BL_FIX_W      = 41;
localparam integer BL_FIX_REC_W  = BL_FIX_W + 3;
localparam [BL_FIX_W-1:0] BL_FIX_ONE = 41'd1 << 24;
localparam [7:0]  BL_FIX_EXP     = 8'd103;
localparam integer BL_NORM_W     = 33;           // {round up, unrounded fp32}

localparam integer BL_PROD_W     = 47;           // {class, sign, exp[8:0], product[34:0]}
localparam integer BL_TOP_W      = 12;           // {class, sign, exp[8:0]}
localparam integer BL_LO_W       = 30;           // 24 x 6 partial product
localparam integer BL_HI_W       = 29;           // 24 x 5 partial product
localparam integer BL_KEY_W      = 44;           // {exp, normalized product}

// Factor select, {select, source factor}
localparam integer BL_PRE_W      = 35;
localparam [2:0]  BL_SEL_PRE     = 3'd0;
localparam [2:0]  BL_SEL_D       = 3'd1;
localparam [2:0]  BL_SEL_DINV    = 3'd2;
localparam [2:0]  BL_SEL_DA      = 3'd3;
localparam [2:0]  BL_SEL_DAINV   = 3'd4;

// Aligned operands, {class, pass, sign, exp, subtract, greater, lesser}
localparam integer BL_ALIGN_W    = 98;
localparam integer AL_LM_LSB     = 0;
localparam integer AL_GM_LSB     = 27;
localparam integer AL_SUB        = 54;
localparam integer AL_EXP_LSB    = 55;
localparam integer AL_SIGN       = 63;
localparam integer AL_PASS_LSB   = 64;
localparam integer AL_CLS_LSB    = 96;

// Normalized sum, {class, pass, sign, zero, exp[8:0], sum[26:0]}
localparam integer BL_ANORM_W    = 72;
localparam integer AN_NORM_LSB   = 0;
localparam integer AN_EXP_LSB    = 27;
localparam integer AN_ZERO       = 36;
localparam integer AN_SIGN       = 37;
localparam integer AN_PASS_LSB   = 38;
localparam integer AN_CLS_LSB    = 70;

// -----------------------------------------------------------------------------
// Slot geometry
// -----------------------------------------------------------------------------
localparam integer BL_BANKS      = 16;           // one per sample of a quad
localparam integer BL_WORDS      = 256;
localparam integer BL_WADDR_W    = 8;
localparam integer BL_QUAD_W     = BL_BANKS * QM_COLOR_W;
