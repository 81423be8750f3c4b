/* Register table for the zr_csr testbench */
#include <string.h>

#include "zr_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef struct {
  const char *name;
  unsigned addr;
  int access;
  int flags;
  unsigned reset;
  unsigned bits;
} reg_row;

#define ZR_ROW(name, addr, access, flags, reset, bits) \
  {#name, addr, access, flags, reset, bits},

static reg_row rows[128];
static int row_count;

/* Expand the header's list for one lane count */
int zr_reg_count(int lanes) {
  const reg_row table[] = {ZR_REG_LIST(ZR_ROW, lanes)};
  row_count = (int)(sizeof(table) / sizeof(table[0]));
  memcpy(rows, table, sizeof(table));
  return row_count;
}

static const reg_row *row(int index) {
  static const reg_row none = {"none", 0xFFFFFFFFu, -1, 0, 0, 0};
  return (index >= 0 && index < row_count) ? &rows[index] : &none;
}

const char *zr_reg_name(int index) { return row(index)->name; }
unsigned zr_reg_addr(int index) { return row(index)->addr; }
int zr_reg_access(int index) { return row(index)->access; }
int zr_reg_flags(int index) { return row(index)->flags; }
unsigned zr_reg_reset(int index) { return row(index)->reset; }
unsigned zr_reg_bits(int index) { return row(index)->bits; }

#ifdef __cplusplus
}
#endif
