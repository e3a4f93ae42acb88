// =============================================================================
// qm_defs.vh : widths, fields and encodings shared by all units
// =============================================================================
// Included inside a module body, because every name here is a localparam.

// -----------------------------------------------------------------------------
// Geometry
// -----------------------------------------------------------------------------
localparam integer QM_SUBPIX_BITS    = 8;            // 16.8 vertex coordinates
localparam integer QM_VTX_W          = 24;           // signed vertex x or y
localparam integer QM_Z_W            = 24;           // unorm depth
localparam integer QM_S_W            = 8;            // stencil
localparam integer QM_TILE_LOG2      = 5;            // 32x32 pixel tiles
localparam integer QM_TILE_PX        = 32;
localparam integer QM_TCOORD_W       = 8;            // tile x or y, 256 tiles
localparam integer QM_PCOORD_W       = 14;           // pixel x or y, 0..8192
localparam integer QM_TILE_IDX_W     = 16;           // ty * 256 + tx
localparam integer QM_QPOS_W         = 8;            // quad in tile {qy[3:0], qx[3:0]}
localparam integer QM_STAMP_W        = 6;            // 4x4 stamp in tile {sy[2:0], sx[2:0]}
localparam integer QM_HIZ_BLK_W      = 4;            // 8x8 block in tile {by[1:0], bx[1:0]}
localparam integer QM_SAMPLES        = 4;            // 4x MSAA
localparam integer QM_QUAD_MASK_W    = 16;           // bit 4*pixel + sample
localparam integer QM_STAMP_MASK_W   = 64;           // bit 16*quad + 4*pixel + sample
localparam integer QM_QUAD_PIX       = 4;            // pixels of a quad
localparam integer QM_STAMP_QUADS    = 4;            // quads of a 4x4 stamp
localparam integer QM_HIZ_BLOCKS     = 16;           // 8x8 blocks of a tile

// Sample positions in 1/16 pixel from the pixel corner
localparam [3:0] QM_SPOS_X0 = 4'd6;
localparam [3:0] QM_SPOS_Y0 = 4'd2;
localparam [3:0] QM_SPOS_X1 = 4'd14;
localparam [3:0] QM_SPOS_Y1 = 4'd6;
localparam [3:0] QM_SPOS_X2 = 4'd2;
localparam [3:0] QM_SPOS_Y2 = 4'd10;
localparam [3:0] QM_SPOS_X3 = 4'd10;
localparam [3:0] QM_SPOS_Y3 = 4'd14;

// -----------------------------------------------------------------------------
// Identifiers and contexts
// -----------------------------------------------------------------------------
localparam integer QM_SEQ_W          = 32;
localparam integer QM_STATE_W        = 8;
localparam integer QM_STATES         = 256;
localparam integer QM_REF_W          = 32;           // {block[28:0], slot[2:0]}
localparam integer QM_REF_SLOT_W     = 3;
localparam integer QM_CTX_W          = 2;            // four depth contexts
localparam integer QM_CTXS           = 4;
localparam integer QM_CSLOT_W        = 1;            // two color slots
localparam integer QM_CSLOTS         = 2;
localparam integer QM_TAG_W          = 8;            // 256 quads in flight
localparam integer QM_TAGS           = 256;
localparam integer QM_INST_W         = 2;
localparam integer QM_INSTS          = 4;
localparam integer QM_INSTS_W        = QM_INST_W + 1; // instance count, 1 to 4
localparam integer QM_STATE_CNT_W    = QM_STATE_W + 1; // state entries, 0 to 256
localparam integer QM_JOB_TAG_W      = 4;            // DESC_LO.TAG
localparam integer QM_CFG_WORD_W     = 32;           // job configuration word
localparam integer QM_PHASE_W        = 3;            // tile scheduler phase

