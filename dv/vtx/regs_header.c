/* =============================================================================
 * regs_header.c
 * APB scenario built from the vertex finder register header
 * ============================================================================= */
#include <stdio.h>
#include <stdlib.h>

#include "fu_vtx_regs.h"

/* W address data strobes [ERR], R address expected, R address ERR and
 * EVENTS id bin0 pt0 bin1 pt1, one transfer or event block per line. */
#define REGS(name) FU_VTX_##name
#define REGS_PREFIX "FU_VTX_"
#include "../model/fu_regs_scenario.h"

/* Product defaults of the fu_vtx_top parameters */
#define TRACK_LINKS  18u
#define LINK_TRACKS  48u
#define OUTPUT_LINKS 3u

static const struct field track_select_fields[] = {FIELD(FU_VTX_TRACK_SELECT_QUALITY_MIN),
                                                   FIELD(FU_VTX_TRACK_SELECT_PT_MIN)};
static const struct field pt_cap_fields[] = {FIELD(FU_VTX_PT_CAP_VALUE)};
static const struct field window_fields[] = {FIELD(FU_VTX_WINDOW_VALUE)};
static const struct field min_sum_fields[] = {FIELD(FU_VTX_VERTEX_MIN_SUM_VALUE)};
static const struct field output_mode_fields[] = {
    {"FU_VTX_OUTPUT_MODE(0)", FU_VTX_OUTPUT_MODE_SHIFT(0), FU_VTX_OUTPUT_MODE_WIDTH, FU_VTX_OUTPUT_MODE_MASK(0)},
    {"FU_VTX_OUTPUT_MODE(1)", FU_VTX_OUTPUT_MODE_SHIFT(1), FU_VTX_OUTPUT_MODE_WIDTH, FU_VTX_OUTPUT_MODE_MASK(1)},
    {"FU_VTX_OUTPUT_MODE(2)", FU_VTX_OUTPUT_MODE_SHIFT(2), FU_VTX_OUTPUT_MODE_WIDTH, FU_VTX_OUTPUT_MODE_MASK(2)},
};
static const struct field control_fields[] = {FIELD(FU_VTX_CONTROL_ENABLE), FIELD(FU_VTX_CONTROL_COMMIT)};
static const struct field status_fields[] = {FIELD(FU_VTX_STATUS_COMMIT_PENDING), FIELD(FU_VTX_STATUS_EMPTY),
                                             FIELD(FU_VTX_STATUS_IDLE), FIELD(FU_VTX_STATUS_FILL_BANK)};
static const struct field config_id_fields[] = {FIELD(FU_VTX_CONFIG_ID_TRACK_LINKS),
                                                FIELD(FU_VTX_CONFIG_ID_LINK_TRACKS),
                                                FIELD(FU_VTX_CONFIG_ID_OUTPUT_LINKS)};
static const struct field last_event_fields[] = {FIELD(FU_VTX_LAST_EVENT_ID), FIELD(FU_VTX_LAST_EVENT_FLAGS)};
static const struct field vertex_fields[] = {FIELD(FU_VTX_VERTEX_Z0_0), FIELD(FU_VTX_VERTEX_VALID0),
                                             FIELD(FU_VTX_VERTEX_Z0_1), FIELD(FU_VTX_VERTEX_VALID1)};
static const struct field sum_fields[] = {FIELD(FU_VTX_SUM)};

static const struct reg staging_regs[] = {
    REG(FU_VTX_TRACK_SELECT, 0u, track_select_fields, RULE_NONE),
    REG(FU_VTX_PT_CAP, FU_VTX_PT_CAP_RESET, pt_cap_fields, RULE_NONE),
    REG(FU_VTX_VERTEX_MIN_SUM, FU_VTX_VERTEX_MIN_SUM_RESET, min_sum_fields, RULE_NONE),
    REG(FU_VTX_OUTPUT_MODE, 0u, output_mode_fields, RULE_NONE),
};

/* WINDOW has a value rule of its own, swept apart from the others */
static const struct reg window_reg = REG(FU_VTX_WINDOW, FU_VTX_WINDOW_RESET, window_fields, RULE_NONE);

