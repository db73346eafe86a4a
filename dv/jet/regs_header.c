/* =============================================================================
 * regs_header.c
 * APB scenario built from the jet engine register header
 * ============================================================================= */
#include <stdio.h>
#include <stdlib.h>

#include "fu_jet_regs.h"

/* W address data strobes [ERR], R address expected and R address ERR, one
 * transfer per line, each sampled three cycles after the one before, and
 * EVENT id words followed by region pt eta phi reserved of each candidate
 * word, one event per line. */
#define REGS(name) FU_JET_##name
#define REGS_PREFIX "FU_JET_"
#include "../model/fu_regs_scenario.h"

/* Sizes of the fu_jet_top build under test, the product defaults unless
 * given on the compiler command line */
#ifndef REGIONS
#define REGIONS FU_JET_REGIONS_DEFAULT
#endif
#ifndef KEPT
#define KEPT FU_JET_KEPT_DEFAULT
#endif

/* Staging registers with a value rule */
enum rule { RULE_CONE_R2 = RULE_NONE + 1, RULE_PHI_OFFSET };

static const struct field type_mask_fields[] = {FIELD(FU_JET_TYPE_MASK_VALUE)};
static const struct field candidate_pt_min_fields[] = {FIELD(FU_JET_CANDIDATE_PT_MIN_VALUE)};
static const struct field seed_pt_min_fields[] = {FIELD(FU_JET_SEED_PT_MIN_VALUE)};
static const struct field cone_r2_fields[] = {FIELD(FU_JET_CONE_R2_VALUE)};
static const struct field ht_jet_pt_min_fields[] = {FIELD(FU_JET_HT_JET_PT_MIN_VALUE)};
static const struct field ht_eta_max_fields[] = {FIELD(FU_JET_HT_ETA_MAX_VALUE)};
static const struct field region_enable_fields[] = {
    {"FU_JET_REGION_ENABLE_MASK(REGIONS)", 0u, REGIONS, FU_JET_REGION_ENABLE_MASK(REGIONS)}};
static const struct field flag_mask_fields[] = {FIELD(FU_JET_REGION_FLAG_MASK_VALUE)};
static const struct field offset_fields[] = {FIELD(FU_JET_OFFSET_ETA), FIELD(FU_JET_OFFSET_PHI)};
static const struct field control_fields[] = {FIELD(FU_JET_CONTROL_ENABLE), FIELD(FU_JET_CONTROL_COMMIT)};
static const struct field status_fields[] = {FIELD(FU_JET_STATUS_COMMIT_PENDING), FIELD(FU_JET_STATUS_EMPTY),
                                             FIELD(FU_JET_STATUS_IDLE), FIELD(FU_JET_STATUS_FILL_BANK)};
static const struct field config_id_fields[] = {FIELD(FU_JET_CONFIG_ID_REGIONS), FIELD(FU_JET_CONFIG_ID_KEPT),
                                                FIELD(FU_JET_CONFIG_ID_JETS),
                                                FIELD(FU_JET_CONFIG_ID_SEED_EXAMINE)};
static const struct field last_event_fields[] = {FIELD(FU_JET_LAST_EVENT_ID), FIELD(FU_JET_LAST_EVENT_JETS),
                                                 FIELD(FU_JET_LAST_EVENT_FLAGS)};
static const struct field last_met_fields[] = {FIELD(FU_JET_LAST_MET_MET), FIELD(FU_JET_LAST_MET_ANGLE)};
static const struct field last_ht_fields[] = {FIELD(FU_JET_LAST_HT_HT)};

static const struct reg staging_regs[] = {
    REG(FU_JET_TYPE_MASK, FU_JET_TYPE_MASK_RESET, type_mask_fields, RULE_NONE),
    REG(FU_JET_CANDIDATE_PT_MIN, FU_JET_CANDIDATE_PT_MIN_RESET, candidate_pt_min_fields, RULE_NONE),
    REG(FU_JET_SEED_PT_MIN, FU_JET_SEED_PT_MIN_RESET, seed_pt_min_fields, RULE_NONE),
    REG(FU_JET_CONE_R2, FU_JET_CONE_R2_RESET, cone_r2_fields, RULE_CONE_R2),
    REG(FU_JET_HT_JET_PT_MIN, FU_JET_HT_JET_PT_MIN_RESET, ht_jet_pt_min_fields, RULE_NONE),
    REG(FU_JET_HT_ETA_MAX, FU_JET_HT_ETA_MAX_RESET, ht_eta_max_fields, RULE_NONE),
    REG(FU_JET_REGION_ENABLE, FU_JET_REGION_ENABLE_RESET(REGIONS), region_enable_fields, RULE_NONE),
    REG(FU_JET_REGION_FLAG_MASK, FU_JET_REGION_FLAG_MASK_RESET, flag_mask_fields, RULE_NONE),
};

