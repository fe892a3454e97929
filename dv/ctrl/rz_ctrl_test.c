/* Register-map test for rz_ctrl: operation list and reference model */
#include <stdint.h>
#include <stdio.h>

#include "svdpi.h"
#include "sw/rz_scc_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Default build, from the configuration table */
#define NUM_CU 16u
#define NUM_BANKS 8u
#define NUM_PORTS 4u
#define SYNC_SLOTS 4u
#define XBAR_DEPTH 1u
#define DET_ENTRIES 256u
#define WBQ_DEPTH 16u
#define ADDR_W 40u
#define NUM_SOURCES (2u * NUM_PORTS + NUM_BANKS)

enum { OP_READ = 0, OP_WRITE = 1, OP_ERROR = 2, OP_RESET = 3, OP_DONE = 4, OP_RESET_MID = 5 };
/* A reset ahead of an access: none, the setup phase sampled in reset, or the
 * access phase held through a reset of two cycles */
enum { RESET_NONE = 0, RESET_IN_SETUP = 1, RESET_IN_ACCESS = 2 };
enum { MAINT_IDLE = 0, MAINT_L1 = 1, MAINT_BANKS = 2 };
enum { EVT_PROMOTION = 0, EVT_DRAIN = 1, EVT_EVICT = 2, NUM_EVENTS = 3 };

#define ALL_CU ((1u << NUM_CU) - 1u)
#define ALL_BANKS ((1u << NUM_BANKS) - 1u)

typedef struct {
  int kind;
  uint32_t addr;
  uint32_t data;
  uint32_t strb;
  uint32_t prot;
  uint32_t sources; /* error sources pulsed in the access cycle */
  uint32_t flush_done; /* L1 flush-done pulses, same cycle */
  uint32_t bank_done;  /* bank maintenance-done pulses, same cycle */
  uint32_t events[NUM_EVENTS];       /* event pulses in the access cycle */
  uint32_t early_events[NUM_EVENTS]; /* in the setup cycle, so they meet the write at the counter */
  int reset;                         /* RESET_IN_SETUP or RESET_IN_ACCESS ahead of an access */
  int has_expect;                    /* a read whose value the list states */
  uint32_t expect;
} op_t;

/* Model state */
static uint32_t wcb_ctrl;
static uint32_t irq_enable;
static uint32_t status;
static uint32_t capture_port;
static uint32_t capture_bank;
static uint32_t capture_cu;
static uint64_t capture_addr;
static uint32_t err_port;
static uint32_t err_cu;
static int maint_state;
static int maint_invalidate;
static uint32_t l1_done;
static uint32_t banks_done;
static uint32_t counters[NUM_EVENTS];

/* Pulses the pending operation must cause */
static int expect_flush_reqs;
static int expect_bank_reqs;
static int expect_bank_invalidate;
static int expect_inval_reqs;

static op_t pending;
static int failures;
static int checks;
static int step;
static int random_left;
static uint32_t lfsr = 0x1234567u;

static uint32_t next_random(void) {
  lfsr ^= lfsr << 13;
  lfsr ^= lfsr >> 17;
  lfsr ^= lfsr << 5;
  return lfsr;
}

/* Address and CU that source s reports, shared with the testbench */
uint64_t rz_ctrl_source_addr(int source) {
  return 0x9A00000040ull + ((uint64_t)source << 12) + ((uint64_t)step << 6);
}

int rz_ctrl_source_cu(int source) { return (source * 7 + step) & 15; }

static void model_reset(void) {
  wcb_ctrl = RZ_SCC_WCB_CTRL_RESET;
  irq_enable = RZ_SCC_IRQ_ENABLE_RESET;
  status = RZ_SCC_ERR_STATUS_RESET;
  capture_port = 0;
  capture_bank = 0;
  capture_cu = 0;
  capture_addr = 0;
  err_port = RZ_SCC_ERR_PORT_RESET;
  err_cu = RZ_SCC_ERR_CU_RESET;
  maint_state = MAINT_IDLE;
  maint_invalidate = 0;
  l1_done = 0;
  banks_done = 0;
  counters[EVT_PROMOTION] = RZ_SCC_EVT_PROMOTIONS_RESET;
  counters[EVT_DRAIN] = RZ_SCC_EVT_DRAIN_CMDS_RESET;
  counters[EVT_EVICT] = RZ_SCC_EVT_DET_EVICTIONS_RESET;
}

static uint32_t ones(uint32_t value) {
  uint32_t count = 0;
  for (; value; value &= value - 1u) count++;
  return count;
}

