/* Prints every register of bj_regs.h below the statistics block as:
   NAME ADDRESS RESET ACCESS MASK (hex) */

#include <stdio.h>

#include "bj_regs.h"

/* ACCESS is RO, RW, W1C or WO. LIVE marks a read-only status value that
   follows the hardware and has no reset value (RESET prints as 0). */

static void reg(const char *name, unsigned addr, unsigned reset, const char *access,
                unsigned mask) {
  printf("%s %04X %08X %s %08X\n", name, addr, reset, access, mask);
}

static void indexed(const char *name, unsigned index, unsigned addr, unsigned reset,
                    const char *access, unsigned mask) {
  char full[64];
  snprintf(full, sizeof full, "%s_%u", name, index);
  reg(full, addr, reset, access, mask);
}

int main(void) {
  unsigned i;
  unsigned p;
  char name[64];

  reg("ID", BJ_ID, BJ_ID_RESET, "RO", 0xFFFFFFFFu);
  reg("VERSION", BJ_VERSION, BJ_VERSION_RESET, "RO", 0xFFFFFFFFu);
  reg("STATUS", BJ_STATUS, BJ_STATUS_RESET, "RO", BJ_STATUS_INIT_DONE_MASK);
  reg("IRQ_STATUS", BJ_IRQ_STATUS, BJ_IRQ_RESET, "W1C", BJ_IRQ_MASK);
  reg("IRQ_ENABLE", BJ_IRQ_ENABLE, BJ_IRQ_RESET, "RW", BJ_IRQ_MASK);
  reg("ADM_RESERVE_EXP", BJ_ADM_RESERVE_EXP, BJ_ADM_RESERVE_RESET, "RW", BJ_ADM_RESERVE_MASK);
  reg("ADM_RESERVE_PRE", BJ_ADM_RESERVE_PRE, BJ_ADM_RESERVE_RESET, "RW", BJ_ADM_RESERVE_MASK);
  reg("ADM_HEADROOM", BJ_ADM_HEADROOM, BJ_ADM_HEADROOM_RESET, "RW", BJ_ADM_HEADROOM_MASK);
  reg("DESC_RESERVE", BJ_DESC_RESERVE, BJ_DESC_RESERVE_RESET, "RW", BJ_DESC_RESERVE_MASK);
  reg("FREE_CELLS", BJ_FREE_CELLS, 0u, "LIVE", BJ_FREE_CELLS_MASK);
  reg("FREE_DESC", BJ_FREE_DESC, 0u, "LIVE", BJ_FREE_DESC_MASK);
  reg("AGE_PERIOD", BJ_AGE_PERIOD, BJ_AGE_PERIOD_RESET, "RW", BJ_AGE_PERIOD_MASK);
  reg("CT_LATE_COUNT", BJ_CT_LATE_COUNT, 0u, "LIVE", BJ_CT_LATE_COUNT_MASK);
  reg("STATS_CLEAR", BJ_STATS_CLEAR, 0u, "WO", BJ_STATS_CLEAR_MASK);
  for (i = 0; i < BJ_NUM_CLASSES; i++) {
    indexed("CLASS_THRESHOLD", i, BJ_CLASS_THRESHOLD(i), BJ_CLASS_THRESHOLD_RESET, "RW",
            BJ_CLASS_THRESHOLD_MASK);
  }
  for (i = 0; i < BJ_NUM_CLASSES; i++) {
    indexed("QUEUE_CELL_THRESHOLD", i, BJ_QUEUE_CELL_THRESHOLD(i), BJ_QUEUE_CELL_THRESHOLD_RESET,
            "RW", BJ_QUEUE_CELL_THRESHOLD_MASK);
  }
  for (i = 0; i < BJ_NUM_CLASSES; i++) {
    indexed("QUEUE_FRAME_THRESHOLD", i, BJ_QUEUE_FRAME_THRESHOLD(i),
            BJ_QUEUE_FRAME_THRESHOLD_RESET, "RW", BJ_QUEUE_FRAME_THRESHOLD_MASK);
  }
  for (i = 0; i < BJ_NUM_STREAMS; i++) {
    indexed("CTX_USED", i, BJ_CTX_USED(i), 0u, "LIVE", BJ_CTX_USED_MASK);
  }
  for (i = 0; i < BJ_NUM_DROP_CAUSES; i++) {
    indexed("COMMIT_COUNT", i, BJ_COMMIT_COUNT(i), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
  }

  reg("TIME_CTRL", BJ_TIME_CTRL, 0u, "WO", BJ_TIME_CTRL_MASK);
  reg("TIME_INCR", BJ_TIME_INCR, BJ_TIME_INCR_RESET, "RW",
      BJ_TIME_INCR_NS_MASK | BJ_TIME_INCR_FRAC_MASK);
  reg("TIME_CAP_FRAC", BJ_TIME_CAP_FRAC, 0u, "RO", BJ_TIME_FRAC_MASK);
  reg("TIME_CAP_NS", BJ_TIME_CAP_NS, 0u, "RO", BJ_TIME_NS_MASK);
  reg("TIME_CAP_SEC_LO", BJ_TIME_CAP_SEC_LO, 0u, "RO", BJ_TIME_SEC_LO_MASK);
  reg("TIME_CAP_SEC_HI", BJ_TIME_CAP_SEC_HI, 0u, "RO", BJ_TIME_SEC_HI_MASK);
  reg("TIME_SET_FRAC", BJ_TIME_SET_FRAC, 0u, "RW", BJ_TIME_FRAC_MASK);
  reg("TIME_SET_NS", BJ_TIME_SET_NS, 0u, "RW", BJ_TIME_NS_MASK);
  reg("TIME_SET_SEC_LO", BJ_TIME_SET_SEC_LO, 0u, "RW", BJ_TIME_SEC_LO_MASK);
  reg("TIME_SET_SEC_HI", BJ_TIME_SET_SEC_HI, 0u, "RW", BJ_TIME_SEC_HI_MASK);
  reg("TIME_STEP_NS", BJ_TIME_STEP_NS, 0u, "RW", BJ_TIME_NS_MASK);
  reg("TIME_STEP_SEC_LO", BJ_TIME_STEP_SEC_LO, 0u, "RW", BJ_TIME_SEC_LO_MASK);
  reg("TIME_STEP_SEC_HI", BJ_TIME_STEP_SEC_HI, 0u, "RW", BJ_TIME_STEP_SEC_HI_MASK);

  reg("TBL_CMD", BJ_TBL_CMD, BJ_TBL_CMD_RESET, "RW", BJ_TBL_CMD_RW_MASK);
  reg("TBL_INDEX", BJ_TBL_INDEX, 0u, "RW", BJ_TBL_INDEX_MASK);
  for (i = 0; i < BJ_TBL_DATA_WORDS; i++) {
    indexed("TBL_WDATA", i, BJ_TBL_WDATA(i), 0u, "RW", 0xFFFFFFFFu);
  }
  for (i = 0; i < BJ_TBL_DATA_WORDS; i++) {
    indexed("TBL_RDATA", i, BJ_TBL_RDATA(i), 0u, "RO", 0xFFFFFFFFu);
  }

  /* TS_STATUS is W1C in its OVERFLOW bit only; the count reads 0 when empty */
  for (p = 0; p < BJ_NUM_NET_PORTS; p++) {
    indexed("TS_STATUS", p, BJ_TS_STATUS(p), 0u, "W1C", BJ_TS_STATUS_OVERFLOW_MASK);
    indexed("TS_TAG", p, BJ_TS_TAG(p), 0u, "RO", BJ_TS_TAG_TAG_MASK | BJ_TS_TAG_VALID_MASK);
    indexed("TS_NS", p, BJ_TS_NS(p), 0u, "RO", 0xFFFFFFFFu);
    indexed("TS_SEC_LO", p, BJ_TS_SEC_LO(p), 0u, "RO", 0xFFFFFFFFu);
    indexed("TS_SEC_HI", p, BJ_TS_SEC_HI(p), 0u, "RO", BJ_TS_SEC_HI_MASK);
  }

  for (p = 0; p < BJ_NUM_PORTS; p++) {
#define PORT_REG(field, addr, reset, access, mask)         \
  do {                                                     \
    snprintf(name, sizeof name, "PORT%u_%s", p, field);   \
    reg(name, addr, reset, access, mask);                  \
  } while (0)
    PORT_REG("CTRL", BJ_PORT_CTRL(p), BJ_PORT_CTRL_RESET(p), "RW", BJ_PORT_CTRL_MASK);
    PORT_REG("PREEMPT", BJ_PORT_PREEMPT(p), BJ_PORT_PREEMPT_RESET, "RW", BJ_PORT_PREEMPT_MASK);
    PORT_REG("PRIO_MAP", BJ_PORT_PRIO_MAP(p), BJ_PORT_PRIO_MAP_RESET, "RW", BJ_PORT_PRIO_MAP_MASK);
    PORT_REG("VLAN", BJ_PORT_VLAN(p), BJ_PORT_VLAN_RESET, "RW", BJ_PORT_VLAN_MASK);
    PORT_REG("ADM_THRESHOLD", BJ_PORT_ADM_THRESHOLD(p), BJ_PORT_ADM_THRESHOLD_RESET, "RW",
             BJ_PORT_ADM_THRESHOLD_MASK);
    PORT_REG("CBS_ENABLE", BJ_PORT_CBS_ENABLE(p), BJ_PORT_CBS_ENABLE_RESET, "RW",
             BJ_PORT_CBS_ENABLE_MASK);
    for (i = 0; i < BJ_NUM_CLASSES; i++) {
      snprintf(name, sizeof name, "PORT%u_IDLE_SLOPE", p);
      indexed(name, i, BJ_PORT_IDLE_SLOPE(p, i), BJ_PORT_IDLE_SLOPE_RESET, "RW",
              BJ_PORT_IDLE_SLOPE_MASK);
    }
    for (i = 0; i < BJ_NUM_CLASSES; i++) {
      snprintf(name, sizeof name, "PORT%u_CLASS_USED", p);
      indexed(name, i, BJ_PORT_CLASS_USED(p, i), 0u, "LIVE", BJ_PORT_CLASS_USED_MASK);
    }
    for (i = 0; i < BJ_NUM_CLASSES; i++) {
      snprintf(name, sizeof name, "PORT%u_QUEUE_FRAMES", p);
      indexed(name, i, BJ_PORT_QUEUE_FRAMES(p, i), 0u, "LIVE", BJ_PORT_QUEUE_FRAMES_MASK);
    }
    for (i = 0; i < BJ_NUM_CLASSES; i++) {
      snprintf(name, sizeof name, "PORT%u_TAIL_DROP", p);
      indexed(name, i, BJ_PORT_TAIL_DROP(p, i), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    }
    PORT_REG("RX_FRAMES_EXP", BJ_PORT_RX_FRAMES_EXP(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_FRAMES_PRE", BJ_PORT_RX_FRAMES_PRE(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("TX_FRAMES_EXP", BJ_PORT_TX_FRAMES_EXP(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("TX_FRAMES_PRE", BJ_PORT_TX_FRAMES_PRE(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_DROP_ADMISSION", BJ_PORT_RX_DROP_ADMISSION(p), BJ_COUNTER_RESET, "RO",
             BJ_COUNTER_MASK);
    PORT_REG("RX_DROP_COMMIT_FULL", BJ_PORT_RX_DROP_COMMIT_FULL(p), BJ_COUNTER_RESET, "RO",
             BJ_COUNTER_MASK);
    PORT_REG("RX_DROP_PORT_DOWN", BJ_PORT_RX_DROP_PORT_DOWN(p), BJ_COUNTER_RESET, "RO",
             BJ_COUNTER_MASK);
    PORT_REG("RX_DROP_SHORT", BJ_PORT_RX_DROP_SHORT(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_ERR_TUSER", BJ_PORT_RX_ERR_TUSER(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_ERR_FCS", BJ_PORT_RX_ERR_FCS(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_ERR_RUNT", BJ_PORT_RX_ERR_RUNT(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
    PORT_REG("RX_ERR_OVERSIZE", BJ_PORT_RX_ERR_OVERSIZE(p), BJ_COUNTER_RESET, "RO",
             BJ_COUNTER_MASK);
    PORT_REG("RX_ERR_TRUNC", BJ_PORT_RX_ERR_TRUNC(p), BJ_COUNTER_RESET, "RO", BJ_COUNTER_MASK);
#undef PORT_REG
  }
  return 0;
}