static const struct reg other_regs[] = {
    REG(FU_JET_CONTROL, FU_JET_CONTROL_RESET, control_fields, RULE_NONE),
    REG(FU_JET_STATUS, FU_JET_STATUS_RESET, status_fields, RULE_NONE),
    REG(FU_JET_CONFIG_ID, 0u, config_id_fields, RULE_NONE),
    REG(FU_JET_LAST_EVENT, 0u, last_event_fields, RULE_NONE),
    REG(FU_JET_LAST_MET, 0u, last_met_fields, RULE_NONE),
    REG(FU_JET_LAST_HT, 0u, last_ht_fields, RULE_NONE),
};

static struct reg region_regs[REGIONS];

static void build_region_regs(void) {
  for (unsigned region = 0; region < REGIONS; region++) {
    struct reg *reg = &region_regs[region];
    reg->name = "FU_JET_REGION_OFFSET(region)";
    reg->offset = FU_JET_REGION_OFFSET(region);
    reg->reset = FU_JET_REGION_OFFSET_RESET;
    reg->fields = offset_fields;
    reg->count = COUNT(offset_fields);
    reg->rule = RULE_PHI_OFFSET;
  }
}

/* -----------------------------------------------------------------------------
 * Staging writes
 * ----------------------------------------------------------------------------- */
/* A write whose strobes reach a checked field and whose resulting value
 * breaks its rule returns PSLVERR and changes nothing. Returns the value
 * held afterwards. */
static int refused(const struct reg *reg, unsigned result, unsigned strobes) {
  unsigned value;

  switch (reg->rule) {
  case RULE_CONE_R2:
    value = FU_JET_FIELD_GET(FU_JET_CONE_R2_VALUE, result);
    return (byte_mask(strobes) & FU_JET_CONE_R2_VALUE_MASK) != 0 &&
           (value < FU_JET_CONE_R2_MINIMUM || value > FU_JET_CONE_R2_MAXIMUM);
  case RULE_PHI_OFFSET:
    value = FU_JET_FIELD_GET(FU_JET_OFFSET_PHI, result);
    return (byte_mask(strobes) & FU_JET_OFFSET_PHI_MASK) != 0 && value > FU_JET_OFFSET_PHI_MAXIMUM;
  default:
    return 0;
  }
}

static unsigned stage_write(const struct reg *reg, unsigned held, unsigned data, unsigned strobes) {
  unsigned result = (held & ~byte_mask(strobes)) | (data & byte_mask(strobes) & all_fields(reg));

  if (refused(reg, result, strobes)) {
    write_error(reg->offset, data, strobes);
    return held;
  }
  write_reg(reg->offset, data, strobes);
  return result;
}

/* A value of every field that its rule takes */
static unsigned legal_value(const struct reg *reg, unsigned value) {
  unsigned cone;
  switch (reg->rule) {
  case RULE_CONE_R2:
    cone = FU_JET_FIELD_GET(FU_JET_CONE_R2_VALUE, value);
    if (cone < FU_JET_CONE_R2_MINIMUM || cone > FU_JET_CONE_R2_MAXIMUM) cone = FU_JET_CONE_R2_MAXIMUM - (cone & 0xFFu);
    return FU_JET_FIELD_PREP(FU_JET_CONE_R2_VALUE, cone);
  case RULE_PHI_OFFSET:
    return (value & FU_JET_OFFSET_ETA_MASK) |
           FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, FU_JET_FIELD_GET(FU_JET_OFFSET_PHI, value) % 1440u);
  default:
    return value & all_fields(reg);
  }
}

/* Each field alone at all ones and at a pattern, then the whole register,
 * every byte strobe alone, partial strobes and no strobe. Ends at the reset
 * value. */
static void sweep_staging(const struct reg *reg) {
  unsigned held = reg->reset;
  unsigned value;

  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    held = stage_write(reg, held, field->mask, 0xF);
    read_check(reg->offset, held);
    value = ((0x5A5A5A5Au >> (index & 1u)) & (field->mask >> field->shift)) << field->shift;
    held = stage_write(reg, held, legal_value(reg, value), 0xF);
    read_check(reg->offset, held);
  }

  held = stage_write(reg, held, 0xFFFFFFFFu, 0xF);
  read_check(reg->offset, held);
  held = stage_write(reg, held, legal_value(reg, 0), 0xF);
  read_check(reg->offset, held);
  for (unsigned strobes = 1; strobes < 16; strobes <<= 1) {
    held = stage_write(reg, held, 0xFFFFFFFFu, strobes);
    read_check(reg->offset, held);
  }
  held = stage_write(reg, held, 0x00000000u, 0x5);
  read_check(reg->offset, held);
  held = stage_write(reg, held, 0x00000000u, 0x0);
  read_check(reg->offset, held);
  held = stage_write(reg, held, 0x00000000u, 0xA);
  read_check(reg->offset, held);
  held = stage_write(reg, held, reg->reset, 0xF);
  read_check(reg->offset, held);
  require(held == reg->reset, reg->name);
}

