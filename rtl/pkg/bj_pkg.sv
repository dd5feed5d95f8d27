// Shared parameters, types and records of the Bojnice-TSN switch core.
//
// Sizes default to the full product. A layout run at reduced size defines
// BJ_REDUCED, which shrinks the memories but keeps every interface the same.
// Proofs define BJ_FORMAL for 2 ports of 2 classes, a buffer of 32 cells,
// a pool of 16 descriptors and gate lists of 4 entries.

package bj_pkg;

  // Ports and streams
`ifdef BJ_FORMAL
  localparam int NUM_NET_PORTS = 1;
  localparam int NUM_PORTS = 2;
  localparam int MGMT_PORT = 1;
  localparam int NUM_FAST_PORTS = 1;
`else
  localparam int NUM_NET_PORTS = 8;
  localparam int NUM_PORTS = 9;
  localparam int MGMT_PORT = 8;
  localparam int NUM_FAST_PORTS = 4;
`endif
  localparam int PORT_W = 4;
  localparam int NUM_SIDES = 2;
  localparam int SIDE_EXP = 0;
  localparam int SIDE_PRE = 1;
  localparam int NUM_STREAMS = NUM_PORTS * NUM_SIDES;
  localparam int STREAM_W = 5;
`ifdef BJ_FORMAL
  localparam int NUM_CLASSES = 2;
`else
  localparam int NUM_CLASSES = 8;
`endif
  localparam int CLASS_W = 3;

  // Stream interfaces
  localparam int DATA_W = 128;
  localparam int KEEP_W = DATA_W / 8;
  localparam int MGMT_DATA_W = 64;
  localparam int MGMT_KEEP_W = MGMT_DATA_W / 8;

  // Frames
  localparam int MIN_FRAME_OCTETS = 64;
  localparam int MAX_FRAME_OCTETS = 9216;
  localparam int PAD_OCTETS = 60;
  localparam int LEN_W = 14;
  localparam int HDR_OCTETS = 32;
  localparam int HDR_BITS = HDR_OCTETS * 8;
  localparam int HDR_LEN_W = 6;
  localparam int TAG_W = 8;
  localparam int VID_W = 12;
  localparam int PCP_W = 3;
  localparam int FID_W = 12;
  localparam int MAC_W = 48;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [31:0] CRC_SEED = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB_20E3;

  // Cells and banks
  localparam int CELL_OCTETS = 64;
  localparam int CELL_BITS = CELL_OCTETS * 8;
  localparam int BEATS_PER_CELL = CELL_OCTETS / KEEP_W;
  localparam int CELL_COUNT_W = 7;
  localparam int NUM_BANKS = 8;
  localparam int BANK_W = 3;
`ifdef BJ_FORMAL
  localparam int BANK_ROWS = 4;
`elsif BJ_REDUCED
  localparam int BANK_ROWS = 256;
`else
  localparam int BANK_ROWS = 2048;
`endif
  localparam int ROW_W = $clog2(BANK_ROWS);
  localparam int NUM_CELLS = NUM_BANKS * BANK_ROWS;
  localparam int CELL_W = ROW_W + BANK_W;
  localparam int CELL_CNT_W = CELL_W + 1;
  localparam int MAX_FRAME_CELLS = (MAX_FRAME_OCTETS + CELL_OCTETS - 1) / CELL_OCTETS;
  localparam int FRAME_CELLS_W = 8;
  localparam int READ_COUNT_W = 4;
  localparam int PREALLOC_DEPTH = 4;

  // Bank wheel. Lane l visits bank b in every cycle t with
  // (t - WHEEL_OFFSET[b]) mod WHEEL_LEN = l. Lanes 0 to NUM_PORTS-1 are the
  // ports' write lanes, the next NUM_PORTS their read lanes, and the rest
  // belong to the discard engine.
`ifdef BJ_FORMAL
  localparam int WHEEL_LEN = 8;
  localparam logic [NUM_BANKS-1:0][4:0] WHEEL_OFFSET = {
    5'd7, 5'd6, 5'd5, 5'd4, 5'd3, 5'd2, 5'd1, 5'd0
  };
`else
  localparam int WHEEL_LEN = 22;
  localparam logic [NUM_BANKS-1:0][4:0] WHEEL_OFFSET = {
    5'd19, 5'd17, 5'd14, 5'd11, 5'd8, 5'd6, 5'd3, 5'd0
  };
