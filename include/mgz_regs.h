#ifndef MGZ_REGS_H
#define MGZ_REGS_H

/* Megrez-FEC register map. Addresses are byte offsets from the base of the
 * AXI4-Lite slave. Every register is 32 bits wide and is accessed as a whole
 * word. A field is read as (value & MASK) >> SHIFT; masks are in place. */

/* global registers */
#define MGZ_ID                      0x00000u
#define MGZ_BUILD                   0x00004u
#define MGZ_CTRL                    0x00008u
#define MGZ_STATUS                  0x0000Cu
#define MGZ_ERR_CAUSE               0x00010u
#define MGZ_ERR_ENABLE              0x00014u
#define MGZ_REFUSED_WRITES          0x00018u
#define MGZ_VERSION                 0x0001Cu
#define MGZ_CODE_COMMIT             0x00020u
#define MGZ_TABLE_COMMIT            0x00024u
#define MGZ_CODE_ACTIVE             0x00028u
#define MGZ_TABLE_ACTIVE            0x0002Cu
#define MGZ_SAT_GAP_TIMEOUT         0x00030u
#define MGZ_RB_SELECT               0x00040u
#define MGZ_RB_DATA                 0x00044u

#define MGZ_ID_VALUE                0x4D475A01u
#define MGZ_VERSION_VALUE           0x00010100u

#define MGZ_BUILD_LANES_SHIFT       0u
#define MGZ_BUILD_LANES_MASK        0x0000FFFFu
#define MGZ_BUILD_STREAMS_SHIFT     16u
#define MGZ_BUILD_STREAMS_MASK      0x000F0000u
#define MGZ_BUILD_SLOTS_SHIFT       20u
#define MGZ_BUILD_SLOTS_MASK        0x00F00000u
#define MGZ_BUILD_CHIEN_PAR_SHIFT   24u
#define MGZ_BUILD_CHIEN_PAR_MASK    0xFF000000u

#define MGZ_VERSION_PATCH_SHIFT     0u
#define MGZ_VERSION_PATCH_MASK      0x000000FFu
#define MGZ_VERSION_MINOR_SHIFT     8u
#define MGZ_VERSION_MINOR_MASK      0x0000FF00u
#define MGZ_VERSION_MAJOR_SHIFT     16u
#define MGZ_VERSION_MAJOR_MASK      0x00FF0000u

#define MGZ_CTRL_ENABLE_SHIFT       0u
#define MGZ_CTRL_ENABLE_MASK        0x00000001u

#define MGZ_STATUS_IDLE_SHIFT       0u
#define MGZ_STATUS_IDLE_MASK        0x00000001u
#define MGZ_STATUS_SAT_RESET_SHIFT  1u
#define MGZ_STATUS_SAT_RESET_MASK   0x00000002u

/* ERR_CAUSE (write 1 to clear) and ERR_ENABLE */
#define MGZ_ERR_REFUSED_WRITE_SHIFT 0u
#define MGZ_ERR_REFUSED_WRITE_MASK  0x00000001u
#define MGZ_ERR_SAT_DROP_SHIFT      1u
#define MGZ_ERR_SAT_DROP_MASK       0x00000002u
#define MGZ_ERR_SAT_PROTOCOL_SHIFT  2u
#define MGZ_ERR_SAT_PROTOCOL_MASK   0x00000004u
#define MGZ_ERR_TABLE_SHIFT         3u
#define MGZ_ERR_TABLE_MASK          0x00000008u
#define MGZ_ERR_CELL_READ_SHIFT     4u
#define MGZ_ERR_CELL_READ_MASK      0x00000010u
#define MGZ_ERR_DESC_READ_SHIFT     5u
#define MGZ_ERR_DESC_READ_MASK      0x00000020u
#define MGZ_ERR_RECORD_WRITE_SHIFT  6u
#define MGZ_ERR_RECORD_WRITE_MASK   0x00000040u
#define MGZ_ERR_ALL_MASK            0x0000007Fu

#define MGZ_CODE_COMMIT_SLOT_SHIFT  0u
#define MGZ_CODE_COMMIT_SLOT_MASK   0x0000001Fu
#define MGZ_TABLE_COMMIT_SET_SHIFT  0u
#define MGZ_TABLE_COMMIT_SET_MASK   0x0000001Fu

#define MGZ_SAT_GAP_TIMEOUT_SHIFT   0u
#define MGZ_SAT_GAP_TIMEOUT_MASK    0x00FFFFFFu

