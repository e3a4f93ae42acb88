// =============================================================================
// qm_regs.h : Quamash-TBR APB register offsets and fields
// =============================================================================

#ifndef QM_REGS_H
#define QM_REGS_H

// -----------------------------------------------------------------------------
// Access types
// -----------------------------------------------------------------------------
#define QM_ACCESS_RO   0u
#define QM_ACCESS_WO   1u
#define QM_ACCESS_RW   2u
#define QM_ACCESS_W1C  3u

// -----------------------------------------------------------------------------
// INFO
// -----------------------------------------------------------------------------
#define QM_REG_INFO           0x000u
#define QM_INFO_ACCESS        QM_ACCESS_RO
#define QM_INFO_RESET         0x00000100u
#define QM_INFO_INST_SHIFT    0u
#define QM_INFO_INST_MASK     0x00000003u
#define QM_INFO_VERSION_SHIFT 8u
#define QM_INFO_VERSION_MASK  0x0000FF00u

// -----------------------------------------------------------------------------
// CTRL
// -----------------------------------------------------------------------------
#define QM_REG_CTRL         0x004u
#define QM_CTRL_ACCESS      QM_ACCESS_WO
#define QM_CTRL_RESET       0x00000000u
#define QM_CTRL_ABORT_SHIFT 0u
#define QM_CTRL_ABORT_MASK  0x00000001u

// -----------------------------------------------------------------------------
// STATUS
// -----------------------------------------------------------------------------
#define QM_REG_STATUS              0x008u
#define QM_STATUS_ACCESS           QM_ACCESS_RO
#define QM_STATUS_RESET            0x00000000u
#define QM_STATUS_BUSY_SHIFT       0u
#define QM_STATUS_BUSY_MASK        0x00000001u
#define QM_STATUS_ABORTING_SHIFT   1u
#define QM_STATUS_ABORTING_MASK    0x00000002u
#define QM_STATUS_ABORT_DONE_SHIFT 2u
#define QM_STATUS_ABORT_DONE_MASK  0x00000004u
#define QM_STATUS_FETCH_SHIFT      3u
#define QM_STATUS_FETCH_MASK       0x00000008u
#define QM_STATUS_PHASE_SHIFT      4u
#define QM_STATUS_PHASE_MASK       0x00000070u

// -----------------------------------------------------------------------------
// ERR
// -----------------------------------------------------------------------------
#define QM_REG_ERR              0x00Cu
#define QM_ERR_ACCESS           QM_ACCESS_W1C
#define QM_ERR_RESET            0x00000000u
#define QM_ERR_AXI_SHIFT        0u
#define QM_ERR_AXI_MASK         0x00000001u
#define QM_ERR_OOM_SHIFT        1u
#define QM_ERR_OOM_MASK         0x00000002u
#define QM_ERR_DROP_SHIFT       2u
#define QM_ERR_DROP_MASK        0x00000004u
#define QM_ERR_STRAY_SHIFT      3u
#define QM_ERR_STRAY_MASK       0x00000008u
#define QM_ERR_DISCARD_SHIFT    4u
#define QM_ERR_DISCARD_MASK     0x00000010u
#define QM_ERR_REFUSED_SHIFT    5u
#define QM_ERR_REFUSED_MASK     0x00000020u
#define QM_ERR_REMOTE_SHIFT     6u
#define QM_ERR_REMOTE_MASK      0x00000040u
#define QM_ERR_RESERVE_SHIFT    7u
#define QM_ERR_RESERVE_MASK     0x00000080u
#define QM_ERR_DROP_CAUSE_SHIFT 8u
#define QM_ERR_DROP_CAUSE_MASK  0x00000300u
#define QM_ERR_TAG_SHIFT        10u
#define QM_ERR_TAG_MASK         0x00000400u

// -----------------------------------------------------------------------------
// DESC_LO
// -----------------------------------------------------------------------------
#define QM_REG_DESC_LO         0x010u
#define QM_DESC_LO_ACCESS      QM_ACCESS_RW
#define QM_DESC_LO_RESET       0x00000000u
#define QM_DESC_LO_INSTS_SHIFT 0u
#define QM_DESC_LO_INSTS_MASK  0x00000007u
#define QM_DESC_LO_TAG_SHIFT   3u
#define QM_DESC_LO_TAG_MASK    0x00000078u
#define QM_DESC_LO_ADDR_SHIFT  7u
#define QM_DESC_LO_ADDR_MASK   0xFFFFFF80u

// -----------------------------------------------------------------------------
// DESC_HI
// -----------------------------------------------------------------------------
#define QM_REG_DESC_HI        0x014u
#define QM_DESC_HI_ACCESS     QM_ACCESS_RW
#define QM_DESC_HI_RESET      0x00000000u
#define QM_DESC_HI_ADDR_SHIFT 0u
#define QM_DESC_HI_ADDR_MASK  0x000000FFu

