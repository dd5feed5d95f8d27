// Types and the FDB set hash used inside the forwarding pipeline

package bj_fwd_pkg;

  import bj_pkg::*;

  localparam int FDB_DEST_W = 9;
  localparam int FDB_HASH_W = 11;
  localparam int TBL_SET_LSB = 74;
  localparam int TBL_WAY_LSB = 72;
  localparam int TBL_FOUND_BIT = 71;

  // VLAN table row, same layout as the table bus
  typedef struct packed {
    logic [FID_W-1:0]     fid;
    logic [NUM_PORTS-1:0] untag;
    logic [NUM_PORTS-1:0] member;
  } bj_vlan_entry_t;

  // Table bus fields of an FDB entry
  typedef struct packed {
    logic                  is_static;
    logic [FDB_DEST_W-1:0] dest;
    logic                  group;
    logic [FID_W-1:0]      fid;
    logic [MAC_W-1:0]      mac;
  } bj_fdb_fields_t;

  localparam int FDB_FIELDS_W = $bits(bj_fdb_fields_t);

  typedef struct packed {
    logic           valid;
    bj_fdb_fields_t fields;
  } bj_fdb_entry_t;

  typedef bj_fdb_entry_t [FDB_WAYS-1:0] bj_fdb_set_t;

  localparam int FDB_SET_BITS = $bits(bj_fdb_set_t);

  // Aging state of one entry, kept only in the engine's copy. fresh marks an
  // entry written in the period whose bank parity is born.
  typedef struct packed {
    logic fresh;
    logic born;
    logic idle;
  } bj_fdb_age_t;

  typedef bj_fdb_age_t [FDB_WAYS-1:0] bj_fdb_age_set_t;

  // Row of the engine's copy
  typedef struct packed {
    bj_fdb_age_set_t age;
    bj_fdb_set_t     set;
  } bj_fdb_row_t;

  localparam int FDB_ROW_BITS = $bits(bj_fdb_row_t);

  // Learning and aging
  localparam int LEARN_FIFO_DEPTH = 16;
  localparam int AGE_UNIT_W = 10;
  localparam int FDB_ENTRIES_W = $clog2(FDB_SETS * FDB_WAYS) + 1;

  // Flush selection in the table write data
  localparam int FLUSH_FID_LSB = 0;
  localparam int FLUSH_PORT_LSB = 16;
  localparam int FLUSH_BY_FID_BIT = 24;
  localparam int FLUSH_BY_PORT_BIT = 25;
  localparam int FLUSH_STATIC_BIT = 26;

  typedef struct packed {
    logic [FID_W-1:0]  fid;
    logic [PORT_W-1:0] port;
    logic              by_fid;
    logic              by_port;
    logic              with_static;
  } bj_fdb_flush_t;

  // Operations of the update engine
  typedef enum logic [2:0] {
    FDB_OP_READ   = 3'd0,
    FDB_OP_WRITE  = 3'd1,
    FDB_OP_DELETE = 3'd2,
    FDB_OP_LEARN  = 3'd3,
    FDB_OP_SCAN   = 3'd4,
    FDB_OP_FLUSH  = 3'd5
  } bj_fdb_op_e;

  // Learn request with its set, as queued
  typedef struct packed {
    logic [FDB_SET_W-1:0] set;
    bj_learn_req_t        req;
  } bj_learn_item_t;

  // Lookup hit of one entry, for aging
  typedef struct packed {
    logic                 valid;
    logic [FDB_SET_W-1:0] set;
    logic [FDB_WAY_W-1:0] way;
  } bj_fdb_hit_t;

  // Ways of one set that an aging scan removes, in the cycle of the write
  typedef struct packed {
    logic                 valid;
    logic [FDB_SET_W-1:0] set;
    logic [FDB_WAYS-1:0]  ways;
  } bj_fdb_removal_t;

  typedef enum logic [1:0] {
    TAGGING_NONE     = 2'd0,
    TAGGING_PRIORITY = 2'd1,
    TAGGING_VID      = 2'd2
  } bj_tagging_e;

  // Header fields that travel with the frame to the result
  typedef struct packed {
    bj_stream_t           stream;
    logic [TAG_W-1:0]     tag;
    bj_class_t            aclass;
    logic                 ts_req;
    logic [TAG_W-1:0]     ts_tag;
    logic [PORT_W-1:0]    port;
    bj_tagging_e          tagging;
    logic [VID_W-1:0]     vid;
    logic [PCP_W-1:0]     pcp;
    logic                 directed;
    logic [NUM_PORTS-1:0] host_dest;
    logic                 trap;
    logic                 broadcast;
    logic                 accept_drop;
    logic                 ingress_filter;
  } bj_fwd_meta_t;

  // Set index of the key {fid, mac}
  function automatic logic [FDB_SET_W-1:0] fdb_set_of(input logic [FID_W-1:0] fid,
                                                      input logic [MAC_W-1:0] mac);
    // With fewer than 2,048 sets (BJ_REDUCED) the top hash bits select nothing
    /* verilator lint_off UNUSEDSIGNAL */
    logic [FDB_HASH_W-1:0] hash;
    /* verilator lint_on UNUSEDSIGNAL */
    hash = mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'd0, mac[47:44]}
         ^ fid[10:0] ^ {10'd0, fid[11]};
    return hash[FDB_SET_W-1:0];
  endfunction

  // Ways of a set that hold the key
  function automatic logic [FDB_WAYS-1:0] fdb_match(
      input bj_fdb_set_t set, input logic [FID_W-1:0] fid, input logic [MAC_W-1:0] mac);
    logic [FDB_WAYS-1:0] hit;
    for (int w = 0; w < FDB_WAYS; w++) begin
      hit[w] = set[w].valid && set[w].fields.fid == fid && set[w].fields.mac == mac;
    end
    return hit;
  endfunction

  function automatic logic [FDB_WAY_W-1:0] way_of(input logic [FDB_WAYS-1:0] onehot);
    logic [FDB_WAY_W-1:0] way;
    way = '0;
    for (int w = 0; w < FDB_WAYS; w++) begin
      if (onehot[w]) way = FDB_WAY_W'(w);
    end
    return way;
  endfunction

endpackage
