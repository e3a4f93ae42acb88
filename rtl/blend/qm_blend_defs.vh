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
localparam integer BL_F16_W      = 16;           // one RGBA16F channel
localparam integer BL_F32_W      = 32;
localparam [31:0] BL_F32_ONE     = 32'h3f80_0000;
localparam [31:0] BL_F32_NAN     = 32'h7fc0_0000;
localparam [15:0] BL_F16_NAN     = 16'h7e00;
localparam [7:0]  BL_F16_REBIAS  = 8'd112;       // 127 - 15
localparam [7:0]  BL_F16_SUB_EXP = 8'd103;       // 127 - 24, fp16 subnormal msb 0

localparam integer BL_INV_W      = 33;           // 1 - x, {guard, truncated fp32}

localparam integer BL_PROD_W     = 47;           // {class, sign, exp[8:0], product[34:0]}
localparam integer BL_TOP_W      = 12;           // {class, sign, exp[8:0]}
localparam integer BL_LO_W       = 30;           // 24 x 6 partial product
localparam integer BL_HI_W       = 29;           // 24 x 5 partial product
localparam integer BL_KEY_W      = 44;           // {exp, normalized product}

// Factor select, {one-hot select, source factor or zero}
localparam integer BL_PRE_W      = 36;
localparam [3:0]  BL_SEL_PRE     = 4'b0000;
localparam [3:0]  BL_SEL_D       = 4'b0001;
localparam [3:0]  BL_SEL_DINV    = 4'b0010;
localparam [3:0]  BL_SEL_DA      = 4'b0100;
localparam [3:0]  BL_SEL_DAINV   = 4'b1000;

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
localparam integer BL_RADDR_W    = 2 * BL_WADDR_W; // low and high bank addresses
