/* =============================================================================
 * regs_header.c
 * APB scenario built from the software register header
 * ============================================================================= */
#include <stdio.h>
#include <stdlib.h>

#include "fu_regs.h"

/* Sizes of the build under test */
#ifndef EXPECTED_TRACKS
#define EXPECTED_TRACKS 30u
#endif
#ifndef EXPECTED_HADRONIC
#define EXPECTED_HADRONIC 20u
#endif
#ifndef EXPECTED_EM
#define EXPECTED_EM 15u
#endif
#ifndef EXPECTED_MUONS
#define EXPECTED_MUONS 4u
#endif

#define FIELD(name, is_signed) {#name, name##_SHIFT, name##_WIDTH, name##_MASK, is_signed}

struct field {
  const char *name;
  unsigned    shift;
  unsigned    width;
  unsigned    mask;
  int         is_signed;
};

struct reg {
  const char         *name;
  unsigned            offset;
  const struct field *fields;
  unsigned            count;
};

static const struct field offset_fields[] = {FIELD(FU_OFFSET_ETA, 1), FIELD(FU_OFFSET_PHI, 1)};
static const struct field geometry_fields[] = {FIELD(FU_GEOMETRY_CORE, 0), FIELD(FU_GEOMETRY_MARGIN, 0)};
static const struct field slack_fields[] = {FIELD(FU_SLACK_CYCLES, 0)};
static const struct field link_cut_fields[] = {FIELD(FU_LINK_CUT_CLUSTER, 0), FIELD(FU_LINK_CUT_MUON, 0)};
static const struct field track_select_fields[] = {FIELD(FU_TRACK_SELECT_QUALITY_MIN, 0),
                                                   FIELD(FU_TRACK_SELECT_VERTEX_SELECT, 0)};
static const struct field resolution_fields[] = {FIELD(FU_RESOLUTION_HADRONIC, 0), FIELD(FU_RESOLUTION_EM, 0)};
static const struct field eta_band_fields[] = {FIELD(FU_ETA_BAND_EDGE0, 1), FIELD(FU_ETA_BAND_EDGE1, 1)};
static const struct field z0_low_fields[] = {FIELD(FU_Z0_CUT_BAND0, 0), FIELD(FU_Z0_CUT_BAND1, 0)};
static const struct field z0_high_fields[] = {FIELD(FU_Z0_CUT_BAND2, 0)};
static const struct field cone_fields[] = {FIELD(FU_PUPPI_CONE, 0)};
static const struct field logistic_fields[] = {FIELD(FU_LOGISTIC_INDEX_BASE, 0), FIELD(FU_LOGISTIC_INDEX_SHIFT, 0)};
static const struct field weighted_fields[] = {FIELD(FU_WEIGHTED_PT_MIN_VALUE, 0)};

#define REG(name, fields) {#name, name, fields, sizeof(fields) / sizeof(fields[0])}

static const struct reg bank_regs[] = {
    REG(FU_TRACK_OFFSET, offset_fields), REG(FU_HADRONIC_OFFSET, offset_fields), REG(FU_EM_OFFSET, offset_fields),
    REG(FU_MUON_OFFSET, offset_fields),  REG(FU_ETA_GEOMETRY, geometry_fields),  REG(FU_PHI_GEOMETRY, geometry_fields),
    REG(FU_SLACK, slack_fields),
};

static const struct reg mode_regs[] = {
    REG(FU_LINK_CUT, link_cut_fields),     REG(FU_TRACK_SELECT, track_select_fields),
    REG(FU_RESOLUTION, resolution_fields), REG(FU_ETA_BAND, eta_band_fields),
    REG(FU_Z0_CUT_LOW, z0_low_fields),     REG(FU_Z0_CUT_HIGH, z0_high_fields),
    REG(FU_PUPPI_CONE, cone_fields),       REG(FU_LOGISTIC_INDEX, logistic_fields),
    REG(FU_WEIGHTED_PT_MIN, weighted_fields),
};

static unsigned failures;

/* -----------------------------------------------------------------------------
 * Scenario lines
 * ----------------------------------------------------------------------------- */
static void write_reg(unsigned address, unsigned data, unsigned strobes) {
  printf("W %04x %08x %x\n", address, data, strobes);
}

static void read_check(unsigned address, unsigned expected) { printf("R %04x %08x\n", address, expected); }

static void read_only(unsigned address) { printf("R %04x\n", address); }