static int mapped(uint32_t addr) {
  switch (addr) {
    case RZ_SCC_ID_OFFSET:
    case RZ_SCC_VERSION_OFFSET:
    case RZ_SCC_BUILD0_OFFSET:
    case RZ_SCC_BUILD1_OFFSET:
    case RZ_SCC_WCB_CTRL_OFFSET:
    case RZ_SCC_ERR_STATUS_OFFSET:
    case RZ_SCC_ERR_ADDR_LO_OFFSET:
    case RZ_SCC_ERR_ADDR_HI_OFFSET:
    case RZ_SCC_IRQ_ENABLE_OFFSET:
    case RZ_SCC_MAINT_CMD_OFFSET:
    case RZ_SCC_ERR_PORT_OFFSET:
    case RZ_SCC_ERR_CU_OFFSET:
    case RZ_SCC_EVT_PROMOTIONS_OFFSET:
    case RZ_SCC_EVT_DRAIN_CMDS_OFFSET:
    case RZ_SCC_EVT_DET_EVICTIONS_OFFSET:
    case RZ_SCC_EVT_CLEAR_OFFSET:
      return 1;
    default:
      return 0;
  }
}

static uint32_t event_offset(int e) {
  static const uint32_t offsets[NUM_EVENTS] = {
      RZ_SCC_EVT_PROMOTIONS_OFFSET, RZ_SCC_EVT_DRAIN_CMDS_OFFSET, RZ_SCC_EVT_DET_EVICTIONS_OFFSET};
  return offsets[e];
}

static uint32_t byte_mask(uint32_t strb) {
  uint32_t mask = 0;
  for (int byte = 0; byte < 4; byte++) {
    if (strb & (1u << byte)) mask |= 0xFFu << (8 * byte);
  }
  return mask;
}

static uint32_t model_read(uint32_t addr) {
  int valid = (status & 7u) != 0;
  switch (addr) {
    case RZ_SCC_ID_OFFSET:
      return RZ_SCC_ID_RESET;
    case RZ_SCC_VERSION_OFFSET:
      return RZ_SCC_VERSION_RESET;
    case RZ_SCC_BUILD0_OFFSET:
      return (NUM_CU << RZ_SCC_BUILD0_NUM_CU_SHIFT) | (NUM_BANKS << RZ_SCC_BUILD0_NUM_BANKS_SHIFT) |
             (SYNC_SLOTS << RZ_SCC_BUILD0_SYNC_SLOTS_SHIFT) |
             (XBAR_DEPTH << RZ_SCC_BUILD0_XBAR_DEPTH_SHIFT);
    case RZ_SCC_BUILD1_OFFSET:
      return (DET_ENTRIES << RZ_SCC_BUILD1_DET_ENTRIES_SHIFT) |
             (WBQ_DEPTH << RZ_SCC_BUILD1_WBQ_DEPTH_SHIFT) | (ADDR_W << RZ_SCC_BUILD1_ADDR_W_SHIFT);
    case RZ_SCC_WCB_CTRL_OFFSET:
      return wcb_ctrl;
    case RZ_SCC_ERR_STATUS_OFFSET:
      return status | (valid ? (capture_port << RZ_SCC_ERR_STATUS_PORT_SHIFT) |
                                   (capture_bank << RZ_SCC_ERR_STATUS_BANK_SHIFT) |
                                   (capture_cu << RZ_SCC_ERR_STATUS_CU_SHIFT)
                             : 0u);
    case RZ_SCC_ERR_ADDR_LO_OFFSET:
      return valid ? (uint32_t)capture_addr : 0u;
    case RZ_SCC_ERR_ADDR_HI_OFFSET:
      return valid ? (uint32_t)(capture_addr >> 32) & RZ_SCC_ERR_ADDR_HI_ADDR_MASK : 0u;
    case RZ_SCC_IRQ_ENABLE_OFFSET:
      return irq_enable;
    case RZ_SCC_MAINT_CMD_OFFSET:
      return maint_state != MAINT_IDLE ? RZ_SCC_MAINT_CMD_BUSY_MASK : 0u;
    case RZ_SCC_ERR_PORT_OFFSET:
      return err_port;
    case RZ_SCC_ERR_CU_OFFSET:
      return err_cu;
    case RZ_SCC_EVT_PROMOTIONS_OFFSET:
      return counters[EVT_PROMOTION];
    case RZ_SCC_EVT_DRAIN_CMDS_OFFSET:
      return counters[EVT_DRAIN];
    case RZ_SCC_EVT_DET_EVICTIONS_OFFSET:
      return counters[EVT_EVICT];
    default:
      return 0;
  }
}

