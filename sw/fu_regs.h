/* =============================================================================
 * fu_regs.h
 * Fusilier-PF registers and tables for software
 * ============================================================================= */
#ifndef FU_REGS_H
#define FU_REGS_H

/* -----------------------------------------------------------------------------
 * Field helpers
 * -----------------------------------------------------------------------------
 * Every field F has F_SHIFT, F_WIDTH and F_MASK, the mask in register
 * position. Signed fields are two's complement within their width.
 */
#define FU_FIELD_MASK(shift, width) ((((1u << ((width) - 1u)) << 1u) - 1u) << (shift))
#define FU_FIELD_PREP(field, value) ((((unsigned)(value)) << field##_SHIFT) & field##_MASK)
#define FU_FIELD_GET(field, reg)    ((((unsigned)(reg)) & field##_MASK) >> field##_SHIFT)
#define FU_FIELD_GET_SIGNED(field, reg)                                                      \
  ((int)(FU_FIELD_GET(field, reg) ^ (1u << (field##_WIDTH - 1u))) - (int)(1u << (field##_WIDTH - 1u)))

/* -----------------------------------------------------------------------------
 * Control and status registers
 * ----------------------------------------------------------------------------- */
#define FU_CONTROL       0x0000u
#define FU_STATUS        0x0004u
#define FU_STICKY        0x0008u
#define FU_IRQ_ENABLE    0x000Cu
#define FU_EVENT_COUNT   0x0010u
#define FU_DROP_COUNT    0x0014u
#define FU_DISCARD_COUNT 0x0018u
#define FU_CONFIG_ID     0x001Cu

/* CONTROL, where SWAP reads as swap pending */
#define FU_CONTROL_ENABLE_SHIFT 0u
#define FU_CONTROL_ENABLE_WIDTH 1u
#define FU_CONTROL_ENABLE_MASK  FU_FIELD_MASK(FU_CONTROL_ENABLE_SHIFT, FU_CONTROL_ENABLE_WIDTH)
#define FU_CONTROL_SWAP_SHIFT   1u
#define FU_CONTROL_SWAP_WIDTH   1u
#define FU_CONTROL_SWAP_MASK    FU_FIELD_MASK(FU_CONTROL_SWAP_SHIFT, FU_CONTROL_SWAP_WIDTH)

/* STATUS */
#define FU_STATUS_ACTIVE_BANK_SHIFT  0u
#define FU_STATUS_ACTIVE_BANK_WIDTH  1u
#define FU_STATUS_ACTIVE_BANK_MASK   FU_FIELD_MASK(FU_STATUS_ACTIVE_BANK_SHIFT, FU_STATUS_ACTIVE_BANK_WIDTH)
#define FU_STATUS_SWAP_PENDING_SHIFT 1u
#define FU_STATUS_SWAP_PENDING_WIDTH 1u
#define FU_STATUS_SWAP_PENDING_MASK  FU_FIELD_MASK(FU_STATUS_SWAP_PENDING_SHIFT, FU_STATUS_SWAP_PENDING_WIDTH)
#define FU_STATUS_BANK0_BUSY_SHIFT   2u
#define FU_STATUS_BANK0_BUSY_WIDTH   1u
#define FU_STATUS_BANK0_BUSY_MASK    FU_FIELD_MASK(FU_STATUS_BANK0_BUSY_SHIFT, FU_STATUS_BANK0_BUSY_WIDTH)
#define FU_STATUS_BANK1_BUSY_SHIFT   3u
#define FU_STATUS_BANK1_BUSY_WIDTH   1u
#define FU_STATUS_BANK1_BUSY_MASK    FU_FIELD_MASK(FU_STATUS_BANK1_BUSY_SHIFT, FU_STATUS_BANK1_BUSY_WIDTH)
#define FU_STATUS_EMPTY_SHIFT        4u
#define FU_STATUS_EMPTY_WIDTH        1u
#define FU_STATUS_EMPTY_MASK         FU_FIELD_MASK(FU_STATUS_EMPTY_SHIFT, FU_STATUS_EMPTY_WIDTH)
#define FU_STATUS_BANK_BUSY_MASK(bank) (FU_STATUS_BANK0_BUSY_MASK << (bank))

/* CONFIG_ID */
#define FU_CONFIG_ID_TRACKS_SHIFT   0u
#define FU_CONFIG_ID_TRACKS_WIDTH   8u
#define FU_CONFIG_ID_TRACKS_MASK    FU_FIELD_MASK(FU_CONFIG_ID_TRACKS_SHIFT, FU_CONFIG_ID_TRACKS_WIDTH)
#define FU_CONFIG_ID_HADRONIC_SHIFT 8u
#define FU_CONFIG_ID_HADRONIC_WIDTH 8u
#define FU_CONFIG_ID_HADRONIC_MASK  FU_FIELD_MASK(FU_CONFIG_ID_HADRONIC_SHIFT, FU_CONFIG_ID_HADRONIC_WIDTH)
#define FU_CONFIG_ID_EM_SHIFT       16u
#define FU_CONFIG_ID_EM_WIDTH       8u
#define FU_CONFIG_ID_EM_MASK        FU_FIELD_MASK(FU_CONFIG_ID_EM_SHIFT, FU_CONFIG_ID_EM_WIDTH)
#define FU_CONFIG_ID_MUONS_SHIFT    24u
#define FU_CONFIG_ID_MUONS_WIDTH    8u
#define FU_CONFIG_ID_MUONS_MASK     FU_FIELD_MASK(FU_CONFIG_ID_MUONS_SHIFT, FU_CONFIG_ID_MUONS_WIDTH)

/* -----------------------------------------------------------------------------
 * Error bits
 * -----------------------------------------------------------------------------
 * STICKY (write 1 to clear), IRQ_ENABLE and the flags field of the output
 * header share these numbers. OUTPUT_DROP and OUTPUT_STALL are sticky only.
 */
#define FU_ERROR_CAPACITY        0u
#define FU_ERROR_RANGE           1u
#define FU_ERROR_FRAMING         2u
#define FU_ERROR_MODE            3u
#define FU_ERROR_DISCARD         4u
#define FU_ERROR_NO_VERTEX       5u
#define FU_ERROR_NEUTRAL_TRUNC   6u
#define FU_ERROR_CANDIDATE_TRUNC 7u
#define FU_ERROR_PUPPI_SATURATE  8u
#define FU_ERROR_OUTPUT_DROP     9u
#define FU_ERROR_OUTPUT_STALL    10u
#define FU_ERROR_COUNT           11u
#define FU_ERROR_BIT(error)      (1u << (error))
#define FU_STICKY_MASK           FU_FIELD_MASK(0u, FU_ERROR_COUNT)
#define FU_IRQ_ENABLE_MASK       FU_FIELD_MASK(0u, FU_ERROR_COUNT)
#define FU_HEADER_FLAGS_MASK     FU_FIELD_MASK(0u, 9u)

/* -----------------------------------------------------------------------------
 * Configuration banks
 * ----------------------------------------------------------------------------- */
#define FU_BANK_COUNT    2u
#define FU_BANK0_BASE    0x4000u
#define FU_BANK1_BASE    0x8000u
#define FU_BANK_BASE(bank) (FU_BANK0_BASE + (unsigned)(bank) * (FU_BANK1_BASE - FU_BANK0_BASE))
#define FU_BANK_REG(bank, offset) (FU_BANK_BASE(bank) + (offset))

/* Bank register offsets */
#define FU_TRACK_OFFSET    0x000u
#define FU_HADRONIC_OFFSET 0x004u
#define FU_EM_OFFSET       0x008u
#define FU_MUON_OFFSET     0x00Cu
#define FU_ETA_GEOMETRY    0x010u
#define FU_PHI_GEOMETRY    0x014u
#define FU_SLACK           0x018u

/* Link offsets, with FU_LINK_* as the link number */
#define FU_LINK_TRACK    0u
#define FU_LINK_HADRONIC 1u
#define FU_LINK_EM       2u
#define FU_LINK_MUON     3u
#define FU_LINK_OFFSET(link) (FU_TRACK_OFFSET + 4u * (unsigned)(link))

/* TRACK_OFFSET, HADRONIC_OFFSET, EM_OFFSET and MUON_OFFSET, signed */
#define FU_OFFSET_ETA_SHIFT 0u
#define FU_OFFSET_ETA_WIDTH 11u
#define FU_OFFSET_ETA_MASK  FU_FIELD_MASK(FU_OFFSET_ETA_SHIFT, FU_OFFSET_ETA_WIDTH)
#define FU_OFFSET_PHI_SHIFT 16u
#define FU_OFFSET_PHI_WIDTH 11u
#define FU_OFFSET_PHI_MASK  FU_FIELD_MASK(FU_OFFSET_PHI_SHIFT, FU_OFFSET_PHI_WIDTH)

/* ETA_GEOMETRY and PHI_GEOMETRY */
#define FU_GEOMETRY_CORE_SHIFT   0u
#define FU_GEOMETRY_CORE_WIDTH   9u
#define FU_GEOMETRY_CORE_MASK    FU_FIELD_MASK(FU_GEOMETRY_CORE_SHIFT, FU_GEOMETRY_CORE_WIDTH)
#define FU_GEOMETRY_MARGIN_SHIFT 16u
#define FU_GEOMETRY_MARGIN_WIDTH 9u
#define FU_GEOMETRY_MARGIN_MASK  FU_FIELD_MASK(FU_GEOMETRY_MARGIN_SHIFT, FU_GEOMETRY_MARGIN_WIDTH)

/* SLACK */
#define FU_SLACK_CYCLES_SHIFT 0u
#define FU_SLACK_CYCLES_WIDTH 6u
#define FU_SLACK_CYCLES_MASK  FU_FIELD_MASK(FU_SLACK_CYCLES_SHIFT, FU_SLACK_CYCLES_WIDTH)

/* -----------------------------------------------------------------------------
 * Mode blocks
 * ----------------------------------------------------------------------------- */
#define FU_MODE_BARREL   0u
#define FU_MODE_ENDCAP   1u
#define FU_MODE_FORWARD  2u
#define FU_MODE_RESERVED 3u
#define FU_MODE_COUNT    3u

#define FU_MODE_BLOCK_BASE   0x100u
#define FU_MODE_BLOCK_STRIDE 0x040u
#define FU_MODE_BLOCK(mode)  (FU_MODE_BLOCK_BASE + (unsigned)(mode) * FU_MODE_BLOCK_STRIDE)
#define FU_MODE_REG(bank, mode, offset) (FU_BANK_REG(bank, FU_MODE_BLOCK(mode)) + (offset))

/* Mode register offsets within a mode block */
#define FU_LINK_CUT        0x00u
#define FU_TRACK_SELECT    0x04u
#define FU_RESOLUTION      0x08u
#define FU_ETA_BAND        0x0Cu
#define FU_Z0_CUT_LOW      0x10u
#define FU_Z0_CUT_HIGH     0x14u
#define FU_PUPPI_CONE      0x18u
#define FU_LOGISTIC_INDEX  0x1Cu
#define FU_WEIGHTED_PT_MIN 0x20u

/* LINK_CUT, in dR2 units */
#define FU_LINK_CUT_CLUSTER_SHIFT 0u
#define FU_LINK_CUT_CLUSTER_WIDTH 14u
#define FU_LINK_CUT_CLUSTER_MASK  FU_FIELD_MASK(FU_LINK_CUT_CLUSTER_SHIFT, FU_LINK_CUT_CLUSTER_WIDTH)
#define FU_LINK_CUT_MUON_SHIFT    16u
#define FU_LINK_CUT_MUON_WIDTH    14u
#define FU_LINK_CUT_MUON_MASK     FU_FIELD_MASK(FU_LINK_CUT_MUON_SHIFT, FU_LINK_CUT_MUON_WIDTH)

/* TRACK_SELECT */
#define FU_TRACK_SELECT_QUALITY_MIN_SHIFT   0u
#define FU_TRACK_SELECT_QUALITY_MIN_WIDTH   4u
#define FU_TRACK_SELECT_QUALITY_MIN_MASK                                                     \
  FU_FIELD_MASK(FU_TRACK_SELECT_QUALITY_MIN_SHIFT, FU_TRACK_SELECT_QUALITY_MIN_WIDTH)
#define FU_TRACK_SELECT_VERTEX_SELECT_SHIFT 8u
#define FU_TRACK_SELECT_VERTEX_SELECT_WIDTH 1u
#define FU_TRACK_SELECT_VERTEX_SELECT_MASK                                                   \
  FU_FIELD_MASK(FU_TRACK_SELECT_VERTEX_SELECT_SHIFT, FU_TRACK_SELECT_VERTEX_SELECT_WIDTH)

/* RESOLUTION, in pT LSB */
#define FU_RESOLUTION_HADRONIC_SHIFT 0u
#define FU_RESOLUTION_HADRONIC_WIDTH 16u
#define FU_RESOLUTION_HADRONIC_MASK  FU_FIELD_MASK(FU_RESOLUTION_HADRONIC_SHIFT, FU_RESOLUTION_HADRONIC_WIDTH)
#define FU_RESOLUTION_EM_SHIFT       16u
#define FU_RESOLUTION_EM_WIDTH       16u
#define FU_RESOLUTION_EM_MASK        FU_FIELD_MASK(FU_RESOLUTION_EM_SHIFT, FU_RESOLUTION_EM_WIDTH)

/* ETA_BAND, signed */
#define FU_ETA_BAND_EDGE0_SHIFT 0u
#define FU_ETA_BAND_EDGE0_WIDTH 10u
#define FU_ETA_BAND_EDGE0_MASK  FU_FIELD_MASK(FU_ETA_BAND_EDGE0_SHIFT, FU_ETA_BAND_EDGE0_WIDTH)
#define FU_ETA_BAND_EDGE1_SHIFT 16u
#define FU_ETA_BAND_EDGE1_WIDTH 10u
#define FU_ETA_BAND_EDGE1_MASK  FU_FIELD_MASK(FU_ETA_BAND_EDGE1_SHIFT, FU_ETA_BAND_EDGE1_WIDTH)

/* Z0_CUT_LOW and Z0_CUT_HIGH, unsigned */
#define FU_Z0_CUT_BAND0_SHIFT 0u
#define FU_Z0_CUT_BAND0_WIDTH 10u
#define FU_Z0_CUT_BAND0_MASK  FU_FIELD_MASK(FU_Z0_CUT_BAND0_SHIFT, FU_Z0_CUT_BAND0_WIDTH)
#define FU_Z0_CUT_BAND1_SHIFT 16u
#define FU_Z0_CUT_BAND1_WIDTH 10u
#define FU_Z0_CUT_BAND1_MASK  FU_FIELD_MASK(FU_Z0_CUT_BAND1_SHIFT, FU_Z0_CUT_BAND1_WIDTH)
#define FU_Z0_CUT_BAND2_SHIFT 0u
#define FU_Z0_CUT_BAND2_WIDTH 10u
#define FU_Z0_CUT_BAND2_MASK  FU_FIELD_MASK(FU_Z0_CUT_BAND2_SHIFT, FU_Z0_CUT_BAND2_WIDTH)

/* PUPPI_CONE, in dR2 units */
#define FU_PUPPI_CONE_SHIFT 0u
#define FU_PUPPI_CONE_WIDTH 14u
#define FU_PUPPI_CONE_MASK  FU_FIELD_MASK(FU_PUPPI_CONE_SHIFT, FU_PUPPI_CONE_WIDTH)

/* LOGISTIC_INDEX */
#define FU_LOGISTIC_INDEX_BASE_SHIFT  0u
#define FU_LOGISTIC_INDEX_BASE_WIDTH  11u
#define FU_LOGISTIC_INDEX_BASE_MASK   FU_FIELD_MASK(FU_LOGISTIC_INDEX_BASE_SHIFT, FU_LOGISTIC_INDEX_BASE_WIDTH)
#define FU_LOGISTIC_INDEX_SHIFT_SHIFT 16u
#define FU_LOGISTIC_INDEX_SHIFT_WIDTH 2u
#define FU_LOGISTIC_INDEX_SHIFT_MASK  FU_FIELD_MASK(FU_LOGISTIC_INDEX_SHIFT_SHIFT, FU_LOGISTIC_INDEX_SHIFT_WIDTH)

/* WEIGHTED_PT_MIN, in pT LSB */
#define FU_WEIGHTED_PT_MIN_VALUE_SHIFT 0u
#define FU_WEIGHTED_PT_MIN_VALUE_WIDTH 16u
#define FU_WEIGHTED_PT_MIN_VALUE_MASK                                                        \
  FU_FIELD_MASK(FU_WEIGHTED_PT_MIN_VALUE_SHIFT, FU_WEIGHTED_PT_MIN_VALUE_WIDTH)

/* -----------------------------------------------------------------------------
 * Tables
 * -----------------------------------------------------------------------------
 * One entry per 32-bit word. The tables are not reset. A write must strobe
 * every byte of the entry, and a read of a busy bank returns PSLVERR.
 */
#define FU_GAIN_TABLE        0x0400u
#define FU_GAIN_ENTRIES      64u
#define FU_GAIN_WIDTH        10u
#define FU_GAIN_MASK         FU_FIELD_MASK(0u, FU_GAIN_WIDTH)
#define FU_GAIN_STROBES      0x3u
#define FU_GAIN_ONE          0x100u
#define FU_GAIN_TYPE_HADRONIC 0u
#define FU_GAIN_TYPE_EM      1u
#define FU_GAIN_BINS         8u
#define FU_GAIN_ENTRY(mode, type, bin) ((unsigned)(mode) * 16u + (unsigned)(type) * 8u + (unsigned)(bin))
#define FU_GAIN_ADDRESS(bank, mode, type, bin)                                               \
  (FU_BANK_REG(bank, FU_GAIN_TABLE) + 4u * FU_GAIN_ENTRY(mode, type, bin))

#define FU_LOGISTIC_TABLE    0x1000u
#define FU_LOGISTIC_ENTRIES  1024u
#define FU_LOGISTIC_WIDTH    8u
#define FU_LOGISTIC_MASK     FU_FIELD_MASK(0u, FU_LOGISTIC_WIDTH)
#define FU_LOGISTIC_STROBES  0x1u
#define FU_LOGISTIC_INDICES  256u
#define FU_LOGISTIC_ENTRY(mode, index) ((unsigned)(mode) * FU_LOGISTIC_INDICES + (unsigned)(index))
#define FU_LOGISTIC_ADDRESS(bank, mode, index)                                               \
  (FU_BANK_REG(bank, FU_LOGISTIC_TABLE) + 4u * FU_LOGISTIC_ENTRY(mode, index))

#endif