// -----------------------------------------------------------------------------
// Memory
// -----------------------------------------------------------------------------
localparam integer QM_ADDR_W         = 40;
localparam integer QM_DATA_W         = 256;
localparam integer QM_STRB_W         = 32;
localparam integer QM_LEN_W          = 2;            // beats - 1, at most 4 beats
localparam integer QM_RESP_W         = 2;
localparam integer QM_AXI_ID_W       = 4;
localparam integer QM_BLOCK_BYTES    = 128;
localparam integer QM_BLOCK_NUM_W    = 32;           // block number = address >> 7
localparam integer QM_BLOCK_LOG2     = 7;
localparam integer QM_BLOCK_AW       = QM_ADDR_W - QM_BLOCK_LOG2; // address of a block
localparam integer QM_BLOCK_W        = QM_BLOCK_BYTES * 8;
localparam integer QM_AXI_LEN_W      = 8;
localparam integer QM_AXI_SIZE_W     = 3;
localparam integer QM_AXI_BURST_W    = 2;
localparam integer QM_APB_ADDR_W     = 12;
localparam integer QM_APB_DATA_W     = 32;

// Traffic classes, also the AXI ID
localparam integer QM_CLS_W          = 3;
localparam [2:0] QM_CLS_CONTROL      = 3'd0;
localparam [2:0] QM_CLS_RFETCH       = 3'd1;
localparam [2:0] QM_CLS_TLOAD        = 3'd2;
localparam [2:0] QM_CLS_BREAD        = 3'd3;
localparam [2:0] QM_CLS_BWRITE       = 3'd4;
localparam [2:0] QM_CLS_TSTORE       = 3'd5;

localparam [1:0] QM_RESP_OKAY        = 2'd0;
localparam [1:0] QM_RESP_SLVERR      = 2'd2;
localparam [1:0] QM_RESP_DECERR      = 2'd3;

// -----------------------------------------------------------------------------
// Token kinds carried in band
// -----------------------------------------------------------------------------
localparam integer QM_KIND_W         = 3;
localparam [2:0] QM_KIND_TRI         = 3'd0;         // triangle, stamp or quad
localparam [2:0] QM_KIND_TILE_START  = 3'd1;
localparam [2:0] QM_KIND_TILE_END    = 3'd2;
localparam [2:0] QM_KIND_FRAME_END   = 3'd3;         // final end of binning input
localparam [2:0] QM_KIND_CUT_END     = 3'd4;         // binning stopped at the cut
localparam [2:0] QM_KIND_PRIM_END    = 3'd5;         // bin walk of one triangle done
localparam [2:0] QM_KIND_TRI_LAST    = 3'd6;         // last group of a triangle and its PRIM_END

// -----------------------------------------------------------------------------
// Triangle input beat (AXI4-Stream TDATA)
// -----------------------------------------------------------------------------
localparam integer QM_TRI_BEAT_W     = 256;
localparam integer QM_VERT_W         = 72;           // {z, y, x}
localparam integer QM_VERT_X_LSB     = 0;
localparam integer QM_VERT_Y_LSB     = 24;
localparam integer QM_VERT_Z_LSB     = 48;
localparam integer QM_BEAT_V0_LSB    = 0;
localparam integer QM_BEAT_V1_LSB    = 72;
localparam integer QM_BEAT_V2_LSB    = 144;
localparam integer QM_BEAT_SEQ_LSB   = 216;
localparam integer QM_BEAT_STATE_LSB = 248;
localparam integer QM_TRI_VERT_W     = 3 * QM_VERT_W; // three vertices