/* A write first, then the errors of the same cycle, which win over a clear */
static void model_apply(const op_t *op) {
  uint32_t event_clear = 0;
  expect_flush_reqs = 0;
  expect_bank_reqs = 0;
  expect_bank_invalidate = 0;
  expect_inval_reqs = 0;
  if (op->kind == OP_WRITE && mapped(op->addr) && (op->prot & 1u)) {
    uint32_t mask = byte_mask(op->strb);
    uint32_t command = op->data & (RZ_SCC_MAINT_CMD_FLUSH_MASK | RZ_SCC_MAINT_CMD_INVALIDATE_MASK);
    if (op->addr == RZ_SCC_MAINT_CMD_OFFSET && (op->strb & 1u) && command != 0 &&
        maint_state == MAINT_IDLE) {
      maint_state = MAINT_L1;
      maint_invalidate = (op->data & RZ_SCC_MAINT_CMD_INVALIDATE_MASK) != 0;
      l1_done = 0;
      expect_flush_reqs = 1;
    }
    if (op->addr == RZ_SCC_ERR_PORT_OFFSET) err_port &= ~(op->data & mask);
    if (op->addr == RZ_SCC_ERR_CU_OFFSET) err_cu &= ~(op->data & mask);
    if (op->addr == RZ_SCC_EVT_CLEAR_OFFSET && (op->strb & 1u)) event_clear = op->data & 7u;
    for (int e = 0; e < NUM_EVENTS; e++) {
      if (op->addr == event_offset(e)) counters[e] = (counters[e] & ~mask) | (op->data & mask);
    }
    if (op->addr == RZ_SCC_WCB_CTRL_OFFSET) {
      mask &= RZ_SCC_WCB_CTRL_HIGH_WATER_MASK | RZ_SCC_WCB_CTRL_AGE_LIMIT_MASK;
      wcb_ctrl = (wcb_ctrl & ~mask) | (op->data & mask);
    } else if (op->addr == RZ_SCC_IRQ_ENABLE_OFFSET) {
      mask &= 7u;
      irq_enable = (irq_enable & ~mask) | (op->data & mask);
    } else if (op->addr == RZ_SCC_ERR_STATUS_OFFSET) {
      status &= ~(op->data & mask & RZ_SCC_ERR_STATUS_W1C_MASK);
    }
  }
  if (op->sources != 0) {
    uint32_t rd = op->sources & ((1u << NUM_PORTS) - 1u);
    uint32_t wr = (op->sources >> NUM_PORTS) & ((1u << NUM_PORTS) - 1u);
    uint32_t amo = op->sources >> (2u * NUM_PORTS);
    int several = (op->sources & (op->sources - 1u)) != 0;
    if ((status & 7u) == 0) {
      int first = 0;
      while (!(op->sources & (1u << first))) first++;
      capture_addr = rz_ctrl_source_addr(first) & ((1ull << ADDR_W) - 1u);
      capture_port = 0;
      capture_bank = 0;
      capture_cu = 0;
      if ((uint32_t)first < 2u * NUM_PORTS) {
        capture_port = (uint32_t)first % NUM_PORTS;
      } else {
        capture_bank = (uint32_t)first - 2u * NUM_PORTS;
        capture_cu = (uint32_t)rz_ctrl_source_cu(first);
      }
      if (several) status |= RZ_SCC_ERR_STATUS_MULTI_MASK;
    } else {
      status |= RZ_SCC_ERR_STATUS_MULTI_MASK;
    }
    if (rd) status |= RZ_SCC_ERR_STATUS_RD_ERR_MASK;
    if (wr) status |= RZ_SCC_ERR_STATUS_WR_ERR_MASK;
    if (amo) status |= RZ_SCC_ERR_STATUS_AMO_ERR_MASK;
    err_port |= rd << RZ_SCC_ERR_PORT_AXI_RD_SHIFT;
    err_port |= wr << RZ_SCC_ERR_PORT_AXI_WR_SHIFT;
    for (uint32_t bank = 0; bank < NUM_BANKS; bank++) {
      if (amo & (1u << bank)) err_cu |= 1u << rz_ctrl_source_cu((int)(2u * NUM_PORTS + bank));
    }
  }

  /* Maintenance sequence */
  if (maint_state == MAINT_L1) {
    l1_done |= op->flush_done;
    if (l1_done == ALL_CU) {
      maint_state = MAINT_BANKS;
      banks_done = 0;
      expect_bank_reqs = 1;
      expect_bank_invalidate = maint_invalidate;
    }
  } else if (maint_state == MAINT_BANKS) {
    banks_done |= op->bank_done;
    if (banks_done == ALL_BANKS) {
      maint_state = MAINT_IDLE;
      expect_inval_reqs = maint_invalidate;
    }
  }

  /* Event counters wrap. A clear or a preset replaces the old count only, and
   * events that reach the counter with it are added on top. */
  for (int e = 0; e < NUM_EVENTS; e++) {
    if (event_clear & (1u << e)) counters[e] = 0;
    counters[e] += ones(op->events[e]) + ones(op->early_events[e]);
  }
}

static op_t make(int kind, uint32_t addr, uint32_t data, uint32_t strb, uint32_t prot,
                 uint32_t sources) {
  op_t op;
  op.kind = kind;
  op.addr = addr;
  op.data = data;
  op.strb = strb;
  op.prot = prot;
  op.sources = sources;
  op.flush_done = 0;
  op.bank_done = 0;
  for (int e = 0; e < NUM_EVENTS; e++) {
    op.events[e] = 0;
    op.early_events[e] = 0;
  }
  op.reset = RESET_NONE;
  op.has_expect = 0;
  op.expect = 0;
  return op;
}

static op_t with_pulses(op_t op, uint32_t flush_done, uint32_t bank_done, uint32_t promotions,
                        uint32_t drains, uint32_t evictions) {
  op.flush_done = flush_done;
  op.bank_done = bank_done;
  op.events[EVT_PROMOTION] = promotions;
  op.events[EVT_DRAIN] = drains;
  op.events[EVT_EVICT] = evictions;
  return op;
}

