/* =============================================================================
 * fu_regs_scenario.h
 * Scenario lines shared by the block register header programs
 * ============================================================================= */
/* The program defines REGS(name), the macro of its register header with the
 * block's prefix, and REGS_PREFIX, that prefix as text, before this file. */
#include <stdio.h>

#define FIELD(name) {#name, name##_SHIFT, name##_WIDTH, name##_MASK}

#define COUNT(array) (sizeof(array) / sizeof(array[0]))

/* Value rule of a staging register, a block's own values above this one */
#define RULE_NONE 0

struct field {
  const char *name;
  unsigned    shift;
  unsigned    width;
  unsigned    mask;
};

struct reg {
  const char         *name;
  unsigned            offset;
  unsigned            reset;
  const struct field *fields;
  unsigned            count;
  int                 rule;
};

#define REG(name, reset, fields, rule) {#name, name, reset, fields, sizeof(fields) / sizeof(fields[0]), rule}

static unsigned failures;

/* -----------------------------------------------------------------------------
 * Scenario lines
 * ----------------------------------------------------------------------------- */
static void write_reg(unsigned address, unsigned data, unsigned strobes) {
  printf("W %04x %08x %x\n", address, data, strobes);
}

static void write_error(unsigned address, unsigned data, unsigned strobes) {
  printf("W %04x %08x %x ERR\n", address, data, strobes);
}

static void read_check(unsigned address, unsigned expected) { printf("R %04x %08x\n", address, expected); }

static void read_error(unsigned address) { printf("R %04x ERR\n", address); }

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

/* Masks match their shift and width, and fields of one register never overlap. */
static void check_fields(const struct reg *reg) {
  unsigned seen = 0;
  for (unsigned index = 0; index < reg->count; index++) {
    const struct field *field = &reg->fields[index];
    require(field->width >= 1 && field->shift + field->width <= 32, field->name);
    require(field->mask == REGS(FIELD_MASK)(field->shift, field->width), field->name);
    require((seen & field->mask) == 0, field->name);
    seen |= field->mask;
  }
  require((reg->offset & 3u) == 0, reg->name);
  require((reg->reset & ~all_fields(reg)) == 0, reg->name);
}

/* -----------------------------------------------------------------------------
 * Interrupt enables and STICKY
 * ----------------------------------------------------------------------------- */
static void sweep_irq_enable(void) {
  unsigned held = 0;
  unsigned bits = 0;

  for (unsigned error = 0; error < REGS(ERROR_COUNT); error++) {
    bits |= REGS(ERROR_BIT)(error);
    write_reg(REGS(IRQ_ENABLE), REGS(ERROR_BIT)(error), 0xF);
    read_check(REGS(IRQ_ENABLE), REGS(ERROR_BIT)(error));
  }
  require(bits == REGS(IRQ_ENABLE_MASK), REGS_PREFIX "IRQ_ENABLE_MASK");
  require(bits == REGS(STICKY_MASK), REGS_PREFIX "STICKY_MASK");
  write_reg(REGS(IRQ_ENABLE), 0xFFFFFFFFu, 0xF);
  read_check(REGS(IRQ_ENABLE), REGS(IRQ_ENABLE_MASK));
  write_reg(REGS(IRQ_ENABLE), 0, 0xF);
  for (unsigned strobes = 8; strobes != 0; strobes >>= 1) {
    write_reg(REGS(IRQ_ENABLE), 0xFFFFFFFFu, strobes);
    held |= byte_mask(strobes) & REGS(IRQ_ENABLE_MASK);
    read_check(REGS(IRQ_ENABLE), held);
  }
  write_reg(REGS(IRQ_ENABLE), 0, 0xE);
  read_check(REGS(IRQ_ENABLE), held);
  write_reg(REGS(IRQ_ENABLE), 0, 0x0);
  read_check(REGS(IRQ_ENABLE), held);
  write_reg(REGS(IRQ_ENABLE), 0, 0x1);
  read_check(REGS(IRQ_ENABLE), 0);

  /* Nothing is set without events, and a W1C write sets nothing. */
  write_reg(REGS(STICKY), 0xFFFFFFFFu, 0xF);
  read_check(REGS(STICKY), 0);
}
