// Management unit constants and statistics layout

package bj_mgmt_pkg;

  import bj_pkg::*;

  // Counters and increments
  localparam int STAT_W = 64;
  localparam int STAT_INC_W = 20;
  localparam int STAT_COUNT_ACC_W = 6;
  localparam int STAT_ROW_W = 8;
  localparam int STAT_FIELD_W = 5;

  // A filter or gate read waits this long for a cycle without a filtering
  // outcome before it holds commit. The free cycle reaches the counters one
  // policing latency and one register later.
  localparam int PSFP_GAP_WAIT = 8;
  localparam int PSFP_GAP_DELAY = POLICE_LAT + 1;

  // Counter groups, also the STATS_CLEAR bit positions
  typedef enum logic [2:0] {
    STAT_RX     = 3'd0,
    STAT_TX     = 3'd1,
    STAT_CLASS  = 3'd2,
    STAT_SWITCH = 3'd3,
    STAT_FILTER = 3'd4,
    STAT_SGATE  = 3'd5
  } bj_stat_group_e;
  localparam int NUM_STAT_GROUPS = 6;

  // Receive port counters, in address order
  typedef enum int {
    RX_FRAMES_EXP,
    RX_FRAMES_PRE,
    RX_OCTETS,
    RX_UNICAST,
    RX_MULTICAST,
    RX_BROADCAST,
    RX_SIZE_64,
    RX_SIZE_65_127,
    RX_SIZE_128_255,
    RX_SIZE_256_511,
    RX_SIZE_512_1023,
    RX_SIZE_1024_1518,
    RX_SIZE_1519_MAX,
    RX_DROP_ADMISSION,
    RX_DROP_COMMIT_FULL,
    RX_DROP_PORT_DOWN,
    RX_DROP_SHORT,
    RX_ERR_TUSER,
    RX_ERR_FCS,
    RX_ERR_RUNT,
    RX_ERR_OVERSIZE,
    RX_ERR_TRUNC,
    NUM_RX_COUNTERS
  } bj_rx_counter_e;

  // Transmit port counters
  typedef enum int {
    TX_FRAMES_EXP,
    TX_FRAMES_PRE,
    TX_OCTETS,
    TX_UNICAST,
    TX_MULTICAST,
    TX_BROADCAST,
    TX_SIZE_64,
    TX_SIZE_65_127,
    TX_SIZE_128_255,
    TX_SIZE_256_511,
    TX_SIZE_512_1023,
    TX_SIZE_1024_1518,
    TX_SIZE_1519_MAX,
    TX_ERR,
    NUM_TX_COUNTERS
  } bj_tx_counter_e;

  localparam int NUM_SIZE_BUCKETS = 7;

  // Transmit class counters: frames, octets and tail drops of each class
  localparam int CLASS_FRAMES = 0;
  localparam int CLASS_OCTETS = NUM_CLASSES;
  localparam int CLASS_TAIL_DROP = 2 * NUM_CLASSES;
  localparam int NUM_CLASS_COUNTERS = 3 * NUM_CLASSES;

  // Switch counters, one per row
  localparam int SW_COMMIT = 0;
  localparam int SW_FDB_LEARNED = NUM_DROP_CAUSES;
  localparam int SW_FDB_MOVED = NUM_DROP_CAUSES + 1;
  localparam int SW_FDB_AGED = NUM_DROP_CAUSES + 2;
  localparam int SW_FDB_DROP_FULL = NUM_DROP_CAUSES + 3;
  localparam int SW_FDB_DROP_FIFO = NUM_DROP_CAUSES + 4;
  localparam int NUM_SW_COUNTERS = NUM_DROP_CAUSES + 5;

  // Stream filter and stream gate counters
  typedef enum int {
    FILTER_MATCHING,
    FILTER_PASSING,
    FILTER_DISCARD_GATE,
    FILTER_DISCARD_SDU,
    FILTER_RED,
    NUM_FILTER_COUNTERS
  } bj_filter_counter_e;

  typedef enum int {
    SGATE_PASSED,
    SGATE_DISCARDED,
    NUM_SGATE_COUNTERS
  } bj_sgate_counter_e;

  // Interrupt status bits
  typedef enum int {
    IRQ_TBL_DONE,
    IRQ_TBL_ERR,
    IRQ_LEARN_DROP,
    IRQ_FDB_SET_FULL,
    IRQ_TS_AVAIL,
    IRQ_TS_OVERFLOW,
    IRQ_GATE_CHANGE_DONE,
    IRQ_GATE_CONFIG_ERR,
    IRQ_RX_ERR,
    IRQ_RX_DROP,
    IRQ_TX_ERR,
    NUM_IRQ
  } bj_irq_e;

  // Egress timestamp FIFOs
  localparam int TS_DEPTH = 8;
  localparam int TS_COUNT_W = $clog2(TS_DEPTH + 1);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    bj_ts_t           ts;
  } bj_ts_entry_t;

  // Counter selected by a register read
  typedef struct packed {
    bj_stat_group_e          group;
    logic [STAT_ROW_W-1:0]   row;
    logic [STAT_FIELD_W-1:0] field;
  } bj_stat_sel_t;

endpackage