static op_t with_early(op_t op) {
  for (int e = 0; e < NUM_EVENTS; e++) {
    op.early_events[e] = op.events[e];
    op.events[e] = 0;
  }
  return op;
}

static op_t with_early_pulses(op_t op, uint32_t promotions, uint32_t drains, uint32_t evictions) {
  op.early_events[EVT_PROMOTION] = promotions;
  op.early_events[EVT_DRAIN] = drains;
  op.early_events[EVT_EVICT] = evictions;
  return op;
}

static op_t with_reset(op_t op, int reset) {
  op.reset = reset;
  return op;
}

static op_t expecting(op_t op, uint32_t value) {
  op.has_expect = 1;
  op.expect = value;
  return op;
}

#define RD(a) make(OP_READ, (a), 0, 0, 1, 0)
#define WR(a, d) make(OP_WRITE, (a), (d), 0xF, 1, 0)
#define WRS(a, d, s) make(OP_WRITE, (a), (d), (s), 1, 0)
#define WRU(a, d) make(OP_WRITE, (a), (d), 0xF, 0, 0)
#define ERR(s) make(OP_ERROR, 0, 0, 0, 0, (s))
#define SRC_RD(p) (1u << (p))
#define SRC_WR(p) (1u << (NUM_PORTS + (p)))
#define SRC_AMO(b) (1u << (2u * NUM_PORTS + (b)))
#define L1_DONE(m) with_pulses(ERR(0), (m), 0, 0, 0, 0)
#define BANK_DONE(m) with_pulses(ERR(0), 0, (m), 0, 0, 0)
#define EVENTS(p, d, e) with_pulses(ERR(0), 0, 0, (p), (d), (e))
#define EARLY(op) with_early(op)
#define EARLY_PULSES(op, p, d, e) with_early_pulses((op), (p), (d), (e))
#define RDX(a, v) expecting(RD(a), (v))
#define AFTER_RESET_IN_SETUP(op) with_reset((op), RESET_IN_SETUP)
#define AFTER_RESET_IN_ACCESS(op) with_reset((op), RESET_IN_ACCESS)
#define RESET_MID(a, d) make(OP_RESET_MID, (a), (d), 0xF, 1, 0)
#define MAINT RZ_SCC_MAINT_CMD_OFFSET
#define FLUSH RZ_SCC_MAINT_CMD_FLUSH_MASK
#define INVAL RZ_SCC_MAINT_CMD_INVALIDATE_MASK