/* CONE_R2 at and beyond its limits, also through byte 1 or byte 0 alone */
static void sweep_cone_r2(void) {
  const struct reg *reg = &staging_regs[3];
  static const unsigned values[] = {0u, FU_JET_CONE_R2_MINIMUM, FU_JET_CONE_R2_MAXIMUM, FU_JET_CONE_R2_MAXIMUM + 1u,
                                    FU_JET_CONE_R2_VALUE_MASK, 8403u, 0x3F00u, 0x00FFu};
  unsigned held = reg->reset;

  require(reg->offset == FU_JET_CONE_R2, "CONE_R2 position in staging_regs");
  for (unsigned index = 0; index < COUNT(values); index++) {
    for (unsigned strobes = 0; strobes < 16; strobes++) {
      held = stage_write(reg, held, values[index], strobes);
      read_check(reg->offset, held);
    }
  }
  /* Byte 1 alone brings the value to zero or above the maximum */
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_CONE_R2_VALUE, 0x0100u), 0x3);
  held = stage_write(reg, held, 0x00000000u, 0x2);
  held = stage_write(reg, held, 0x00003F00u, 0x2);
  read_check(reg->offset, held);
  held = stage_write(reg, held, 0x00000000u, 0x1);
  read_check(reg->offset, held);
  held = stage_write(reg, held, reg->reset, 0xF);
  read_check(reg->offset, held);
}

/* PHI_OFFSET at and beyond its maximum, also through byte 2 or byte 3 alone,
 * and ETA_OFFSET at its signed ends */
static void sweep_offset(const struct reg *reg) {
  static const unsigned phis[] = {0u, 1u, 719u, 1439u, 1440u, 2047u, 0x59Fu, 0x5A0u};
  static const int      etas[] = {0, 1, -1, 2047, -2048, 300, -300};
  unsigned              held = reg->reset;

  for (unsigned index = 0; index < COUNT(phis); index++) {
    unsigned data = FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, phis[index]) |
                    FU_JET_FIELD_PREP(FU_JET_OFFSET_ETA, etas[index % COUNT(etas)]);
    held = stage_write(reg, held, data, 0xF);
    read_check(reg->offset, held);
    require(FU_JET_FIELD_GET_SIGNED(FU_JET_OFFSET_ETA, data) == etas[index % COUNT(etas)], "ETA_OFFSET round trip");
  }
  /* 0x59F is 1439, so byte 3 alone takes 5 and refuses 6, and byte 2 alone
   * refuses 0xA0 */
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, 0x59Fu), 0xC);
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, 0x69Fu), 0x8);
  read_check(reg->offset, held);
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, 0x7A0u), 0x4);
  read_check(reg->offset, held);
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, 0x09Fu), 0x8);
  held = stage_write(reg, held, FU_JET_FIELD_PREP(FU_JET_OFFSET_PHI, 0x7FFu), 0x4);
  read_check(reg->offset, held);
  /* ETA_OFFSET bytes alone never meet the rule */
  held = stage_write(reg, held, 0xFFFFFFFFu, 0x3);
  read_check(reg->offset, held);
  held = stage_write(reg, held, 0xFFFFFFFFu, 0x0);
  held = stage_write(reg, held, 0xFFFFFFFFu, 0xF);
  read_check(reg->offset, held);
  held = stage_write(reg, held, reg->reset, 0xF);
  read_check(reg->offset, held);
}

/* -----------------------------------------------------------------------------
 * Reset values and access rules
 * ----------------------------------------------------------------------------- */
static void check_reset_values(void) {
  read_check(FU_JET_CONTROL, FU_JET_CONTROL_RESET);
  read_check(FU_JET_STATUS, FU_JET_STATUS_RESET);
  read_check(FU_JET_STICKY, 0);
  read_check(FU_JET_IRQ_ENABLE, 0);
  read_check(FU_JET_EVENT_COUNT, 0);
  read_check(FU_JET_DISCARD_COUNT, 0);
  read_check(FU_JET_CONFIG_ID, FU_JET_CONFIG_ID_VALUE(REGIONS, KEPT));
  read_check(FU_JET_LAST_EVENT, 0);
  read_check(FU_JET_LAST_MET, 0);
  read_check(FU_JET_LAST_HT, 0);
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    read_check(staging_regs[index].offset, staging_regs[index].reset);
    read_check(FU_JET_ACTIVE(staging_regs[index].offset), staging_regs[index].reset);
  }
  for (unsigned region = 0; region < REGIONS; region++) {
    read_check(region_regs[region].offset, region_regs[region].reset);
    read_check(FU_JET_ACTIVE(region_regs[region].offset), region_regs[region].reset);
  }
}