// -----------------------------------------------------------------------------
// Primitive record: prim_in -> prim_wr -> setup (binning),
// tile_sched -> setup (render)
// -----------------------------------------------------------------------------
localparam integer QM_PR_KIND_LSB    = 0;
localparam integer QM_PR_V0_LSB      = 3;
localparam integer QM_PR_V1_LSB      = 75;
localparam integer QM_PR_V2_LSB      = 147;
localparam integer QM_PR_SEQ_LSB     = 219;
localparam integer QM_PR_STATE_LSB   = 251;
localparam integer QM_PR_FRONT_LSB   = 259;          // 1 when front facing
localparam integer QM_PR_REF_LSB     = 260;
localparam integer QM_PR_TX0_LSB     = 292;          // tile box, inclusive
localparam integer QM_PR_TY0_LSB     = 300;
localparam integer QM_PR_TX1_LSB     = 308;
localparam integer QM_PR_TY1_LSB     = 316;
localparam integer QM_PR_CTX_LSB     = 324;          // render: depth context
localparam integer QM_PR_TX_LSB      = 326;          // render: tile x
localparam integer QM_PR_TY_LSB      = 334;          // render: tile y
localparam integer QM_PR_FLAGS_LSB   = 342;          // render TILE_START: QM_TF_*
localparam integer QM_PR_FLAGS_W     = 8;
localparam integer QM_PR_W           = 350;

// Tile command flags
localparam integer QM_TF_LAST        = 0;            // last rendered tile of the phase
localparam integer QM_TF_PARTIAL     = 1;            // phase is a partial render
localparam integer QM_TF_NO_RASTER   = 2;            // untouched tile, no primitives
localparam integer QM_TF_ZS_LOAD     = 3;            // prepare depth by load
localparam integer QM_TF_COLOR_LOAD  = 4;            // prepare color by load
localparam integer QM_TF_STORE_SAMP  = 5;            // store color samples and D24S8

// -----------------------------------------------------------------------------
// Setup output to raster: one (primitive, tile) with planes at the tile origin
// -----------------------------------------------------------------------------
localparam integer QM_EDGE_AB_W      = 26;           // signed, 1/256 pixel
localparam integer QM_EDGE_C_W       = 56;           // signed, biased, at tile origin
localparam integer QM_EDGE_W         = 108;          // {C, B, A}
localparam integer QM_EDGE_A_LSB     = 0;
localparam integer QM_EDGE_B_LSB     = 26;
localparam integer QM_EDGE_C_LSB     = 52;
localparam integer QM_ZP_W           = 48;           // plane terms, modulo 2^48
localparam integer QM_ZP_FRAC        = 20;           // fraction bits of a depth LSB

localparam integer QM_SU_KIND_LSB    = 0;
localparam integer QM_SU_CTX_LSB     = 3;
localparam integer QM_SU_TX_LSB      = 5;
localparam integer QM_SU_TY_LSB      = 13;
localparam integer QM_SU_SEQ_LSB     = 21;
localparam integer QM_SU_STATE_LSB   = 53;
localparam integer QM_SU_FRONT_LSB   = 61;
localparam integer QM_SU_FLAGS_LSB   = 62;
localparam integer QM_SU_E0_LSB      = 70;
localparam integer QM_SU_E1_LSB      = 178;
localparam integer QM_SU_E2_LSB      = 286;
localparam integer QM_SU_ZA_LSB      = 394;          // per 1/16 pixel in x
localparam integer QM_SU_ZB_LSB      = 442;          // per 1/16 pixel in y
localparam integer QM_SU_ZC_LSB      = 490;          // at the tile origin
localparam integer QM_SU_ZMIN_LSB    = 538;
localparam integer QM_SU_ZMAX_LSB    = 562;
localparam integer QM_SU_W           = 586;

// -----------------------------------------------------------------------------
// Bin walk output to list_wr: one aligned 2x2 tile group per beat
// -----------------------------------------------------------------------------
localparam integer QM_BW_KIND_LSB    = 0;            // TRI, TRI_LAST, PRIM_END, FRAME_END, CUT_END
localparam integer QM_BW_GX_LSB      = 3;            // group x = tile x >> 1
localparam integer QM_BW_GY_LSB      = 10;           // group y = tile y >> 1
localparam integer QM_BW_MASK_LSB    = 17;           // bit 2*(ty&1) + (tx&1)
localparam integer QM_BW_MASK_W      = 4;
localparam integer QM_BW_SEQ_LSB     = 21;
localparam integer QM_BW_REF_LSB     = 53;
localparam integer QM_BW_W           = 85;

