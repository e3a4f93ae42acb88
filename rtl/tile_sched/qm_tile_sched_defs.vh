// =============================================================================
// qm_tile_sched_defs.vh : tile scheduler internal fields and states
// =============================================================================

// -----------------------------------------------------------------------------
// Phase controller states, also reported on ts_ax_phase
// -----------------------------------------------------------------------------
localparam integer TS_PH_W       = 3;
localparam [2:0] TS_PH_IDLE      = 3'd0;
localparam [2:0] TS_PH_BIN       = 3'd1;
localparam [2:0] TS_PH_BIN_BAR   = 3'd2;
localparam [2:0] TS_PH_RENDER    = 3'd3;
localparam [2:0] TS_PH_REND_BAR  = 3'd4;
localparam [2:0] TS_PH_RELEASE   = 3'd5;

// -----------------------------------------------------------------------------
// Tile word: scan -> fetch, merge and context issue
// -----------------------------------------------------------------------------
localparam integer TS_TL_TX_LSB  = 0;
localparam integer TS_TL_TY_LSB  = 8;
localparam integer TS_TL_FLG_LSB = 16;
localparam integer TS_TL_MSK_LSB = 24;           // binners that touched the tile
localparam integer TS_TL_W       = 28;

// -----------------------------------------------------------------------------
// Decoded list entry: decode -> merge
// -----------------------------------------------------------------------------
localparam integer TS_EN_EOL     = 0;            // end of the tile's list
localparam integer TS_EN_SEQ_LSB = 1;
localparam integer TS_EN_REF_LSB = 33;
localparam integer TS_EN_W       = 65;

// -----------------------------------------------------------------------------
// Merged item: merge -> primitive cache
// -----------------------------------------------------------------------------
localparam integer TS_MI_KND_LSB = 0;
localparam integer TS_MI_BIN_LSB = 3;
localparam integer TS_MI_SEQ_LSB = 5;
localparam integer TS_MI_REF_LSB = 37;
localparam integer TS_MI_TX_LSB  = 69;
localparam integer TS_MI_TY_LSB  = 77;
localparam integer TS_MI_FLG_LSB = 85;
localparam integer TS_MI_W       = 93;

// -----------------------------------------------------------------------------
// Fetch tags, one per read burst on the render-fetch port
// -----------------------------------------------------------------------------
localparam [1:0] TS_RD_BMP       = 2'd0;
localparam [1:0] TS_RD_REC       = 2'd1;
localparam [1:0] TS_RD_LIST      = 2'd2;
localparam [1:0] TS_RD_PRIM      = 2'd3;

localparam integer TS_TG_KND_LSB  = 0;
localparam integer TS_TG_LANE_LSB = 2;          // decoder lane
localparam integer TS_TG_SLT_LSB  = 4;          // list slot or cache entry
localparam integer TS_TG_LST      = 10;         // last block of the list
localparam integer TS_TG_CHN      = 11;         // next pointer wanted
localparam integer TS_TG_OFF_LSB  = 12;         // end offset in the last block
localparam integer TS_TG_W        = 19;

// -----------------------------------------------------------------------------
// Buffer sizes
// -----------------------------------------------------------------------------
localparam integer TS_LIST_SLOTS = 16;           // list blocks per lane
localparam integer TS_SLOT_W     = 4;
localparam integer TS_BEAT_W     = 2;            // beat of a block read
localparam integer TS_OFF_W      = 7;            // end offset in a list block
localparam integer TS_LIST_BINS  = 2;            // lanes per list decode block
localparam integer TS_DEC_SLOTS  = 2;            // list slots freed per decoder
localparam integer TS_PC_ENTRIES = 64;           // primitive block cache
localparam integer TS_PC_W       = 6;
localparam integer TS_REC_DEPTH  = 8;            // records per lane
localparam integer TS_LANE_W     = 2;            // lane of a record, list or decoder
localparam integer TS_TAGS       = 64;           // reads in flight
localparam integer TS_TAG_CNT_W  = 7;
localparam integer TS_BLK_BITS   = 1024;
localparam integer TS_MASK_GRPS  = 64;            // block RAM write mask flops
localparam integer TS_LIST_BYTES = 124;          // entry bytes of a list block