/* Writes to read-only registers return no error and change nothing. */
static void check_read_only(void) {
  static const unsigned read_only[] = {FU_JET_STATUS,    FU_JET_EVENT_COUNT, FU_JET_DISCARD_COUNT,
                                       FU_JET_CONFIG_ID, FU_JET_LAST_EVENT,  FU_JET_LAST_MET,
                                       FU_JET_LAST_HT};
  for (unsigned index = 0; index < COUNT(read_only); index++) {
    write_reg(read_only[index], 0xFFFFFFFFu, 0xF);
  }
  read_check(FU_JET_STATUS, FU_JET_STATUS_RESET);
  read_check(FU_JET_EVENT_COUNT, 0);
  read_check(FU_JET_DISCARD_COUNT, 0);
  read_check(FU_JET_CONFIG_ID, FU_JET_CONFIG_ID_VALUE(REGIONS, KEPT));
  read_check(FU_JET_LAST_EVENT, 0);
  read_check(FU_JET_LAST_MET, 0);
  read_check(FU_JET_LAST_HT, 0);
  for (unsigned index = 0; index < COUNT(staging_regs); index++) {
    write_reg(FU_JET_ACTIVE(staging_regs[index].offset), 0xFFFFFFFFu, 0xF);
    read_check(FU_JET_ACTIVE(staging_regs[index].offset), staging_regs[index].reset);
  }
  write_reg(FU_JET_ACTIVE(FU_JET_REGION_OFFSET(REGIONS - 1u)), 0x0000FFFFu, 0xF);
  read_check(FU_JET_ACTIVE(FU_JET_REGION_OFFSET(REGIONS - 1u)), FU_JET_REGION_OFFSET_RESET);
}

/* The words next to the ends of the map, inside registers and the region
 * slots at or above REGIONS are unmapped. */
static void check_unmapped(void) {
  static const unsigned beyond[] = {FU_JET_CONFIG_ID + 4u,
                                    FU_JET_LAST_EVENT - 4u,
                                    FU_JET_LAST_HT + 4u,
                                    FU_JET_TYPE_MASK - 4u,
                                    FU_JET_REGION_FLAG_MASK + 4u,
                                    FU_JET_REGION_OFFSET_BASE - 4u,
                                    FU_JET_ACTIVE(FU_JET_CONTROL),
                                    FU_JET_ACTIVE(FU_JET_LAST_HT),
                                    FU_JET_ACTIVE(FU_JET_TYPE_MASK) - 4u,
                                    FU_JET_ACTIVE(FU_JET_REGION_FLAG_MASK) + 4u,
                                    FU_JET_ACTIVE(FU_JET_REGION_OFFSET_BASE) - 4u,
                                    FU_JET_ACTIVE(FU_JET_REGION_OFFSET(FU_JET_REGION_SLOTS)),
                                    0x8000u + FU_JET_TYPE_MASK,
                                    0xFFFCu};
  for (unsigned index = 0; index < COUNT(beyond); index++) {
    read_error(beyond[index]);
    write_error(beyond[index], 0xFFFFFFFFu, 0xF);
  }
  for (unsigned region = REGIONS; region < FU_JET_REGION_SLOTS; region++) {
    read_error(FU_JET_REGION_OFFSET(region));
    write_error(FU_JET_REGION_OFFSET(region), 0, 0xF);
    read_error(FU_JET_ACTIVE(FU_JET_REGION_OFFSET(region)));
  }
  for (unsigned byte = 1; byte < 4; byte++) {
    read_error(FU_JET_CONTROL + byte);
    write_error(FU_JET_SEED_PT_MIN + byte, 0, 0xF);
    write_error(FU_JET_REGION_OFFSET(0) + byte, 0, 0xF);
    read_error(FU_JET_ACTIVE(FU_JET_REGION_OFFSET(REGIONS - 1u)) + byte);
  }
  read_check(FU_JET_SEED_PT_MIN, FU_JET_SEED_PT_MIN_RESET);
  read_check(FU_JET_REGION_OFFSET(0), FU_JET_REGION_OFFSET_RESET);
}

/* -----------------------------------------------------------------------------
 * COMMIT and the active copy
 * ----------------------------------------------------------------------------- */
/* Every staging register at a legal value that differs from its reset value
 * and from the other rounds */
static unsigned staging_pattern(const struct reg *reg, unsigned round) {
  unsigned value = 0;
  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    unsigned top = field->mask >> field->shift;
    unsigned part = ((0x9E3779B9u * (index + 1u + 7u * round + reg->offset)) >> 7) % top + 1u;
    value |= field->mask & (part << field->shift);
  }
  value = legal_value(reg, value);
  if (value == reg->reset) value ^= reg->fields[0].mask & (1u << reg->fields[0].shift);
  return value;
}

static const struct reg *all_staging(unsigned index) {
  return index < COUNT(staging_regs) ? &staging_regs[index] : &region_regs[index - COUNT(staging_regs)];
}

#define STAGING_COUNT (COUNT(staging_regs) + REGIONS)

