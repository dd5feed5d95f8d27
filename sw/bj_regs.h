/* Bojnice-TSN register map */

#ifndef BJ_REGS_H
#define BJ_REGS_H

#define BJ_NUM_PORTS 9u
#define BJ_NUM_FAST_PORTS 4u
#define BJ_NUM_CLASSES 8u
#define BJ_NUM_STREAMS 18u
#define BJ_NUM_DROP_CAUSES 12u

/* Sizes of the build; a reduced build has narrower count fields */
#ifdef BJ_REDUCED
#define BJ_NUM_CELLS 2048u
#define BJ_NUM_DESC 2048u
#define BJ_CELL_COUNT_MASK 0x00000FFFu
#define BJ_DESC_COUNT_MASK 0x00000FFFu
#else
#define BJ_NUM_CELLS 16384u
#define BJ_NUM_DESC 16384u
#define BJ_CELL_COUNT_MASK 0x00007FFFu
#define BJ_DESC_COUNT_MASK 0x00007FFFu
#endif

/* Global registers */
#define BJ_ID 0x0000u
#define BJ_ID_RESET 0x424A5453u
#define BJ_VERSION 0x0004u
#define BJ_VERSION_RESET 0x00010000u

#define BJ_STATUS 0x0008u
#define BJ_STATUS_RESET 0x00000000u
#define BJ_STATUS_INIT_DONE_SHIFT 0u
#define BJ_STATUS_INIT_DONE_MASK 0x00000001u

#define BJ_IRQ_STATUS 0x000Cu
#define BJ_IRQ_ENABLE 0x0010u
#define BJ_IRQ_RESET 0x00000000u
#define BJ_IRQ_TBL_DONE_SHIFT 0u
#define BJ_IRQ_TBL_DONE_MASK 0x00000001u
#define BJ_IRQ_TBL_ERR_SHIFT 1u
#define BJ_IRQ_TBL_ERR_MASK 0x00000002u
#define BJ_IRQ_LEARN_DROP_SHIFT 2u
#define BJ_IRQ_LEARN_DROP_MASK 0x00000004u
#define BJ_IRQ_FDB_SET_FULL_SHIFT 3u
#define BJ_IRQ_FDB_SET_FULL_MASK 0x00000008u
#define BJ_IRQ_TS_AVAIL_SHIFT 4u
#define BJ_IRQ_TS_AVAIL_MASK 0x00000010u
#define BJ_IRQ_TS_OVERFLOW_SHIFT 5u
#define BJ_IRQ_TS_OVERFLOW_MASK 0x00000020u
#define BJ_IRQ_GATE_CHANGE_DONE_SHIFT 6u
#define BJ_IRQ_GATE_CHANGE_DONE_MASK 0x00000040u
#define BJ_IRQ_GATE_CONFIG_ERR_SHIFT 7u
#define BJ_IRQ_GATE_CONFIG_ERR_MASK 0x00000080u
#define BJ_IRQ_RX_ERR_SHIFT 8u
#define BJ_IRQ_RX_ERR_MASK 0x00000100u
#define BJ_IRQ_RX_DROP_SHIFT 9u
#define BJ_IRQ_RX_DROP_MASK 0x00000200u
#define BJ_IRQ_TX_ERR_SHIFT 10u
#define BJ_IRQ_TX_ERR_MASK 0x00000400u
#define BJ_IRQ_MASK 0x000007FFu

#define BJ_ADM_RESERVE_EXP 0x0020u
#define BJ_ADM_RESERVE_PRE 0x0024u
#define BJ_ADM_RESERVE_RESET (BJ_NUM_CELLS / 128u)
#define BJ_ADM_RESERVE_MASK BJ_CELL_COUNT_MASK

/* Descriptors that only copies to express queues may take */
#define BJ_DESC_RESERVE 0x0018u
#define BJ_DESC_RESERVE_RESET (BJ_NUM_DESC / 32u)
#define BJ_DESC_RESERVE_MASK BJ_DESC_COUNT_MASK

#define BJ_ADM_HEADROOM 0x0038u
#define BJ_ADM_HEADROOM_RESET (BJ_NUM_CELLS * 27u / 1024u)
#define BJ_ADM_HEADROOM_MASK BJ_CELL_COUNT_MASK

#define BJ_FREE_CELLS 0x0028u
#define BJ_FREE_CELLS_MASK BJ_CELL_COUNT_MASK
#define BJ_FREE_DESC 0x002Cu
#define BJ_FREE_DESC_MASK BJ_DESC_COUNT_MASK