static const struct reg other_regs[] = {
    REG(FU_VTX_CONTROL, 0u, control_fields, RULE_NONE),
    REG(FU_VTX_STATUS, FU_VTX_STATUS_RESET, status_fields, RULE_NONE),
    REG(FU_VTX_CONFIG_ID, 0u, config_id_fields, RULE_NONE),
    REG(FU_VTX_LAST_EVENT, 0u, last_event_fields, RULE_NONE),
    REG(FU_VTX_LAST_VERTEX, 0u, vertex_fields, RULE_NONE),
    REG(FU_VTX_LAST_SUM0, 0u, sum_fields, RULE_NONE),
    REG(FU_VTX_LAST_SUM1, 0u, sum_fields, RULE_NONE),
};

/* -----------------------------------------------------------------------------
 * Staging registers
 * ----------------------------------------------------------------------------- */
/* Each field alone at all ones and at a pattern, then the whole register,
 * every byte strobe alone, partial strobes and no strobe. Ends at zero. */
static void sweep_staging(const struct reg *reg) {
  unsigned value;
  unsigned held;

  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    write_reg(reg->offset, field->mask, 0xF);
    read_check(reg->offset, field->mask);
    value = (0x5A5A5A5Au >> (index & 1u)) & (field->mask >> field->shift);
    write_reg(reg->offset, value << field->shift, 0xF);
    read_check(reg->offset, value << field->shift);
  }

  write_reg(reg->offset, 0xFFFFFFFFu, 0xF);
  read_check(reg->offset, all_fields(reg));
  write_reg(reg->offset, 0, 0xF);
  read_check(reg->offset, 0);

  held = 0;
  for (unsigned strobes = 1; strobes < 16; strobes <<= 1) {
    write_reg(reg->offset, 0xFFFFFFFFu, strobes);
    held |= byte_mask(strobes) & all_fields(reg);
    read_check(reg->offset, held);
  }
  write_reg(reg->offset, 0x00000000u, 0x5);
  held &= ~byte_mask(0x5);
  read_check(reg->offset, held);
  write_reg(reg->offset, 0x00000000u, 0x0);
  read_check(reg->offset, held);
  write_reg(reg->offset, 0x00000000u, 0xA);
  read_check(reg->offset, 0);
}

/* WINDOW takes only FU_VTX_WINDOW_MINIMUM to FU_VTX_WINDOW_MAXIMUM. A write
 * that strobes the field with another value returns PSLVERR and changes
 * nothing. Returns the value held afterwards. */
static unsigned window_write(unsigned held, unsigned data, unsigned strobes) {
  unsigned value = FU_VTX_FIELD_GET(FU_VTX_WINDOW_VALUE, data);
  int      strobed = (byte_mask(strobes) & FU_VTX_WINDOW_VALUE_MASK) != 0;

  if (strobed && (value < FU_VTX_WINDOW_MINIMUM || value > FU_VTX_WINDOW_MAXIMUM)) {
    write_error(FU_VTX_WINDOW, data, strobes);
    return held;
  }
  write_reg(FU_VTX_WINDOW, data, strobes);
  return (held & ~byte_mask(strobes)) | (data & byte_mask(strobes) & FU_VTX_WINDOW_VALUE_MASK);
}

static void sweep_window(void) {
  unsigned held = FU_VTX_WINDOW_RESET;
  unsigned top = FU_VTX_WINDOW_VALUE_MASK >> FU_VTX_WINDOW_VALUE_SHIFT;

  for (unsigned value = 0; value <= top; value++) {
    held = window_write(held, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, value), 0xF);
    read_check(FU_VTX_WINDOW, held);
  }
  for (unsigned value = FU_VTX_WINDOW_MINIMUM; value <= FU_VTX_WINDOW_MAXIMUM; value++) {
    held = window_write(held, ~FU_VTX_WINDOW_VALUE_MASK | FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, value), 0xF);
    read_check(FU_VTX_WINDOW, held);
  }
  for (unsigned strobes = 0; strobes < 16; strobes++) {
    unsigned value = (strobes & 1u) ? FU_VTX_WINDOW_MINIMUM + strobes % 4u : FU_VTX_WINDOW_MAXIMUM + 1u;
    held = window_write(held, ~FU_VTX_WINDOW_VALUE_MASK | FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, value), strobes);
    read_check(FU_VTX_WINDOW, held);
    held = window_write(held, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, 0), strobes);
    read_check(FU_VTX_WINDOW, held);
  }
  held = window_write(held, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, FU_VTX_WINDOW_RESET), 0xF);
  read_check(FU_VTX_WINDOW, held);
}

/* -----------------------------------------------------------------------------
 * Reset values and access rules
 * ----------------------------------------------------------------------------- */