// -----------------------------------------------------------------------------
// Raster output to zs: one 4x4 pixel stamp
// -----------------------------------------------------------------------------
localparam integer QM_ST_KIND_LSB    = 0;
localparam integer QM_ST_CTX_LSB     = 3;
localparam integer QM_ST_TX_LSB      = 5;
localparam integer QM_ST_TY_LSB      = 13;
localparam integer QM_ST_SEQ_LSB     = 21;
localparam integer QM_ST_STATE_LSB   = 53;
localparam integer QM_ST_FRONT_LSB   = 61;
localparam integer QM_ST_FLAGS_LSB   = 62;
localparam integer QM_ST_STAMP_LSB   = 70;
localparam integer QM_ST_MASK_LSB    = 76;
localparam integer QM_ST_DEPTH_LSB   = 140;          // 64 x 24, same order as mask
localparam integer QM_ST_W           = 1676;

// -----------------------------------------------------------------------------
// zs output to order: one quad with a nonzero mask, or a token
// -----------------------------------------------------------------------------
localparam integer QM_ZQ_KIND_LSB    = 0;
localparam integer QM_ZQ_CTX_LSB     = 3;
localparam integer QM_ZQ_TX_LSB      = 5;
localparam integer QM_ZQ_TY_LSB      = 13;
localparam integer QM_ZQ_SEQ_LSB     = 21;
localparam integer QM_ZQ_STATE_LSB   = 53;
localparam integer QM_ZQ_FRONT_LSB   = 61;
localparam integer QM_ZQ_FLAGS_LSB   = 62;
localparam integer QM_ZQ_QPOS_LSB    = 70;
localparam integer QM_ZQ_MASK_LSB    = 78;
localparam integer QM_ZQ_LATE_LSB    = 94;
localparam integer QM_ZQ_W           = 95;

// -----------------------------------------------------------------------------
// Quad dispatch beat (AXI4-Stream TDATA, to the shader)
// -----------------------------------------------------------------------------
localparam integer QM_QD_TAG_LSB     = 0;
localparam integer QM_QD_SEQ_LSB     = 8;
localparam integer QM_QD_STATE_LSB   = 40;
localparam integer QM_QD_TX_LSB      = 48;
localparam integer QM_QD_TY_LSB      = 56;
localparam integer QM_QD_QPOS_LSB    = 64;
localparam integer QM_QD_MASK_LSB    = 72;
localparam integer QM_QD_FRONT_LSB   = 88;
localparam integer QM_QD_W           = 96;

// -----------------------------------------------------------------------------
// Quad return beat (AXI4-Stream TDATA, from the shader)
// -----------------------------------------------------------------------------
localparam integer QM_QR_COLOR_LSB   = 0;            // 4 pixels x RGBA16F, R lowest
localparam integer QM_QR_DEPTH_LSB   = 256;          // 4 pixels x D24
localparam integer QM_QR_DISCARD_LSB = 352;          // bit per pixel
localparam integer QM_QR_TAG_LSB     = 356;
localparam integer QM_QR_W           = 384;

// -----------------------------------------------------------------------------
// Retire bus: order -> zs (late test) and blend
// -----------------------------------------------------------------------------
localparam integer QM_RT_KIND_LSB    = 0;            // TRI (a quad) or TILE_END
localparam integer QM_RT_TAG_LSB     = 3;
localparam integer QM_RT_CTX_LSB     = 11;
localparam integer QM_RT_CSLOT_LSB   = 13;
localparam integer QM_RT_QPOS_LSB    = 14;
localparam integer QM_RT_STATE_LSB   = 22;
localparam integer QM_RT_FRONT_LSB   = 30;
localparam integer QM_RT_LATE_LSB    = 31;
localparam integer QM_RT_MASK_LSB    = 32;
localparam integer QM_RT_DISCARD_LSB = 48;
localparam integer QM_RT_COLOR_LSB   = 52;
localparam integer QM_RT_DEPTH_LSB   = 308;
localparam integer QM_RT_FLAGS_LSB   = 404;
localparam integer QM_RT_W           = 412;