/* FDB aging period in units of 1,024 cycles, 0 disables aging */
#define BJ_AGE_PERIOD 0x0030u
#define BJ_AGE_PERIOD_RESET 0x00000000u
#define BJ_AGE_PERIOD_MASK 0xFFFFFFFFu

/* Writing bit g clears statistics group g */
#define BJ_STATS_CLEAR 0x0034u
#define BJ_STATS_CLEAR_MASK 0x0000003Fu

/* Cut-through frames stored because the ring had lost their first beat */
#define BJ_CT_LATE_COUNT 0x003Cu
#define BJ_CT_LATE_COUNT_RESET 0x00000000u
#define BJ_CT_LATE_COUNT_MASK 0xFFFFFFFFu

#define BJ_CLASS_THRESHOLD(c) (0x0040u + 4u * (c))
#define BJ_CLASS_THRESHOLD_RESET BJ_NUM_CELLS
#define BJ_CLASS_THRESHOLD_MASK BJ_CELL_COUNT_MASK
#define BJ_QUEUE_CELL_THRESHOLD(c) (0x0060u + 4u * (c))
#define BJ_QUEUE_CELL_THRESHOLD_RESET BJ_NUM_CELLS
#define BJ_QUEUE_CELL_THRESHOLD_MASK BJ_CELL_COUNT_MASK
#define BJ_QUEUE_FRAME_THRESHOLD(c) (0x0080u + 4u * (c))
#define BJ_QUEUE_FRAME_THRESHOLD_RESET BJ_NUM_DESC
#define BJ_QUEUE_FRAME_THRESHOLD_MASK BJ_DESC_COUNT_MASK

#define BJ_CTX_USED(s) (0x00A0u + 4u * (s))
#define BJ_CTX_USED_MASK BJ_CELL_COUNT_MASK

/* Commit outcomes; d is 0 for enqueued, else the drop cause */
#define BJ_COMMIT_COUNT(d) (0x0100u + 4u * (d))
#define BJ_COMMIT_ENQUEUED 0u
#define BJ_COMMIT_RX_ERROR 1u
#define BJ_COMMIT_VLAN 5u
#define BJ_COMMIT_NO_DEST 6u
#define BJ_COMMIT_QUEUE 10u

/* Egress timestamp FIFOs of network ports 0 to 7, 8 entries each */
#define BJ_NUM_NET_PORTS 8u
#define BJ_TS_DEPTH 8u
#define BJ_TS_BASE(p) (0x0400u + 0x20u * (p))
#define BJ_TS_STATUS(p) (BJ_TS_BASE(p) + 0x00u)
#define BJ_TS_STATUS_COUNT_SHIFT 0u
#define BJ_TS_STATUS_COUNT_MASK 0x0000000Fu
#define BJ_TS_STATUS_OVERFLOW_SHIFT 8u
#define BJ_TS_STATUS_OVERFLOW_MASK 0x00000100u
#define BJ_TS_TAG(p) (BJ_TS_BASE(p) + 0x04u)
#define BJ_TS_TAG_TAG_MASK 0x000000FFu
#define BJ_TS_TAG_VALID_SHIFT 31u
#define BJ_TS_TAG_VALID_MASK 0x80000000u
#define BJ_TS_NS(p) (BJ_TS_BASE(p) + 0x08u)
#define BJ_TS_SEC_LO(p) (BJ_TS_BASE(p) + 0x0Cu)
/* Reading TS_SEC_HI removes the entry */
#define BJ_TS_SEC_HI(p) (BJ_TS_BASE(p) + 0x10u)
#define BJ_TS_SEC_HI_MASK 0x0000FFFFu

/* Time registers */
#define BJ_TIME_CTRL 0x0200u
#define BJ_TIME_CTRL_CAPTURE_MASK 0x00000001u
#define BJ_TIME_CTRL_SET_MASK 0x00000002u
#define BJ_TIME_CTRL_STEP_MASK 0x00000004u
#define BJ_TIME_CTRL_MASK 0x00000007u

#define BJ_TIME_INCR 0x0204u
#define BJ_TIME_INCR_RESET 0x00032000u
#define BJ_TIME_INCR_NS_SHIFT 16u
#define BJ_TIME_INCR_NS_MASK 0x00FF0000u
#define BJ_TIME_INCR_FRAC_SHIFT 0u
#define BJ_TIME_INCR_FRAC_MASK 0x0000FFFFu