static unsigned config_id(void) {
  return FU_VTX_FIELD_PREP(FU_VTX_CONFIG_ID_TRACK_LINKS, TRACK_LINKS) |
         FU_VTX_FIELD_PREP(FU_VTX_CONFIG_ID_LINK_TRACKS, LINK_TRACKS) |
         FU_VTX_FIELD_PREP(FU_VTX_CONFIG_ID_OUTPUT_LINKS, OUTPUT_LINKS);
}

static void check_reset_values(void) {
  read_check(FU_VTX_CONTROL, 0);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_RESET);
  read_check(FU_VTX_STICKY, 0);
  read_check(FU_VTX_IRQ_ENABLE, 0);
  read_check(FU_VTX_EVENT_COUNT, 0);
  read_check(FU_VTX_DISCARD_COUNT, 0);
  read_check(FU_VTX_CONFIG_ID, config_id());
  read_check(FU_VTX_LAST_EVENT, 0);
  read_check(FU_VTX_LAST_VERTEX, 0);
  read_check(FU_VTX_LAST_SUM0, 0);
  read_check(FU_VTX_LAST_SUM1, 0);
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    read_check(staging_regs[index].offset, staging_regs[index].reset);
    read_check(FU_VTX_ACTIVE(staging_regs[index].offset), staging_regs[index].reset);
  }
  read_check(FU_VTX_WINDOW, FU_VTX_WINDOW_RESET);
  read_check(FU_VTX_ACTIVE(FU_VTX_WINDOW), FU_VTX_WINDOW_RESET);
}

/* Writes to read-only registers return no error and change nothing. */
static void check_read_only(void) {
  static const unsigned read_only[] = {FU_VTX_STATUS,     FU_VTX_EVENT_COUNT, FU_VTX_DISCARD_COUNT,
                                       FU_VTX_CONFIG_ID,  FU_VTX_LAST_EVENT,  FU_VTX_LAST_VERTEX,
                                       FU_VTX_LAST_SUM0,  FU_VTX_LAST_SUM1};
  for (unsigned index = 0; index < COUNT(read_only); index++) {
    write_reg(read_only[index], 0xFFFFFFFFu, 0xF);
  }
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_RESET);
  read_check(FU_VTX_EVENT_COUNT, 0);
  read_check(FU_VTX_DISCARD_COUNT, 0);
  read_check(FU_VTX_CONFIG_ID, config_id());
  read_check(FU_VTX_LAST_EVENT, 0);
  read_check(FU_VTX_LAST_VERTEX, 0);
  read_check(FU_VTX_LAST_SUM0, 0);
  read_check(FU_VTX_LAST_SUM1, 0);
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    write_reg(FU_VTX_ACTIVE(staging_regs[index].offset), 0xFFFFFFFFu, 0xF);
    read_check(FU_VTX_ACTIVE(staging_regs[index].offset), staging_regs[index].reset);
  }
  write_reg(FU_VTX_ACTIVE(FU_VTX_WINDOW), 0xFFFFFFFFu, 0xF);
  read_check(FU_VTX_ACTIVE(FU_VTX_WINDOW), FU_VTX_WINDOW_RESET);
}

/* The words next to the ends of the map and inside registers are unmapped. */
static void check_unmapped(void) {
  static const unsigned beyond[] = {FU_VTX_CONFIG_ID + 4u, FU_VTX_LAST_EVENT - 4u, FU_VTX_LAST_SUM1 + 4u,
                                    FU_VTX_TRACK_SELECT - 4u, FU_VTX_OUTPUT_MODE + 4u,
                                    FU_VTX_ACTIVE(FU_VTX_TRACK_SELECT) - 4u, FU_VTX_ACTIVE(FU_VTX_OUTPUT_MODE) + 4u};
  for (unsigned index = 0; index < COUNT(beyond); index++) {
    read_error(beyond[index]);
    write_error(beyond[index], 0xFFFFFFFFu, 0xF);
  }
  for (unsigned byte = 1; byte < 4; byte++) {
    read_error(FU_VTX_CONTROL + byte);
    write_error(FU_VTX_PT_CAP + byte, 0, 0xF);
    read_error(FU_VTX_ACTIVE(FU_VTX_WINDOW) + byte);
  }
  read_check(FU_VTX_PT_CAP, FU_VTX_PT_CAP_RESET);
}

/* -----------------------------------------------------------------------------
 * STICKY
 * ----------------------------------------------------------------------------- */
