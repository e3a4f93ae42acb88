// =============================================================================
// qm_zs_defs.vh : depth and stencil unit constants
// =============================================================================

// -----------------------------------------------------------------------------
// State table entry kept by the unit
// -----------------------------------------------------------------------------
localparam integer ZS_ST_ZTEST     = 0;
localparam integer ZS_ST_ZFUNC_LSB = 1;
localparam integer ZS_ST_ZWRITE    = 4;
localparam integer ZS_ST_STEN_EN   = 5;
localparam integer ZS_ST_FRONT_LSB = 6;             // QM_SF_* face, 36 bits
localparam integer ZS_ST_BACK_LSB  = 42;
localparam integer ZS_ST_DISCARD   = 78;
localparam integer ZS_ST_ZOUT      = 79;
localparam integer ZS_ST_W         = 80;

// -----------------------------------------------------------------------------
// Storage
// -----------------------------------------------------------------------------
localparam integer ZS_BANKS        = 4;             // by stamp parity {sy[0], sx[0]}
localparam integer ZS_BANK_DEPTH   = 64;            // 4 contexts x 16 stamps
localparam integer ZS_BANK_AW      = 6;
localparam integer ZS_QUADS        = 4;             // quads per stamp
localparam integer ZS_BANK_W       = 2;
localparam integer ZS_QUAD_SEL_W   = 2;
localparam integer ZS_QUAD_W       = 512;           // 16 samples x 32 bits
localparam integer ZS_KEEP_W       = 384;           // 16 sample depths of a late quad
localparam integer ZS_PEND_W       = 9;             // up to 256 late quads
localparam integer ZS_POS_AW       = 8;             // {ctx, sy, sx} per quad parity
localparam integer ZS_QUEUE_DEPTH  = 8;
localparam integer ZS_QUEUE_AW     = 3;
localparam integer ZS_QUEUE_CW     = ZS_QUEUE_AW + 1;
localparam integer ZS_INFLIGHT_W   = 2;
localparam integer ZS_RDATA_DEPTH  = 2;

// -----------------------------------------------------------------------------
// Early pipeline operations
// -----------------------------------------------------------------------------
localparam integer ZS_OP_W         = 3;
localparam [2:0] ZS_OP_STAMP       = 3'd0;
localparam [2:0] ZS_OP_TOKEN       = 3'd1;
localparam [2:0] ZS_OP_READ        = 3'd2;
localparam [2:0] ZS_OP_WRITE       = 3'd3;
localparam [2:0] ZS_OP_CLEAR       = 3'd4;

// -----------------------------------------------------------------------------
// Output queue entry
// -----------------------------------------------------------------------------
localparam integer ZS_QE_HDR_LSB   = 0;             // QM_ST header, 70 bits
localparam integer ZS_QE_HDR_W     = 70;
localparam integer ZS_QE_STAMP_LSB = 70;
localparam integer ZS_QE_MASK_LSB  = 76;            // 4 quads x 16
localparam integer ZS_QE_LATE_LSB  = 140;
localparam integer ZS_QE_W         = 144;