#define BJ_TIME_CAP_FRAC 0x0208u
#define BJ_TIME_CAP_NS 0x020Cu
#define BJ_TIME_CAP_SEC_LO 0x0210u
#define BJ_TIME_CAP_SEC_HI 0x0214u
#define BJ_TIME_SET_FRAC 0x0218u
#define BJ_TIME_SET_NS 0x021Cu
#define BJ_TIME_SET_SEC_LO 0x0220u
#define BJ_TIME_SET_SEC_HI 0x0224u
#define BJ_TIME_STEP_NS 0x0228u
#define BJ_TIME_STEP_SEC_LO 0x022Cu
#define BJ_TIME_STEP_SEC_HI 0x0230u
#define BJ_TIME_FRAC_MASK 0x0000FFFFu
#define BJ_TIME_NS_MASK 0xFFFFFFFFu
#define BJ_TIME_NS_LIMIT 1000000000u
#define BJ_TIME_SEC_LO_MASK 0xFFFFFFFFu
#define BJ_TIME_SEC_HI_MASK 0x0000FFFFu
#define BJ_TIME_STEP_NEG_SHIFT 31u
#define BJ_TIME_STEP_NEG_MASK 0x80000000u
#define BJ_TIME_STEP_SEC_HI_MASK (BJ_TIME_SEC_HI_MASK | BJ_TIME_STEP_NEG_MASK)

/* Table registers */
#define BJ_TBL_CMD 0x0300u
#define BJ_TBL_CMD_RESET 0x00000000u
#define BJ_TBL_CMD_TARGET_SHIFT 0u
#define BJ_TBL_CMD_TARGET_MASK 0x0000000Fu
#define BJ_TBL_CMD_OP_SHIFT 4u
#define BJ_TBL_CMD_OP_MASK 0x00000030u
#define BJ_TBL_CMD_BUSY_SHIFT 8u
#define BJ_TBL_CMD_BUSY_MASK 0x00000100u
#define BJ_TBL_CMD_ERR_SHIFT 9u
#define BJ_TBL_CMD_ERR_MASK 0x00000200u
#define BJ_TBL_CMD_RW_MASK (BJ_TBL_CMD_TARGET_MASK | BJ_TBL_CMD_OP_MASK)
#define BJ_TBL_TARGET_VLAN 0u
#define BJ_TBL_TARGET_MCAST 1u
#define BJ_TBL_TARGET_FDB 2u
#define BJ_TBL_TARGET_GCL 3u
#define BJ_TBL_TARGET_SGCL 4u
#define BJ_TBL_TARGET_STREAM_ID 5u
#define BJ_TBL_TARGET_FILTER 6u
#define BJ_TBL_TARGET_METER 7u
#define BJ_TBL_OP_READ 0u
#define BJ_TBL_OP_WRITE 1u
#define BJ_TBL_OP_DELETE 2u
#define BJ_TBL_OP_FLUSH 3u

#define BJ_TBL_INDEX 0x0304u
#define BJ_TBL_INDEX_MASK 0x0000FFFFu
#define BJ_TBL_DATA_WORDS 8u
#define BJ_TBL_WDATA(i) (0x0340u + 4u * (i))
#define BJ_TBL_RDATA(i) (0x0360u + 4u * (i))

/* Port registers */
#define BJ_PORT_BASE(p) (0x1000u + 0x100u * (p))

#define BJ_PORT_CTRL(p) (BJ_PORT_BASE(p) + 0x00u)
#define BJ_PORT_CTRL_ENABLE_SHIFT 0u
#define BJ_PORT_CTRL_ENABLE_MASK 0x00000001u
#define BJ_PORT_CTRL_SPEED_SHIFT 1u
#define BJ_PORT_CTRL_SPEED_MASK 0x00000006u
#define BJ_PORT_CTRL_INGRESS_FILTER_SHIFT 3u
#define BJ_PORT_CTRL_INGRESS_FILTER_MASK 0x00000008u
#define BJ_PORT_CTRL_ACCEPT_SHIFT 4u
#define BJ_PORT_CTRL_ACCEPT_MASK 0x00000030u
#define BJ_PORT_CTRL_SW_HOLD_SHIFT 8u
#define BJ_PORT_CTRL_SW_HOLD_MASK 0x00000100u
#define BJ_PORT_CTRL_CT_ENABLE_SHIFT 9u
#define BJ_PORT_CTRL_CT_ENABLE_MASK 0x00000200u
#define BJ_PORT_CTRL_LEARN_SHIFT 10u
#define BJ_PORT_CTRL_LEARN_MASK 0x00000400u
#define BJ_PORT_CTRL_MASK 0x0000073Fu
#define BJ_SPEED_1G 0u
#define BJ_SPEED_2G5 1u
#define BJ_SPEED_10G 2u
#define BJ_SPEED_25G 3u
#define BJ_ACCEPT_ALL 0u
#define BJ_ACCEPT_TAGGED 1u
#define BJ_ACCEPT_UNTAGGED 2u
/* Ports 0 to 3 reset to 25 Gb/s, the others to 10 Gb/s, all disabled */
#define BJ_PORT_CTRL_RESET(p) \
  (((p) < BJ_NUM_FAST_PORTS ? BJ_SPEED_25G : BJ_SPEED_10G) << BJ_PORT_CTRL_SPEED_SHIFT)