static const op_t directed[] = {
    /* Reset values */
    RD(RZ_SCC_ID_OFFSET), RD(RZ_SCC_VERSION_OFFSET), RD(RZ_SCC_BUILD0_OFFSET),
    RD(RZ_SCC_BUILD1_OFFSET), RD(RZ_SCC_WCB_CTRL_OFFSET), RD(RZ_SCC_ERR_STATUS_OFFSET),
    RD(RZ_SCC_ERR_ADDR_LO_OFFSET), RD(RZ_SCC_ERR_ADDR_HI_OFFSET), RD(RZ_SCC_IRQ_ENABLE_OFFSET),
    RD(MAINT), RD(RZ_SCC_ERR_PORT_OFFSET), RD(RZ_SCC_ERR_CU_OFFSET),
    RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), RD(RZ_SCC_EVT_CLEAR_OFFSET),
    /* Unmapped and misaligned offsets */
    RD(0x040), RD(0x044), RD(0xFFC), RD(0x001), RD(0x015), RD(0x026), RD(0x03E), WR(0x040, 1),
    WR(0x016, 1), WR(0x031, 7),
    /* Maintenance: refused and strobed-off writes start nothing */
    WRU(MAINT, FLUSH), RD(MAINT), WRS(MAINT, FLUSH | INVAL, 0xE), RD(MAINT), WR(MAINT, 0), RD(MAINT),
    /* Flush, with a write while busy ignored, then the L1s and banks answering in parts */
    WR(MAINT, FLUSH), RD(MAINT), WR(MAINT, INVAL), RD(MAINT), L1_DONE(0x00FF), RD(MAINT),
    L1_DONE(0x0100), L1_DONE(0xFE00), RD(MAINT), BANK_DONE(0x0F), RD(MAINT), BANK_DONE(0xF0),
    RD(MAINT),
    /* Invalidate-all, and both bits at once */
    WR(MAINT, INVAL), L1_DONE(ALL_CU), BANK_DONE(ALL_BANKS), RD(MAINT),
    WR(MAINT, FLUSH | INVAL), RD(MAINT), L1_DONE(ALL_CU), RD(MAINT), BANK_DONE(ALL_BANKS),
    RD(MAINT),
    /* A reset abandons a command */
    WR(MAINT, FLUSH), L1_DONE(ALL_CU), make(OP_RESET, 0, 0, 0, 0, 0), RD(MAINT), WR(MAINT, INVAL),
    L1_DONE(ALL_CU), BANK_DONE(ALL_BANKS), RD(MAINT),
    /* Event counters, clears and read-only writes */
    EVENTS(0x81, 0x01, 0xFF), RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), EVENTS(0xFF, 0xFF, 0x10), WR(RZ_SCC_EVT_PROMOTIONS_OFFSET, 0),
    RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), WRU(RZ_SCC_EVT_CLEAR_OFFSET, 7),
    RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET), WRS(RZ_SCC_EVT_CLEAR_OFFSET, 7, 0xE),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), WR(RZ_SCC_EVT_CLEAR_OFFSET, RZ_SCC_EVT_CLEAR_DRAIN_CMDS_MASK),
    RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), RD(RZ_SCC_EVT_CLEAR_OFFSET),
    with_pulses(WR(RZ_SCC_EVT_CLEAR_OFFSET, 7), 0, 0, 0x3, 0x1, 0x80),
    RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), WR(RZ_SCC_EVT_CLEAR_OFFSET, 7),
    /* Presets, by byte, refused, and with events meeting the write at the counter */
    WR(RZ_SCC_EVT_PROMOTIONS_OFFSET, 0xFFFFFFFE), EVENTS(0x07, 0, 0), RD(RZ_SCC_EVT_PROMOTIONS_OFFSET),
    WRS(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 0xA5C3B4D2, 0x5), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    WRS(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 0x12345678, 0xA), RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET),
    WRU(RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 0x55), RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET),
    EARLY(with_pulses(WR(RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 0xFFFFFFFD), 0, 0, 0x1, 0x3, 0xF)),
    RD(RZ_SCC_EVT_DET_EVICTIONS_OFFSET), RD(RZ_SCC_EVT_PROMOTIONS_OFFSET),
    with_pulses(WR(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 0xFFFFFFFF), 0, 0, 0, 0x81, 0),
    RD(RZ_SCC_EVT_DRAIN_CMDS_OFFSET), EARLY(with_pulses(WR(RZ_SCC_EVT_CLEAR_OFFSET, 1), 0, 0, 0x3, 0, 0)),
    RD(RZ_SCC_EVT_PROMOTIONS_OFFSET), WR(RZ_SCC_EVT_CLEAR_OFFSET, 7),
    /* Writes and clears in the cycle events arrive. The expected values are
     * those of the interface specification's Event counters section: events
     * of the setup phase are added to the written value, and events of the
     * access phase are counted at the next edge. */
    WR(RZ_SCC_EVT_CLEAR_OFFSET, 7),
    EARLY_PULSES(WR(RZ_SCC_EVT_PROMOTIONS_OFFSET, 0xFFFFFFFE), 0x07, 0, 0),
    RDX(RZ_SCC_EVT_PROMOTIONS_OFFSET, 0x00000001),
    with_pulses(WR(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 0xFFFFFFFE), 0, 0, 0, 0x07, 0),
    RDX(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 0x00000001),
    EARLY_PULSES(with_pulses(WRS(RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 0x000000FF, 0x1), 0, 0, 0, 0, 0x30),
                 0, 0, 0x01),
    RDX(RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 0x00000102),
    EARLY_PULSES(with_pulses(WR(RZ_SCC_EVT_CLEAR_OFFSET, 3), 0, 0, 0x01, 0x80, 0x01), 0x03, 0x40,
                 0),
    RDX(RZ_SCC_EVT_PROMOTIONS_OFFSET, 3), RDX(RZ_SCC_EVT_DRAIN_CMDS_OFFSET, 2),
    RDX(RZ_SCC_EVT_DET_EVICTIONS_OFFSET, 0x00000103), WR(RZ_SCC_EVT_CLEAR_OFFSET, 7),
    /* Per-port and per-CU error bits */
    ERR(SRC_RD(2)), RD(RZ_SCC_ERR_PORT_OFFSET), ERR(SRC_WR(1) | SRC_AMO(5) | SRC_AMO(0)),
    RD(RZ_SCC_ERR_PORT_OFFSET), RD(RZ_SCC_ERR_CU_OFFSET), WRS(RZ_SCC_ERR_PORT_OFFSET, 0xFFFF, 0x1),
    RD(RZ_SCC_ERR_PORT_OFFSET), WRU(RZ_SCC_ERR_CU_OFFSET, 0xFFFF), RD(RZ_SCC_ERR_CU_OFFSET),
    make(OP_WRITE, RZ_SCC_ERR_PORT_OFFSET, 0xFFFF, 0xF, 1, SRC_WR(1)), RD(RZ_SCC_ERR_PORT_OFFSET),
    WR(RZ_SCC_ERR_PORT_OFFSET, 0xFFFF), WR(RZ_SCC_ERR_CU_OFFSET, 0xFFFF), RD(RZ_SCC_ERR_CU_OFFSET),
    WR(RZ_SCC_ERR_STATUS_OFFSET, 0xF),
    /* Reset in the access phase of a write, then an access at once */
    RESET_MID(RZ_SCC_WCB_CTRL_OFFSET, 0x00030002), RD(RZ_SCC_WCB_CTRL_OFFSET),
    RESET_MID(MAINT, FLUSH), RD(MAINT), RESET_MID(RZ_SCC_IRQ_ENABLE_OFFSET, 7),
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00000009), RD(RZ_SCC_IRQ_ENABLE_OFFSET),
    /* WCB_CTRL, strobes, clamping, privilege and read-only targets */
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x0ABCFFF0), RD(RZ_SCC_WCB_CTRL_OFFSET),
    WRS(RZ_SCC_WCB_CTRL_OFFSET, 0xFFFF0003, 0x1), RD(RZ_SCC_WCB_CTRL_OFFSET),
    WRS(RZ_SCC_WCB_CTRL_OFFSET, 0x12340000, 0xC), RD(RZ_SCC_WCB_CTRL_OFFSET),
    WRS(RZ_SCC_WCB_CTRL_OFFSET, 0x56000000, 0x8), RD(RZ_SCC_WCB_CTRL_OFFSET),
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x0000001F), RD(RZ_SCC_WCB_CTRL_OFFSET),
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00000011), WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00000010),
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00000000), WRU(RZ_SCC_WCB_CTRL_OFFSET, 0x00200007),
    RD(RZ_SCC_WCB_CTRL_OFFSET), WRS(RZ_SCC_WCB_CTRL_OFFSET, 0xFFFFFFFF, 0x0),
    RD(RZ_SCC_WCB_CTRL_OFFSET), WR(RZ_SCC_ID_OFFSET, 0), RD(RZ_SCC_ID_OFFSET),
    WR(RZ_SCC_BUILD0_OFFSET, 0), RD(RZ_SCC_BUILD0_OFFSET),
    /* IRQ_ENABLE */
    WR(RZ_SCC_IRQ_ENABLE_OFFSET, 0xFFFFFFFF), RD(RZ_SCC_IRQ_ENABLE_OFFSET),
    WR(RZ_SCC_IRQ_ENABLE_OFFSET, 0), WRU(RZ_SCC_IRQ_ENABLE_OFFSET, 7),
    RD(RZ_SCC_IRQ_ENABLE_OFFSET),
    /* First error capture and later errors */
    ERR(SRC_RD(2)), RD(RZ_SCC_ERR_STATUS_OFFSET), RD(RZ_SCC_ERR_ADDR_LO_OFFSET),
    RD(RZ_SCC_ERR_ADDR_HI_OFFSET), WR(RZ_SCC_IRQ_ENABLE_OFFSET, 2), WR(RZ_SCC_IRQ_ENABLE_OFFSET, 1),
    ERR(SRC_WR(1)), RD(RZ_SCC_ERR_STATUS_OFFSET), RD(RZ_SCC_ERR_ADDR_LO_OFFSET),
    WRU(RZ_SCC_ERR_STATUS_OFFSET, 0xF), RD(RZ_SCC_ERR_STATUS_OFFSET),
    WRS(RZ_SCC_ERR_STATUS_OFFSET, 0x1, 0x2), RD(RZ_SCC_ERR_STATUS_OFFSET),
    WR(RZ_SCC_ERR_STATUS_OFFSET, 0x1), RD(RZ_SCC_ERR_STATUS_OFFSET),
    RD(RZ_SCC_ERR_ADDR_LO_OFFSET), WR(RZ_SCC_ERR_STATUS_OFFSET, 0xA),
    RD(RZ_SCC_ERR_STATUS_OFFSET), RD(RZ_SCC_ERR_ADDR_LO_OFFSET), RD(RZ_SCC_ERR_ADDR_HI_OFFSET),
    WR(RZ_SCC_IRQ_ENABLE_OFFSET, 4), ERR(SRC_AMO(5)), RD(RZ_SCC_ERR_STATUS_OFFSET),
    RD(RZ_SCC_ERR_ADDR_LO_OFFSET), RD(RZ_SCC_ERR_ADDR_HI_OFFSET), WR(RZ_SCC_ERR_STATUS_OFFSET, 0xF),
    /* Several errors in one cycle, lowest source wins */
    ERR(SRC_AMO(1) | SRC_WR(0) | SRC_RD(3)), RD(RZ_SCC_ERR_STATUS_OFFSET),
    RD(RZ_SCC_ERR_ADDR_LO_OFFSET), WR(RZ_SCC_ERR_STATUS_OFFSET, 0xF),
    ERR(SRC_AMO(7) | SRC_WR(2)), RD(RZ_SCC_ERR_STATUS_OFFSET), WR(RZ_SCC_ERR_STATUS_OFFSET, 0xF),
    ERR(SRC_AMO(6) | SRC_AMO(3)), RD(RZ_SCC_ERR_STATUS_OFFSET),
    /* A clear in the same cycle as a new error */
    make(OP_WRITE, RZ_SCC_ERR_STATUS_OFFSET, 0xF, 0xF, 1, SRC_WR(3)), RD(RZ_SCC_ERR_STATUS_OFFSET),
    RD(RZ_SCC_ERR_ADDR_LO_OFFSET), make(OP_WRITE, RZ_SCC_ERR_STATUS_OFFSET, 0x2, 0x1, 1, SRC_RD(0)),
    RD(RZ_SCC_ERR_STATUS_OFFSET), RD(RZ_SCC_ERR_ADDR_LO_OFFSET),
    make(OP_WRITE, RZ_SCC_ERR_STATUS_OFFSET, 0xF, 0x1, 1, SRC_RD(1) | SRC_AMO(2)),
    RD(RZ_SCC_ERR_STATUS_OFFSET), WR(RZ_SCC_ERR_STATUS_OFFSET, 0xF), RD(RZ_SCC_ERR_STATUS_OFFSET),
    /* Reset in mid-sequence, then an access at once */
    WR(RZ_SCC_IRQ_ENABLE_OFFSET, 7), WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00050003),
    make(OP_RESET, 0, 0, 0, 0, 0), RD(RZ_SCC_ERR_STATUS_OFFSET), RD(RZ_SCC_WCB_CTRL_OFFSET),
    RD(RZ_SCC_IRQ_ENABLE_OFFSET), make(OP_RESET, 0, 0, 0, 0, 0), WR(RZ_SCC_WCB_CTRL_OFFSET, 0x7),
    RD(RZ_SCC_WCB_CTRL_OFFSET),
    /* An access whose setup phase was sampled in reset, and one whose access
     * phase was held through a reset, complete after one wait state with the
     * reset values */
    WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00050003),
    AFTER_RESET_IN_SETUP(RDX(RZ_SCC_WCB_CTRL_OFFSET, RZ_SCC_WCB_CTRL_RESET)),
    WR(RZ_SCC_IRQ_ENABLE_OFFSET, 5),
    AFTER_RESET_IN_ACCESS(RDX(RZ_SCC_IRQ_ENABLE_OFFSET, RZ_SCC_IRQ_ENABLE_RESET)),
    AFTER_RESET_IN_SETUP(WR(RZ_SCC_IRQ_ENABLE_OFFSET, 6)), RD(RZ_SCC_IRQ_ENABLE_OFFSET),
    AFTER_RESET_IN_ACCESS(WR(RZ_SCC_WCB_CTRL_OFFSET, 0x00080004)), RD(RZ_SCC_WCB_CTRL_OFFSET),
    AFTER_RESET_IN_ACCESS(WRU(RZ_SCC_WCB_CTRL_OFFSET, 0x00000001)), RD(RZ_SCC_WCB_CTRL_OFFSET),
    AFTER_RESET_IN_SETUP(RD(0x040)),
};