`endif
  localparam int WHEEL_W = 5;
  localparam int LANE_W = 5;
  localparam int LANE_WRITE0 = 0;
  localparam int LANE_READ0 = NUM_PORTS;
  localparam int LANE_DISC0 = 2 * NUM_PORTS;
  localparam int NUM_DISC_LANES = WHEEL_LEN - LANE_DISC0;

  // Buffer manager timing
  localparam int RD_LAT = 3;

  // Commit and queues
  localparam int COMMIT_DEPTH = 8;
  localparam int COMMIT_CNT_W = 4;
`ifdef BJ_FORMAL
  localparam int NUM_DESC = 16;
`elsif BJ_REDUCED
  localparam int NUM_DESC = 2048;
`else
  localparam int NUM_DESC = 16384;
`endif
  localparam int DESC_IDX_W = $clog2(NUM_DESC);
  localparam int DESC_CNT_W = DESC_IDX_W + 1;
  localparam int NUM_QUEUES = NUM_PORTS * NUM_CLASSES;
  localparam int FANOUT_W = 4;

  // Tables
  localparam int VLAN_ENTRIES = 4096;
  localparam int VLAN_IDX_W = 12;
`ifdef BJ_REDUCED
  localparam int FDB_SETS = 256;
`else
  localparam int FDB_SETS = 2048;
`endif
  localparam int FDB_SET_W = $clog2(FDB_SETS);
  localparam int FDB_WAYS = 4;
  localparam int FDB_WAY_W = 2;
  localparam int MCAST_GROUPS = 512;
  localparam int MCAST_IDX_W = 9;
  localparam int FWD_LAT = 8;

  // Time
  localparam int SEC_W = 48;
  localparam int NS_W = 32;
  localparam int FRAC_W = 16;
  localparam int TS_W = SEC_W + NS_W;
  localparam logic [NS_W-1:0] NS_PER_SEC = 32'd1_000_000_000;

  // Scheduled traffic
`ifdef BJ_FORMAL
  localparam int GCL_ENTRIES = 4;
`elsif BJ_REDUCED
  localparam int GCL_ENTRIES = 16;
`else
  localparam int GCL_ENTRIES = 256;
`endif
  localparam int GCL_IDX_W = $clog2(GCL_ENTRIES);
  localparam int GCL_LEN_W = GCL_IDX_W + 1;
  localparam int INTERVAL_W = 32;
  localparam int TTC_W = 32;
  localparam logic [TTC_W-1:0] TTC_NEVER = '1;
  localparam int NUM_SGATES = 64;
  localparam int SGATE_W = $clog2(NUM_SGATES);
`ifdef BJ_FORMAL
  localparam int SGCL_ENTRIES = 4;
`else
  localparam int SGCL_ENTRIES = 32;