static void stage_values(unsigned values[], unsigned round) {
  for (unsigned index = 0; index < STAGING_COUNT; index++) {
    const struct reg *reg = all_staging(index);
    values[index] = staging_pattern(reg, round);
    write_reg(reg->offset, values[index] | ~all_fields(reg), 0xF);
  }
}

static void check_copy(unsigned active, const unsigned values[]) {
  for (unsigned index = 0; index < STAGING_COUNT; index++) {
    unsigned offset = all_staging(index)->offset;
    read_check(active ? FU_JET_ACTIVE(offset) : offset, values[index]);
  }
}

/* Transfers are three cycles apart, so a read right after a write sees the
 * state of the third cycle after the write's edge. */
static void sweep_commit(void) {
  unsigned reset_values[STAGING_COUNT];
  unsigned values[STAGING_COUNT];
  unsigned next[STAGING_COUNT];

  for (unsigned index = 0; index < STAGING_COUNT; index++) reset_values[index] = all_staging(index)->reset;

  /* Idle commit, applied before the next transfer */
  stage_values(values, 1);
  check_copy(1, reset_values);
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_COMMIT_MASK, 0xE);
  read_check(FU_JET_CONTROL, 0);
  check_copy(1, reset_values);
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_COMMIT_MASK, 0x1);
  read_check(FU_JET_CONTROL, 0);
  read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK | FU_JET_STATUS_IDLE_MASK);
  check_copy(1, values);
  check_copy(0, values);
  write_reg(FU_JET_CONTROL, ~(FU_JET_CONTROL_ENABLE_MASK | FU_JET_CONTROL_COMMIT_MASK), 0xF);
  read_check(FU_JET_CONTROL, 0);

  /* ENABLE set, so the commit waits for a close that never comes */
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK, 0xE);
  read_check(FU_JET_CONTROL, 0);
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK, 0x1);
  read_check(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK);
  read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK);
  stage_values(next, 2);
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK | FU_JET_CONTROL_COMMIT_MASK, 0xF);
  read_check(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK | FU_JET_CONTROL_COMMIT_MASK);
  read_check(FU_JET_STATUS, FU_JET_STATUS_COMMIT_PENDING_MASK | FU_JET_STATUS_EMPTY_MASK);
  check_copy(1, values);

  /* Staging writes fail while the commit is pending, whatever the strobes
   * and whether or not the value is legal */
  for (unsigned index = 0; index < STAGING_COUNT; index++) {
    unsigned offset = all_staging(index)->offset;
    write_error(offset, ~next[index], 0xF);
    write_error(offset, next[index], index % 2u ? 0x0 : 0x8);
  }
  check_copy(0, next);
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK | FU_JET_CONTROL_COMMIT_MASK, 0xF);
  check_copy(1, values);

  /* ENABLE cleared with the edge ending cycle X, idle from X + 4 on, where
   * the commit applies */
  write_reg(FU_JET_CONTROL, 0, 0xF);
  read_check(FU_JET_STATUS, FU_JET_STATUS_COMMIT_PENDING_MASK | FU_JET_STATUS_EMPTY_MASK);
  read_check(FU_JET_CONTROL, 0);
  read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK | FU_JET_STATUS_IDLE_MASK);
  check_copy(1, next);
  check_copy(0, next);

  /* Back to the reset values in both copies */
  for (unsigned index = 0; index < STAGING_COUNT; index++) {
    write_reg(all_staging(index)->offset, reset_values[index], 0xF);
  }
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_COMMIT_MASK, 0xF);
  check_copy(1, reset_values);
}

/* -----------------------------------------------------------------------------
 * Events
 * ----------------------------------------------------------------------------- */
/* A candidate word of type 0 in region-local coordinates. A reserved value
 * other than zero makes the word out of range. */
struct word {
  unsigned region;
  unsigned pt;
  int      eta;
  int      phi;
  unsigned reserved;
};

#define CORDIC_STEPS 12
#define CORDIC_GAIN  39797LL
#define CORDIC_SHIFT 20
#define VECTOR_SHIFT 11
#define ANGLE_SHIFT  6
#define PHI_STEPS    1440
#define PHI_HALF     720
#define PHI_QUADRANT 360
#define PT_LIMIT     65535u
#define TRIG_ONE     32768

static const long long cordic_angles[CORDIC_STEPS] = {11520, 6801, 3593, 1824, 916, 458, 229, 115, 57, 29, 14, 7};

/* floor(value / 2^shift) */
static long long floor_shift(long long value, unsigned shift) {
  return value >= 0 ? value >> shift : -((-value + (1LL << shift) - 1) >> shift);
}

/* Only the quadrant axes, where every TRIG entry used is 0 or 32,768 */
static void axis_cos_sin(unsigned phi, long long *cosine, long long *sine) {
  static const long long cosines[4] = {TRIG_ONE, 0, -TRIG_ONE, 0};
  static const long long sines[4] = {0, TRIG_ONE, 0, -TRIG_ONE};
  require(phi % PHI_QUADRANT == 0 && phi < PHI_STEPS, "event candidate off a quadrant axis");
  *cosine = cosines[phi / PHI_QUADRANT % 4u];
  *sine = sines[phi / PHI_QUADRANT % 4u];
}

