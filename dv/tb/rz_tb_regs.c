/* Register offsets and reset values from the software header, for the testbench */
#include <string.h>

#include "rz_scc_regs.h"

struct rz_tb_reg {
  const char *name;
  int offset;
  int has_reset;
  unsigned reset;
};

static const struct rz_tb_reg rz_tb_regs[] = {
    {"ID", RZ_SCC_ID_OFFSET, 1, RZ_SCC_ID_RESET},
    {"VERSION", RZ_SCC_VERSION_OFFSET, 1, RZ_SCC_VERSION_RESET},
    {"BUILD0", RZ_SCC_BUILD0_OFFSET, 0, 0},
    {"BUILD1", RZ_SCC_BUILD1_OFFSET, 0, 0},
    {"WCB_CTRL", RZ_SCC_WCB_CTRL_OFFSET, 1, RZ_SCC_WCB_CTRL_RESET},
    {"ERR_STATUS", RZ_SCC_ERR_STATUS_OFFSET, 1, RZ_SCC_ERR_STATUS_RESET},
    {"ERR_ADDR_LO", RZ_SCC_ERR_ADDR_LO_OFFSET, 1, RZ_SCC_ERR_ADDR_LO_RESET},
    {"ERR_ADDR_HI", RZ_SCC_ERR_ADDR_HI_OFFSET, 1, RZ_SCC_ERR_ADDR_HI_RESET},
    {"IRQ_ENABLE", RZ_SCC_IRQ_ENABLE_OFFSET, 1, RZ_SCC_IRQ_ENABLE_RESET},
};

static const struct rz_tb_reg *rz_tb_find(const char *name) {
  for (unsigned i = 0; i < sizeof(rz_tb_regs) / sizeof(rz_tb_regs[0]); i++) {
    if (strcmp(rz_tb_regs[i].name, name) == 0) return &rz_tb_regs[i];
  }
  return 0;
}

int rz_tb_reg_offset(const char *name) {
  const struct rz_tb_reg *reg = rz_tb_find(name);
  return reg ? reg->offset : -1;
}

int rz_tb_reg_has_reset(const char *name) {
  const struct rz_tb_reg *reg = rz_tb_find(name);
  return reg ? reg->has_reset : 0;
}

unsigned rz_tb_reg_reset(const char *name) {
  const struct rz_tb_reg *reg = rz_tb_find(name);
  return reg ? reg->reset : 0;
}