#define BJ_PORT_PREEMPT(p) (BJ_PORT_BASE(p) + 0x04u)
#define BJ_PORT_PREEMPT_RESET 0x00000000u
#define BJ_PORT_PREEMPT_MASK 0x000000FFu

#define BJ_PORT_PRIO_MAP(p) (BJ_PORT_BASE(p) + 0x08u)
#define BJ_PORT_PRIO_MAP_RESET 0x00FAC688u
#define BJ_PORT_PRIO_MAP_MASK 0x00FFFFFFu
#define BJ_PORT_PRIO_MAP_SHIFT(pcp) (3u * (pcp))

#define BJ_PORT_VLAN(p) (BJ_PORT_BASE(p) + 0x0Cu)
#define BJ_PORT_VLAN_RESET 0x00000001u
#define BJ_PORT_VLAN_PVID_SHIFT 0u
#define BJ_PORT_VLAN_PVID_MASK 0x00000FFFu
#define BJ_PORT_VLAN_DEFAULT_PCP_SHIFT 12u
#define BJ_PORT_VLAN_DEFAULT_PCP_MASK 0x00007000u
#define BJ_PORT_VLAN_MASK 0x00007FFFu

#define BJ_PORT_ADM_THRESHOLD(p) (BJ_PORT_BASE(p) + 0x10u)
#define BJ_PORT_ADM_THRESHOLD_RESET BJ_NUM_CELLS
#define BJ_PORT_ADM_THRESHOLD_MASK BJ_CELL_COUNT_MASK

#define BJ_PORT_CBS_ENABLE(p) (BJ_PORT_BASE(p) + 0x14u)
#define BJ_PORT_CBS_ENABLE_RESET 0x00000000u
#define BJ_PORT_CBS_ENABLE_MASK 0x000000FFu

/* Idle slope of class c in kb/s */
#define BJ_PORT_IDLE_SLOPE(p, c) (BJ_PORT_BASE(p) + 0xC0u + 4u * (c))
#define BJ_PORT_IDLE_SLOPE_RESET 0x00000000u
#define BJ_PORT_IDLE_SLOPE_MASK 0xFFFFFFFFu

#define BJ_PORT_CLASS_USED(p, c) (BJ_PORT_BASE(p) + 0x20u + 4u * (c))
#define BJ_PORT_CLASS_USED_MASK BJ_CELL_COUNT_MASK
#define BJ_PORT_QUEUE_FRAMES(p, c) (BJ_PORT_BASE(p) + 0x40u + 4u * (c))
#define BJ_PORT_QUEUE_FRAMES_MASK BJ_DESC_COUNT_MASK
#define BJ_PORT_TAIL_DROP(p, c) (BJ_PORT_BASE(p) + 0x60u + 4u * (c))

#define BJ_PORT_RX_FRAMES_EXP(p) (BJ_PORT_BASE(p) + 0x80u)
#define BJ_PORT_RX_FRAMES_PRE(p) (BJ_PORT_BASE(p) + 0x84u)
#define BJ_PORT_TX_FRAMES_EXP(p) (BJ_PORT_BASE(p) + 0x88u)
#define BJ_PORT_TX_FRAMES_PRE(p) (BJ_PORT_BASE(p) + 0x8Cu)
#define BJ_PORT_RX_DROP_ADMISSION(p) (BJ_PORT_BASE(p) + 0x90u)
#define BJ_PORT_RX_DROP_COMMIT_FULL(p) (BJ_PORT_BASE(p) + 0x94u)
#define BJ_PORT_RX_DROP_PORT_DOWN(p) (BJ_PORT_BASE(p) + 0x98u)
#define BJ_PORT_RX_DROP_SHORT(p) (BJ_PORT_BASE(p) + 0x9Cu)
#define BJ_PORT_RX_ERR_TUSER(p) (BJ_PORT_BASE(p) + 0xA0u)
#define BJ_PORT_RX_ERR_FCS(p) (BJ_PORT_BASE(p) + 0xA4u)
#define BJ_PORT_RX_ERR_RUNT(p) (BJ_PORT_BASE(p) + 0xA8u)
#define BJ_PORT_RX_ERR_OVERSIZE(p) (BJ_PORT_BASE(p) + 0xACu)
#define BJ_PORT_RX_ERR_TRUNC(p) (BJ_PORT_BASE(p) + 0xB0u)