// The late-test result of a retired quad reaches qm_blend this many cycles
// after the retire handshake.
localparam integer QM_LATE_LAT       = 3;

// -----------------------------------------------------------------------------
// Tile command: tile_sched -> resolve
// -----------------------------------------------------------------------------
localparam integer QM_TC_CTX_LSB     = 0;
localparam integer QM_TC_TX_LSB      = 2;
localparam integer QM_TC_TY_LSB      = 10;
localparam integer QM_TC_FLAGS_LSB   = 18;
localparam integer QM_TC_W           = 26;

// -----------------------------------------------------------------------------
// D24S8 and color slot words
// -----------------------------------------------------------------------------
localparam integer QM_ZS_SAMPLE_W    = 32;           // {stencil, depth}
localparam integer QM_ZS_STAMP_W     = 2048;         // 64 samples of a stamp
localparam integer QM_COLOR_W        = 64;           // one sample slot word
localparam integer QM_SLOT_HALF_W    = 2;            // half-word enables of a slot write
localparam integer QM_ZSOP_W         = 2;
localparam [1:0] QM_ZSOP_CLEAR       = 2'd0;
localparam [1:0] QM_ZSOP_WRITE       = 2'd1;
localparam [1:0] QM_ZSOP_READ        = 2'd2;

// Color formats
localparam integer QM_FMT_RGBA8      = 0;
localparam integer QM_FMT_RGBA16F    = 1;
localparam integer QM_RGBA8_W        = 32;           // one RGBA8 sample

// -----------------------------------------------------------------------------
// Job descriptor: DESC_LO and DESC_HI, then 256-bit descriptor beats
// -----------------------------------------------------------------------------
localparam integer QM_DESC_LO_INSTS_LSB    = 0;
localparam integer QM_DESC_LO_TAG_LSB      = 3;    // QM_JOB_TAG_W bits
localparam integer QM_DESC_LO_ADDR_LSB     = 7;    // address bits 31:7
localparam integer QM_DESC_HI_ADDR_LSB     = 0;    // address bits 39:32
localparam integer QM_DESC_HI_ADDR_W       = 8;

// Beat 0
localparam integer QM_DESC_WIDTH_LSB       = 0;    // QM_PCOORD_W bits
localparam integer QM_DESC_HEIGHT_LSB      = 16;
localparam integer QM_DESC_FORMAT_LSB      = 32;   // QM_FMT_*
localparam integer QM_DESC_FLAGS_LSB       = 40;
localparam integer QM_DESC_FLAGS_W         = 8;
localparam integer QM_DESC_INSTS_LSB       = 48;   // QM_INSTS_W bits
localparam integer QM_DESC_CLEAR_LSB       = 64;   // QM_COLOR_W bits
localparam integer QM_DESC_ZCLEAR_LSB      = 128;  // QM_Z_W bits
localparam integer QM_DESC_SCLEAR_LSB      = 160;  // QM_S_W bits
localparam integer QM_DESC_WINDOW_LSB      = 192;

// Beat 1
localparam integer QM_DESC_COLOR_ADDR_LSB  = 0;
localparam integer QM_DESC_PITCH_LSB       = 64;
localparam integer QM_DESC_SAMP_ADDR_LSB   = 128;
localparam integer QM_DESC_ZS_ADDR_LSB     = 192;

// Beat 2
localparam integer QM_DESC_ST_ADDR_LSB     = 0;
localparam integer QM_DESC_ST_COUNT_LSB    = 64;
localparam integer QM_DESC_ST_COUNT_W      = 16;

