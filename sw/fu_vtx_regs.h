/* =============================================================================
 * fu_vtx_regs.h
 * Fusilier-PF vertex finder registers for software
 * ============================================================================= */
#ifndef FU_VTX_REGS_H
#define FU_VTX_REGS_H

/* -----------------------------------------------------------------------------
 * Field helpers
 * -----------------------------------------------------------------------------
 * Every field F has F_SHIFT, F_WIDTH and F_MASK, the mask in register
 * position. Signed fields are two's complement within their width.
 */
#define FU_VTX_FIELD_MASK(shift, width) ((((1u << ((width) - 1u)) << 1u) - 1u) << (shift))
#define FU_VTX_FIELD_PREP(field, value) ((((unsigned)(value)) << field##_SHIFT) & field##_MASK)
#define FU_VTX_FIELD_GET(field, reg)    ((((unsigned)(reg)) & field##_MASK) >> field##_SHIFT)
#define FU_VTX_FIELD_GET_SIGNED(field, reg)                                                  \
  ((int)(FU_VTX_FIELD_GET(field, reg) ^ (1u << (field##_WIDTH - 1u))) -                      \
   (int)(1u << (field##_WIDTH - 1u)))

/* -----------------------------------------------------------------------------
 * Control and status registers
 * ----------------------------------------------------------------------------- */
#define FU_VTX_CONTROL       0x0000u
#define FU_VTX_STATUS        0x0004u
#define FU_VTX_STICKY        0x0008u
#define FU_VTX_IRQ_ENABLE    0x000Cu
#define FU_VTX_EVENT_COUNT   0x0010u
#define FU_VTX_DISCARD_COUNT 0x0014u
#define FU_VTX_CONFIG_ID     0x0018u

/* CONTROL, where COMMIT reads as commit pending */
#define FU_VTX_CONTROL_ENABLE_SHIFT 0u
#define FU_VTX_CONTROL_ENABLE_WIDTH 1u
#define FU_VTX_CONTROL_ENABLE_MASK  FU_VTX_FIELD_MASK(FU_VTX_CONTROL_ENABLE_SHIFT, FU_VTX_CONTROL_ENABLE_WIDTH)
#define FU_VTX_CONTROL_COMMIT_SHIFT 1u
#define FU_VTX_CONTROL_COMMIT_WIDTH 1u
#define FU_VTX_CONTROL_COMMIT_MASK  FU_VTX_FIELD_MASK(FU_VTX_CONTROL_COMMIT_SHIFT, FU_VTX_CONTROL_COMMIT_WIDTH)

/* STATUS */
#define FU_VTX_STATUS_COMMIT_PENDING_SHIFT 0u
#define FU_VTX_STATUS_COMMIT_PENDING_WIDTH 1u
#define FU_VTX_STATUS_COMMIT_PENDING_MASK                                                    \
  FU_VTX_FIELD_MASK(FU_VTX_STATUS_COMMIT_PENDING_SHIFT, FU_VTX_STATUS_COMMIT_PENDING_WIDTH)
#define FU_VTX_STATUS_EMPTY_SHIFT          1u
#define FU_VTX_STATUS_EMPTY_WIDTH          1u
#define FU_VTX_STATUS_EMPTY_MASK           FU_VTX_FIELD_MASK(FU_VTX_STATUS_EMPTY_SHIFT, FU_VTX_STATUS_EMPTY_WIDTH)
#define FU_VTX_STATUS_IDLE_SHIFT           2u
#define FU_VTX_STATUS_IDLE_WIDTH           1u
#define FU_VTX_STATUS_IDLE_MASK            FU_VTX_FIELD_MASK(FU_VTX_STATUS_IDLE_SHIFT, FU_VTX_STATUS_IDLE_WIDTH)
#define FU_VTX_STATUS_FILL_BANK_SHIFT      3u
#define FU_VTX_STATUS_FILL_BANK_WIDTH      1u
#define FU_VTX_STATUS_FILL_BANK_MASK                                                         \
  FU_VTX_FIELD_MASK(FU_VTX_STATUS_FILL_BANK_SHIFT, FU_VTX_STATUS_FILL_BANK_WIDTH)
#define FU_VTX_STATUS_RESET                0x6u

/* CONFIG_ID */
#define FU_VTX_CONFIG_ID_TRACK_LINKS_SHIFT  0u
#define FU_VTX_CONFIG_ID_TRACK_LINKS_WIDTH  8u
#define FU_VTX_CONFIG_ID_TRACK_LINKS_MASK                                                    \
  FU_VTX_FIELD_MASK(FU_VTX_CONFIG_ID_TRACK_LINKS_SHIFT, FU_VTX_CONFIG_ID_TRACK_LINKS_WIDTH)
#define FU_VTX_CONFIG_ID_LINK_TRACKS_SHIFT  8u
#define FU_VTX_CONFIG_ID_LINK_TRACKS_WIDTH  8u
#define FU_VTX_CONFIG_ID_LINK_TRACKS_MASK                                                    \
  FU_VTX_FIELD_MASK(FU_VTX_CONFIG_ID_LINK_TRACKS_SHIFT, FU_VTX_CONFIG_ID_LINK_TRACKS_WIDTH)
#define FU_VTX_CONFIG_ID_OUTPUT_LINKS_SHIFT 16u
#define FU_VTX_CONFIG_ID_OUTPUT_LINKS_WIDTH 8u
#define FU_VTX_CONFIG_ID_OUTPUT_LINKS_MASK                                                   \
  FU_VTX_FIELD_MASK(FU_VTX_CONFIG_ID_OUTPUT_LINKS_SHIFT, FU_VTX_CONFIG_ID_OUTPUT_LINKS_WIDTH)

/* -----------------------------------------------------------------------------
 * Error bits
 * -----------------------------------------------------------------------------
 * STICKY (write 1 to clear), IRQ_ENABLE, the flags field of the output header
 * and LAST_EVENT share these numbers.
 */
#define FU_VTX_ERROR_CAPACITY      0u
#define FU_VTX_ERROR_RANGE         1u
#define FU_VTX_ERROR_FRAMING       2u
#define FU_VTX_ERROR_DISCARD       3u
#define FU_VTX_ERROR_HIST_SATURATE 4u
#define FU_VTX_ERROR_NO_VERTEX     5u
#define FU_VTX_ERROR_COUNT         6u
#define FU_VTX_ERROR_BIT(error)    (1u << (error))
#define FU_VTX_STICKY_MASK         FU_VTX_FIELD_MASK(0u, FU_VTX_ERROR_COUNT)
#define FU_VTX_IRQ_ENABLE_MASK     FU_VTX_FIELD_MASK(0u, FU_VTX_ERROR_COUNT)

/* -----------------------------------------------------------------------------
 * Last emitted event
 * ----------------------------------------------------------------------------- */
#define FU_VTX_LAST_EVENT  0x0020u
#define FU_VTX_LAST_VERTEX 0x0024u
#define FU_VTX_LAST_SUM0   0x0028u
#define FU_VTX_LAST_SUM1   0x002Cu

/* LAST_EVENT */
#define FU_VTX_LAST_EVENT_ID_SHIFT    0u
#define FU_VTX_LAST_EVENT_ID_WIDTH    16u
#define FU_VTX_LAST_EVENT_ID_MASK     FU_VTX_FIELD_MASK(FU_VTX_LAST_EVENT_ID_SHIFT, FU_VTX_LAST_EVENT_ID_WIDTH)
#define FU_VTX_LAST_EVENT_FLAGS_SHIFT 16u
#define FU_VTX_LAST_EVENT_FLAGS_WIDTH 6u
#define FU_VTX_LAST_EVENT_FLAGS_MASK                                                         \
  FU_VTX_FIELD_MASK(FU_VTX_LAST_EVENT_FLAGS_SHIFT, FU_VTX_LAST_EVENT_FLAGS_WIDTH)

/* LAST_VERTEX, the vertex word of the output link, z0 signed */
#define FU_VTX_VERTEX_Z0_0_SHIFT   0u
#define FU_VTX_VERTEX_Z0_0_WIDTH   10u
#define FU_VTX_VERTEX_Z0_0_MASK    FU_VTX_FIELD_MASK(FU_VTX_VERTEX_Z0_0_SHIFT, FU_VTX_VERTEX_Z0_0_WIDTH)
#define FU_VTX_VERTEX_VALID0_SHIFT 10u
#define FU_VTX_VERTEX_VALID0_WIDTH 1u
#define FU_VTX_VERTEX_VALID0_MASK  FU_VTX_FIELD_MASK(FU_VTX_VERTEX_VALID0_SHIFT, FU_VTX_VERTEX_VALID0_WIDTH)
#define FU_VTX_VERTEX_Z0_1_SHIFT   16u
#define FU_VTX_VERTEX_Z0_1_WIDTH   10u
#define FU_VTX_VERTEX_Z0_1_MASK    FU_VTX_FIELD_MASK(FU_VTX_VERTEX_Z0_1_SHIFT, FU_VTX_VERTEX_Z0_1_WIDTH)
#define FU_VTX_VERTEX_VALID1_SHIFT 26u
#define FU_VTX_VERTEX_VALID1_WIDTH 1u
#define FU_VTX_VERTEX_VALID1_MASK  FU_VTX_FIELD_MASK(FU_VTX_VERTEX_VALID1_SHIFT, FU_VTX_VERTEX_VALID1_WIDTH)

/* LAST_SUM0 and LAST_SUM1 */
#define FU_VTX_SUM_SHIFT 0u
#define FU_VTX_SUM_WIDTH 19u
#define FU_VTX_SUM_MASK  FU_VTX_FIELD_MASK(FU_VTX_SUM_SHIFT, FU_VTX_SUM_WIDTH)

/* -----------------------------------------------------------------------------
 * Configuration
 * -----------------------------------------------------------------------------
 * Writes go to the staging copy and return an error while a commit is
 * pending. CONTROL.COMMIT copies the staging copy into the active copy at the
 * next accepted close, or at once while the block is idle. The active copy
 * reads back FU_VTX_ACTIVE_OFFSET above its staging register.
 */
#define FU_VTX_TRACK_SELECT   0x0040u
#define FU_VTX_PT_CAP         0x0044u
#define FU_VTX_WINDOW         0x0048u
#define FU_VTX_VERTEX_MIN_SUM 0x004Cu
#define FU_VTX_OUTPUT_MODE    0x0050u
#define FU_VTX_ACTIVE_OFFSET  0x0040u
#define FU_VTX_ACTIVE(staging) ((staging) + FU_VTX_ACTIVE_OFFSET)

/* TRACK_SELECT, pT in 0.25 GeV LSB */
#define FU_VTX_TRACK_SELECT_QUALITY_MIN_SHIFT 0u
#define FU_VTX_TRACK_SELECT_QUALITY_MIN_WIDTH 4u
#define FU_VTX_TRACK_SELECT_QUALITY_MIN_MASK                                                 \
  FU_VTX_FIELD_MASK(FU_VTX_TRACK_SELECT_QUALITY_MIN_SHIFT, FU_VTX_TRACK_SELECT_QUALITY_MIN_WIDTH)
#define FU_VTX_TRACK_SELECT_PT_MIN_SHIFT      16u
#define FU_VTX_TRACK_SELECT_PT_MIN_WIDTH      16u
#define FU_VTX_TRACK_SELECT_PT_MIN_MASK                                                      \
  FU_VTX_FIELD_MASK(FU_VTX_TRACK_SELECT_PT_MIN_SHIFT, FU_VTX_TRACK_SELECT_PT_MIN_WIDTH)

/* PT_CAP, in 0.25 GeV LSB */
#define FU_VTX_PT_CAP_VALUE_SHIFT 0u
#define FU_VTX_PT_CAP_VALUE_WIDTH 16u
#define FU_VTX_PT_CAP_VALUE_MASK  FU_VTX_FIELD_MASK(FU_VTX_PT_CAP_VALUE_SHIFT, FU_VTX_PT_CAP_VALUE_WIDTH)
#define FU_VTX_PT_CAP_RESET       0xFFFFu

/* WINDOW, in bins; other values return an error */
#define FU_VTX_WINDOW_VALUE_SHIFT 0u
#define FU_VTX_WINDOW_VALUE_WIDTH 3u
#define FU_VTX_WINDOW_VALUE_MASK  FU_VTX_FIELD_MASK(FU_VTX_WINDOW_VALUE_SHIFT, FU_VTX_WINDOW_VALUE_WIDTH)
#define FU_VTX_WINDOW_MINIMUM     1u
#define FU_VTX_WINDOW_MAXIMUM     4u
#define FU_VTX_WINDOW_RESET       3u

/* VERTEX_MIN_SUM, in 0.5 GeV units; zero acts as one */
#define FU_VTX_VERTEX_MIN_SUM_VALUE_SHIFT 0u
#define FU_VTX_VERTEX_MIN_SUM_VALUE_WIDTH 19u
#define FU_VTX_VERTEX_MIN_SUM_VALUE_MASK                                                     \
  FU_VTX_FIELD_MASK(FU_VTX_VERTEX_MIN_SUM_VALUE_SHIFT, FU_VTX_VERTEX_MIN_SUM_VALUE_WIDTH)
#define FU_VTX_VERTEX_MIN_SUM_RESET       1u

/* OUTPUT_MODE, two bits per output link, with FU_VTX_MODE_* as the value */
#define FU_VTX_MODE_BARREL  0u
#define FU_VTX_MODE_ENDCAP  1u
#define FU_VTX_MODE_FORWARD 2u
#define FU_VTX_OUTPUT_MODE_WIDTH 2u
#define FU_VTX_OUTPUT_MODE_SHIFT(link) (2u * (unsigned)(link))
#define FU_VTX_OUTPUT_MODE_MASK(link)  FU_VTX_FIELD_MASK(FU_VTX_OUTPUT_MODE_SHIFT(link), FU_VTX_OUTPUT_MODE_WIDTH)

#endif