/* Each bit cleared alone by a one, after writes that must clear nothing. */
static void clear_sticky(void) {
  unsigned held = FU_VTX_STICKY_MASK;
  unsigned other_bytes = 0;

  for (unsigned byte = 0; byte < 4; byte++) {
    if ((byte_mask(1u << byte) & FU_VTX_STICKY_MASK) == 0) other_bytes |= 1u << byte;
  }

  write_reg(FU_VTX_STICKY, 0, 0xF);
  read_check(FU_VTX_STICKY, held);
  write_reg(FU_VTX_STICKY, 0xFFFFFFFFu, 0x0);
  read_check(FU_VTX_STICKY, held);
  write_reg(FU_VTX_STICKY, 0xFFFFFFFFu & ~FU_VTX_STICKY_MASK, 0xF);
  read_check(FU_VTX_STICKY, held);
  write_reg(FU_VTX_STICKY, FU_VTX_STICKY_MASK, other_bytes);
  read_check(FU_VTX_STICKY, held);
  for (unsigned error = 0; error < FU_VTX_ERROR_COUNT; error += 2) {
    write_reg(FU_VTX_STICKY, FU_VTX_ERROR_BIT(error), 0xF);
    held &= ~FU_VTX_ERROR_BIT(error);
    read_check(FU_VTX_STICKY, held);
  }
  for (unsigned error = 1; error < FU_VTX_ERROR_COUNT; error += 2) {
    write_reg(FU_VTX_STICKY, FU_VTX_ERROR_BIT(error), 0x1);
    held &= ~FU_VTX_ERROR_BIT(error);
    read_check(FU_VTX_STICKY, held);
  }
}

/* -----------------------------------------------------------------------------
 * COMMIT and the active copy
 * ----------------------------------------------------------------------------- */
/* Fields nonzero except a barrel link, output links at distinct modes */
static unsigned staging_pattern(const struct reg *reg, unsigned round) {
  static const unsigned modes[] = {FU_VTX_MODE_BARREL, FU_VTX_MODE_ENDCAP, FU_VTX_MODE_FORWARD};
  unsigned value = 0;
  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    unsigned top = field->mask >> field->shift;
    unsigned part = ((0x9E3779B9u * (index + 1u + 7u * round)) >> 7) % top + 1u;
    if (reg->offset == FU_VTX_OUTPUT_MODE) part = modes[(index + round) % COUNT(modes)];
    value |= FU_VTX_FIELD_MASK(field->shift, field->width) & (part << field->shift);
  }
  return value;
}

static void stage_values(unsigned values[], unsigned *window, unsigned round) {
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    const struct reg *reg = &staging_regs[index];
    values[index] = staging_pattern(reg, round);
    write_reg(reg->offset, values[index] | ~all_fields(reg), 0xF);
  }
  *window = FU_VTX_WINDOW_MINIMUM + round % (FU_VTX_WINDOW_MAXIMUM - FU_VTX_WINDOW_MINIMUM + 1u);
  write_reg(FU_VTX_WINDOW, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, *window), 0xF);
}

static void check_copy(unsigned (*address)(unsigned), const unsigned values[], unsigned window) {
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    read_check(address(staging_regs[index].offset), values[index]);
  }
  read_check(address(FU_VTX_WINDOW), FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, window));
}

static unsigned staging_address(unsigned offset) { return offset; }

static unsigned active_address(unsigned offset) { return FU_VTX_ACTIVE(offset); }

/* Transfers are three cycles apart, so a read right after a write sees the
 * state of the third cycle after the write's edge. */