// Beats 4 + 2i and 5 + 2i of instance i
localparam integer QM_DESC_RING_ADDR_LSB   = 0;
localparam integer QM_DESC_RING_SIZE_LSB   = 64;
localparam integer QM_DESC_LIST_WM_LSB     = 96;
localparam integer QM_DESC_PRIM_BASE_LSB   = 128;
localparam integer QM_DESC_PRIM_BLOCKS_LSB = 192;
localparam integer QM_DESC_PRIM_WM_LSB     = 224;
localparam integer QM_DESC_REC_BASE_LSB    = 0;
localparam integer QM_DESC_BMP_BASE_LSB    = 64;

// -----------------------------------------------------------------------------
// State table entry (32 bytes in memory, broadcast as one 256-bit word)
// -----------------------------------------------------------------------------
localparam integer QM_STE_W          = 256;
localparam integer QM_STE_CULL_LSB   = 0;            // 2 bits, QM_CULL_*
localparam integer QM_STE_FRONTCW    = 2;
localparam integer QM_STE_SCIS_EN    = 3;
localparam integer QM_STE_SX0_LSB    = 4;            // 14 bits, inclusive
localparam integer QM_STE_SY0_LSB    = 18;
localparam integer QM_STE_SX1_LSB    = 32;           // 14 bits, exclusive
localparam integer QM_STE_SY1_LSB    = 46;
localparam integer QM_STE_ZTEST      = 60;
localparam integer QM_STE_ZFUNC_LSB  = 61;           // 3 bits, QM_CMP_*
localparam integer QM_STE_ZWRITE     = 64;
localparam integer QM_STE_STEN_EN    = 65;
localparam integer QM_STE_SFRONT_LSB = 66;           // 36 bits, QM_SF_*
localparam integer QM_STE_SBACK_LSB  = 102;          // 36 bits, QM_SF_*
localparam integer QM_STE_DISCARD    = 138;
localparam integer QM_STE_ZOUT       = 139;
localparam integer QM_STE_BLEND_EN   = 140;
localparam integer QM_STE_SRCC_LSB   = 141;          // 4 bits, QM_BF_*
localparam integer QM_STE_DSTC_LSB   = 145;
localparam integer QM_STE_OPC_LSB    = 149;          // 3 bits, QM_BO_*
localparam integer QM_STE_SRCA_LSB   = 152;
localparam integer QM_STE_DSTA_LSB   = 156;
localparam integer QM_STE_OPA_LSB    = 160;
localparam integer QM_STE_WMASK_LSB  = 163;          // 4 bits, R G B A
localparam integer QM_STE_CONST_LSB  = 176;          // RGBA16F, R lowest

// Stencil face fields, relative to QM_STE_SFRONT_LSB or QM_STE_SBACK_LSB
localparam integer QM_SF_FUNC_LSB    = 0;
localparam integer QM_SF_REF_LSB     = 3;
localparam integer QM_SF_RMASK_LSB   = 11;
localparam integer QM_SF_WMASK_LSB   = 19;
localparam integer QM_SF_FAIL_LSB    = 27;
localparam integer QM_SF_ZFAIL_LSB   = 30;
localparam integer QM_SF_ZPASS_LSB   = 33;
localparam integer QM_SF_W           = 36;

// Encoding field widths
localparam integer QM_CMP_W          = 3;
localparam integer QM_BF_W           = 4;
localparam integer QM_BO_W           = 3;
localparam integer QM_WMASK_W        = 4;

localparam [1:0] QM_CULL_NONE        = 2'd0;
localparam [1:0] QM_CULL_BACK        = 2'd1;
localparam [1:0] QM_CULL_FRONT       = 2'd2;
localparam [1:0] QM_CULL_BOTH        = 2'd3;