static void require(int condition, const char *what) {
  if (!condition) {
    fprintf(stderr, "regs_header: %s\n", what);
    failures++;
  }
}

static unsigned all_fields(const struct reg *reg) {
  unsigned mask = 0;
  for (unsigned index = 0; index < reg->count; index++) mask |= reg->fields[index].mask;
  return mask;
}

static unsigned byte_mask(unsigned strobes) {
  unsigned mask = 0;
  for (unsigned byte = 0; byte < 4; byte++) {
    if (strobes >> byte & 1u) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

/* -----------------------------------------------------------------------------
 * Registers
 * ----------------------------------------------------------------------------- */
/* Each field alone at all ones, at a pattern and at a negative value where
 * signed, then the whole register, partial strobes, and zero. */
static void sweep_reg(unsigned address, const struct reg *reg) {
  unsigned value;
  unsigned held;

  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    require(field->mask == FU_FIELD_MASK(field->shift, field->width), field->name);
    write_reg(address, field->mask, 0xF);
    read_check(address, field->mask);
    value = (0x5A5A5A5Au >> (index & 1u)) & (field->mask >> field->shift);
    write_reg(address, value << field->shift, 0xF);
    read_check(address, value << field->shift);
    if (field->is_signed) {
      int negative = -(int)(1u << (field->width - 2u)) - 3;
      unsigned encoded = ((unsigned)negative << field->shift) & field->mask;
      require(((int)((encoded >> field->shift) ^ (1u << (field->width - 1u))) - (int)(1u << (field->width - 1u))) ==
                  negative,
              "signed field round trip");
      write_reg(address, encoded, 0xF);
      read_check(address, encoded);
    }
  }

  write_reg(address, 0xFFFFFFFFu, 0xF);
  read_check(address, all_fields(reg));
  write_reg(address, 0, 0xF);
  read_check(address, 0);

  held = 0;
  for (unsigned strobes = 1; strobes < 16; strobes <<= 1) {
    write_reg(address, 0xFFFFFFFFu, strobes);
    held |= byte_mask(strobes) & all_fields(reg);
    read_check(address, held);
  }
  write_reg(address, 0x00000000u, 0x5);
  held &= ~byte_mask(0x5);
  read_check(address, held);
  write_reg(address, 0x00000000u, 0x0);
  read_check(address, held);
  write_reg(address, 0, 0xF);
  read_check(address, 0);
}

static void sweep_bank_registers(unsigned bank) {
  for (unsigned index = 0; index < sizeof(bank_regs) / sizeof(bank_regs[0]); index++) {
    sweep_reg(FU_BANK_REG(bank, bank_regs[index].offset), &bank_regs[index]);
  }
  for (unsigned mode = 0; mode < FU_MODE_COUNT; mode++) {
    for (unsigned index = 0; index < sizeof(mode_regs) / sizeof(mode_regs[0]); index++) {
      sweep_reg(FU_MODE_REG(bank, mode, mode_regs[index].offset), &mode_regs[index]);
    }
  }
}

/* A working configuration, written through the field helpers. Bank 1 differs
 * from bank 0 in its cuts, so the events after the swap show which bank ran. */
static void program_bank(unsigned bank) {
  for (unsigned link = FU_LINK_TRACK; link <= FU_LINK_MUON; link++) {
    write_reg(FU_BANK_REG(bank, FU_LINK_OFFSET(link)),
              FU_FIELD_PREP(FU_OFFSET_ETA, 0) | FU_FIELD_PREP(FU_OFFSET_PHI, 0), 0xF);
  }
  write_reg(FU_BANK_REG(bank, FU_ETA_GEOMETRY),
            FU_FIELD_PREP(FU_GEOMETRY_CORE, 200) | FU_FIELD_PREP(FU_GEOMETRY_MARGIN, 40), 0xF);
  write_reg(FU_BANK_REG(bank, FU_PHI_GEOMETRY),
            FU_FIELD_PREP(FU_GEOMETRY_CORE, 160) | FU_FIELD_PREP(FU_GEOMETRY_MARGIN, 40), 0xF);
  write_reg(FU_BANK_REG(bank, FU_SLACK), FU_FIELD_PREP(FU_SLACK_CYCLES, 20 + bank), 0xF);
  for (unsigned mode = 0; mode < FU_MODE_COUNT; mode++) {
    write_reg(FU_MODE_REG(bank, mode, FU_LINK_CUT),
              FU_FIELD_PREP(FU_LINK_CUT_CLUSTER, 300 + 200 * bank + 50 * mode) | FU_FIELD_PREP(FU_LINK_CUT_MUON, 250),
              0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_TRACK_SELECT),
              FU_FIELD_PREP(FU_TRACK_SELECT_QUALITY_MIN, 1 + bank + mode) |
                  FU_FIELD_PREP(FU_TRACK_SELECT_VERTEX_SELECT, (mode + bank) & 1u),
              0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_RESOLUTION),
              FU_FIELD_PREP(FU_RESOLUTION_HADRONIC, 6 + 4 * mode) | FU_FIELD_PREP(FU_RESOLUTION_EM, 4 + 10 * bank),
              0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_ETA_BAND),
              FU_FIELD_PREP(FU_ETA_BAND_EDGE0, -120 + 20 * (int)mode) | FU_FIELD_PREP(FU_ETA_BAND_EDGE1, 90), 0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_Z0_CUT_LOW),
              FU_FIELD_PREP(FU_Z0_CUT_BAND0, 30 - 10 * bank) | FU_FIELD_PREP(FU_Z0_CUT_BAND1, 14), 0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_Z0_CUT_HIGH), FU_FIELD_PREP(FU_Z0_CUT_BAND2, 22), 0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_PUPPI_CONE), FU_FIELD_PREP(FU_PUPPI_CONE, 3000 + 1000 * bank), 0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_LOGISTIC_INDEX),
              FU_FIELD_PREP(FU_LOGISTIC_INDEX_BASE, 360 + 16 * mode) | FU_FIELD_PREP(FU_LOGISTIC_INDEX_SHIFT, 1 + bank),
              0xF);
    write_reg(FU_MODE_REG(bank, mode, FU_WEIGHTED_PT_MIN), FU_FIELD_PREP(FU_WEIGHTED_PT_MIN_VALUE, 3 + 5 * bank),
              0xF);
  }
}