static void sweep_commit(void) {
  unsigned reset_values[COUNT(staging_regs)];
  unsigned values[COUNT(staging_regs)];
  unsigned next[COUNT(staging_regs)];
  unsigned window;
  unsigned next_window;

  for (unsigned index = 0; index < COUNT(staging_regs); index++) reset_values[index] = staging_regs[index].reset;

  /* Idle commit, applied before the next transfer */
  stage_values(values, &window, 1);
  check_copy(active_address, reset_values, FU_VTX_WINDOW_RESET);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_COMMIT_MASK, 0xE);
  read_check(FU_VTX_CONTROL, 0);
  check_copy(active_address, reset_values, FU_VTX_WINDOW_RESET);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_COMMIT_MASK, 0x1);
  read_check(FU_VTX_CONTROL, 0);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_EMPTY_MASK | FU_VTX_STATUS_IDLE_MASK);
  check_copy(active_address, values, window);
  check_copy(staging_address, values, window);
  write_reg(FU_VTX_CONTROL, ~(FU_VTX_CONTROL_ENABLE_MASK | FU_VTX_CONTROL_COMMIT_MASK), 0xF);
  read_check(FU_VTX_CONTROL, 0);

  /* ENABLE set, so the commit waits for a close that never comes */
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK, 0xE);
  read_check(FU_VTX_CONTROL, 0);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK, 0x1);
  read_check(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_EMPTY_MASK);
  stage_values(next, &next_window, 2);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK | FU_VTX_CONTROL_COMMIT_MASK, 0xF);
  read_check(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK | FU_VTX_CONTROL_COMMIT_MASK);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_COMMIT_PENDING_MASK | FU_VTX_STATUS_EMPTY_MASK);
  check_copy(active_address, values, window);

  /* Staging writes fail while the commit is pending, whatever the strobes */
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    write_error(staging_regs[index].offset, ~next[index], 0xF);
    write_error(staging_regs[index].offset, ~next[index], index % 2u ? 0x0 : 0x8);
  }
  write_error(FU_VTX_WINDOW, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, FU_VTX_WINDOW_MINIMUM), 0xF);
  write_error(FU_VTX_WINDOW, 0, 0x0);
  check_copy(staging_address, next, next_window);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK | FU_VTX_CONTROL_COMMIT_MASK, 0xF);
  check_copy(active_address, values, window);

  /* ENABLE cleared with the edge ending cycle X, idle from X + 4 on, where
   * the commit applies */
  write_reg(FU_VTX_CONTROL, 0, 0xF);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_COMMIT_PENDING_MASK | FU_VTX_STATUS_EMPTY_MASK);
  read_check(FU_VTX_CONTROL, 0);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_EMPTY_MASK | FU_VTX_STATUS_IDLE_MASK);
  check_copy(active_address, next, next_window);
}

/* -----------------------------------------------------------------------------
 * Events
 * ----------------------------------------------------------------------------- */
/* The EVENTS line asks for an event with a word past capacity, an
 * out-of-range word, a framing error and a saturated bin, then an empty
 * event, a close discarded for spacing, and last the event with the given
 * ID: one track of pT pt0 at bin0, one of pT pt1 at bin1, words past
 * capacity with no weight and one out-of-range word. The next transfer
 * follows its output. */
static void sweep_events(void) {
  const unsigned event_id = 0xA5C3u;
  const unsigned bins[2] = {40u, 201u};
  const unsigned pts[2] = {2000u, 613u};
  const unsigned last_flags = FU_VTX_ERROR_BIT(FU_VTX_ERROR_CAPACITY) | FU_VTX_ERROR_BIT(FU_VTX_ERROR_RANGE) |
                              FU_VTX_ERROR_BIT(FU_VTX_ERROR_DISCARD);
  unsigned       vertex = 0;
  unsigned       reset_values[COUNT(staging_regs)];

  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    reset_values[index] = staging_regs[index].reset;
    write_reg(staging_regs[index].offset, staging_regs[index].reset, 0xF);
  }
  write_reg(FU_VTX_WINDOW, FU_VTX_FIELD_PREP(FU_VTX_WINDOW_VALUE, FU_VTX_WINDOW_MINIMUM), 0xF);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_COMMIT_MASK, 0xF);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_EMPTY_MASK | FU_VTX_STATUS_IDLE_MASK);
  check_copy(active_address, reset_values, FU_VTX_WINDOW_MINIMUM);
  write_reg(FU_VTX_IRQ_ENABLE, FU_VTX_IRQ_ENABLE_MASK, 0xF);
  write_reg(FU_VTX_CONTROL, FU_VTX_CONTROL_ENABLE_MASK, 0xF);
  printf("EVENTS %04x %u %u %u %u\n", event_id, bins[0], pts[0], bins[1], pts[1]);

  /* A vertex in one bin b at WINDOW 1 lies at z0 4b - 510, with the track
   * weight pT / 2 as its sum. */
  for (unsigned index = 0; index < 2; index++) {
    int z0 = 4 * (int)bins[index] - 510;
    unsigned word = index == 0 ? FU_VTX_FIELD_PREP(FU_VTX_VERTEX_Z0_0, z0) | FU_VTX_VERTEX_VALID0_MASK
                               : FU_VTX_FIELD_PREP(FU_VTX_VERTEX_Z0_1, z0) | FU_VTX_VERTEX_VALID1_MASK;
    require((index == 0 ? FU_VTX_FIELD_GET_SIGNED(FU_VTX_VERTEX_Z0_0, word)
                        : FU_VTX_FIELD_GET_SIGNED(FU_VTX_VERTEX_Z0_1, word)) == z0,
            "vertex z0 round trip");
    vertex |= word;
  }
  read_check(FU_VTX_STICKY, FU_VTX_STICKY_MASK);
  read_check(FU_VTX_EVENT_COUNT, 3);
  read_check(FU_VTX_DISCARD_COUNT, 1);
  read_check(FU_VTX_STATUS, FU_VTX_STATUS_EMPTY_MASK | FU_VTX_FIELD_PREP(FU_VTX_STATUS_FILL_BANK, 3u % 2u));
  read_check(FU_VTX_LAST_EVENT, FU_VTX_FIELD_PREP(FU_VTX_LAST_EVENT_ID, event_id) |
                                    FU_VTX_FIELD_PREP(FU_VTX_LAST_EVENT_FLAGS, last_flags));
  read_check(FU_VTX_LAST_VERTEX, vertex);
  read_check(FU_VTX_LAST_SUM0, FU_VTX_FIELD_PREP(FU_VTX_SUM, pts[0] / 2u));
  read_check(FU_VTX_LAST_SUM1, FU_VTX_FIELD_PREP(FU_VTX_SUM, pts[1] / 2u));
  write_reg(FU_VTX_EVENT_COUNT, 0, 0xF);
  write_reg(FU_VTX_DISCARD_COUNT, 0, 0xF);
  read_check(FU_VTX_EVENT_COUNT, 3);
  read_check(FU_VTX_DISCARD_COUNT, 1);
  clear_sticky();
  write_reg(FU_VTX_CONTROL, 0, 0xF);
  read_check(FU_VTX_CONTROL, 0);
}