/* The counter registers above read the low word of a 64-bit counter below */
#define BJ_COUNTER_RESET 0x00000000u
#define BJ_COUNTER_MASK 0xFFFFFFFFu

/* Statistics: 64-bit counters, low word at the address and high word at +4.
   Read the low word first; it latches the high word for the next read. */
#define BJ_STAT_GROUP_RX 0u
#define BJ_STAT_GROUP_TX 1u
#define BJ_STAT_GROUP_CLASS 2u
#define BJ_STAT_GROUP_SWITCH 3u
#define BJ_STAT_GROUP_FILTER 4u
#define BJ_STAT_GROUP_SGATE 5u

#define BJ_STAT_RX(p, i) (0x8000u + 0x100u * (p) + 8u * (i))
#define BJ_STAT_TX(p, i) (0x9000u + 0x100u * (p) + 8u * (i))
#define BJ_STAT_CLASS(p, i) (0xA000u + 0x100u * (p) + 8u * (i))
#define BJ_STAT_SWITCH(i) (0xB000u + 8u * (i))
#define BJ_STAT_SGATE(n, i) (0xB800u + 0x10u * (n) + 8u * (i))
#define BJ_STAT_FILTER(f, i) (0xC000u + 0x40u * (f) + 8u * (i))
#define BJ_STAT_HI 4u

/* Receive port counters */
#define BJ_RX_FRAMES_EXP 0u
#define BJ_RX_FRAMES_PRE 1u
#define BJ_RX_OCTETS 2u
#define BJ_RX_UNICAST 3u
#define BJ_RX_MULTICAST 4u
#define BJ_RX_BROADCAST 5u
#define BJ_RX_SIZE(b) (6u + (b))
#define BJ_RX_DROP_ADMISSION 13u
#define BJ_RX_DROP_COMMIT_FULL 14u
#define BJ_RX_DROP_PORT_DOWN 15u
#define BJ_RX_DROP_SHORT 16u
#define BJ_RX_ERR_TUSER 17u
#define BJ_RX_ERR_FCS 18u
#define BJ_RX_ERR_RUNT 19u
#define BJ_RX_ERR_OVERSIZE 20u
#define BJ_RX_ERR_TRUNC 21u
#define BJ_NUM_RX_COUNTERS 22u

/* Size buckets b: 64, 65-127, 128-255, 256-511, 512-1023, 1024-1518, 1519 up */
#define BJ_NUM_SIZE_BUCKETS 7u

/* Transmit port counters */
#define BJ_TX_FRAMES_EXP 0u
#define BJ_TX_FRAMES_PRE 1u
#define BJ_TX_OCTETS 2u
#define BJ_TX_UNICAST 3u
#define BJ_TX_MULTICAST 4u
#define BJ_TX_BROADCAST 5u
#define BJ_TX_SIZE(b) (6u + (b))
#define BJ_TX_ERR 13u
#define BJ_NUM_TX_COUNTERS 14u

/* Transmit class counters of class c */
#define BJ_CLASS_TX_FRAMES(c) (c)
#define BJ_CLASS_TX_OCTETS(c) (8u + (c))
#define BJ_CLASS_TAIL_DROP(c) (16u + (c))
#define BJ_NUM_CLASS_COUNTERS 24u

/* Switch counters: commit outcomes d, then FDB events */
#define BJ_SW_COMMIT(d) (d)
#define BJ_SW_FDB_LEARNED 12u
#define BJ_SW_FDB_MOVED 13u
#define BJ_SW_FDB_AGED 14u
#define BJ_SW_FDB_LEARN_DROP_FULL 15u
#define BJ_SW_FDB_LEARN_DROP_FIFO 16u
#define BJ_NUM_SW_COUNTERS 17u

/* Stream filter and stream gate counters */
#define BJ_NUM_FILTERS 256u
#define BJ_FILTER_MATCHING 0u
#define BJ_FILTER_PASSING 1u
#define BJ_FILTER_DISCARD_GATE 2u
#define BJ_FILTER_DISCARD_SDU 3u
#define BJ_FILTER_RED 4u
#define BJ_NUM_FILTER_COUNTERS 5u
#define BJ_NUM_SGATES 64u
#define BJ_SGATE_PASSED 0u
#define BJ_SGATE_DISCARDED 1u
#define BJ_NUM_SGATE_COUNTERS 2u

#endif