#define NUM_DIRECTED ((int)(sizeof(directed) / sizeof(directed[0])))
#define NUM_RANDOM 2000

static op_t random_op(void) {
  static const uint32_t offsets[] = {
      RZ_SCC_WCB_CTRL_OFFSET,    RZ_SCC_ERR_STATUS_OFFSET,  RZ_SCC_ERR_ADDR_LO_OFFSET,
      RZ_SCC_ERR_ADDR_HI_OFFSET, RZ_SCC_IRQ_ENABLE_OFFSET,  RZ_SCC_ID_OFFSET,
      RZ_SCC_BUILD1_OFFSET,      RZ_SCC_MAINT_CMD_OFFSET,   RZ_SCC_MAINT_CMD_OFFSET,
      RZ_SCC_ERR_PORT_OFFSET,    RZ_SCC_ERR_CU_OFFSET,      RZ_SCC_EVT_PROMOTIONS_OFFSET,
      RZ_SCC_EVT_DRAIN_CMDS_OFFSET, RZ_SCC_EVT_DET_EVICTIONS_OFFSET, RZ_SCC_EVT_CLEAR_OFFSET,
      0x040u,                    0x01Eu};
  uint32_t pick = next_random() % 100u;
  uint32_t addr = offsets[next_random() % (sizeof(offsets) / sizeof(offsets[0]))];
  uint32_t sources;
  if (next_random() % 2u) sources = 1u << (next_random() % NUM_SOURCES);
  else sources = next_random() & ((1u << NUM_SOURCES) - 1u);
  if (pick < 40u) {
    op_t op = make(OP_READ, addr, 0, 0, next_random() & 7u, 0);
    if (next_random() % 100u == 0) op.reset = 1 + (int)(next_random() % 2u);
    return op;
  }
  if (pick < 80u) {
    op_t op = make(OP_WRITE, addr, next_random(), next_random() & 0xFu,
                   (next_random() % 5u) ? 1u : 0u, (next_random() % 3u == 0) ? sources : 0);
    if (next_random() % 100u == 0) op.reset = 1 + (int)(next_random() % 2u);
    return op;
  }
  if (pick < 99u) return make(OP_ERROR, 0, 0, 0, 0, sources ? sources : 1u);
  if (next_random() % 2u) return make(OP_RESET_MID, addr, next_random(), 0xF, 1, 0);
  return make(OP_RESET, 0, 0, 0, 0, 0);
}

