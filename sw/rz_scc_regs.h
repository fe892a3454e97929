/* Rizhao-SCC control registers (APB4, 32-bit, byte offsets). Bits that a
 * register does not name read as zero and ignore writes. */
#ifndef RZ_SCC_REGS_H
#define RZ_SCC_REGS_H

/* Offsets */
#define RZ_SCC_ID_OFFSET          0x000u
#define RZ_SCC_VERSION_OFFSET     0x004u
#define RZ_SCC_BUILD0_OFFSET      0x008u
#define RZ_SCC_BUILD1_OFFSET      0x00Cu
#define RZ_SCC_WCB_CTRL_OFFSET    0x010u
#define RZ_SCC_MAINT_CMD_OFFSET   0x014u
#define RZ_SCC_ERR_PORT_OFFSET    0x018u
#define RZ_SCC_ERR_CU_OFFSET      0x01Cu
#define RZ_SCC_ERR_STATUS_OFFSET  0x020u
#define RZ_SCC_ERR_ADDR_LO_OFFSET 0x024u
#define RZ_SCC_ERR_ADDR_HI_OFFSET 0x028u
#define RZ_SCC_IRQ_ENABLE_OFFSET  0x02Cu
#define RZ_SCC_EVT_PROMOTIONS_OFFSET    0x030u
#define RZ_SCC_EVT_DRAIN_CMDS_OFFSET    0x034u
#define RZ_SCC_EVT_DET_EVICTIONS_OFFSET 0x038u
#define RZ_SCC_EVT_CLEAR_OFFSET         0x03Cu

/* Reset values (BUILD0 and BUILD1 depend on the build) */
#define RZ_SCC_ID_RESET           0x525A5343u
#define RZ_SCC_VERSION_RESET      0x00010000u
#define RZ_SCC_WCB_CTRL_RESET     0x0400000Cu
#define RZ_SCC_MAINT_CMD_RESET    0x00000000u
#define RZ_SCC_ERR_PORT_RESET     0x00000000u
#define RZ_SCC_ERR_CU_RESET       0x00000000u
#define RZ_SCC_ERR_STATUS_RESET   0x00000000u
#define RZ_SCC_ERR_ADDR_LO_RESET  0x00000000u
#define RZ_SCC_ERR_ADDR_HI_RESET  0x00000000u
#define RZ_SCC_IRQ_ENABLE_RESET   0x00000000u
#define RZ_SCC_EVT_PROMOTIONS_RESET    0x00000000u
#define RZ_SCC_EVT_DRAIN_CMDS_RESET    0x00000000u
#define RZ_SCC_EVT_DET_EVICTIONS_RESET 0x00000000u
#define RZ_SCC_EVT_CLEAR_RESET         0x00000000u

/* VERSION */
#define RZ_SCC_VERSION_MINOR_SHIFT 0u
#define RZ_SCC_VERSION_MINOR_MASK  0x0000FFFFu
#define RZ_SCC_VERSION_MAJOR_SHIFT 16u
#define RZ_SCC_VERSION_MAJOR_MASK  0xFFFF0000u

/* BUILD0 */
#define RZ_SCC_BUILD0_NUM_CU_SHIFT     0u
#define RZ_SCC_BUILD0_NUM_CU_MASK      0x000000FFu
#define RZ_SCC_BUILD0_NUM_BANKS_SHIFT  8u
#define RZ_SCC_BUILD0_NUM_BANKS_MASK   0x0000FF00u
#define RZ_SCC_BUILD0_SYNC_SLOTS_SHIFT 16u
#define RZ_SCC_BUILD0_SYNC_SLOTS_MASK  0x00FF0000u
#define RZ_SCC_BUILD0_XBAR_DEPTH_SHIFT 24u
#define RZ_SCC_BUILD0_XBAR_DEPTH_MASK  0xFF000000u

/* BUILD1 */
#define RZ_SCC_BUILD1_DET_ENTRIES_SHIFT 0u
#define RZ_SCC_BUILD1_DET_ENTRIES_MASK  0x0000FFFFu
#define RZ_SCC_BUILD1_WBQ_DEPTH_SHIFT   16u
#define RZ_SCC_BUILD1_WBQ_DEPTH_MASK    0x00FF0000u
#define RZ_SCC_BUILD1_ADDR_W_SHIFT      24u
#define RZ_SCC_BUILD1_ADDR_W_MASK       0xFF000000u

/* WCB_CTRL. High-water values above 16 read back as written and act as 16. */
#define RZ_SCC_WCB_CTRL_HIGH_WATER_SHIFT 0u
#define RZ_SCC_WCB_CTRL_HIGH_WATER_MASK  0x0000001Fu
#define RZ_SCC_WCB_CTRL_HIGH_WATER_MAX   16u
#define RZ_SCC_WCB_CTRL_AGE_LIMIT_SHIFT  16u
#define RZ_SCC_WCB_CTRL_AGE_LIMIT_MASK   0xFFFF0000u

