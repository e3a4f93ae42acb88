// =============================================================================
// qm_resolve_defs.vh : resolve geometry, surface sizes and states
// =============================================================================

// -----------------------------------------------------------------------------
// Slot access
// -----------------------------------------------------------------------------
localparam integer RS_BANKS        = 16;
localparam integer RS_WORD_W       = RS_BANKS * QM_COLOR_W;   // one slot word per bank
localparam integer RS_HALF_WORD_W  = RS_WORD_W / 2;
localparam integer RS_TILE_W       = 2 * QM_TCOORD_W + QM_PR_FLAGS_W; // tile x, tile y and flags
localparam integer RS_WADDR_W      = 8;
localparam integer RS_HALF_BEAT_W  = QM_DATA_W / 2;           // one row, one read
localparam [15:0]  RS_F16_NAN      = 16'h7e00;

// -----------------------------------------------------------------------------
// Surfaces
// -----------------------------------------------------------------------------
localparam integer RS_BEAT_BYTES   = 32;
localparam integer RS_TILE8_LOG2   = 14;          // 16 KB RGBA8 samples or D24S8
localparam integer RS_TILE16_LOG2  = 15;          // 32 KB RGBA16F samples
localparam integer RS_ZS_ROW_LOG2  = 9;           // 512 bytes per D24S8 pixel row
localparam integer RS_ZS_STAMPS    = 64;
localparam integer RS_ZS_REQS      = 256;         // four 64-byte rows per stamp
localparam integer RS_ZS_BEATS     = 512;
localparam [QM_LEN_W-1:0] RS_LEN_ONE  = 2'd0;
localparam [QM_LEN_W-1:0] RS_LEN_TWO  = 2'd1;
localparam [QM_LEN_W-1:0] RS_LEN_FOUR = 2'd3;
localparam [QM_Z_W-1:0]   RS_Z_MAX    = 24'hff_ffff;

// Descriptor flags
localparam integer RS_CF_COLOR_LOAD  = 0;
localparam integer RS_CF_ZS_LOAD     = 1;
localparam integer RS_CF_STORE_COLOR = 2;
localparam integer RS_CF_STORE_SAMP  = 3;
localparam integer RS_CF_STORE_ZS    = 4;

// Load port owners
localparam [1:0] RS_LD_NONE  = 2'd0;
localparam [1:0] RS_LD_DEPTH = 2'd1;
localparam [1:0] RS_LD_COLOR = 2'd2;
