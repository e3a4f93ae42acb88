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
localparam integer BL_SUM_W      = 71;           // {class, pass[31:0], sign, exp, sum[27:0]}
localparam integer BL_KEY_W      = 44;           // {exp, normalized product}

// -----------------------------------------------------------------------------
// Slot geometry
// -----------------------------------------------------------------------------
localparam integer BL_BANKS      = 16;           // one per sample of a quad
localparam integer BL_WORDS      = 256;
localparam integer BL_WADDR_W    = 8;
localparam integer BL_QUAD_W     = BL_BANKS * QM_COLOR_W;