/* MAINT_CMD. FLUSH and INVALIDATE are commands and read as zero. A write
 * while BUSY is set is ignored, and INVALIDATE wins when both are written. */
#define RZ_SCC_MAINT_CMD_FLUSH_SHIFT      0u
#define RZ_SCC_MAINT_CMD_FLUSH_MASK       0x00000001u
#define RZ_SCC_MAINT_CMD_INVALIDATE_SHIFT 1u
#define RZ_SCC_MAINT_CMD_INVALIDATE_MASK  0x00000002u
#define RZ_SCC_MAINT_CMD_BUSY_SHIFT       8u
#define RZ_SCC_MAINT_CMD_BUSY_MASK        0x00000100u

/* ERR_PORT, write-one-to-clear, bit p of each field is memory port p */
#define RZ_SCC_ERR_PORT_AXI_RD_SHIFT 0u
#define RZ_SCC_ERR_PORT_AXI_RD_MASK  0x000000FFu
#define RZ_SCC_ERR_PORT_AXI_WR_SHIFT 8u
#define RZ_SCC_ERR_PORT_AXI_WR_MASK  0x0000FF00u

/* ERR_CU, write-one-to-clear, bit c is an atomic error of CU c */
#define RZ_SCC_ERR_CU_ATOMIC_SHIFT 0u
#define RZ_SCC_ERR_CU_ATOMIC_MASK  0x0000FFFFu

/* ERR_STATUS. Bits 3:0 are write-one-to-clear. The capture fields read as
 * zero while bits 2:0 are all clear, and so does a field the captured kind
 * does not name (PORT of an atomic error, BANK and CU of an AXI error). */
#define RZ_SCC_ERR_STATUS_RD_ERR_SHIFT  0u
#define RZ_SCC_ERR_STATUS_RD_ERR_MASK   0x00000001u
#define RZ_SCC_ERR_STATUS_WR_ERR_SHIFT  1u
#define RZ_SCC_ERR_STATUS_WR_ERR_MASK   0x00000002u
#define RZ_SCC_ERR_STATUS_AMO_ERR_SHIFT 2u
#define RZ_SCC_ERR_STATUS_AMO_ERR_MASK  0x00000004u
#define RZ_SCC_ERR_STATUS_MULTI_SHIFT   3u
#define RZ_SCC_ERR_STATUS_MULTI_MASK    0x00000008u
#define RZ_SCC_ERR_STATUS_W1C_MASK      0x0000000Fu
#define RZ_SCC_ERR_STATUS_PORT_SHIFT    8u
#define RZ_SCC_ERR_STATUS_PORT_MASK     0x00000700u
#define RZ_SCC_ERR_STATUS_BANK_SHIFT    16u
#define RZ_SCC_ERR_STATUS_BANK_MASK     0x00070000u
#define RZ_SCC_ERR_STATUS_CU_SHIFT      24u
#define RZ_SCC_ERR_STATUS_CU_MASK       0x0F000000u

/* ERR_ADDR_LO and ERR_ADDR_HI hold the byte address of an atomic error and
 * the line address of an AXI error. */
#define RZ_SCC_ERR_ADDR_HI_ADDR_SHIFT 0u
#define RZ_SCC_ERR_ADDR_HI_ADDR_MASK  0x000000FFu

/* IRQ_ENABLE */
#define RZ_SCC_IRQ_ENABLE_RD_ERR_SHIFT  0u
#define RZ_SCC_IRQ_ENABLE_RD_ERR_MASK   0x00000001u
#define RZ_SCC_IRQ_ENABLE_WR_ERR_SHIFT  1u
#define RZ_SCC_IRQ_ENABLE_WR_ERR_MASK   0x00000002u
#define RZ_SCC_IRQ_ENABLE_AMO_ERR_SHIFT 2u
#define RZ_SCC_IRQ_ENABLE_AMO_ERR_MASK  0x00000004u

/* EVT_PROMOTIONS, EVT_DRAIN_CMDS and EVT_DET_EVICTIONS are 32-bit counters
 * that wrap. A write presets the bytes under PSTRB, and events that reach the
 * counter in the same cycle are added to the written value. A one in
 * EVT_CLEAR sets its counter to zero. */
#define RZ_SCC_EVT_CLEAR_PROMOTIONS_SHIFT    0u
#define RZ_SCC_EVT_CLEAR_PROMOTIONS_MASK     0x00000001u
#define RZ_SCC_EVT_CLEAR_DRAIN_CMDS_SHIFT    1u
#define RZ_SCC_EVT_CLEAR_DRAIN_CMDS_MASK     0x00000002u
#define RZ_SCC_EVT_CLEAR_DET_EVICTIONS_SHIFT 2u
#define RZ_SCC_EVT_CLEAR_DET_EVICTIONS_MASK  0x00000004u

#endif /* RZ_SCC_REGS_H */