// -----------------------------------------------------------------------------
// IRQ_STATUS
// -----------------------------------------------------------------------------
#define QM_REG_IRQ_STATUS         0x020u
#define QM_IRQ_STATUS_ACCESS      QM_ACCESS_RO
#define QM_IRQ_STATUS_RESET       0x00000000u
#define QM_IRQ_STATUS_DONE_SHIFT  0u
#define QM_IRQ_STATUS_DONE_MASK   0x00000001u
#define QM_IRQ_STATUS_ABORT_SHIFT 1u
#define QM_IRQ_STATUS_ABORT_MASK  0x00000002u
#define QM_IRQ_STATUS_ERROR_SHIFT 2u
#define QM_IRQ_STATUS_ERROR_MASK  0x00000004u

// -----------------------------------------------------------------------------
// IRQ_ENABLE
// -----------------------------------------------------------------------------
#define QM_REG_IRQ_ENABLE         0x024u
#define QM_IRQ_ENABLE_ACCESS      QM_ACCESS_RW
#define QM_IRQ_ENABLE_RESET       0x00000000u
#define QM_IRQ_ENABLE_DONE_SHIFT  0u
#define QM_IRQ_ENABLE_DONE_MASK   0x00000001u
#define QM_IRQ_ENABLE_ABORT_SHIFT 1u
#define QM_IRQ_ENABLE_ABORT_MASK  0x00000002u
#define QM_IRQ_ENABLE_ERROR_SHIFT 2u
#define QM_IRQ_ENABLE_ERROR_MASK  0x00000004u

// -----------------------------------------------------------------------------
// IRQ_CLEAR
// -----------------------------------------------------------------------------
#define QM_REG_IRQ_CLEAR         0x028u
#define QM_IRQ_CLEAR_ACCESS      QM_ACCESS_WO
#define QM_IRQ_CLEAR_RESET       0x00000000u
#define QM_IRQ_CLEAR_DONE_SHIFT  0u
#define QM_IRQ_CLEAR_DONE_MASK   0x00000001u
#define QM_IRQ_CLEAR_ABORT_SHIFT 1u
#define QM_IRQ_CLEAR_ABORT_MASK  0x00000002u
#define QM_IRQ_CLEAR_ERROR_SHIFT 2u
#define QM_IRQ_CLEAR_ERROR_MASK  0x00000004u

// -----------------------------------------------------------------------------
// ERR_INFO
// -----------------------------------------------------------------------------
#define QM_REG_ERR_INFO         0x030u
#define QM_ERR_INFO_ACCESS      QM_ACCESS_RO
#define QM_ERR_INFO_RESET       0x00000000u
#define QM_ERR_INFO_CLASS_SHIFT 0u
#define QM_ERR_INFO_CLASS_MASK  0x00000007u
#define QM_ERR_INFO_RESP_SHIFT  4u
#define QM_ERR_INFO_RESP_MASK   0x00000030u
#define QM_ERR_INFO_VALID_SHIFT 31u
#define QM_ERR_INFO_VALID_MASK  0x80000000u

// -----------------------------------------------------------------------------
// ERR_ADDR_LO
// -----------------------------------------------------------------------------
#define QM_REG_ERR_ADDR_LO        0x034u
#define QM_ERR_ADDR_LO_ACCESS     QM_ACCESS_RO
#define QM_ERR_ADDR_LO_RESET      0x00000000u
#define QM_ERR_ADDR_LO_ADDR_SHIFT 0u
#define QM_ERR_ADDR_LO_ADDR_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// ERR_ADDR_HI
// -----------------------------------------------------------------------------
#define QM_REG_ERR_ADDR_HI        0x038u
#define QM_ERR_ADDR_HI_ACCESS     QM_ACCESS_RO
#define QM_ERR_ADDR_HI_RESET      0x00000000u
#define QM_ERR_ADDR_HI_ADDR_SHIFT 0u
#define QM_ERR_ADDR_HI_ADDR_MASK  0x000000FFu

// -----------------------------------------------------------------------------
// Event counter range
// -----------------------------------------------------------------------------
#define QM_REG_COUNTER_BASE 0x100u
#define QM_REG_COUNTER_END  0x1FCu