#define MGZ_RB_SELECT_WORD_SHIFT    0u
#define MGZ_RB_SELECT_WORD_MASK     0x0000007Fu
#define MGZ_RB_SELECT_GROUP_SHIFT   7u
#define MGZ_RB_SELECT_GROUP_MASK    0x00007F80u
#define MGZ_RB_SELECT_SUBSLOT_SHIFT 15u
#define MGZ_RB_SELECT_SUBSLOT_MASK  0x000F8000u
#define MGZ_RB_SELECT_HD_SHIFT      24u
#define MGZ_RB_SELECT_HD_MASK       0x01000000u

/* code slots and table sets, two banks each */
#define MGZ_CODE_SLOTS                 32u
#define MGZ_TABLE_SETS                 32u

/* in-flight frame counts of each bank, read only */
#define MGZ_CODE_INFLIGHT(slot, bank)  (0x00100u + 4u * (2u * (slot) + (bank)))
#define MGZ_TABLE_INFLIGHT(set, bank)  (0x00200u + 4u * (2u * (set) + (bank)))

/* MODCOD map, 128 entries */
#define MGZ_MODCOD(modcod)             (0x00400u + 4u * (modcod))
#define MGZ_MODCOD_ENTRIES             128u
#define MGZ_MODCOD_CODE_SLOT_SHIFT     0u
#define MGZ_MODCOD_CODE_SLOT_MASK      0x0000001Fu
#define MGZ_MODCOD_TABLE_SET_SHIFT     8u
#define MGZ_MODCOD_TABLE_SET_MASK      0x00001F00u
#define MGZ_MODCOD_VALID_SHIFT         31u
#define MGZ_MODCOD_VALID_MASK          0x80000000u

/* code-slot headers, 32 slots of two banks of eight words */
#define MGZ_CODE_HDR(slot, bank, word) (0x00800u + 64u * (slot) + 32u * (bank) + 4u * (word))
#define MGZ_HDR_CFG                    0u
#define MGZ_HDR_DESC                   1u
#define MGZ_HDR_SHAPE                  2u
#define MGZ_HDR_BCH                    3u

#define MGZ_HDR_CFG_VALID_SHIFT        0u
#define MGZ_HDR_CFG_VALID_MASK         0x00000001u
#define MGZ_HDR_CFG_SHORT_SHIFT        1u
#define MGZ_HDR_CFG_SHORT_MASK         0x00000002u
#define MGZ_HDR_CFG_MS_MODE_SHIFT      2u
#define MGZ_HDR_CFG_MS_MODE_MASK       0x00000004u
#define MGZ_HDR_CFG_MS_PARAM_SHIFT     4u
#define MGZ_HDR_CFG_MS_PARAM_MASK      0x000000F0u
#define MGZ_HDR_CFG_T_SHIFT            8u
#define MGZ_HDR_CFG_T_MASK             0x00000F00u
#define MGZ_MS_MODE_NORMALIZED         0u
#define MGZ_MS_MODE_OFFSET             1u

#define MGZ_HDR_DESC_BASE_SHIFT        0u
#define MGZ_HDR_DESC_BASE_MASK         0x00003FFFu
#define MGZ_HDR_DESC_COUNT_SHIFT       16u
#define MGZ_HDR_DESC_COUNT_MASK        0x7FFF0000u

#define MGZ_HDR_SHAPE_LAYERS_SHIFT     0u
#define MGZ_HDR_SHAPE_LAYERS_MASK      0x000000FFu
#define MGZ_HDR_SHAPE_K_GROUPS_SHIFT   8u
#define MGZ_HDR_SHAPE_K_GROUPS_MASK    0x0000FF00u

#define MGZ_HDR_BCH_N_BCH_SHIFT        0u
#define MGZ_HDR_BCH_N_BCH_MASK         0x0000FFFFu
#define MGZ_HDR_BCH_K_BCH_SHIFT        16u
#define MGZ_HDR_BCH_K_BCH_MASK         0xFFFF0000u