localparam [2:0] QM_CMP_NEVER        = 3'd0;
localparam [2:0] QM_CMP_LESS         = 3'd1;
localparam [2:0] QM_CMP_EQUAL        = 3'd2;
localparam [2:0] QM_CMP_LEQUAL       = 3'd3;
localparam [2:0] QM_CMP_GREATER      = 3'd4;
localparam [2:0] QM_CMP_NOTEQUAL     = 3'd5;
localparam [2:0] QM_CMP_GEQUAL       = 3'd6;
localparam [2:0] QM_CMP_ALWAYS       = 3'd7;

localparam [2:0] QM_SOP_KEEP         = 3'd0;
localparam [2:0] QM_SOP_ZERO         = 3'd1;
localparam [2:0] QM_SOP_REPLACE      = 3'd2;
localparam [2:0] QM_SOP_INCR_SAT     = 3'd3;
localparam [2:0] QM_SOP_DECR_SAT     = 3'd4;
localparam [2:0] QM_SOP_INVERT       = 3'd5;
localparam [2:0] QM_SOP_INCR_WRAP    = 3'd6;
localparam [2:0] QM_SOP_DECR_WRAP    = 3'd7;

localparam [3:0] QM_BF_ZERO          = 4'd0;
localparam [3:0] QM_BF_ONE           = 4'd1;
localparam [3:0] QM_BF_SRC_COLOR     = 4'd2;
localparam [3:0] QM_BF_INV_SRC_COLOR = 4'd3;
localparam [3:0] QM_BF_DST_COLOR     = 4'd4;
localparam [3:0] QM_BF_INV_DST_COLOR = 4'd5;
localparam [3:0] QM_BF_SRC_ALPHA     = 4'd6;
localparam [3:0] QM_BF_INV_SRC_ALPHA = 4'd7;
localparam [3:0] QM_BF_DST_ALPHA     = 4'd8;
localparam [3:0] QM_BF_INV_DST_ALPHA = 4'd9;
localparam [3:0] QM_BF_CONST_COLOR   = 4'd10;
localparam [3:0] QM_BF_INV_CONST_COLOR = 4'd11;
localparam [3:0] QM_BF_CONST_ALPHA   = 4'd12;
localparam [3:0] QM_BF_INV_CONST_ALPHA = 4'd13;
localparam [3:0] QM_BF_SRC_ALPHA_SAT = 4'd14;

localparam [2:0] QM_BO_ADD           = 3'd0;
localparam [2:0] QM_BO_SUB           = 3'd1;
localparam [2:0] QM_BO_REV_SUB       = 3'd2;
localparam [2:0] QM_BO_MIN           = 3'd3;
localparam [2:0] QM_BO_MAX           = 3'd4;

// -----------------------------------------------------------------------------
// Sideband bundle, one per instance
// -----------------------------------------------------------------------------
localparam integer QM_SB_PHASE_LSB   = 0;            // 2-bit barrier counter
localparam integer QM_SB_STOP        = 2;            // stop request
localparam integer QM_SB_ABORT       = 3;
localparam integer QM_SB_FROZEN      = 4;
localparam integer QM_SB_ENDED       = 5;            // frame input ended
localparam integer QM_SB_ACTIVE      = 6;            // instance runs the job
localparam integer QM_SB_CUTP_LSB    = 7;            // one above last accepted triangle
localparam integer QM_SB_WINP_LSB    = 39;           // lowest sequence still to bin
localparam integer QM_SB_OWE_LSB     = 71;           // bit per instance owed this abort
localparam integer QM_SB_TAG_LSB     = 75;           // DESC_LO.TAG of the last job start
localparam integer QM_SB_W           = 79;

// -----------------------------------------------------------------------------
// qm_prim_in: input drop cause reported to qm_axi_regs
// -----------------------------------------------------------------------------
localparam integer QM_DROP_W         = 2;
localparam [1:0] QM_DROP_SEQ         = 2'd1;         // sequence number not increasing
localparam [1:0] QM_DROP_STATE       = 2'd2;         // state handle >= st_count
localparam integer QM_CULL_CAUSE_W   = 4;            // zero area, facing, guard band, scissor