/* Magnitude and angle of (X, Y) by the datasheet's CORDIC. The components of
 * these events lie far inside the clamp. */
static int cordic(long long vector_x, long long vector_y, unsigned *magnitude, unsigned *angle) {
  long long x = vector_x < 0 ? -vector_x : vector_x;
  long long y = vector_y < 0 ? -vector_y : vector_y;
  long long z = 0;
  long long first;

  if (vector_x == 0 && vector_y == 0) {
    *magnitude = 0;
    *angle = 0;
    return 0;
  }
  for (unsigned step = 0; step < CORDIC_STEPS; step++) {
    long long next_x = y >= 0 ? x + floor_shift(y, step) : x - floor_shift(y, step);
    long long next_y = y >= 0 ? y - floor_shift(x, step) : y + floor_shift(x, step);
    z += y >= 0 ? cordic_angles[step] : -cordic_angles[step];
    x = next_x;
    y = next_y;
  }
  x = (x * CORDIC_GAIN + (1LL << (CORDIC_SHIFT - 1))) >> CORDIC_SHIFT;
  *magnitude = x > PT_LIMIT ? PT_LIMIT : (unsigned)x;
  first = floor_shift(z + (1LL << (ANGLE_SHIFT - 1)), ANGLE_SHIFT);
  first = first < 0 ? 0 : first > PHI_QUADRANT ? PHI_QUADRANT : first;
  if (vector_x >= 0 && vector_y >= 0) *angle = (unsigned)first;
  else if (vector_x < 0 && vector_y >= 0) *angle = (unsigned)(PHI_HALF - first);
  else if (vector_x < 0) *angle = (unsigned)(PHI_HALF + first);
  else *angle = (unsigned)((PHI_STEPS - first) % PHI_STEPS);
  return x > PT_LIMIT;
}

/* Region offsets are zero, so a kept candidate's phi_g is its phi mod 1,440
 * and its eta_g its eta. Any two kept candidates lie at least 128 steps apart
 * in eta or in phi, beyond every cone, so each one is a seed and the only constituent of its
 * own jet, and every jet passes the reset HT_JET_PT_MIN and HT_ETA_MAX. Out
 * of range words count for RANGE and ORDER only. SATURATE comes from HT, the
 * scalar sum or the MET magnitude. Returns the event flags and sets the
 * three LAST registers as the event leaves them. */
static unsigned event_registers(unsigned event_id, const struct word *words, unsigned count, unsigned *last_event,
                                unsigned *last_met, unsigned *last_ht) {
  unsigned  flags = 0;
  unsigned  jets = 0;
  unsigned  ht = 0;
  unsigned  scalar = 0;
  long long sum_x = 0;
  long long sum_y = 0;
  unsigned  magnitude;
  unsigned  angle;
  int       saturated;
  unsigned  previous[REGIONS];
  unsigned  received[REGIONS] = {0};
  unsigned  kept[REGIONS] = {0};

  for (unsigned index = 0; index < count; index++) {
    const struct word *word = &words[index];
    unsigned           phi = (unsigned)((word->phi % PHI_STEPS + PHI_STEPS) % PHI_STEPS);
    long long          cosine;
    long long          sine;

    require(word->region < REGIONS, "event region");
    if (received[word->region]++ > 0 && word->pt > previous[word->region]) {
      flags |= FU_JET_ERROR_BIT(FU_JET_ERROR_ORDER);
    }
    previous[word->region] = word->pt;
    if (word->reserved != 0) {
      flags |= FU_JET_ERROR_BIT(FU_JET_ERROR_RANGE);
      continue;
    }
    require(++kept[word->region] <= KEPT, "event kept candidates of a region");
    require(word->pt >= FU_JET_SEED_PT_MIN_RESET && word->pt >= FU_JET_HT_JET_PT_MIN_RESET, "event jet pT");
    axis_cos_sin(phi, &cosine, &sine);
    sum_x += (long long)word->pt * cosine;
    sum_y += (long long)word->pt * sine;
    jets++;
    scalar += word->pt;
  }
  require(jets <= FU_JET_JETS, "event jets");
  ht = scalar > PT_LIMIT ? PT_LIMIT : scalar;
  saturated = cordic(floor_shift(-sum_x, VECTOR_SHIFT), floor_shift(-sum_y, VECTOR_SHIFT), &magnitude, &angle);
  if (saturated || scalar > PT_LIMIT) flags |= FU_JET_ERROR_BIT(FU_JET_ERROR_SATURATE);

  *last_event = FU_JET_FIELD_PREP(FU_JET_LAST_EVENT_ID, event_id) | FU_JET_FIELD_PREP(FU_JET_LAST_EVENT_JETS, jets) |
                FU_JET_FIELD_PREP(FU_JET_LAST_EVENT_FLAGS, flags);
  *last_met = FU_JET_FIELD_PREP(FU_JET_LAST_MET_MET, magnitude) | FU_JET_FIELD_PREP(FU_JET_LAST_MET_ANGLE, angle);
  *last_ht = FU_JET_FIELD_PREP(FU_JET_LAST_HT_HT, ht);
  require(FU_JET_FIELD_GET(FU_JET_LAST_EVENT_ID, *last_event) == event_id, "LAST_EVENT ID round trip");
  require(FU_JET_FIELD_GET(FU_JET_LAST_EVENT_JETS, *last_event) == jets, "LAST_EVENT jets round trip");
  require(FU_JET_FIELD_GET(FU_JET_LAST_EVENT_FLAGS, *last_event) == flags, "LAST_EVENT flags round trip");
  require(FU_JET_FIELD_GET(FU_JET_LAST_MET_MET, *last_met) == magnitude, "LAST_MET MET round trip");
  require(FU_JET_FIELD_GET(FU_JET_LAST_MET_ANGLE, *last_met) == angle, "LAST_MET angle round trip");
  require(FU_JET_FIELD_GET(FU_JET_LAST_HT_HT, *last_ht) == ht, "LAST_HT round trip");
  return flags;
}

