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
    {"MAINT_CMD", RZ_SCC_MAINT_CMD_OFFSET, 1, RZ_SCC_MAINT_CMD_RESET},
    {"ERR_PORT", RZ_SCC_ERR_PORT_OFFSET, 1, RZ_SCC_ERR_PORT_RESET},
    {"ERR_CU", RZ_SCC_ERR_CU_OFFSET, 1, RZ_SCC_ERR_CU_RESET},
    {"ERR_STATUS", RZ_SCC_ERR_STATUS_OFFSET, 1, RZ_SCC_ERR_STATUS_RESET},
    {"ERR_ADDR_LO", RZ_SCC_ERR_ADDR_LO_OFFSET, 1, RZ_SCC_ERR_ADDR_LO_RESET},
    {"ERR_ADDR_HI", RZ_SCC_ERR_ADDR_HI_OFFSET, 1, RZ_SCC_ERR_ADDR_HI_RESET},
    {"IRQ_ENABLE", RZ_SCC_IRQ_ENABLE_OFFSET, 1, RZ_SCC_IRQ_ENABLE_RESET},
    {"EVT_PROMOTIONS", RZ_SCC_EVT_PROMOTIONS_OFFSET, 1, RZ_SCC_EVT_PROMOTIONS_RESET},
    {"EVT_DRAIN_CMDS", RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 1, RZ_SCC_EVT_DRAIN_CMDS_RESET},
    {"EVT_DET_EVICTIONS", RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 1, RZ_SCC_EVT_DET_EVICTIONS_RESET},
    {"EVT_CLEAR", RZ_SCC_EVT_CLEAR_OFFSET, 1, RZ_SCC_EVT_CLEAR_RESET},
};

/* Field masks that the tests write or poll */
static const struct {
  const char *name;
  unsigned mask;
} rz_tb_fields[] = {
    {"MAINT_CMD.FLUSH", RZ_SCC_MAINT_CMD_FLUSH_MASK},
    {"MAINT_CMD.INVALIDATE", RZ_SCC_MAINT_CMD_INVALIDATE_MASK},
    {"MAINT_CMD.BUSY", RZ_SCC_MAINT_CMD_BUSY_MASK},
    {"EVT_CLEAR.PROMOTIONS", RZ_SCC_EVT_CLEAR_PROMOTIONS_MASK},
    {"EVT_CLEAR.DRAIN_CMDS", RZ_SCC_EVT_CLEAR_DRAIN_CMDS_MASK},
    {"EVT_CLEAR.DET_EVICTIONS", RZ_SCC_EVT_CLEAR_DET_EVICTIONS_MASK},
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

int rz_tb_reg_count(void) { return (int)(sizeof(rz_tb_regs) / sizeof(rz_tb_regs[0])); }

const char *rz_tb_reg_name(int index) {
  if (index < 0 || index >= rz_tb_reg_count()) return "";
  return rz_tb_regs[index].name;
}

/* Zero for a name the header does not have, which no test accepts */
unsigned rz_tb_reg_field(const char *name) {
  for (unsigned i = 0; i < sizeof(rz_tb_fields) / sizeof(rz_tb_fields[0]); i++) {
    if (strcmp(rz_tb_fields[i].name, name) == 0) return rz_tb_fields[i].mask;
  }
  return 0;
}