int main(int argc, char **argv) {
  (void)argv;
  if (argc != 1) {
    fprintf(stderr, "usage: regs_header\n");
    return 2;
  }
  for (unsigned index = 0; index < COUNT(staging_regs); index++) check_fields(&staging_regs[index]);
  for (unsigned index = 0; index < COUNT(other_regs); index++) check_fields(&other_regs[index]);
  check_fields(&window_reg);
  require(FU_VTX_STATUS_RESET == (FU_VTX_STATUS_EMPTY_MASK | FU_VTX_STATUS_IDLE_MASK), "FU_VTX_STATUS_RESET");
  require(FU_VTX_ACTIVE(FU_VTX_TRACK_SELECT) == FU_VTX_TRACK_SELECT + FU_VTX_ACTIVE_OFFSET, "FU_VTX_ACTIVE");
  require(FU_VTX_MODE_BARREL != FU_VTX_MODE_ENDCAP && FU_VTX_MODE_ENDCAP != FU_VTX_MODE_FORWARD, "FU_VTX_MODE");
  require(FU_VTX_MODE_FORWARD <= (FU_VTX_OUTPUT_MODE_MASK(0) >> FU_VTX_OUTPUT_MODE_SHIFT(0)), "FU_VTX_MODE");
  require(FU_VTX_ERROR_NO_VERTEX + 1u == FU_VTX_ERROR_COUNT, "FU_VTX_ERROR_COUNT");
  require((FU_VTX_ERROR_BIT(FU_VTX_ERROR_CAPACITY) | FU_VTX_ERROR_BIT(FU_VTX_ERROR_RANGE) |
           FU_VTX_ERROR_BIT(FU_VTX_ERROR_FRAMING) | FU_VTX_ERROR_BIT(FU_VTX_ERROR_DISCARD) |
           FU_VTX_ERROR_BIT(FU_VTX_ERROR_HIST_SATURATE) | FU_VTX_ERROR_BIT(FU_VTX_ERROR_NO_VERTEX)) ==
              FU_VTX_STICKY_MASK,
          "FU_VTX_ERROR_* distinct");
  require(FU_VTX_FIELD_GET(FU_VTX_CONFIG_ID_OUTPUT_LINKS, config_id()) == OUTPUT_LINKS, "CONFIG_ID");

  check_reset_values();
  check_read_only();
  check_unmapped();
  for (unsigned index = 0; index < COUNT(staging_regs); index++) sweep_staging(&staging_regs[index]);
  sweep_window();
  sweep_irq_enable();
  sweep_commit();
  sweep_events();
  return failures == 0 ? 0 : 1;
}
