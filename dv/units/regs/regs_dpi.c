/* Register header constants by name */

#include "../../../sw/gr_regs.h"

struct reg_entry {
  const char *name;
  long long value;
};

#define REG(name) {#name, (long long)(name)},

static const struct reg_entry reg_table[] = {
#include "../../../build/gen/regs/regs_names.inc"
};

/* Keep C linkage where the file is built as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int gr_regs_count(void) {
  return (int)(sizeof reg_table / sizeof reg_table[0]);
}

const char *gr_regs_name(int index) {
  return reg_table[index].name;
}

long long gr_regs_value(int index) {
  return reg_table[index].value;
}

#ifdef __cplusplus
}
#endif