static void event_line(unsigned event_id, const struct word *words, unsigned count) {
  printf("EVENT %04x %u", event_id, count);
  for (unsigned index = 0; index < count; index++) {
    printf(" %u %u %d %d %u", words[index].region, words[index].pt, words[index].eta, words[index].phi,
           words[index].reserved);
  }
  printf("\n");
}

/* Each EVENT line asks for one accepted event, with empty frames on the
 * other regions, that closes 63 cycles after the slot of the next transfer,
 * and the transfers after it follow its output. The first event has one jet
 * at phi_g 1,080, so MET points at 360, with MET and HT above 32,767. The
 * second has jets at phi_g 0 and 360, the larger one at 360 and at full
 * scale, so the MET angle lies above 1,023 and the sums saturate, and an
 * out-of-range word of higher pT, so it flags RANGE, ORDER and SATURATE. The
 * third has up to eight jets at phi_g 0, 128 eta steps apart, as many as
 * REGIONS x KEPT allows. FILL_BANK is 1, 2, then 3. */
static void sweep_events(void) {
  const struct word first[] = {{REGIONS - 1u, 45620u, 0, -360, 0u}};
  const struct word second[] = {{0u, 200u, 3, 0, 0u}, {0u, 201u, 0, 0, 1u}, {REGIONS - 1u, PT_LIMIT, -5, 360, 0u}};
  struct word       third[8];
  const unsigned    third_count = REGIONS * KEPT < COUNT(third) ? REGIONS * KEPT : COUNT(third);
  const struct {
    unsigned           event_id;
    const struct word *words;
    unsigned           count;
  } events[] = {{0x9E37u, first, COUNT(first)}, {0x5AC1u, second, COUNT(second)}, {0x0F00u, third, third_count}};
  unsigned sticky = 0;
  unsigned last_event;
  unsigned last_met;
  unsigned last_ht;

  for (unsigned index = 0; index < COUNT(third); index++) {
    third[index] = (struct word){index % REGIONS, 1000u - 50u * index, 128 * (int)index - 448, 0, 0u};
  }
  write_reg(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK, 0xF);
  read_check(FU_JET_CONTROL, FU_JET_CONTROL_ENABLE_MASK);
  read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK | FU_JET_FIELD_PREP(FU_JET_STATUS_FILL_BANK, 0u));
  for (unsigned index = 0; index < COUNT(events); index++) {
    unsigned bank = (index + 1u) % 4u;
    event_line(events[index].event_id, events[index].words, events[index].count);
    sticky |= event_registers(events[index].event_id, events[index].words, events[index].count, &last_event,
                              &last_met, &last_ht);
    read_check(FU_JET_LAST_EVENT, last_event);
    read_check(FU_JET_LAST_MET, last_met);
    read_check(FU_JET_LAST_HT, last_ht);
    read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK | FU_JET_FIELD_PREP(FU_JET_STATUS_FILL_BANK, bank));
    require(FU_JET_FIELD_GET(FU_JET_STATUS_FILL_BANK, FU_JET_FIELD_PREP(FU_JET_STATUS_FILL_BANK, bank)) == bank,
            "STATUS FILL_BANK round trip");
    read_check(FU_JET_EVENT_COUNT, index + 1u);
    read_check(FU_JET_DISCARD_COUNT, 0);
    read_check(FU_JET_STICKY, sticky);
  }
  write_reg(FU_JET_STICKY, sticky, 0xF);
  read_check(FU_JET_STICKY, 0);

  /* FILL_BANK stays where the last accept edge left it */
  write_reg(FU_JET_CONTROL, 0, 0xF);
  read_check(FU_JET_CONTROL, 0);
  read_check(FU_JET_STATUS, FU_JET_STATUS_EMPTY_MASK | FU_JET_STATUS_IDLE_MASK |
                                FU_JET_FIELD_PREP(FU_JET_STATUS_FILL_BANK, COUNT(events) % 4u));
  read_check(FU_JET_LAST_EVENT, last_event);
  read_check(FU_JET_LAST_MET, last_met);
  read_check(FU_JET_LAST_HT, last_ht);
}