// -----------------------------------------------------------------------------
// CNT_TRIANGLES
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TRIANGLES         0x100u
#define QM_CNT_TRIANGLES_ACCESS      QM_ACCESS_RO
#define QM_CNT_TRIANGLES_RESET       0x00000000u
#define QM_CNT_TRIANGLES_COUNT_SHIFT 0u
#define QM_CNT_TRIANGLES_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_CULL_ZERO
// -----------------------------------------------------------------------------
#define QM_REG_CNT_CULL_ZERO         0x104u
#define QM_CNT_CULL_ZERO_ACCESS      QM_ACCESS_RO
#define QM_CNT_CULL_ZERO_RESET       0x00000000u
#define QM_CNT_CULL_ZERO_COUNT_SHIFT 0u
#define QM_CNT_CULL_ZERO_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_CULL_FACE
// -----------------------------------------------------------------------------
#define QM_REG_CNT_CULL_FACE         0x108u
#define QM_CNT_CULL_FACE_ACCESS      QM_ACCESS_RO
#define QM_CNT_CULL_FACE_RESET       0x00000000u
#define QM_CNT_CULL_FACE_COUNT_SHIFT 0u
#define QM_CNT_CULL_FACE_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_CULL_GUARD
// -----------------------------------------------------------------------------
#define QM_REG_CNT_CULL_GUARD         0x10Cu
#define QM_CNT_CULL_GUARD_ACCESS      QM_ACCESS_RO
#define QM_CNT_CULL_GUARD_RESET       0x00000000u
#define QM_CNT_CULL_GUARD_COUNT_SHIFT 0u
#define QM_CNT_CULL_GUARD_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_CULL_SCISSOR
// -----------------------------------------------------------------------------
#define QM_REG_CNT_CULL_SCISSOR         0x110u
#define QM_CNT_CULL_SCISSOR_ACCESS      QM_ACCESS_RO
#define QM_CNT_CULL_SCISSOR_RESET       0x00000000u
#define QM_CNT_CULL_SCISSOR_COUNT_SHIFT 0u
#define QM_CNT_CULL_SCISSOR_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_TILE_REFS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TILE_REFS         0x114u
#define QM_CNT_TILE_REFS_ACCESS      QM_ACCESS_RO
#define QM_CNT_TILE_REFS_RESET       0x00000000u
#define QM_CNT_TILE_REFS_COUNT_SHIFT 0u
#define QM_CNT_TILE_REFS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_LIST_BLOCKS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_LIST_BLOCKS         0x118u
#define QM_CNT_LIST_BLOCKS_ACCESS      QM_ACCESS_RO
#define QM_CNT_LIST_BLOCKS_RESET       0x00000000u
#define QM_CNT_LIST_BLOCKS_COUNT_SHIFT 0u
#define QM_CNT_LIST_BLOCKS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_PRIM_BLOCKS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_PRIM_BLOCKS         0x11Cu
#define QM_CNT_PRIM_BLOCKS_ACCESS      QM_ACCESS_RO
#define QM_CNT_PRIM_BLOCKS_RESET       0x00000000u
#define QM_CNT_PRIM_BLOCKS_COUNT_SHIFT 0u
#define QM_CNT_PRIM_BLOCKS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_PARTIALS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_PARTIALS         0x120u
#define QM_CNT_PARTIALS_ACCESS      QM_ACCESS_RO
#define QM_CNT_PARTIALS_RESET       0x00000000u
#define QM_CNT_PARTIALS_COUNT_SHIFT 0u
#define QM_CNT_PARTIALS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_TILES
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TILES         0x124u
#define QM_CNT_TILES_ACCESS      QM_ACCESS_RO
#define QM_CNT_TILES_RESET       0x00000000u
#define QM_CNT_TILES_COUNT_SHIFT 0u
#define QM_CNT_TILES_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_TILES_CLEARED
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TILES_CLEARED         0x128u
#define QM_CNT_TILES_CLEARED_ACCESS      QM_ACCESS_RO
#define QM_CNT_TILES_CLEARED_RESET       0x00000000u
#define QM_CNT_TILES_CLEARED_COUNT_SHIFT 0u
#define QM_CNT_TILES_CLEARED_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_TILES_LOADED
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TILES_LOADED         0x12Cu
#define QM_CNT_TILES_LOADED_ACCESS      QM_ACCESS_RO
#define QM_CNT_TILES_LOADED_RESET       0x00000000u
#define QM_CNT_TILES_LOADED_COUNT_SHIFT 0u
#define QM_CNT_TILES_LOADED_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_TILES_STORED
// -----------------------------------------------------------------------------
#define QM_REG_CNT_TILES_STORED         0x130u
#define QM_CNT_TILES_STORED_ACCESS      QM_ACCESS_RO
#define QM_CNT_TILES_STORED_RESET       0x00000000u
#define QM_CNT_TILES_STORED_COUNT_SHIFT 0u
#define QM_CNT_TILES_STORED_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_QUADS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_QUADS         0x134u
#define QM_CNT_QUADS_ACCESS      QM_ACCESS_RO
#define QM_CNT_QUADS_RESET       0x00000000u
#define QM_CNT_QUADS_COUNT_SHIFT 0u
#define QM_CNT_QUADS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_HIZ_REJECTS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_HIZ_REJECTS         0x138u
#define QM_CNT_HIZ_REJECTS_ACCESS      QM_ACCESS_RO
#define QM_CNT_HIZ_REJECTS_RESET       0x00000000u
#define QM_CNT_HIZ_REJECTS_COUNT_SHIFT 0u
#define QM_CNT_HIZ_REJECTS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_EARLY_KILLS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_EARLY_KILLS         0x13Cu
#define QM_CNT_EARLY_KILLS_ACCESS      QM_ACCESS_RO
#define QM_CNT_EARLY_KILLS_RESET       0x00000000u
#define QM_CNT_EARLY_KILLS_COUNT_SHIFT 0u
#define QM_CNT_EARLY_KILLS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_LATE_KILLS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_LATE_KILLS         0x140u
#define QM_CNT_LATE_KILLS_ACCESS      QM_ACCESS_RO
#define QM_CNT_LATE_KILLS_RESET       0x00000000u
#define QM_CNT_LATE_KILLS_COUNT_SHIFT 0u
#define QM_CNT_LATE_KILLS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_WAIT_SHADER
// -----------------------------------------------------------------------------
#define QM_REG_CNT_WAIT_SHADER         0x144u
#define QM_CNT_WAIT_SHADER_ACCESS      QM_ACCESS_RO
#define QM_CNT_WAIT_SHADER_RESET       0x00000000u
#define QM_CNT_WAIT_SHADER_COUNT_SHIFT 0u
#define QM_CNT_WAIT_SHADER_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_WAIT_TAG
// -----------------------------------------------------------------------------
#define QM_REG_CNT_WAIT_TAG         0x148u
#define QM_CNT_WAIT_TAG_ACCESS      QM_ACCESS_RO
#define QM_CNT_WAIT_TAG_RESET       0x00000000u
#define QM_CNT_WAIT_TAG_COUNT_SHIFT 0u
#define QM_CNT_WAIT_TAG_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_WAIT_SLOT
// -----------------------------------------------------------------------------
#define QM_REG_CNT_WAIT_SLOT         0x14Cu
#define QM_CNT_WAIT_SLOT_ACCESS      QM_ACCESS_RO
#define QM_CNT_WAIT_SLOT_RESET       0x00000000u
#define QM_CNT_WAIT_SLOT_COUNT_SHIFT 0u
#define QM_CNT_WAIT_SLOT_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_WAIT_WINDOW
// -----------------------------------------------------------------------------
#define QM_REG_CNT_WAIT_WINDOW         0x150u
#define QM_CNT_WAIT_WINDOW_ACCESS      QM_ACCESS_RO
#define QM_CNT_WAIT_WINDOW_RESET       0x00000000u
#define QM_CNT_WAIT_WINDOW_COUNT_SHIFT 0u
#define QM_CNT_WAIT_WINDOW_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_READ_BEATS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_READ_BEATS         0x154u
#define QM_CNT_READ_BEATS_ACCESS      QM_ACCESS_RO
#define QM_CNT_READ_BEATS_RESET       0x00000000u
#define QM_CNT_READ_BEATS_COUNT_SHIFT 0u
#define QM_CNT_READ_BEATS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_WRITE_BEATS
// -----------------------------------------------------------------------------
#define QM_REG_CNT_WRITE_BEATS         0x158u
#define QM_CNT_WRITE_BEATS_ACCESS      QM_ACCESS_RO
#define QM_CNT_WRITE_BEATS_RESET       0x00000000u
#define QM_CNT_WRITE_BEATS_COUNT_SHIFT 0u
#define QM_CNT_WRITE_BEATS_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_BIN_CYCLES
// -----------------------------------------------------------------------------
#define QM_REG_CNT_BIN_CYCLES         0x15Cu
#define QM_CNT_BIN_CYCLES_ACCESS      QM_ACCESS_RO
#define QM_CNT_BIN_CYCLES_RESET       0x00000000u
#define QM_CNT_BIN_CYCLES_COUNT_SHIFT 0u
#define QM_CNT_BIN_CYCLES_COUNT_MASK  0xFFFFFFFFu

// -----------------------------------------------------------------------------
// CNT_RENDER_CYCLES
// -----------------------------------------------------------------------------
#define QM_REG_CNT_RENDER_CYCLES         0x160u
#define QM_CNT_RENDER_CYCLES_ACCESS      QM_ACCESS_RO
#define QM_CNT_RENDER_CYCLES_RESET       0x00000000u
#define QM_CNT_RENDER_CYCLES_COUNT_SHIFT 0u
#define QM_CNT_RENDER_CYCLES_COUNT_MASK  0xFFFFFFFFu

#endif  // QM_REGS_H
