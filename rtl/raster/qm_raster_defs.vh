// =============================================================================
// qm_raster_defs.vh : raster unit constants
// =============================================================================

// -----------------------------------------------------------------------------
// State table entry kept by the raster
// -----------------------------------------------------------------------------
localparam integer RA_ST_SCIS_EN   = 0;
localparam integer RA_ST_SX0_LSB   = 1;
localparam integer RA_ST_SY0_LSB   = 15;
localparam integer RA_ST_SX1_LSB   = 29;
localparam integer RA_ST_SY1_LSB   = 43;
localparam integer RA_ST_ZTEST     = 57;
localparam integer RA_ST_ZFUNC_LSB = 58;
localparam integer RA_ST_ZWRITE    = 61;
localparam integer RA_ST_STEN_EN   = 62;
localparam integer RA_ST_FKEEP     = 63;            // front fail and depth-fail keep
localparam integer RA_ST_BKEEP     = 64;            // back fail and depth-fail keep
localparam integer RA_ST_ZOUT      = 65;
localparam integer RA_ST_W         = 66;

// -----------------------------------------------------------------------------
// Arithmetic widths
// -----------------------------------------------------------------------------
localparam integer RA_EC_W         = 42;            // edge constant after clamping
localparam integer RA_EC_LIMIT     = 40;            // |C| clamped to 2^40
localparam integer RA_ES_W         = 39;            // edge value at a stamp origin
localparam integer RA_ES_LIMIT     = 37;            // |E| clamped to 2^37 per stamp
localparam integer RA_EO_W         = 37;            // sample offset inside a stamp
localparam integer RA_ER_W         = 40;            // row value
localparam integer RA_TERM_W       = 48;            // plane or edge step term
localparam integer RA_EROW_W       = 16 * RA_ER_W;  // 16 row values of one edge
localparam integer RA_EROWS_W      = 3 * RA_EROW_W;
localparam integer RA_ZROW_W       = 16 * QM_ZP_W;
localparam integer RA_SXY_W        = 3;             // stamp x or y in the tile
localparam integer RA_STAMP_PIX    = 16;
localparam integer RA_BOX_W        = 6;             // tile-relative pixel bound 0..32
localparam integer RA_CNT_W        = 8;             // stamps in flight per block
localparam integer RA_BLOCKS       = 16;
localparam integer RA_HIZ_ENTRIES  = 64;            // 4 contexts x 16 blocks

// -----------------------------------------------------------------------------
// Block sample extent, 1/256 pixel from the block corner
// -----------------------------------------------------------------------------
localparam integer RA_BLK_SPAN     = 2048;
localparam integer RA_BLK_LO       = 32;
localparam integer RA_BLK_HI       = 2016;

// -----------------------------------------------------------------------------
// Job record from the HiZ stage to the stamp walker
// -----------------------------------------------------------------------------
localparam integer RA_JB_HDR_LSB   = 0;             // QM_ST header, 70 bits
localparam integer RA_JB_HDR_W     = 70;
localparam integer RA_JB_A0_LSB    = 70;            // {C', B, A} per edge, 94 bits
localparam integer RA_JB_EDGE_W    = 94;
localparam integer RA_JB_ZA_LSB    = 352;
localparam integer RA_JB_ZB_LSB    = 400;
localparam integer RA_JB_ZC_LSB    = 448;
localparam integer RA_JB_XLO_LSB   = 496;
localparam integer RA_JB_XHI_LSB   = 502;
localparam integer RA_JB_YLO_LSB   = 508;
localparam integer RA_JB_YHI_LSB   = 514;
localparam integer RA_JB_BLKS_LSB  = 520;
localparam integer RA_JB_W         = 536;
