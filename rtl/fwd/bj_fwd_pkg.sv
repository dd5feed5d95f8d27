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