// -----------------------------------------------------------------------------
// qm_setup: binning edges to qm_bin_walk (su_bw), C at the first 8x8-tile block
// -----------------------------------------------------------------------------
localparam integer QM_BE_KIND_LSB    = 0;            // TRI, FRAME_END, CUT_END
localparam integer QM_BE_SEQ_LSB     = 3;
localparam integer QM_BE_REF_LSB     = 35;
localparam integer QM_BE_TX0_LSB     = 67;           // tile box, inclusive
localparam integer QM_BE_TY0_LSB     = 75;
localparam integer QM_BE_TX1_LSB     = 83;
localparam integer QM_BE_TY1_LSB     = 91;
localparam integer QM_BE_E0_LSB      = 99;           // QM_EDGE_* layout
localparam integer QM_BE_E1_LSB      = 207;
localparam integer QM_BE_E2_LSB      = 315;
localparam integer QM_BE_W           = 423;

// -----------------------------------------------------------------------------
// qm_setup: vertex differences, edge products and the slope divider
// -----------------------------------------------------------------------------
localparam integer QM_SU_DIFF_W      = 25;           // vertex difference
localparam integer QM_SU_PROD_W      = 52;           // sum of two products
localparam integer QM_SU_DIV_W       = 49;           // divisor and dividend window
localparam integer QM_SU_RES_W       = 51;           // residual, carry-save halves
localparam integer QM_SU_QUO_W       = 55;           // quotient digits, plus and minus
localparam integer QM_SU_PLANE_W     = 74;           // delayed plane record

// -----------------------------------------------------------------------------
// qm_bin_walk: block scan
// -----------------------------------------------------------------------------
localparam integer QM_BW_TERM_W      = 52;           // edge value of one edge
localparam integer QM_BW_EDGES_W     = 3 * QM_BW_TERM_W;
localparam integer QM_BW_AB_W        = 75;           // A or B of three edges
localparam integer QM_BW_BOX_W       = 4 * QM_TCOORD_W;
localparam integer QM_BW_BOX_TX0_LSB = 0;            // {ty1, tx1, ty0, tx0}, inclusive
localparam integer QM_BW_BOX_TY0_LSB = 8;
localparam integer QM_BW_BOX_TX1_LSB = 16;
localparam integer QM_BW_BOX_TY1_LSB = 24;
localparam integer QM_BW_RANGE_W     = 28;           // block range of the scan

// -----------------------------------------------------------------------------
// Reserve counts: prim_in <-> prim_wr and list_wr
// -----------------------------------------------------------------------------
localparam integer QM_ROOM_W         = 36;           // signed blocks left over the watermark
localparam integer QM_NEED_W         = 24;           // list blocks of triangles in flight
localparam integer QM_TRI_NEED_W     = 17;           // list blocks of one triangle, 1 to 65,536
localparam integer QM_FLIGHT         = 128;          // triangles accepted and not yet at list_wr
localparam integer QM_FLIGHT_W       = 8;

// -----------------------------------------------------------------------------
// qm_list_wr: tail cache records and list entries
// -----------------------------------------------------------------------------
localparam integer QM_LW_BANKS       = 4;
localparam integer QM_LW_OFF_W       = 7;            // byte offset in a list block
localparam integer QM_LW_COUNT_W     = 32;           // entries of a tile list
localparam integer QM_LW_REC_W       = 256;          // tile record in memory
localparam integer QM_LW_LOAD_W      = 103;          // head, tail, offset and count
localparam integer QM_LW_PREV_W      = 64;           // {ref, seq} of the last entry
localparam integer QM_LW_ENTRY_W     = 80;           // two varints
localparam integer QM_LW_ENTRY_LEN_W = 4;            // entry bytes
localparam integer QM_LW_SRC_W       = 2;
localparam integer QM_LW_DUMP_W      = 8;            // bitmap beat