/* Done pulses only for a running command and a unit that has not answered,
 * and events at random */
static op_t add_random_pulses(op_t op) {
  if (op.kind != OP_READ && op.kind != OP_WRITE && op.kind != OP_ERROR) return op;
  /* A reset ahead of the access ends any command */
  if (op.reset == RESET_NONE && maint_state == MAINT_L1 && next_random() % 5u < 2u) op.flush_done = next_random() & ALL_CU & ~l1_done;
  if (op.reset == RESET_NONE && maint_state == MAINT_BANKS && next_random() % 5u < 2u)
    op.bank_done = next_random() & ALL_BANKS & ~banks_done;
  for (int e = 0; e < NUM_EVENTS; e++) {
    if (next_random() % 10u < 3u) op.events[e] = next_random() & ALL_BANKS;
    if (op.kind != OP_ERROR && next_random() % 4u == 0) op.early_events[e] = next_random() & ALL_BANKS;
  }
  return op;
}

/* Next operation for the testbench. Returns 0 when the list is done. */
int rz_ctrl_next(int *kind, int *addr, int *data, int *strb, int *prot, int *sources,
                 int *flush_done, int *bank_done, int *promotions, int *drains, int *evictions,
                 int *early_promotions, int *early_drains, int *early_evictions, int *reset) {
  if (step < NUM_DIRECTED) {
    pending = directed[step];
  } else if (random_left > 0) {
    pending = add_random_pulses(random_op());
    random_left--;
  } else {
    return 0;
  }
  step++;
  *kind = pending.kind;
  *addr = (int)pending.addr;
  *data = (int)pending.data;
  *strb = (int)pending.strb;
  *prot = (int)pending.prot;
  *sources = (int)pending.sources;
  *flush_done = (int)pending.flush_done;
  *bank_done = (int)pending.bank_done;
  *promotions = (int)pending.events[EVT_PROMOTION];
  *drains = (int)pending.events[EVT_DRAIN];
  *evictions = (int)pending.events[EVT_EVICT];
  *early_promotions = (int)pending.early_events[EVT_PROMOTION];
  *early_drains = (int)pending.early_events[EVT_DRAIN];
  *early_evictions = (int)pending.early_events[EVT_EVICT];
  *reset = pending.reset;
  return 1;
}