/* -----------------------------------------------------------------------------
 * Tables
 * ----------------------------------------------------------------------------- */
/* Every entry of both tables, mode 3 included: bits above the entry width
 * are written and must read as zero, and a write without every strobe of
 * the entry must change nothing. */
static void sweep_tables(unsigned bank) {
  for (unsigned mode = 0; mode <= FU_MODE_RESERVED; mode++) {
    for (unsigned type = FU_GAIN_TYPE_HADRONIC; type <= FU_GAIN_TYPE_EM; type++) {
      for (unsigned bin = 0; bin < FU_GAIN_BINS; bin++) {
        unsigned address = FU_GAIN_ADDRESS(bank, mode, type, bin);
        unsigned gain = FU_GAIN_ONE - 48 + 13 * mode + 7 * type + 5 * bin + 9 * bank;
        require(address < FU_BANK_REG(bank, FU_GAIN_TABLE) + 4 * FU_GAIN_ENTRIES, "gain address");
        write_reg(address, gain | 0xFFFFF000u, FU_GAIN_STROBES | 0xCu);
        read_check(address, gain & FU_GAIN_MASK);
        if (bin == 3) {
          write_reg(address, 0x3FF, 0x1);
          write_reg(address, 0x3FF, 0x2);
          read_check(address, gain & FU_GAIN_MASK);
        }
      }
    }
  }
  for (unsigned mode = 0; mode <= FU_MODE_RESERVED; mode++) {
    for (unsigned index = 0; index < FU_LOGISTIC_INDICES; index++) {
      unsigned address = FU_LOGISTIC_ADDRESS(bank, mode, index);
      unsigned weight = (index * (2 + mode) / 3 + 7 * bank) & FU_LOGISTIC_MASK;
      if (index > 200) weight = 255 - (index & 7u);
      write_reg(address, weight | 0xABCDE00u, FU_LOGISTIC_STROBES);
      read_check(address, weight);
      if (index % 64 == 5) {
        write_reg(address, 0xFF, 0xE);
        read_check(address, weight);
      }
    }
  }
}

/* -----------------------------------------------------------------------------
 * Control and status
 * ----------------------------------------------------------------------------- */