/* stream contexts */
#define MGZ_STREAM(stream, offset)     (0x01000u + 0x200u * (stream) + (offset))
#define MGZ_S_CTRL                     0x000u
#define MGZ_S_FLUSH                    0x004u
#define MGZ_S_STATUS                   0x008u
#define MGZ_S_DESC_BASE_LO             0x010u
#define MGZ_S_DESC_BASE_HI             0x014u
#define MGZ_S_DESC_SIZE                0x018u
#define MGZ_S_DESC_WR                  0x01Cu
#define MGZ_S_DESC_RD                  0x020u
#define MGZ_S_OUT_BASE_LO              0x030u
#define MGZ_S_OUT_BASE_HI              0x034u
#define MGZ_S_OUT_SIZE                 0x038u
#define MGZ_S_OUT_WR                   0x03Cu
#define MGZ_S_OUT_RD                   0x040u
#define MGZ_S_NOISE_SCALE              0x050u
#define MGZ_S_ITER                     0x054u
#define MGZ_S_QUOTA                    0x058u
#define MGZ_S_IRQ_COAL                 0x060u
#define MGZ_S_IRQ_STATUS               0x064u
#define MGZ_S_NEXT_INDEX               0x068u
#define MGZ_S_FRAMES_IN                0x100u
#define MGZ_S_FRAMES_OUT               0x104u
#define MGZ_S_ITERATIONS               0x108u
#define MGZ_S_NONCONVERGED             0x10Cu
#define MGZ_S_BCH_CORRECTED            0x110u
#define MGZ_S_BCH_FAILED               0x114u
#define MGZ_S_FRAME_ERRORS             0x118u
#define MGZ_S_RECORDS_LOST             0x11Cu
#define MGZ_S_DROPS(cause)             (0x120u + 4u * (cause))

#define MGZ_S_CTRL_ENABLE_SHIFT        0u
#define MGZ_S_CTRL_ENABLE_MASK         0x00000001u
#define MGZ_S_CTRL_SOURCE_SHIFT        1u
#define MGZ_S_CTRL_SOURCE_MASK         0x00000002u
#define MGZ_S_CTRL_BYPASS_SHIFT        2u
#define MGZ_S_CTRL_BYPASS_MASK         0x00000004u
#define MGZ_S_CTRL_PAUSE_SHIFT         3u
#define MGZ_S_CTRL_PAUSE_MASK          0x00000008u
#define MGZ_SOURCE_MEMORY              0u
#define MGZ_SOURCE_SATELLITE           1u

#define MGZ_S_FLUSH_FLUSH_SHIFT        0u
#define MGZ_S_FLUSH_FLUSH_MASK         0x00000001u

#define MGZ_S_STATUS_IDLE_SHIFT        0u
#define MGZ_S_STATUS_IDLE_MASK         0x00000001u
#define MGZ_S_STATUS_RING_STOPPED_SHIFT 1u
#define MGZ_S_STATUS_RING_STOPPED_MASK 0x00000002u

#define MGZ_S_DESC_BASE_LO_SHIFT       5u
#define MGZ_S_DESC_BASE_LO_MASK        0xFFFFFFE0u
#define MGZ_S_OUT_BASE_LO_SHIFT        12u
#define MGZ_S_OUT_BASE_LO_MASK         0xFFFFF000u
#define MGZ_S_BASE_HI_SHIFT            0u
#define MGZ_S_BASE_HI_MASK             0x000000FFu
#define MGZ_S_SIZE_SHIFT               0u
#define MGZ_S_SIZE_MASK                0x0000FFFFu
#define MGZ_S_INDEX_SHIFT              0u
#define MGZ_S_INDEX_MASK               0x0000FFFFu

#define MGZ_S_NOISE_SCALE_SHIFT        0u
#define MGZ_S_NOISE_SCALE_MASK         0x0000FFFFu
#define MGZ_S_NOISE_SCALE_RESET        0x00000100u

#define MGZ_S_ITER_CAP_SHIFT           0u
#define MGZ_S_ITER_CAP_MASK            0x000000FFu
#define MGZ_S_ITER_BUDGET_SHIFT        8u
#define MGZ_S_ITER_BUDGET_MASK         0x0000FF00u
#define MGZ_S_ITER_RESET               0x00000A32u

#define MGZ_S_QUOTA_SHIFT              0u
#define MGZ_S_QUOTA_MASK               0x00000007u

#define MGZ_S_IRQ_COAL_COUNT_SHIFT     0u
#define MGZ_S_IRQ_COAL_COUNT_MASK      0x000000FFu
#define MGZ_S_IRQ_COAL_TIMEOUT_SHIFT   8u
#define MGZ_S_IRQ_COAL_TIMEOUT_MASK    0xFFFFFF00u
#define MGZ_S_IRQ_COAL_RESET           0x00000001u

#define MGZ_S_IRQ_STATUS_PENDING_SHIFT 0u
#define MGZ_S_IRQ_STATUS_PENDING_MASK  0x00000001u