static void check(const char *what, uint32_t got, uint32_t expected) {
  checks++;
  if (got != expected) {
    failures++;
    if (failures <= 20) {
      printf("ERROR step %d %s: op %d addr 0x%03x got 0x%08x expected 0x%08x\n", step, what,
             pending.kind, pending.addr, got, expected);
    }
  }
}

/* Result of the pending operation, sampled in its access phase (rdata,
 * slverr, waits) and after its last edge (irq and configuration outputs). */
void rz_ctrl_result(int rdata, int slverr, int waits, int irq, int high_water, int age_limit,
                    int flush_reqs, int bank_reqs, int bank_invalidate, int inval_reqs) {
  int is_access = pending.kind == OP_READ || pending.kind == OP_WRITE;
  if (pending.kind == OP_RESET || pending.kind == OP_RESET_MID || pending.reset != RESET_NONE) {
    model_reset();
  }
  /* Events of a setup phase that a reset follows are lost with it */
  if (pending.reset != RESET_NONE) {
    for (int e = 0; e < NUM_EVENTS; e++) pending.early_events[e] = 0;
  }
  if (is_access) {
    int refused = !mapped(pending.addr) || (pending.kind == OP_WRITE && !(pending.prot & 1u));
    check("pslverr", (uint32_t)slverr, (uint32_t)refused);
    /* Only an access whose setup phase the block did not see waits, once */
    check("wait states", (uint32_t)waits, pending.reset != RESET_NONE ? 1u : 0u);
    if (pending.kind == OP_READ && !refused) check("prdata", (uint32_t)rdata, model_read(pending.addr));
    if (pending.has_expect) check("prdata as specified", (uint32_t)rdata, pending.expect);
  }
  if (pending.kind == OP_RESET || pending.kind == OP_RESET_MID) {
    expect_flush_reqs = expect_bank_reqs = expect_bank_invalidate = expect_inval_reqs = 0;
  } else {
    model_apply(&pending);
  }
  check("L1 flush requests", (uint32_t)flush_reqs, (uint32_t)expect_flush_reqs);
  check("bank maintenance requests", (uint32_t)bank_reqs, (uint32_t)expect_bank_reqs);
  if (expect_bank_reqs) check("bank invalidate", (uint32_t)bank_invalidate, (uint32_t)expect_bank_invalidate);
  check("L1 invalidate requests", (uint32_t)inval_reqs, (uint32_t)expect_inval_reqs);
  {
    uint32_t high_water_reg = wcb_ctrl & RZ_SCC_WCB_CTRL_HIGH_WATER_MASK;
    uint32_t active = high_water_reg > RZ_SCC_WCB_CTRL_HIGH_WATER_MAX ? RZ_SCC_WCB_CTRL_HIGH_WATER_MAX
                                                                    : high_water_reg;
    check("irq", (uint32_t)irq, (status & irq_enable & 7u) != 0);
    check("high water", (uint32_t)high_water, active);
    check("age limit", (uint32_t)age_limit, wcb_ctrl >> RZ_SCC_WCB_CTRL_AGE_LIMIT_SHIFT);
  }
}

int rz_ctrl_failures(void) { return failures; }

int rz_ctrl_checks(void) { return checks; }

void rz_ctrl_start(void) {
  model_reset();
  step = 0;
  random_left = NUM_RANDOM;
  failures = 0;
  checks = 0;
}

#ifdef __cplusplus
}
#endif