static void sweep_control(void) {
  unsigned config_id = FU_FIELD_PREP(FU_CONFIG_ID_TRACKS, EXPECTED_TRACKS) |
                       FU_FIELD_PREP(FU_CONFIG_ID_HADRONIC, EXPECTED_HADRONIC) |
                       FU_FIELD_PREP(FU_CONFIG_ID_EM, EXPECTED_EM) | FU_FIELD_PREP(FU_CONFIG_ID_MUONS, EXPECTED_MUONS);

  require(FU_ERROR_OUTPUT_STALL + 1 == FU_ERROR_COUNT, "error count");
  require(FU_BANK_BASE(1) == FU_BANK1_BASE, "bank base");
  require(FU_GAIN_ENTRY(3, 1, 7) == FU_GAIN_ENTRIES - 1, "gain entries");
  require(FU_LOGISTIC_ENTRY(3, 255) == FU_LOGISTIC_ENTRIES - 1, "logistic entries");

  write_reg(FU_CONTROL, 0, 0xF);
  read_check(FU_CONTROL, 0);
  read_check(FU_STATUS, FU_STATUS_EMPTY_MASK);
  write_reg(FU_STICKY, FU_STICKY_MASK, 0xF);
  read_check(FU_STICKY, 0);
  read_check(FU_CONFIG_ID, config_id);
  write_reg(FU_CONFIG_ID, 0, 0xF);
  read_check(FU_CONFIG_ID, config_id);
  read_check(FU_EVENT_COUNT, 0);
  read_check(FU_DROP_COUNT, 0);
  read_check(FU_DISCARD_COUNT, 0);
  write_reg(FU_EVENT_COUNT, 0xFFFFFFFFu, 0xF);
  write_reg(FU_DROP_COUNT, 0xFFFFFFFFu, 0xF);
  write_reg(FU_DISCARD_COUNT, 0xFFFFFFFFu, 0xF);
  write_reg(FU_STATUS, 0xFFFFFFFEu, 0xF);
  read_check(FU_EVENT_COUNT, 0);
  read_check(FU_DROP_COUNT, 0);
  read_check(FU_DISCARD_COUNT, 0);
  read_check(FU_STATUS, FU_STATUS_EMPTY_MASK);

  write_reg(FU_IRQ_ENABLE, 0xFFFFFFFFu, 0xF);
  read_check(FU_IRQ_ENABLE, FU_IRQ_ENABLE_MASK);
  for (unsigned error = 0; error < FU_ERROR_COUNT; error++) {
    write_reg(FU_IRQ_ENABLE, FU_ERROR_BIT(error), 0xF);
    read_check(FU_IRQ_ENABLE, FU_ERROR_BIT(error));
  }
  write_reg(FU_IRQ_ENABLE, 0xFFFFFFFFu, 0x2);
  read_check(FU_IRQ_ENABLE, FU_IRQ_ENABLE_MASK & 0xFF00u);
  write_reg(FU_IRQ_ENABLE, FU_IRQ_ENABLE_MASK, 0xF);
  read_check(FU_IRQ_ENABLE, FU_IRQ_ENABLE_MASK);

  /* A swap while disabled and empty takes effect at once. */
  write_reg(FU_CONTROL, FU_CONTROL_SWAP_MASK, 0xF);
  read_check(FU_CONTROL, 0);
  read_check(FU_STATUS, FU_STATUS_ACTIVE_BANK_MASK | FU_STATUS_EMPTY_MASK);
  write_reg(FU_CONTROL, FU_CONTROL_SWAP_MASK, 0xE);
  read_check(FU_STATUS, FU_STATUS_ACTIVE_BANK_MASK | FU_STATUS_EMPTY_MASK);
  write_reg(FU_CONTROL, FU_CONTROL_SWAP_MASK, 0x1);
  read_check(FU_STATUS, FU_STATUS_EMPTY_MASK);
}

int main(int argc, char **argv) {
  (void)argv;
  if (argc != 1) {
    fprintf(stderr, "usage: regs_header\n");
    return 2;
  }
  sweep_control();
  for (unsigned bank = 0; bank < FU_BANK_COUNT; bank++) sweep_bank_registers(bank);
  for (unsigned bank = 0; bank < FU_BANK_COUNT; bank++) {
    sweep_tables(bank);
    program_bank(bank);
  }

  /* Enable on bank 0, then request the swap that bank 1 takes after the
   * first event closes. */
  write_reg(FU_CONTROL, FU_CONTROL_ENABLE_MASK, 0xF);
  read_check(FU_CONTROL, FU_CONTROL_ENABLE_MASK);
  read_check(FU_STATUS, FU_STATUS_EMPTY_MASK);
  read_only(FU_STICKY);
  return failures == 0 ? 0 : 1;
}
