// Forwarding pipeline. One header a cycle enters from the arbiter and its
// result leaves exactly FWD_LAT cycles later. The tables are read one after
// the other in fixed stages (VLAN, then both FDB copies, then the multicast
// groups), so every stage holds a different header and nothing ever stalls.
// Table commands read their own copies and never take a lookup slot.

`include "bj_assert.svh"

module bj_fwd_pipeline
  import bj_pkg::*;
  import bj_fwd_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          init_done_o,
    input  bj_cfg_t                       cfg_i,
    // Header records from the 18 receive contexts
    input  logic        [NUM_STREAMS-1:0] hdr_valid_i,
    output logic        [NUM_STREAMS-1:0] hdr_ready_o,
    input  bj_hdr_t     [NUM_STREAMS-1:0] hdr_i,
    // One result per header, FWD_LAT cycles after its handshake
    output logic                          res_valid_o,
    output bj_fwd_res_t                   res_o,
    // Table bus from management
    input  logic                          tbl_valid_i,
    output logic                          tbl_ready_o,
    input  bj_tbl_req_t                   tbl_req_i,
    output logic                          tbl_rsp_valid_o,
    output bj_tbl_rsp_t                   tbl_rsp_o,
    // Learning requests from commit and FDB events
    input  logic                          learn_valid_i,
    input  bj_learn_req_t                 learn_i,
    output bj_fdb_evt_t                   fdb_evt_o,
    // Stream identification and filtering
    output logic                          psfp_look_valid_o,
    output bj_sid_key_t                   psfp_look_key_o,
    output logic                          psfp_look_dei_o,
    input  bj_psfp_look_t                 psfp_look_i
);

  localparam int HdrW = $bits(bj_hdr_t);
  localparam int VlanW = $bits(bj_vlan_entry_t);

  // Initialization
  logic [VLAN_IDX_W-1:0] init_addr_q;
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_addr_q <= '0;
      init_done_q <= 1'b0;
    end else if (!init_done_q) begin
      init_addr_q <= init_addr_q + 1'b1;
      if (init_addr_q == '1) init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Arbitration
  logic take;
  bj_stream_t grant_stream;
  logic [HdrW-1:0] hdr_pick;

  logic vlan_skip;

  bj_fwd_arbiter u_arbiter (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(init_done_q && !vlan_skip),
      .valid_i (hdr_valid_i),
      .ready_o (hdr_ready_o),
      .stream_o(grant_stream)
  );

  assign take = (hdr_valid_i & hdr_ready_o) != '0;

  always_comb begin
    hdr_pick = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      hdr_pick = hdr_pick | (hdr_i[s] & {HdrW{hdr_ready_o[s]}});
    end
  end

  // Stage 1: parse, VLAN read
  logic s1_valid_q;
  bj_hdr_t s1_hdr_q;
  bj_stream_t s1_stream_q;
  bj_fwd_meta_t s1_meta;
  logic [MAC_W-1:0] s1_da;
  logic [MAC_W-1:0] s1_sa;

  always_ff @(posedge clk_i) begin
    s1_hdr_q <= bj_hdr_t'(hdr_pick);
    s1_stream_q <= grant_stream;
  end

  bj_fwd_parse u_parse (
      .rst_ni  (rst_ni),
      .valid_i (s1_valid_q),
      .hdr_i   (s1_hdr_q),
      .stream_i(s1_stream_q),
      .cfg_i   (cfg_i),
      .meta_o  (s1_meta),
      .da_o    (s1_da),
      .sa_o    (s1_sa)
  );

  // Stream identification key. The EtherType follows a C-tag when there is
  // one, priority tags included.
  localparam int EtypeOctet = 12;
  localparam int TaggedEtypeOctet = 16;
  localparam int DeiOctet = 14;
  localparam int DeiBit = 4;

  logic [HDR_OCTETS-1:0][7:0] s1_octets;
  logic s1_ctag;

  assign s1_octets = s1_hdr_q.data;
  assign s1_ctag = {s1_octets[EtypeOctet], s1_octets[EtypeOctet+1]} == TPID_CTAG;

  always_comb begin
    psfp_look_key_o.is_tagged = s1_meta.tagging == TAGGING_VID;
    psfp_look_key_o.etype = s1_ctag ?
        {s1_octets[TaggedEtypeOctet], s1_octets[TaggedEtypeOctet+1]} :
        {s1_octets[EtypeOctet], s1_octets[EtypeOctet+1]};
    psfp_look_key_o.pcp = s1_meta.pcp;
    psfp_look_key_o.vid = s1_meta.vid;
    psfp_look_key_o.sa = s1_sa;
    psfp_look_key_o.da = s1_da;
  end

  assign psfp_look_valid_o = s1_valid_q && !s1_meta.directed && !s1_meta.trap;
  assign psfp_look_dei_o = s1_ctag && s1_octets[DeiOctet][DeiBit];

  // Stage 2: set indices from the FID
  logic s2_valid_q;
  bj_fwd_meta_t s2_meta_q;
  logic [MAC_W-1:0] s2_da_q;
  logic [MAC_W-1:0] s2_sa_q;
  bj_vlan_entry_t s2_vlan;

  always_ff @(posedge clk_i) begin
    s2_meta_q <= s1_meta;
    s2_da_q   <= s1_da;
    s2_sa_q   <= s1_sa;
  end

  // Stage 3: FDB reads
  logic s3_valid_q;
  bj_fwd_meta_t s3_meta_q;
  logic [MAC_W-1:0] s3_da_q;
  logic [MAC_W-1:0] s3_sa_q;
  bj_vlan_entry_t s3_vlan_q;
  logic [FDB_SET_W-1:0] s3_da_set_q;
  logic [FDB_SET_W-1:0] s3_sa_set_q;

  always_ff @(posedge clk_i) begin
    s3_meta_q <= s2_meta_q;
    s3_da_q <= s2_da_q;
    s3_sa_q <= s2_sa_q;
    s3_vlan_q <= s2_vlan;
    s3_da_set_q <= fdb_set_of(s2_vlan.fid, s2_da_q);
    s3_sa_set_q <= fdb_set_of(s2_vlan.fid, s2_sa_q);
  end

  // Stage 4: way compare
  logic s4_valid_q;
  bj_fwd_meta_t s4_meta_q;
  logic [MAC_W-1:0] s4_da_q;
  logic [MAC_W-1:0] s4_sa_q;
  bj_vlan_entry_t s4_vlan_q;
  logic [FDB_SET_W-1:0] s4_da_set_q;
  logic [FDB_SET_W-1:0] s4_sa_set_q;
  logic s4_da_hit;
  logic [FDB_WAY_W-1:0] s4_da_way;
  logic s4_da_group;
  logic [FDB_DEST_W-1:0] s4_da_dest;
  logic s4_sa_hit;
  logic [FDB_WAY_W-1:0] s4_sa_way;
  logic s4_sa_static;
  logic s4_sa_group;
  logic [FDB_DEST_W-1:0] s4_sa_dest;

  always_ff @(posedge clk_i) begin
    s4_meta_q <= s3_meta_q;
    s4_da_q <= s3_da_q;
    s4_sa_q <= s3_sa_q;
    s4_vlan_q <= s3_vlan_q;
    s4_da_set_q <= s3_da_set_q;
    s4_sa_set_q <= s3_sa_set_q;
  end

  // Hits that refresh entries for aging: DA hits of bridged frames, SA hits
  // of frames that may learn
  logic s4_bridged;
  logic s4_may_learn;
  bj_fdb_hit_t s4_da_record;
  bj_fdb_hit_t s4_sa_record;

  assign s4_bridged = !s4_meta_q.directed && !s4_meta_q.trap;
  assign s4_may_learn = s4_bridged && 32'(s4_meta_q.port) < NUM_NET_PORTS &&
      cfg_i.port[s4_meta_q.port].learn_enable && !s4_sa_q[MAC_W-8];

  always_comb begin
    s4_da_record.valid = s4_valid_q && s4_bridged && s4_da_hit;
    s4_da_record.set = s4_da_set_q;
    s4_da_record.way = s4_da_way;
    s4_sa_record.valid = s4_valid_q && s4_may_learn && s4_sa_hit;
    s4_sa_record.set = s4_sa_set_q;
    s4_sa_record.way = s4_sa_way;
  end

  // Stage 5: multicast group read
  logic s5_valid_q;
  bj_fwd_meta_t s5_meta_q;
  logic [NUM_PORTS-1:0] s5_member_q;
  logic [NUM_PORTS-1:0] s5_untag_q;
  logic s5_da_hit_q;
  logic s5_da_group_q;
  logic [FDB_DEST_W-1:0] s5_da_dest_q;
  logic s5_learn_q;
  logic s5_may_learn_q;
  logic [MAC_W-1:0] s5_sa_q;
  logic [FID_W-1:0] s5_fid_q;
  bj_fdb_hit_t s5_da_entry_q;
  bj_fdb_hit_t s5_sa_entry_q;

  always_ff @(posedge clk_i) begin
    s5_learn_q <= s4_may_learn && (!s4_sa_hit || (!s4_sa_static && !s4_sa_group &&
                                                  s4_sa_dest != FDB_DEST_W'(s4_meta_q.port)));
    s5_may_learn_q <= s4_may_learn;
    s5_sa_q <= s4_sa_q;
    s5_fid_q <= s4_vlan_q.fid;
    s5_da_entry_q <= '{valid: s4_da_hit, set: s4_da_set_q, way: s4_da_way};
    s5_sa_entry_q <= '{valid: s4_sa_hit, set: s4_sa_set_q, way: s4_sa_way};
  end

  // Age-out wins over a hit that the scan could not count. A lookup that reads
  // a set in the cycle of the scan's write or in the two cycles before it
  // still finds the removed entry, and its hit is recorded too late to save
  // it. Such a hit is taken back here, two cycles after the read, against
  // the removals of this cycle and the two before: the DA counts as a miss and
  // the SA asks to be learned again.
  localparam int RemovalAge = 3;

  bj_fdb_removal_t removal;
  bj_fdb_removal_t [RemovalAge-2:0] removal_q;
  bj_fdb_removal_t [RemovalAge-1:0] removal_list;
  logic s5_da_removed;
  logic s5_sa_removed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) removal_q <= '0;
    else removal_q <= removal_list[RemovalAge-2:0];
  end

  assign removal_list = {removal_q, removal};

  function automatic logic removed_by(input bj_fdb_hit_t entry,
                                      input bj_fdb_removal_t [RemovalAge-1:0] list);
    logic gone;
    gone = 1'b0;
    for (int k = 0; k < RemovalAge; k++) begin
      if (entry.valid && list[k].valid && list[k].set == entry.set && list[k].ways[entry.way])
        gone = 1'b1;
    end
    return gone;
  endfunction

  assign s5_da_removed = removed_by(s5_da_entry_q, removal_list);
  assign s5_sa_removed = removed_by(s5_sa_entry_q, removal_list);

  always_ff @(posedge clk_i) begin
    s5_meta_q <= s4_meta_q;
    s5_member_q <= s4_vlan_q.member;
    s5_untag_q <= s4_vlan_q.untag;
    s5_da_hit_q <= s4_da_hit;
    s5_da_group_q <= s4_da_group;
    s5_da_dest_q <= s4_da_dest;
  end

  // Stage 6: result
  logic s6_valid_q;
  bj_fwd_meta_t s6_meta_q;
  logic [NUM_PORTS-1:0] s6_member_q;
  logic [NUM_PORTS-1:0] s6_untag_q;
  logic s6_da_hit_q;
  logic s6_da_group_q;
  logic [PORT_W-1:0] s6_da_port_q;
  logic [NUM_PORTS-1:0] s6_group_mask;
  logic [NUM_PORTS-1:0] port_enable;
  bj_fwd_res_t s6_res;
  bj_fwd_res_t s6_res_learn;
  logic s6_learn_q;
  logic [MAC_W-1:0] s6_sa_q;
  logic [FID_W-1:0] s6_fid_q;

  always_ff @(posedge clk_i) begin
    s6_learn_q <= s5_learn_q || (s5_may_learn_q && s5_sa_removed);
    s6_sa_q <= s5_sa_q;
    s6_fid_q <= s5_fid_q;
  end

  always_comb begin
    s6_res_learn = s6_res;
    s6_res_learn.learn = s6_learn_q;
    s6_res_learn.sa = s6_sa_q;
    s6_res_learn.fid = s6_fid_q;
  end

  always_ff @(posedge clk_i) begin
    s6_meta_q <= s5_meta_q;
    s6_member_q <= s5_member_q;
    s6_untag_q <= s5_untag_q;
    s6_da_hit_q <= s5_da_hit_q && !s5_da_removed;
    s6_da_group_q <= s5_da_group_q;
    s6_da_port_q <= s5_da_dest_q[PORT_W-1:0];
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) port_enable[p] = cfg_i.port[p].enable;
  end

  bj_fwd_result u_result (
      .rst_ni       (rst_ni),
      .valid_i      (s6_valid_q),
      .meta_i       (s6_meta_q),
      .member_i     (s6_member_q),
      .untag_i      (s6_untag_q),
      .da_hit_i     (s6_da_hit_q),
      .da_group_i   (s6_da_group_q),
      .da_port_i    (s6_da_port_q),
      .group_mask_i (s6_group_mask),
      .port_enable_i(port_enable),
      .res_o        (s6_res)
  );

  // Stage 7 adds the stream filter and gate, then the output register. A
  // closed gate drops a frame that would otherwise be forwarded, and an open
  // one with an IPV sets the queue class.
  logic s7_valid_q;
  logic out_valid_q;
  bj_fwd_res_t s7_res_q;
  bj_fwd_res_t s7_res;
  bj_fwd_res_t out_res_q;

  always_comb begin
    s7_res = s7_res_q;
    if (psfp_look_i.psfp) begin
      s7_res.psfp     = 1'b1;
      s7_res.filter   = psfp_look_i.filter;
      s7_res.sgate    = psfp_look_i.sgate;
      s7_res.meter_en = psfp_look_i.meter_en;
      s7_res.meter    = psfp_look_i.meter;
      s7_res.max_sdu  = psfp_look_i.max_sdu;
      s7_res.dei      = psfp_look_i.dei;
      if (s7_res_q.drop == DROP_NONE) begin
        if (psfp_look_i.gate_closed) begin
          s7_res.drop = DROP_STREAM_GATE;
          s7_res.dest = '0;
          s7_res.edit = '0;
        end else if (psfp_look_i.ipv_valid) begin
          s7_res.qclass = psfp_look_i.ipv;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    s7_res_q  <= s6_res_learn;
    out_res_q <= s7_res;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      s4_valid_q  <= 1'b0;
      s5_valid_q  <= 1'b0;
      s6_valid_q  <= 1'b0;
      s7_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      s1_valid_q  <= take;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      s4_valid_q  <= s3_valid_q;
      s5_valid_q  <= s4_valid_q;
      s6_valid_q  <= s5_valid_q;
      s7_valid_q  <= s6_valid_q;
      out_valid_q <= s7_valid_q;
    end
  end

  assign res_valid_o = out_valid_q;
  assign res_o = out_res_q;

  // Table bus
  logic tbl_busy_q;
  bj_tbl_req_t tbl_q;
  logic tbl_accept;
  logic tbl_done;
  logic op_read_write;
  logic vlan_cmd;
  logic mcast_cmd;
  logic fdb_cmd;
  logic bad_cmd;
  logic vlan_done;
  logic mcast_done;
  logic fdb_done;
  logic fdb_err;
  logic own_target;
  bj_tbl_rsp_t tbl_rsp_q;
  bj_vlan_entry_t vlan_rdata;
  logic [NUM_PORTS-1:0] mcast_rdata;
  logic [95:0] fdb_rdata;
  logic tbl_write;

  // Other units answer the other targets on the shared bus
  assign own_target = tbl_req_i.target == TBL_VLAN || tbl_req_i.target == TBL_MCAST ||
      tbl_req_i.target == TBL_FDB;
  assign tbl_ready_o = init_done_q && !tbl_busy_q && own_target;
  assign tbl_accept = tbl_valid_i && tbl_ready_o;
  assign tbl_write = tbl_q.op == TBL_OP_WRITE;
  assign op_read_write = tbl_q.op == TBL_OP_READ || tbl_q.op == TBL_OP_WRITE;

  // Out-of-range indices and unknown targets or operations end with err
  assign vlan_cmd = tbl_busy_q && tbl_q.target == TBL_VLAN && op_read_write &&
      32'(tbl_q.index) < VLAN_ENTRIES;
  assign mcast_cmd = tbl_busy_q && tbl_q.target == TBL_MCAST && op_read_write &&
      32'(tbl_q.index) < MCAST_GROUPS;
  assign fdb_cmd = tbl_busy_q && tbl_q.target == TBL_FDB;
  assign bad_cmd = tbl_busy_q && !vlan_cmd && !mcast_cmd && !fdb_cmd;
  assign tbl_done = vlan_done || mcast_done || fdb_done || bad_cmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_busy_q <= 1'b0;
      tbl_rsp_valid_o <= 1'b0;
    end else begin
      if (tbl_accept) tbl_busy_q <= 1'b1;
      else if (tbl_done) tbl_busy_q <= 1'b0;
      tbl_rsp_valid_o <= tbl_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tbl_accept) tbl_q <= tbl_req_i;
    if (tbl_done) begin
      tbl_rsp_q.err   <= bad_cmd || fdb_err;
      tbl_rsp_q.rdata <= '0;
      if (vlan_done && !tbl_write) tbl_rsp_q.rdata[VlanW-1:0] <= vlan_rdata;
      if (mcast_done && !tbl_write) tbl_rsp_q.rdata[NUM_PORTS-1:0] <= mcast_rdata;
      if (fdb_done) tbl_rsp_q.rdata <= TBL_DATA_W'(fdb_rdata);
    end
  end

  // The VLAN table is single-port, so a write needs a cycle without a
  // lookup. Each write command skips one grant, which frees the lookup slot
  // two cycles later, so the write is done within three cycles.
  logic vlan_skipped_q;

  assign vlan_skip = vlan_cmd && tbl_write && !vlan_skipped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) vlan_skipped_q <= 1'b0;
    else if (tbl_done) vlan_skipped_q <= 1'b0;
    else if (vlan_skip) vlan_skipped_q <= 1'b1;
  end

  // The response is zero outside its pulse, because the top level ORs it
  // with the other units' responses
  assign tbl_rsp_o = tbl_rsp_valid_o ? tbl_rsp_q : '0;

  // VLAN table
  bj_fwd_index_table #(
      .DEPTH(VLAN_ENTRIES),
      .WIDTH(VlanW)
  ) u_vlan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (!init_done_q),
      .init_addr_i  (init_addr_q),
      .lookup_i     (s1_valid_q),
      .lookup_addr_i(s1_meta.vid),
      .lookup_data_o(s2_vlan),
      .cmd_valid_i  (vlan_cmd),
      .cmd_write_i  (tbl_write),
      .cmd_addr_i   (tbl_q.index[VLAN_IDX_W-1:0]),
      .cmd_wdata_i  (tbl_q.wdata[VlanW-1:0]),
      .cmd_done_o   (vlan_done),
      .cmd_rdata_o  (vlan_rdata)
  );

  // FDB, its update engine and aging
  logic engine_read;
  logic [FDB_SET_W-1:0] engine_set;
  bj_fdb_row_t engine_row;
  logic engine_write;
  logic [FDB_SET_W-1:0] engine_write_set;
  bj_fdb_row_t engine_write_row;
  logic age_parity;
  logic age_force;
  logic scan_start;
  logic scan_busy;
  logic scan_done;
  logic hits_read;
  logic [FDB_WAYS-1:0] hits_prev;
  logic [FDB_WAYS-1:0] hits_cur;
  bj_fdb_hit_t da_record;
  bj_fdb_hit_t sa_record;

  bj_fwd_fdb u_fdb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (!init_done_q),
      .init_set_i   (init_addr_q[FDB_SET_W-1:0]),
      .lookup_i     (s3_valid_q),
      .da_set_i     (s3_da_set_q),
      .sa_set_i     (s3_sa_set_q),
      .compare_i    (s4_valid_q),
      .fid_i        (s4_vlan_q.fid),
      .da_i         (s4_da_q),
      .sa_i         (s4_sa_q),
      .da_hit_o     (s4_da_hit),
      .da_way_o     (s4_da_way),
      .da_group_o   (s4_da_group),
      .da_dest_o    (s4_da_dest),
      .sa_hit_o     (s4_sa_hit),
      .sa_way_o     (s4_sa_way),
      .sa_static_o  (s4_sa_static),
      .sa_group_o   (s4_sa_group),
      .sa_dest_o    (s4_sa_dest),
      .engine_read_i(engine_read),
      .engine_set_i (engine_set),
      .engine_row_o (engine_row),
      .write_i      (engine_write),
      .write_set_i  (engine_write_set),
      .write_row_i  (engine_write_row)
  );

  bj_fwd_fdb_engine u_engine (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .enable_i     (init_done_q),
      .cmd_valid_i  (fdb_cmd),
      .cmd_op_i     (tbl_q.op),
      .cmd_wdata_i  (tbl_q.wdata[95:0]),
      .cmd_done_o   (fdb_done),
      .cmd_err_o    (fdb_err),
      .cmd_rdata_o  (fdb_rdata),
      .learn_valid_i(learn_valid_i),
      .learn_i      (learn_i),
      .scan_start_i (scan_start),
      .parity_i     (age_parity),
      .force_i      (age_force),
      .scan_busy_o  (scan_busy),
      .scan_done_o  (scan_done),
      .hits_read_o  (hits_read),
      .hits_prev_i  (hits_prev),
      .hits_cur_i   (hits_cur),
      .da_record_i  (da_record),
      .sa_record_i  (sa_record),
      .read_o       (engine_read),
      .set_o        (engine_set),
      .row_i        (engine_row),
      .write_o      (engine_write),
      .write_set_o  (engine_write_set),
      .write_row_o  (engine_write_row),
      .removal_o    (removal),
      .evt_o        (fdb_evt_o)
  );

  bj_fwd_age u_age (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (init_done_q),
      .period_i    (cfg_i.age_period),
      .scan_busy_i (scan_busy),
      .scan_done_i (scan_done),
      .scan_start_o(scan_start),
      .parity_o    (age_parity),
      .force_o     (age_force)
  );

  bj_fwd_age_hits u_age_hits (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_i     (!init_done_q),
      .init_set_i (init_addr_q[FDB_SET_W-1:0]),
      .parity_i   (age_parity),
      .da_hit_i   (s4_da_record),
      .sa_hit_i   (s4_sa_record),
      .da_record_o(da_record),
      .sa_record_o(sa_record),
      .scan_read_i(hits_read),
      .scan_set_i (engine_set),
      .prev_o     (hits_prev),
      .cur_o      (hits_cur)
  );

  // Multicast groups
  bj_fwd_index_table #(
      .DEPTH(MCAST_GROUPS),
      .WIDTH(NUM_PORTS)
  ) u_mcast (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_i       (!init_done_q),
      .init_addr_i  (init_addr_q[MCAST_IDX_W-1:0]),
      .lookup_i     (s5_valid_q),
      .lookup_addr_i(s5_da_dest_q[MCAST_IDX_W-1:0]),
      .lookup_data_o(s6_group_mask),
      .cmd_valid_i  (mcast_cmd),
      .cmd_write_i  (tbl_write),
      .cmd_addr_i   (tbl_q.index[MCAST_IDX_W-1:0]),
      .cmd_wdata_i  (tbl_q.wdata[NUM_PORTS-1:0]),
      .cmd_done_o   (mcast_done),
      .cmd_rdata_o  (mcast_rdata)
  );

  // Latency reference, kept apart from the stage valids
  logic [FWD_LAT-1:0] lat_valid_q;
  bj_stream_t [FWD_LAT-1:0] lat_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lat_valid_q  <= '0;
      lat_stream_q <= '0;
    end else begin
      lat_valid_q  <= {lat_valid_q[FWD_LAT-2:0], take};
      lat_stream_q <= {lat_stream_q[FWD_LAT-2:0], grant_stream};
    end
  end

  `BJ_ASSERT(FwdFixedLatency, res_valid_o == lat_valid_q[FWD_LAT-1])
  `BJ_ASSERT(FwdResultInOrder, res_valid_o |-> res_o.stream == lat_stream_q[FWD_LAT-1])
  `BJ_ASSERT(FwdResultKnown, res_valid_o |-> !$isunknown(res_o))
  `BJ_ASSERT(FwdNoHeaderInInit, !init_done_q |-> hdr_ready_o == '0)
  `BJ_ASSERT(FwdNoTableInInit, !init_done_q |-> !tbl_ready_o)
  `BJ_ASSERT(FwdInitDoneStays, init_done_q |=> init_done_q)
  `BJ_ASSERT_KNOWN(FwdHitRecordKnown, {s4_da_record.valid, s4_sa_record.valid})
  `BJ_ASSERT(FwdLearnOnlyFromNetwork, res_valid_o && res_o.learn |->
                                      32'(port_of(res_o.stream)) < NUM_NET_PORTS)
  `BJ_COVER(FwdSaHit, s4_valid_q && s4_sa_hit)
  `BJ_COVER(FwdLearn, res_valid_o && res_o.learn)
  `BJ_ASSERT(TblValidHeld, tbl_valid_i && !tbl_ready_o && own_target |=>
                           tbl_valid_i && $stable(tbl_req_i))
  `BJ_ASSERT(TblRspZeroWhenIdle, !tbl_rsp_valid_o |-> tbl_rsp_o == '0)
  `BJ_ASSERT(TblOneResponse, tbl_rsp_valid_o |=> !tbl_rsp_valid_o)
  `BJ_ASSERT(TblDoneWhenBusy, tbl_done |-> tbl_busy_q)
  `BJ_ASSERT(TblNotPsfp, tbl_ready_o |-> !(tbl_req_i.target inside {TBL_STREAM_ID, TBL_FILTER,
                                                                     TBL_METER}))
  `BJ_ASSERT(FwdGateDropHasNoDest, res_valid_o && res_o.drop == DROP_STREAM_GATE |->
             res_o.psfp && res_o.dest == '0)
  `BJ_ASSERT(TblVlanWriteBound, vlan_skip && !vlan_done ##1 !vlan_done |=> vlan_done)
  `BJ_ASSERT(TblOneDoer, $onehot0({vlan_done, mcast_done, fdb_done, bad_cmd}))
  `BJ_ASSERT_KNOWN(TblRspValidKnown, tbl_rsp_valid_o)

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_hdr
    `BJ_ASSERT(HdrStable, hdr_valid_i[s] && !hdr_ready_o[s] |=> $stable(hdr_i[s]))
    `BJ_ASSERT(HdrStreamMatches, hdr_valid_i[s] |-> 32'(hdr_i[s].stream) == s)
  end

endmodule
