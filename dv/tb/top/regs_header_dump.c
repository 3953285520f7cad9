/* Register header dump */

#include <stdio.h>

#include "mk_regs.h"

struct reg_line {
  const char *name;
  unsigned offset;
  const char *access;
  unsigned reset;
  unsigned wmask;
};

#define REG(name, access) {#name, MK_##name, access, MK_##name##_RESET, MK_##name##_WMASK}

static const struct reg_line regs[] = {
    REG(ID, "RO"),
    REG(CONFIG, "RO"),
    REG(SCRATCH, "RW"),
    REG(VERSION, "RO"),
    REG(CODE_CTRL, "WO"),
    REG(CODE_SHAPE, "RWL"),
    REG(CODE_STATUS, "RO"),
    REG(CODE_PARAM, "RO"),
    REG(ERRORS, "W1C"),
    REG(IRQ_ENABLE, "RW"),
    REG(IRQ_STATUS, "RO"),
    REG(OVERRUN, "RO"),
    REG(FORCED, "RO"),
    REG(CREDIT_CAP, "RW"),
    REG(CREDIT, "RO"),
    REG(RESTORE, "RW"),
    REG(SW_WRITTEN, "RO"),
    REG(ADAPT_CTRL, "RW"),
    REG(WSTAT, "RC"),
    REG(WSTAT_LEVEL, "RO"),
    REG(STATS_LO, "RO"),
    REG(STATS_HI, "RC"),
    REG(STATS_LEVEL, "RO"),
    REG(SERVO_DROP, "RO"),
    REG(SERVO_MISS, "RO"),
    REG(ERASE_STAT, "RC"),
    REG(ERASE_LEVEL, "RO"),
};

/* Print one line per register: offset, access, reset value, writable bits, name */
int main(void) {
  for (unsigned i = 0; i < sizeof regs / sizeof regs[0]; i++) {
    printf("%04x %s %08x %08x %s\n", regs[i].offset, regs[i].access, regs[i].reset,
           regs[i].wmask, regs[i].name);
  }
  return 0;
}