/* drop causes, index of MGZ_S_DROPS */
#define MGZ_DROP_NO_SLOT               0u
#define MGZ_DROP_QUOTA                 1u
#define MGZ_DROP_UNMAPPED              2u
#define MGZ_DROP_PAUSED                3u
#define MGZ_DROP_EARLY_START           4u
#define MGZ_DROP_OVERFLOW              5u
#define MGZ_DROP_GAP                   6u
#define MGZ_DROP_SAT_RESET             7u
#define MGZ_DROP_DISABLED              8u
#define MGZ_DROP_CAUSES                9u

/* table sets, 32 sets of two banks of 64 words */
#define MGZ_TABLE_WORD(set, bank, word) (0x04000u + 256u * (2u * (set) + (bank)) + 4u * (word))
#define MGZ_TBL_MOD                    0u
#define MGZ_TBL_QAM                    1u
#define MGZ_TBL_ILV                    2u
#define MGZ_TBL_ROWS                   3u
#define MGZ_TBL_ROT_I                  4u
#define MGZ_TBL_ROT_Q                  5u
#define MGZ_TBL_POINT(point)           (8u + (point))
#define MGZ_TBL_COLUMN(column)         (40u + (column))
#define MGZ_TBL_POINTS                 32u
#define MGZ_TBL_COLUMNS                24u

#define MGZ_TBL_MOD_CLASS_SHIFT        0u
#define MGZ_TBL_MOD_CLASS_MASK         0x00000003u
#define MGZ_TBL_MOD_BITS_SHIFT         4u
#define MGZ_TBL_MOD_BITS_MASK          0x000000F0u
#define MGZ_TBL_MOD_POINTS_SHIFT       8u
#define MGZ_TBL_MOD_POINTS_MASK        0x00003F00u
#define MGZ_TBL_MOD_SHIFT_SHIFT        16u
#define MGZ_TBL_MOD_SHIFT_MASK         0x003F0000u
#define MGZ_CLASS_SEARCH               0u
#define MGZ_CLASS_SQUARE_QAM           1u
#define MGZ_CLASS_ROTATED_QAM          2u

#define MGZ_TBL_QAM_STEP_SHIFT         0u
#define MGZ_TBL_QAM_STEP_MASK          0x00000FFFu

#define MGZ_TBL_ILV_MODE_SHIFT         0u
#define MGZ_TBL_ILV_MODE_MASK          0x00000003u
#define MGZ_TBL_ILV_PARITY_REORDER_SHIFT 4u
#define MGZ_TBL_ILV_PARITY_REORDER_MASK 0x00000010u
#define MGZ_TBL_ILV_COLUMNS_SHIFT      8u
#define MGZ_TBL_ILV_COLUMNS_MASK       0x00001F00u
#define MGZ_ILV_SEQUENTIAL             0u
#define MGZ_ILV_COLUMN_ROW             1u

#define MGZ_TBL_ROWS_SHIFT             0u
#define MGZ_TBL_ROWS_MASK              0x0000FFFFu

/* rotated lattice basis, signed 12-bit: ROT_I holds U1 and U2, ROT_Q V1 and V2 */
#define MGZ_TBL_ROT_FIRST_SHIFT        0u
#define MGZ_TBL_ROT_FIRST_MASK         0x00000FFFu
#define MGZ_TBL_ROT_SECOND_SHIFT       12u
#define MGZ_TBL_ROT_SECOND_MASK        0x00FFF000u

#define MGZ_TBL_POINT_I_SHIFT          0u
#define MGZ_TBL_POINT_I_MASK           0x00000FFFu
#define MGZ_TBL_POINT_Q_SHIFT          12u
#define MGZ_TBL_POINT_Q_MASK           0x00FFF000u
#define MGZ_TBL_POINT_LABEL_SHIFT      24u
#define MGZ_TBL_POINT_LABEL_MASK       0x1F000000u

#define MGZ_TBL_COLUMN_TWIST_SHIFT     0u
#define MGZ_TBL_COLUMN_TWIST_MASK      0x0000FFFFu
#define MGZ_TBL_COLUMN_DEMUX_SHIFT     16u
#define MGZ_TBL_COLUMN_DEMUX_MASK      0x001F0000u

