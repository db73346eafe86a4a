/* =============================================================================
 * fu_jet_regs.h
 * Fusilier-PF jet engine registers for software
 * ============================================================================= */
#ifndef FU_JET_REGS_H
#define FU_JET_REGS_H

/* -----------------------------------------------------------------------------
 * Field helpers
 * -----------------------------------------------------------------------------
 * Every field F has F_SHIFT, F_WIDTH and F_MASK, the mask in register
 * position. Signed fields are two's complement within their width.
 */
#define FU_JET_FIELD_MASK(shift, width) ((((1u << ((width) - 1u)) << 1u) - 1u) << (shift))
#define FU_JET_FIELD_PREP(field, value) ((((unsigned)(value)) << field##_SHIFT) & field##_MASK)
#define FU_JET_FIELD_GET(field, reg)    ((((unsigned)(reg)) & field##_MASK) >> field##_SHIFT)
#define FU_JET_FIELD_GET_SIGNED(field, reg)                                                  \
  ((int)(FU_JET_FIELD_GET(field, reg) ^ (1u << (field##_WIDTH - 1u))) -                      \
   (int)(1u << (field##_WIDTH - 1u)))

/* Sizes of fu_jet_top: REGIONS is a parameter, the others are fixed */
#define FU_JET_REGIONS_DEFAULT 18u
#define FU_JET_REGIONS_MINIMUM 2u
#define FU_JET_REGIONS_MAXIMUM 24u
#define FU_JET_KEPT_DEFAULT    8u
#define FU_JET_JETS            10u
#define FU_JET_SEED_EXAMINE    48u

/* -----------------------------------------------------------------------------
 * Control and status registers
 * ----------------------------------------------------------------------------- */
#define FU_JET_CONTROL       0x0000u
#define FU_JET_STATUS        0x0004u
#define FU_JET_STICKY        0x0008u
#define FU_JET_IRQ_ENABLE    0x000Cu
#define FU_JET_EVENT_COUNT   0x0010u
#define FU_JET_DISCARD_COUNT 0x0014u
#define FU_JET_CONFIG_ID     0x0018u

/* CONTROL, where COMMIT reads as commit pending */
#define FU_JET_CONTROL_ENABLE_SHIFT 0u
#define FU_JET_CONTROL_ENABLE_WIDTH 1u
#define FU_JET_CONTROL_ENABLE_MASK  FU_JET_FIELD_MASK(FU_JET_CONTROL_ENABLE_SHIFT, FU_JET_CONTROL_ENABLE_WIDTH)
#define FU_JET_CONTROL_COMMIT_SHIFT 1u
#define FU_JET_CONTROL_COMMIT_WIDTH 1u
#define FU_JET_CONTROL_COMMIT_MASK  FU_JET_FIELD_MASK(FU_JET_CONTROL_COMMIT_SHIFT, FU_JET_CONTROL_COMMIT_WIDTH)
#define FU_JET_CONTROL_RESET        0x0u

/* STATUS */
#define FU_JET_STATUS_COMMIT_PENDING_SHIFT 0u
#define FU_JET_STATUS_COMMIT_PENDING_WIDTH 1u
#define FU_JET_STATUS_COMMIT_PENDING_MASK                                                    \
  FU_JET_FIELD_MASK(FU_JET_STATUS_COMMIT_PENDING_SHIFT, FU_JET_STATUS_COMMIT_PENDING_WIDTH)
#define FU_JET_STATUS_EMPTY_SHIFT          1u
#define FU_JET_STATUS_EMPTY_WIDTH          1u
#define FU_JET_STATUS_EMPTY_MASK           FU_JET_FIELD_MASK(FU_JET_STATUS_EMPTY_SHIFT, FU_JET_STATUS_EMPTY_WIDTH)
#define FU_JET_STATUS_IDLE_SHIFT           2u
#define FU_JET_STATUS_IDLE_WIDTH           1u
#define FU_JET_STATUS_IDLE_MASK            FU_JET_FIELD_MASK(FU_JET_STATUS_IDLE_SHIFT, FU_JET_STATUS_IDLE_WIDTH)
#define FU_JET_STATUS_FILL_BANK_SHIFT      3u
#define FU_JET_STATUS_FILL_BANK_WIDTH      2u
#define FU_JET_STATUS_FILL_BANK_MASK                                                         \
  FU_JET_FIELD_MASK(FU_JET_STATUS_FILL_BANK_SHIFT, FU_JET_STATUS_FILL_BANK_WIDTH)
#define FU_JET_STATUS_RESET                0x6u

/* CONFIG_ID */
#define FU_JET_CONFIG_ID_REGIONS_SHIFT      0u
#define FU_JET_CONFIG_ID_REGIONS_WIDTH      8u
#define FU_JET_CONFIG_ID_REGIONS_MASK                                                        \
  FU_JET_FIELD_MASK(FU_JET_CONFIG_ID_REGIONS_SHIFT, FU_JET_CONFIG_ID_REGIONS_WIDTH)
#define FU_JET_CONFIG_ID_KEPT_SHIFT         8u
#define FU_JET_CONFIG_ID_KEPT_WIDTH         8u
#define FU_JET_CONFIG_ID_KEPT_MASK          FU_JET_FIELD_MASK(FU_JET_CONFIG_ID_KEPT_SHIFT, FU_JET_CONFIG_ID_KEPT_WIDTH)
#define FU_JET_CONFIG_ID_JETS_SHIFT         16u
#define FU_JET_CONFIG_ID_JETS_WIDTH         8u
#define FU_JET_CONFIG_ID_JETS_MASK          FU_JET_FIELD_MASK(FU_JET_CONFIG_ID_JETS_SHIFT, FU_JET_CONFIG_ID_JETS_WIDTH)
#define FU_JET_CONFIG_ID_SEED_EXAMINE_SHIFT 24u
#define FU_JET_CONFIG_ID_SEED_EXAMINE_WIDTH 8u
#define FU_JET_CONFIG_ID_SEED_EXAMINE_MASK                                                   \
  FU_JET_FIELD_MASK(FU_JET_CONFIG_ID_SEED_EXAMINE_SHIFT, FU_JET_CONFIG_ID_SEED_EXAMINE_WIDTH)
#define FU_JET_CONFIG_ID_VALUE(regions, kept)                                                \
  (FU_JET_FIELD_PREP(FU_JET_CONFIG_ID_REGIONS, regions) |                                    \
   FU_JET_FIELD_PREP(FU_JET_CONFIG_ID_KEPT, kept) |                                          \
   FU_JET_FIELD_PREP(FU_JET_CONFIG_ID_JETS, FU_JET_JETS) |                                   \
   FU_JET_FIELD_PREP(FU_JET_CONFIG_ID_SEED_EXAMINE, FU_JET_SEED_EXAMINE))

/* -----------------------------------------------------------------------------
 * Error bits
 * -----------------------------------------------------------------------------
 * STICKY (write 1 to clear), IRQ_ENABLE, the flags field of the result header
 * and LAST_EVENT share these numbers.
 */
#define FU_JET_ERROR_CAPACITY    0u
#define FU_JET_ERROR_RANGE       1u
#define FU_JET_ERROR_FRAMING     2u
#define FU_JET_ERROR_DISCARD     3u
#define FU_JET_ERROR_ORDER       4u
#define FU_JET_ERROR_REGION_FLAG 5u
#define FU_JET_ERROR_SEED_LIMIT  6u
#define FU_JET_ERROR_SATURATE    7u
#define FU_JET_ERROR_COUNT       8u
#define FU_JET_ERROR_BIT(error)  (1u << (error))
#define FU_JET_STICKY_MASK       FU_JET_FIELD_MASK(0u, FU_JET_ERROR_COUNT)
#define FU_JET_IRQ_ENABLE_MASK   FU_JET_FIELD_MASK(0u, FU_JET_ERROR_COUNT)

/* -----------------------------------------------------------------------------
 * Last emitted event
 * ----------------------------------------------------------------------------- */
#define FU_JET_LAST_EVENT 0x0020u
#define FU_JET_LAST_MET   0x0024u
#define FU_JET_LAST_HT    0x0028u

/* LAST_EVENT */
#define FU_JET_LAST_EVENT_ID_SHIFT    0u
#define FU_JET_LAST_EVENT_ID_WIDTH    16u
#define FU_JET_LAST_EVENT_ID_MASK     FU_JET_FIELD_MASK(FU_JET_LAST_EVENT_ID_SHIFT, FU_JET_LAST_EVENT_ID_WIDTH)
#define FU_JET_LAST_EVENT_JETS_SHIFT  16u
#define FU_JET_LAST_EVENT_JETS_WIDTH  4u
#define FU_JET_LAST_EVENT_JETS_MASK   FU_JET_FIELD_MASK(FU_JET_LAST_EVENT_JETS_SHIFT, FU_JET_LAST_EVENT_JETS_WIDTH)
#define FU_JET_LAST_EVENT_FLAGS_SHIFT 20u
#define FU_JET_LAST_EVENT_FLAGS_WIDTH 8u
#define FU_JET_LAST_EVENT_FLAGS_MASK                                                         \
  FU_JET_FIELD_MASK(FU_JET_LAST_EVENT_FLAGS_SHIFT, FU_JET_LAST_EVENT_FLAGS_WIDTH)

/* LAST_MET, magnitude in 0.25 GeV LSB, angle in phi steps of pi/720 */
#define FU_JET_LAST_MET_MET_SHIFT   0u
#define FU_JET_LAST_MET_MET_WIDTH   16u
#define FU_JET_LAST_MET_MET_MASK    FU_JET_FIELD_MASK(FU_JET_LAST_MET_MET_SHIFT, FU_JET_LAST_MET_MET_WIDTH)
#define FU_JET_LAST_MET_ANGLE_SHIFT 16u
#define FU_JET_LAST_MET_ANGLE_WIDTH 11u
#define FU_JET_LAST_MET_ANGLE_MASK  FU_JET_FIELD_MASK(FU_JET_LAST_MET_ANGLE_SHIFT, FU_JET_LAST_MET_ANGLE_WIDTH)

/* LAST_HT, in 0.25 GeV LSB */
#define FU_JET_LAST_HT_HT_SHIFT 0u
#define FU_JET_LAST_HT_HT_WIDTH 16u
#define FU_JET_LAST_HT_HT_MASK  FU_JET_FIELD_MASK(FU_JET_LAST_HT_HT_SHIFT, FU_JET_LAST_HT_HT_WIDTH)

/* -----------------------------------------------------------------------------
 * Configuration
 * -----------------------------------------------------------------------------
 * Writes go to the staging copy and return an error while a commit is
 * pending. CONTROL.COMMIT copies the staging copy into the active copy at the
 * next accepted close, or at once while the block is idle. The active copy
 * reads back FU_JET_ACTIVE_OFFSET above its staging register. The region
 * registers of regions at or above REGIONS return an error.
 */
#define FU_JET_TYPE_MASK          0x0040u
#define FU_JET_CANDIDATE_PT_MIN   0x0044u
#define FU_JET_SEED_PT_MIN        0x0048u
#define FU_JET_CONE_R2            0x004Cu
#define FU_JET_HT_JET_PT_MIN      0x0050u
#define FU_JET_HT_ETA_MAX         0x0054u
#define FU_JET_REGION_ENABLE      0x0058u
#define FU_JET_REGION_FLAG_MASK   0x005Cu
#define FU_JET_REGION_OFFSET_BASE 0x0080u
#define FU_JET_REGION_SLOTS       32u
#define FU_JET_ACTIVE_OFFSET      0x0100u
#define FU_JET_REGION_OFFSET(region) (FU_JET_REGION_OFFSET_BASE + 4u * (unsigned)(region))
#define FU_JET_ACTIVE(staging)       ((staging) + FU_JET_ACTIVE_OFFSET)

/* TYPE_MASK, one bit per candidate type */
#define FU_JET_TYPE_CHARGED_HADRON 0u
#define FU_JET_TYPE_ELECTRON       1u
#define FU_JET_TYPE_MUON           2u
#define FU_JET_TYPE_PHOTON         3u
#define FU_JET_TYPE_NEUTRAL_HADRON 4u

#define FU_JET_TYPE_MASK_VALUE_SHIFT 0u
#define FU_JET_TYPE_MASK_VALUE_WIDTH 5u
#define FU_JET_TYPE_MASK_VALUE_MASK                                                          \
  FU_JET_FIELD_MASK(FU_JET_TYPE_MASK_VALUE_SHIFT, FU_JET_TYPE_MASK_VALUE_WIDTH)
#define FU_JET_TYPE_MASK_RESET       0x1Fu

/* CANDIDATE_PT_MIN, in 0.25 GeV LSB */
#define FU_JET_CANDIDATE_PT_MIN_VALUE_SHIFT 0u
#define FU_JET_CANDIDATE_PT_MIN_VALUE_WIDTH 16u
#define FU_JET_CANDIDATE_PT_MIN_VALUE_MASK                                                   \
  FU_JET_FIELD_MASK(FU_JET_CANDIDATE_PT_MIN_VALUE_SHIFT, FU_JET_CANDIDATE_PT_MIN_VALUE_WIDTH)
#define FU_JET_CANDIDATE_PT_MIN_RESET       0x0u

/* SEED_PT_MIN, in 0.25 GeV LSB */
#define FU_JET_SEED_PT_MIN_VALUE_SHIFT 0u
#define FU_JET_SEED_PT_MIN_VALUE_WIDTH 16u
#define FU_JET_SEED_PT_MIN_VALUE_MASK                                                        \
  FU_JET_FIELD_MASK(FU_JET_SEED_PT_MIN_VALUE_SHIFT, FU_JET_SEED_PT_MIN_VALUE_WIDTH)
#define FU_JET_SEED_PT_MIN_RESET       0x14u

/* CONE_R2, in squared phi steps; a write with byte 0 or 1 strobed whose
 * resulting value lies outside the limits returns an error */
#define FU_JET_CONE_R2_VALUE_SHIFT 0u
#define FU_JET_CONE_R2_VALUE_WIDTH 14u
#define FU_JET_CONE_R2_VALUE_MASK  FU_JET_FIELD_MASK(FU_JET_CONE_R2_VALUE_SHIFT, FU_JET_CONE_R2_VALUE_WIDTH)
#define FU_JET_CONE_R2_MINIMUM     1u
#define FU_JET_CONE_R2_MAXIMUM     16129u
#define FU_JET_CONE_R2_RESET       8403u

/* HT_JET_PT_MIN, in 0.25 GeV LSB */
#define FU_JET_HT_JET_PT_MIN_VALUE_SHIFT 0u
#define FU_JET_HT_JET_PT_MIN_VALUE_WIDTH 16u
#define FU_JET_HT_JET_PT_MIN_VALUE_MASK                                                      \
  FU_JET_FIELD_MASK(FU_JET_HT_JET_PT_MIN_VALUE_SHIFT, FU_JET_HT_JET_PT_MIN_VALUE_WIDTH)
#define FU_JET_HT_JET_PT_MIN_RESET       0x78u

/* HT_ETA_MAX, unsigned, in eta steps of pi/720 */
#define FU_JET_HT_ETA_MAX_VALUE_SHIFT 0u
#define FU_JET_HT_ETA_MAX_VALUE_WIDTH 12u
#define FU_JET_HT_ETA_MAX_VALUE_MASK                                                         \
  FU_JET_FIELD_MASK(FU_JET_HT_ETA_MAX_VALUE_SHIFT, FU_JET_HT_ETA_MAX_VALUE_WIDTH)
#define FU_JET_HT_ETA_MAX_RESET       0x800u

/* REGION_ENABLE, one bit per region, reset to ones over REGIONS bits */
#define FU_JET_REGION_ENABLE_BIT(region)    (1u << (unsigned)(region))
#define FU_JET_REGION_ENABLE_MASK(regions)  FU_JET_FIELD_MASK(0u, regions)
#define FU_JET_REGION_ENABLE_RESET(regions) FU_JET_REGION_ENABLE_MASK(regions)

/* REGION_FLAG_MASK, one bit per correlator header flag */
#define FU_JET_REGION_FLAG_CAPACITY        0u
#define FU_JET_REGION_FLAG_RANGE           1u
#define FU_JET_REGION_FLAG_FRAMING         2u
#define FU_JET_REGION_FLAG_MODE            3u
#define FU_JET_REGION_FLAG_DISCARD         4u
#define FU_JET_REGION_FLAG_NO_VERTEX       5u
#define FU_JET_REGION_FLAG_NEUTRAL_TRUNC   6u
#define FU_JET_REGION_FLAG_CANDIDATE_TRUNC 7u
#define FU_JET_REGION_FLAG_PUPPI_SATURATE  8u
#define FU_JET_REGION_FLAG_COUNT           9u
#define FU_JET_REGION_FLAG_BIT(flag)       (1u << (flag))

#define FU_JET_REGION_FLAG_MASK_VALUE_SHIFT 0u
#define FU_JET_REGION_FLAG_MASK_VALUE_WIDTH FU_JET_REGION_FLAG_COUNT
#define FU_JET_REGION_FLAG_MASK_VALUE_MASK                                                   \
  FU_JET_FIELD_MASK(FU_JET_REGION_FLAG_MASK_VALUE_SHIFT, FU_JET_REGION_FLAG_MASK_VALUE_WIDTH)
#define FU_JET_REGION_FLAG_MASK_RESET       0x017u

/* REGION_OFFSET, ETA_OFFSET signed; a write with byte 2 or 3 strobed whose
 * resulting PHI_OFFSET is above the maximum returns an error */
#define FU_JET_OFFSET_ETA_SHIFT   0u
#define FU_JET_OFFSET_ETA_WIDTH   12u
#define FU_JET_OFFSET_ETA_MASK    FU_JET_FIELD_MASK(FU_JET_OFFSET_ETA_SHIFT, FU_JET_OFFSET_ETA_WIDTH)
#define FU_JET_OFFSET_PHI_SHIFT   16u
#define FU_JET_OFFSET_PHI_WIDTH   11u
#define FU_JET_OFFSET_PHI_MASK    FU_JET_FIELD_MASK(FU_JET_OFFSET_PHI_SHIFT, FU_JET_OFFSET_PHI_WIDTH)
#define FU_JET_OFFSET_PHI_MAXIMUM  1439u
#define FU_JET_REGION_OFFSET_RESET 0x0u

#endif