`endif
  localparam int SGCL_IDX_W = $clog2(SGCL_ENTRIES);

  // Per-stream filtering and policing
  localparam int NUM_STREAM_IDS = 256;
  localparam int NUM_FILTERS = 256;
  localparam int FILTER_W = $clog2(NUM_FILTERS);
  localparam int NUM_METERS = 256;
  localparam int METER_W = $clog2(NUM_METERS);
  localparam int SID_HANDLE_W = 8;
  localparam int POLICE_LAT = 8;

  // Cut-through
  localparam int CT_RING_BEATS = 64;
  localparam int CT_RING_W = $clog2(CT_RING_BEATS);
  localparam int CT_WINDOW_BEATS = 64;
  localparam int CT_WINDOW_W = $clog2(CT_WINDOW_BEATS);
  localparam int BEAT_IDX_W = 10;
  // A claim is refused past this many beats, so the ring still holds beat 0
  localparam int CT_CLAIM_MAX_BEATS = 48;

  // Register access
  localparam int AXIL_ADDR_W = 16;
  localparam int TBL_DATA_W = 256;
  localparam int TBL_INDEX_W = 16;

  // Register regions answered by units other than management
  localparam logic [AXIL_ADDR_W-1:0] REG_GATE_BASE = 16'h2000;
  localparam logic [AXIL_ADDR_W-1:0] REG_GATE_LAST = 16'h3FFF;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSFP_BASE = 16'h4000;
  localparam logic [AXIL_ADDR_W-1:0] REG_PSFP_LAST = 16'h4FFF;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATS_BASE = 16'h8000;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATS_LAST = 16'hFFFF;
  localparam int REG_ACK_MAX = 16;

  // Initialization bound in cycles after reset
  localparam int INIT_CYCLES_MAX = 16384;

  // Enumerations
  typedef enum logic [1:0] {
    SPEED_1G  = 2'd0,
    SPEED_2G5 = 2'd1,
    SPEED_10G = 2'd2,
    SPEED_25G = 2'd3
  } bj_speed_e;

  typedef enum logic [1:0] {
    ACCEPT_ALL      = 2'd0,
    ACCEPT_TAGGED   = 2'd1,
    ACCEPT_UNTAGGED = 2'd2
  } bj_accept_e;

  typedef enum logic [1:0] {
    EDIT_KEEP    = 2'd0,
    EDIT_PUSH    = 2'd1,
    EDIT_POP     = 2'd2,
    EDIT_REWRITE = 2'd3
  } bj_edit_e;

  // Drop causes, one counter each
  typedef enum logic [3:0] {
    DROP_NONE        = 4'd0,
    DROP_RX_ERROR    = 4'd1,
    DROP_ADMISSION   = 4'd2,
    DROP_COMMIT_FULL = 4'd3,
    DROP_PORT_DOWN   = 4'd4,
    DROP_VLAN        = 4'd5,
    DROP_NO_DEST     = 4'd6,
    DROP_STREAM_GATE = 4'd7,
    DROP_MAX_SDU     = 4'd8,
    DROP_METER       = 4'd9,
    DROP_QUEUE       = 4'd10,
    DROP_SHORT       = 4'd11
  } bj_drop_e;
  localparam int NUM_DROP_CAUSES = 12;

  // Receive error causes carried in the end record
  typedef enum logic [2:0] {
    RXERR_NONE     = 3'd0,
    RXERR_TUSER    = 3'd1,
    RXERR_FCS      = 3'd2,
    RXERR_RUNT     = 3'd3,
    RXERR_OVERSIZE = 3'd4,
    RXERR_TRUNC    = 3'd5
  } bj_rxerr_e;

  // Why a frame is sent to the management port
  typedef enum logic [1:0] {
    REASON_FORWARD = 2'd0,
    REASON_FLOOD   = 2'd1,
    REASON_TRAP    = 2'd2
  } bj_reason_e;

  // Table bus targets
  typedef enum logic [3:0] {
    TBL_VLAN      = 4'd0,
    TBL_MCAST     = 4'd1,
    TBL_FDB       = 4'd2,
    TBL_GCL       = 4'd3,
    TBL_SGCL      = 4'd4,
    TBL_STREAM_ID = 4'd5,
    TBL_FILTER    = 4'd6,
    TBL_METER     = 4'd7
  } bj_tbl_e;
  localparam int NUM_TBL_TARGETS = 8;

  typedef enum logic [1:0] {
    TBL_OP_READ   = 2'd0,
    TBL_OP_WRITE  = 2'd1,
    TBL_OP_DELETE = 2'd2,
    TBL_OP_FLUSH  = 2'd3
  } bj_tbl_op_e;

  // Frame destination kind, from the DA
  typedef enum logic [1:0] {
    CAST_UNICAST   = 2'd0,
    CAST_MULTICAST = 2'd1,
    CAST_BROADCAST = 2'd2
  } bj_cast_e;

  // Port gate list operations
  typedef enum logic [1:0] {
    GATE_OP_SET     = 2'd0,
    GATE_OP_HOLD    = 2'd1,
    GATE_OP_RELEASE = 2'd2
  } bj_gate_op_e;

  // Outcome of per-stream filtering and policing for one frame
  typedef enum logic [2:0] {
    PSFP_PASS      = 3'd0,
    PSFP_DROP_GATE = 3'd1,
    PSFP_DROP_SDU  = 3'd2,
    PSFP_DROP_RED  = 3'd3,
    PSFP_DROP_OTHER = 3'd4
  } bj_psfp_res_e;

  // Basic types
  typedef logic [STREAM_W-1:0] bj_stream_t;
  typedef logic [CELL_W-1:0] bj_cell_t;
  typedef logic [CLASS_W-1:0] bj_class_t;

  // Time of day
  typedef struct packed {
    logic [SEC_W-1:0]  sec;
    logic [NS_W-1:0]   ns;
    logic [FRAC_W-1:0] frac;
  } bj_time_t;

  typedef logic [TS_W-1:0] bj_ts_t;

  // Time counter control; set and step are one-cycle pulses
  typedef struct packed {
    logic [7:0]        incr_ns;
    logic [FRAC_W-1:0] incr_frac;
    logic              set;
    bj_time_t          set_value;
    logic              step;
    logic              step_neg;
    logic [SEC_W-1:0]  step_sec;
    logic [NS_W-1:0]   step_ns;
  } bj_time_ctl_t;

  // One 128-bit beat of a MAC service interface
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              last;
    logic              err;
  } bj_beat_t;

  // Management port sidebands, valid with the first beat
  typedef struct packed {
    logic                     directed;
    logic [NUM_NET_PORTS-1:0] dest;
    bj_class_t                tclass;
    logic                     ts_req;
    logic [TAG_W-1:0]         ts_tag;
  } bj_host_rx_sb_t;

  typedef struct packed {
    bj_ts_t            ts;
    logic [PORT_W-1:0] port;
    bj_class_t         tclass;
    bj_reason_e        reason;
  } bj_host_tx_sb_t;

  // One cell row of a bank
  typedef struct packed {
    logic [CELL_BITS-1:0]    data;
    bj_cell_t                next1;
    bj_cell_t                next2;
    logic [CELL_COUNT_W-1:0] count;
    logic                    first;
    logic                    last;
    logic                    err;
    bj_ts_t                  ts;
  } bj_cell_row_t;

  // Header record, sent at the second beat
  typedef struct packed {
    logic [HDR_BITS-1:0]  data;
    logic [HDR_LEN_W-1:0] len;
    bj_stream_t           stream;
    logic [TAG_W-1:0]     tag;
    bj_cell_t             head;
    bj_class_t            aclass;
    bj_host_rx_sb_t       host;
  } bj_hdr_t;

  // End-of-frame record
  typedef struct packed {
    logic [LEN_W-1:0]         len;
    logic [FRAME_CELLS_W-1:0] cells;
    bj_rxerr_e                err;
    bj_cell_t                 cell0;
    bj_cell_t                 cell1;
    bj_cell_t                 cell2;
    logic [TAG_W-1:0]         tag;
  } bj_end_t;

  // Forwarding result, one per header
  typedef struct packed {
    bj_stream_t                      stream;
    logic [TAG_W-1:0]                tag;
    logic [NUM_PORTS-1:0]            dest;
    logic [NUM_PORTS-1:0][1:0]       edit;
    logic [VID_W-1:0]                vid;
    logic [PCP_W-1:0]                pcp;
    bj_class_t                       qclass;
    bj_class_t                       aclass;
    bj_drop_e                        drop;
    bj_reason_e                      reason;
    logic                            cut;
    logic                            ts_req;
    logic [TAG_W-1:0]                ts_tag;
    // Per-stream filtering and policing, applied at commit
    logic                            psfp;
    logic [FILTER_W-1:0]             filter;
    logic [SGATE_W-1:0]              sgate;
    logic                            meter_en;
    logic [METER_W-1:0]              meter;
    logic [LEN_W-1:0]                max_sdu;
    logic                            dei;
    // Source learning, requested at commit for good frames
    logic                            learn;
    logic [MAC_W-1:0]                sa;
    logic [FID_W-1:0]                fid;
  } bj_fwd_res_t;

  // Fields of a forwarding result that commit needs to take and police a
  // frame, kept for the head of every receive context
  typedef struct packed {
    logic                 psfp;
    logic [FILTER_W-1:0]  filter;
    logic [SGATE_W-1:0]   sgate;
    logic                 meter_en;
    logic [METER_W-1:0]   meter;
    logic [LEN_W-1:0]     max_sdu;
    logic                 dei;
    bj_drop_e             drop;
    logic [NUM_PORTS-1:0] dest;
  } bj_commit_head_t;

  // Queue descriptor, one per queued copy
  typedef struct packed {
    bj_cell_t                 head;
    bj_cell_t                 second;
    logic [LEN_W-1:0]         len;
    logic [FRAME_CELLS_W-1:0] cells;
    logic [FANOUT_W-1:0]      fanout;
    bj_stream_t               stream;
    logic [TAG_W-1:0]         tag;
    bj_class_t                qclass;
    bj_class_t                aclass;
    bj_edit_e                 edit;
    logic [VID_W-1:0]         vid;
    logic [PCP_W-1:0]         pcp;
    bj_reason_e               reason;
    logic                     cut;
    logic                     ts_req;
    logic [TAG_W-1:0]         ts_tag;
    // Metered yellow, so DEI 1 where the frame leaves tagged
    logic                     yellow;
  } bj_desc_t;

  // Enqueue request from commit; desc.edit and desc.fanout are set per copy
  typedef struct packed {
    bj_desc_t                  desc;
    logic [NUM_PORTS-1:0]      dest;
    logic [NUM_PORTS-1:0][1:0] edit;
  } bj_enq_req_t;

  // Cell write, from a receive context. An unused cell goes back to its
  // free FIFO without a RAM write or an admission charge.
  typedef struct packed {
    logic         unused;
    bj_cell_t     addr;
    bj_cell_row_t row;
    bj_class_t    aclass;
  } bj_wr_req_t;

  // Cell read, from a transmit side; the release fields credit admission
  typedef struct packed {
    bj_cell_t            addr;
    logic [FANOUT_W-1:0] fanout;
    bj_stream_t          stream;
    bj_class_t           aclass;
  } bj_rd_req_t;

  // Frame discard, from commit
  typedef struct packed {
    bj_cell_t                 cell0;
    bj_cell_t                 cell1;
    bj_cell_t                 cell2;
    logic [FRAME_CELLS_W-1:0] cells;
    bj_stream_t               stream;
    bj_class_t                aclass;
  } bj_disc_req_t;

  // Table bus from management
  typedef struct packed {
    bj_tbl_e                target;
    bj_tbl_op_e             op;
    logic [TBL_INDEX_W-1:0] index;
    logic [TBL_DATA_W-1:0]  wdata;
  } bj_tbl_req_t;

  // A unit drives its response only for its own targets and zero otherwise,
  // so the top level ORs the responses of all units
  typedef struct packed {
    logic                  err;
    logic [TBL_DATA_W-1:0] rdata;
  } bj_tbl_rsp_t;

  // Register bus from management to a unit that owns a region. A request is
  // a one-cycle wr or rd pulse; the unit answers it with one ack pulse 1 to
  // REG_ACK_MAX cycles later, and no new request comes before the ack.
  typedef struct packed {
    logic                   wr;
    logic                   rd;
    logic [AXIL_ADDR_W-1:2] word;
    logic [31:0]            wdata;
    logic [3:0]             strb;
  } bj_reg_req_t;

  typedef struct packed {
    logic        ack;
    logic        err;
    logic [31:0] rdata;
  } bj_reg_rsp_t;

  // Per-port configuration
  typedef struct packed {
    logic                                enable;
    bj_speed_e                           speed;
    logic [NUM_CLASSES-1:0]              preempt;
    logic [NUM_CLASSES-1:0][CLASS_W-1:0] prio_map;
    logic [PCP_W-1:0]                    default_pcp;
    logic [VID_W-1:0]                    pvid;
    bj_accept_e                          accept;
    logic                                ingress_filter;
    logic                                sw_hold;
    logic [CELL_CNT_W-1:0]               adm_threshold;
    logic                                ct_enable;
    logic                                learn_enable;
    logic [NUM_CLASSES-1:0]              cbs_enable;
    logic [NUM_CLASSES-1:0][31:0]        idle_slope;
  } bj_port_cfg_t;

  // Switch-wide configuration from the register file
  typedef struct packed {
    bj_port_cfg_t [NUM_PORTS-1:0]           port;
    logic [CELL_CNT_W-1:0]                  reserve_exp;
    logic [CELL_CNT_W-1:0]                  reserve_pre;
    logic [CELL_CNT_W-1:0]                  adm_headroom;
    logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_threshold;
    logic [NUM_CLASSES-1:0][CELL_CNT_W-1:0] queue_cell_threshold;
    logic [NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frame_threshold;
    logic [DESC_CNT_W-1:0]                  desc_reserve;
    logic [31:0]                            age_period;
  } bj_cfg_t;

  // Receive statistics, one pulse per frame outcome of a context
  typedef struct packed {
    logic             frame;
    logic [LEN_W-1:0] len;
    bj_cast_e         cast;
    logic drop_admission;
    logic drop_commit_full;
    logic drop_port_down;
    logic drop_short;
    logic err_tuser;
    logic err_fcs;
    logic err_runt;
    logic err_oversize;
    logic err_trunc;
  } bj_rx_stat_t;

  // Transmit statistics, one pulse per frame sent, at its last beat
  typedef struct packed {
    logic             frame;
    logic [LEN_W-1:0] len;
    bj_cast_e         cast;
    bj_class_t        tclass;
    logic             err;
  } bj_tx_stat_t;

  // Egress timestamp of a host frame that asked for one
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
    bj_ts_t           ts;
  } bj_ts_evt_t;

  // Per-stream filtering and policing outcome, one frame per cycle at most
  typedef struct packed {
    logic                valid;
    logic [FILTER_W-1:0] filter;
    logic [SGATE_W-1:0]  sgate;
    bj_psfp_res_e        result;
  } bj_psfp_stat_t;

  // Stream identification tuple of one header, in table entry order
  typedef struct packed {
    logic             is_tagged;
    logic [15:0]      etype;
    logic [PCP_W-1:0] pcp;
    logic [VID_W-1:0] vid;
    logic [MAC_W-1:0] sa;
    logic [MAC_W-1:0] da;
  } bj_sid_key_t;

  // Stream filter and gate of one header, from PSFP to the forwarding result
  typedef struct packed {
    logic                psfp;
    logic [FILTER_W-1:0] filter;
    logic [SGATE_W-1:0]  sgate;
    logic                meter_en;
    logic [METER_W-1:0]  meter;
    logic [LEN_W-1:0]    max_sdu;
    logic                dei;
    logic                gate_closed;
    logic                ipv_valid;
    bj_class_t           ipv;
  } bj_psfp_look_t;

  // Policing request from commit, one frame per cycle at most. early_drop
  // marks a frame already lost to a receive error, the VLAN rules or an
  // empty destination set; gate_closed is the gate state its header saw.
  typedef struct packed {
    logic                psfp;
    logic [FILTER_W-1:0] filter;
    logic [SGATE_W-1:0]  sgate;
    logic                meter_en;
    logic [METER_W-1:0]  meter;
    logic [LEN_W-1:0]    max_sdu;
    logic                dei;
    logic                gate_closed;
    logic                early_drop;
    logic [LEN_W-1:0]    len;
  } bj_police_req_t;

  // Learning request from commit to the FDB update engine
  typedef struct packed {
    logic [FID_W-1:0]  fid;
    logic [MAC_W-1:0]  mac;
    logic [PORT_W-1:0] port;
  } bj_learn_req_t;

  // FDB events, one-cycle pulses
  typedef struct packed {
    logic learned;
    logic moved;
    logic aged;
    logic learn_drop_full;
    logic learn_drop_fifo;
  } bj_fdb_evt_t;

  // Gate engine events, one-cycle pulses
  typedef struct packed {
    logic change_done;
    logic config_err;
  } bj_gate_evt_t;

  // Gate state of one network port, every cycle. ttc is the time in ns until
  // the class's gate closes, 0 while it is closed and TTC_NEVER when no close
  // is scheduled ahead.
  typedef struct packed {
    logic [NUM_CLASSES-1:0]            open;
    logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc;
    logic                              hold;
  } bj_port_gate_t;

  // One stream gate, every cycle; tick pulses when the gate's list entry
  // changes, which starts a new interval for the octet limit
  typedef struct packed {
    logic      open;
    logic      ipv_valid;
    bj_class_t ipv;
    logic      tick;
  } bj_sgate_t;

  // Commit statistics, one outcome per cycle at most
  typedef struct packed {
    logic     valid;
    logic     enqueued;
    bj_drop_e drop;
  } bj_commit_stat_t;

  // One beat of an express context's cut-through ring, with the cell it is
  // written to (addr). last marks the frame's final stored beat, which for a
  // frame cut short is the beat that closes its last cell, and err is tuser
  // or the cut. The FCS outcome comes later, in the progress counters.
  typedef struct packed {
    bj_beat_t beat;
    bj_cell_t addr;
  } bj_ct_beat_t;

  // State of the frame an express receive context is writing. cells counts
  // the frame's cells whose bank write has completed. done marks the last
  // beat received, and err with done marks a frame that must leave stomped
  // (tuser, FCS, runt, truncated or oversize). settled marks every cell of
  // every earlier frame of the context written (of every frame, while active
  // is low).
  typedef struct packed {
    logic                     active;
    logic [TAG_W-1:0]         tag;
    logic [BEAT_IDX_W-1:0]    beats;
    logic [FRAME_CELLS_W-1:0] cells;
    logic                     done;
    logic                     err;
    logic                     settled;
  } bj_ct_count_t;

  // Progress record of an express receive context, every cycle
  typedef struct packed {
    bj_ct_count_t count;
  } bj_ct_prog_t;

  // Cut-through stream of an express receive context. After a claim the
  // context replays the claimed frame from beat 0, one beat per cycle, and
  // then passes on each new beat as it is written, with no back-pressure.
  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [BEAT_IDX_W-1:0] index;
    bj_ct_beat_t           beat;
  } bj_ct_stream_t;

  // Replay request to an express receive context, from the claims that name
  // it as ingress
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } bj_ct_replay_t;

  // Cut-through decision to one egress port, a one-cycle pulse from commit
  // with the queue manager's answer, for an accepted copy only. The port's
  // express side is claimed until that frame's last beat has left. max_sdu is the frame's limit; a longer
  // frame is stomped.
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] ingress;
    logic [TAG_W-1:0]  tag;
    logic [LEN_W-1:0]  max_sdu;
  } bj_ct_claim_t;

  // Lane that a bank serves at a wheel position
  function automatic logic [LANE_W-1:0] wheel_lane(input logic [WHEEL_W-1:0] pos, input int bank);
    logic [WHEEL_W:0] diff;
    diff = {1'b0, pos} - (WHEEL_W + 1)'(WHEEL_OFFSET[bank]);
    if (diff[WHEEL_W]) diff = diff + (WHEEL_W + 1)'(WHEEL_LEN);
    return LANE_W'(diff);
  endfunction

  // Stream index helpers
  function automatic bj_stream_t stream_of(input int port, input int side);
    return bj_stream_t'(port * NUM_SIDES + side);
  endfunction

  function automatic logic [PORT_W-1:0] port_of(input bj_stream_t stream);
    return PORT_W'(stream >> 1);
  endfunction

  // Transmit staging. A side starts a frame once its staged cells last
  // through the longest wait of its first bank read: one turn of the wheel,
  // the bank RAM and the path from the request flop to the MAC. Cycles per
  // 64-octet cell are in sixteenths and rounded down.
  localparam int TX_READ_PATH = 2;
  localparam int TX_WAIT16 = 16 * (WHEEL_LEN + RD_LAT + TX_READ_PATH);
  localparam int TX_STAGE_1G = (TX_WAIT16 + 2621 - 1) / 2621;
  localparam int TX_STAGE_2G5 = (TX_WAIT16 + 1048 - 1) / 1048;
  localparam int TX_STAGE_10G = (TX_WAIT16 + 262 - 1) / 262;
  localparam int TX_STAGE_25G = (TX_WAIT16 + 104 - 1) / 104;
  localparam int TX_STAGE_MAX = TX_STAGE_25G;
  localparam int TX_STAGE_W = $clog2(TX_STAGE_MAX + 1);
  localparam int TX_CELL_IDX_W = $clog2(TX_STAGE_MAX);
  localparam int TX_STAGE_TAG_W = CLASS_W + 1 + TX_CELL_IDX_W;
  // A reader that finds no room for its next cell waits up to a turn for
  // that bank again, and by then holds one row fewer than its depth
  localparam int TX_READ_CELLS = TX_STAGE_MAX + 1;

  function automatic logic [TX_STAGE_W-1:0] tx_stage_depth(input bj_speed_e speed);
    case (speed)
      SPEED_1G:  return TX_STAGE_W'(TX_STAGE_1G);
      SPEED_2G5: return TX_STAGE_W'(TX_STAGE_2G5);
      SPEED_10G: return TX_STAGE_W'(TX_STAGE_10G);
      default:   return TX_STAGE_W'(TX_STAGE_25G);
    endcase
  endfunction

endpackage