int main(int argc, char **argv) {
  (void)argv;
  if (argc != 1) {
    fprintf(stderr, "usage: regs_header\n");
    return 2;
  }
  build_region_regs();
  for (unsigned index = 0; index < COUNT(staging_regs); index++) check_fields(&staging_regs[index]);
  for (unsigned index = 0; index < COUNT(other_regs); index++) check_fields(&other_regs[index]);
  check_fields(&region_regs[0]);
  require(REGIONS >= FU_JET_REGIONS_MINIMUM && REGIONS <= FU_JET_REGIONS_MAXIMUM, "REGIONS");
  require(FU_JET_STATUS_RESET == (FU_JET_STATUS_EMPTY_MASK | FU_JET_STATUS_IDLE_MASK), "FU_JET_STATUS_RESET");
  require(FU_JET_ACTIVE(FU_JET_REGION_OFFSET(1)) == 0x0184u, "FU_JET_ACTIVE of a region");
  require(FU_JET_REGION_OFFSET(FU_JET_REGION_SLOTS) == FU_JET_ACTIVE_OFFSET, "FU_JET_REGION_SLOTS");
  require(FU_JET_ERROR_SATURATE + 1u == FU_JET_ERROR_COUNT, "FU_JET_ERROR_COUNT");
  require((FU_JET_ERROR_BIT(FU_JET_ERROR_CAPACITY) | FU_JET_ERROR_BIT(FU_JET_ERROR_RANGE) |
           FU_JET_ERROR_BIT(FU_JET_ERROR_FRAMING) | FU_JET_ERROR_BIT(FU_JET_ERROR_DISCARD) |
           FU_JET_ERROR_BIT(FU_JET_ERROR_ORDER) | FU_JET_ERROR_BIT(FU_JET_ERROR_REGION_FLAG) |
           FU_JET_ERROR_BIT(FU_JET_ERROR_SEED_LIMIT) | FU_JET_ERROR_BIT(FU_JET_ERROR_SATURATE)) ==
              FU_JET_STICKY_MASK,
          "FU_JET_ERROR_* distinct");
  require(FU_JET_REGION_FLAG_MASK_RESET ==
              (FU_JET_REGION_FLAG_BIT(FU_JET_REGION_FLAG_CAPACITY) | FU_JET_REGION_FLAG_BIT(FU_JET_REGION_FLAG_RANGE) |
               FU_JET_REGION_FLAG_BIT(FU_JET_REGION_FLAG_FRAMING) | FU_JET_REGION_FLAG_BIT(FU_JET_REGION_FLAG_DISCARD)),
          "FU_JET_REGION_FLAG_MASK_RESET");
  require(FU_JET_TYPE_MASK_RESET == FU_JET_TYPE_MASK_VALUE_MASK, "FU_JET_TYPE_MASK_RESET");
  require(FU_JET_TYPE_NEUTRAL_HADRON + 1u == FU_JET_TYPE_MASK_VALUE_WIDTH, "FU_JET_TYPE_*");
  require(FU_JET_CONE_R2_RESET >= FU_JET_CONE_R2_MINIMUM && FU_JET_CONE_R2_RESET <= FU_JET_CONE_R2_MAXIMUM,
          "FU_JET_CONE_R2_RESET");
  require(FU_JET_CONE_R2_MAXIMUM <= (FU_JET_CONE_R2_VALUE_MASK >> FU_JET_CONE_R2_VALUE_SHIFT), "CONE_R2 width");
  require(FU_JET_OFFSET_PHI_MAXIMUM <= (FU_JET_OFFSET_PHI_MASK >> FU_JET_OFFSET_PHI_SHIFT), "PHI_OFFSET width");
  require(FU_JET_FIELD_GET(FU_JET_CONFIG_ID_REGIONS, FU_JET_CONFIG_ID_VALUE(REGIONS, KEPT)) == REGIONS, "CONFIG_ID");

  check_reset_values();
  check_read_only();
  check_unmapped();
  for (unsigned index = 0; index < COUNT(staging_regs); index++) sweep_staging(&staging_regs[index]);
  sweep_cone_r2();
  sweep_staging(&region_regs[0]);
  sweep_staging(&region_regs[REGIONS - 1u]);
  for (unsigned region = 0; region < REGIONS; region++) sweep_offset(&region_regs[region]);
  sweep_irq_enable();
  sweep_commit();
  sweep_events();
  return failures == 0 ? 0 : 1;
}