/* descriptor store, 16,384 circulant descriptors */
#define MGZ_DESC(entry)                (0x10000u + 4u * (entry))
#define MGZ_DESC_ENTRIES               16384u
#define MGZ_DESC_GROUP_SHIFT           0u
#define MGZ_DESC_GROUP_MASK            0x000000FFu
#define MGZ_DESC_SHIFT_SHIFT           8u
#define MGZ_DESC_SHIFT_MASK            0x0001FF00u
#define MGZ_DESC_LAST_IN_LAYER_SHIFT   17u
#define MGZ_DESC_LAST_IN_LAYER_MASK    0x00020000u
#define MGZ_DESC_STAIRCASE_SHIFT       18u
#define MGZ_DESC_STAIRCASE_MASK        0x00040000u
#define MGZ_DESC_REPEAT_SHIFT          19u
#define MGZ_DESC_REPEAT_MASK           0x00080000u

/* descriptor ring entry in memory, 32 bytes, word offsets */
#define MGZ_RING_ENTRY_BYTES           32u
#define MGZ_RING_ADDR_LO               0u
#define MGZ_RING_ADDR_HI               1u
#define MGZ_RING_CELLS                 2u
#define MGZ_RING_CODE                  3u
#define MGZ_RING_NOISE                 4u
#define MGZ_RING_ADDR_LO_SHIFT         4u
#define MGZ_RING_ADDR_LO_MASK          0xFFFFFFF0u
#define MGZ_RING_ADDR_HI_SHIFT         0u
#define MGZ_RING_ADDR_HI_MASK          0x000000FFu
#define MGZ_RING_CELLS_SHIFT           0u
#define MGZ_RING_CELLS_MASK            0x0000FFFFu
#define MGZ_RING_CODE_SLOT_SHIFT       0u
#define MGZ_RING_CODE_SLOT_MASK        0x0000001Fu
#define MGZ_RING_TABLE_SET_SHIFT       8u
#define MGZ_RING_TABLE_SET_MASK        0x00001F00u
#define MGZ_RING_MODCOD_SHIFT          16u
#define MGZ_RING_MODCOD_MASK           0x007F0000u
#define MGZ_RING_NOISE_SHIFT           0u
#define MGZ_RING_NOISE_MASK            0x0000FFFFu

/* output record in memory, 8,192 bytes: status words, then the payload */
#define MGZ_RECORD_BYTES               8192u
#define MGZ_RECORD_PAYLOAD_OFFSET      16u
#define MGZ_REC_ID                     0u
#define MGZ_REC_RESULT                 1u
#define MGZ_REC_LENGTH                 2u
#define MGZ_REC_ID_INDEX_SHIFT         0u
#define MGZ_REC_ID_INDEX_MASK          0x0000FFFFu
#define MGZ_REC_ID_STREAM_SHIFT        16u
#define MGZ_REC_ID_STREAM_MASK         0x00070000u
#define MGZ_REC_ID_SHORT_SHIFT         19u
#define MGZ_REC_ID_SHORT_MASK          0x00080000u
#define MGZ_REC_ID_MODCOD_SHIFT        20u
#define MGZ_REC_ID_MODCOD_MASK         0x07F00000u
#define MGZ_REC_ID_BYPASS_SHIFT        27u
#define MGZ_REC_ID_BYPASS_MASK         0x08000000u
#define MGZ_REC_ID_LANE_SHIFT          28u
#define MGZ_REC_ID_LANE_MASK           0x10000000u
#define MGZ_REC_RESULT_ITERATIONS_SHIFT 0u
#define MGZ_REC_RESULT_ITERATIONS_MASK 0x000000FFu
#define MGZ_REC_RESULT_STOP_SHIFT      8u
#define MGZ_REC_RESULT_STOP_MASK       0x00000300u
#define MGZ_REC_RESULT_BCH_CORRECTIONS_SHIFT 10u
#define MGZ_REC_RESULT_BCH_CORRECTIONS_MASK 0x00003C00u
#define MGZ_REC_RESULT_BCH_FAIL_SHIFT  14u
#define MGZ_REC_RESULT_BCH_FAIL_MASK   0x00004000u
#define MGZ_REC_RESULT_ERROR_SHIFT     16u
#define MGZ_REC_RESULT_ERROR_MASK      0x000F0000u
#define MGZ_REC_LENGTH_BITS_SHIFT      0u
#define MGZ_REC_LENGTH_BITS_MASK       0x0001FFFFu

#define MGZ_STOP_CONVERGED             0u
#define MGZ_STOP_CAP                   1u
#define MGZ_STOP_BUDGET                2u
#define MGZ_STOP_NONE                  3u

#define MGZ_ERROR_NONE                 0u
#define MGZ_ERROR_TABLE                1u
#define MGZ_ERROR_CELL_READ            2u
#define MGZ_ERROR_CELL_COUNT           3u
#define MGZ_ERROR_CODE_INVALID         4u

#endif
