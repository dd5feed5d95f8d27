// Table entry layouts and widths inside per-stream filtering and policing

package bj_psfp_pkg;

  import bj_pkg::*;

  localparam int SID_GROUP = 16;
  localparam int SID_GROUPS = NUM_STREAM_IDS / SID_GROUP;
  localparam int SID_IDX_W = $clog2(NUM_STREAM_IDS);

  // Meter arithmetic: rates in 2^-16 octets per tick, tokens in 2^-16 octets
  localparam int TICK_CYCLES_W = 4;
  localparam int TICK_W = 48;
  localparam int RATE_W = 24;
  localparam int BURST_W = 24;
  localparam int FRAC_BITS = 16;
  localparam int TOKEN_W = BURST_W + FRAC_BITS;
  localparam int ELAPSED_W = 32;
  localparam int HALF_W = ELAPSED_W / 2;
  localparam int PART_W = HALF_W + RATE_W;
  localparam int PRODUCT_W = ELAPSED_W + RATE_W;
  localparam int CREDIT_W = TOKEN_W + 1;
  localparam int METER_HIST = 7;
  localparam int HIST_SEL_W = 3;

  // Gates
  localparam int OCTET_W = 24;

  // Stream identification entry, bits [255:0] of the table data
  typedef struct packed {
    logic                    valid;
    logic [4:0]              reserved;
    logic                    mode;
    logic [SID_HANDLE_W-1:0] handle;
    logic                    tagged_care;
    logic                    etype_care;
    logic [PCP_W-1:0]        pcp_mask;
    logic [VID_W-1:0]        vid_mask;
    logic [MAC_W-1:0]        sa_mask;
    logic [MAC_W-1:0]        da_mask;
    bj_sid_key_t             key;
  } bj_sid_entry_t;

  // Compared form of an entry. The tuple bits other than the EtherType go in
  // pairs, each pair with the set of its four values that match, and the
  // EtherType keeps its key and one care bit.
  localparam int SID_PAIR_BITS = 1 + PCP_W + VID_W + 2 * MAC_W;
  localparam int SID_PAIRS = SID_PAIR_BITS / 2;
  localparam int ETYPE_W = 16;

  typedef struct packed {
    logic [SID_PAIRS-1:0][3:0] pair_set;
    logic                      etype_care;
    logic [ETYPE_W-1:0]        etype;
  } bj_sid_match_t;

  // Stream filter entry, bits [35:0] of the table data
  typedef struct packed {
    logic [PCP_W-1:0]   pcp;
    logic               wildcard_en;
    logic               enable;
    logic               blocked;
    logic               block_oversize;
    logic [METER_W-1:0] meter;
    logic               meter_en;
    logic [SGATE_W-1:0] sgate;
    logic [LEN_W-1:0]   max_sdu;
  } bj_filter_entry_t;

  localparam int FILTER_ENTRY_W = $bits(bj_filter_entry_t);

  // Flow meter parameters, bits [99:0] of the table data
  typedef struct packed {
    logic               mark_red_enable;
    logic               drop_yellow;
    logic               color_aware;
    logic               coupling;
    logic [BURST_W-1:0] ebs;
    logic [RATE_W-1:0]  eir;
    logic [BURST_W-1:0] cbs;
    logic [RATE_W-1:0]  cir;
  } bj_meter_cfg_t;

  localparam int METER_CFG_W = $bits(bj_meter_cfg_t);

  // Flow meter state, kept in RAM
  typedef struct packed {
    logic               mark_red;
    logic [TICK_W-1:0]  last;
    logic [TOKEN_W-1:0] te;
    logic [TOKEN_W-1:0] tc;
  } bj_meter_state_t;

  localparam int METER_STATE_W = $bits(bj_meter_state_t);

  function automatic logic [TOKEN_W-1:0] full_bucket(input logic [BURST_W-1:0] burst);
    return {burst, {FRAC_BITS{1'b0}}};
  endfunction

endpackage
