// Unit testbench of the forwarding pipeline

module tb_fwd_pipeline;

  import bj_pkg::*;

  localparam int MaxCycles = 600000;
  localparam int InitCyclesMax = 4200;
  localparam int TblGap = 16;
  localparam int MacPool = 48;
  localparam int VidPool = 12;
  localparam int ExpressRun = 2;

  // Model types
  typedef struct packed {
    logic [11:0] fid;
    logic [8:0]  untag;
    logic [8:0]  member;
  } vlan_t;

  typedef struct packed {
    logic        valid;
    logic        is_static;
    logic [8:0]  dest;
    logic        group;
    logic [11:0] fid;
    logic [47:0] mac;
  } fdb_t;

  typedef struct {
    bj_hdr_t     hdr;
    int unsigned cycle;
  } pending_t;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  bj_cfg_t cfg;
  logic [NUM_STREAMS-1:0] hdr_valid;
  logic [NUM_STREAMS-1:0] hdr_ready;
  bj_hdr_t [NUM_STREAMS-1:0] hdr;
  logic res_valid;
  bj_fwd_res_t res;
  logic tbl_valid;
  logic tbl_ready;
  bj_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  bj_tbl_rsp_t tbl_rsp;
  bj_fdb_evt_t fdb_evt;

  bj_fwd_pipeline dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_o    (init_done),
      .cfg_i          (cfg),
      .hdr_valid_i    (hdr_valid),
      .hdr_ready_o    (hdr_ready),
      .hdr_i          (hdr),
      .res_valid_o    (res_valid),
      .res_o          (res),
      .tbl_valid_i    (tbl_valid),
      .tbl_ready_o    (tbl_ready),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_valid_o(tbl_rsp_valid),
      .tbl_rsp_o      (tbl_rsp),
      .learn_valid_i  (1'b0),
      .learn_i        ('0),
      .fdb_evt_o      (fdb_evt),
      .psfp_look_valid_o(),
      .psfp_look_key_o(),
      .psfp_look_dei_o(),
      .psfp_look_i    ('0)
  );

  // Nothing learns here, so nothing may change the FDB on its own
  always @(posedge clk) begin
    if (rst_n && fdb_evt != '0) $fatal(1, "FDB event %p without learning or aging", fdb_evt);
    if (rst_n && !tbl_rsp_valid && tbl_rsp != '0) $fatal(1, "table response data while idle");
  end

  always #1 clk = ~clk;

  // Bookkeeping
  int unsigned cycle = 0;
  int checks = 0;
  int headers = 0;
  int results = 0;
  int count_reason[4];
  int count_drop[16];
  int count_edit[4];
  int express_over_preempt = 0;
  int table_races = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Table model
  vlan_t vlan_m[VLAN_ENTRIES];
  logic [8:0] mcast_m[MCAST_GROUPS];
  fdb_t fdb_m[FDB_SETS][4];

  // The last table change, so a header near it can match the table before it
  int undo_kind = 0;
  int undo_index = 0;
  vlan_t undo_vlan;
  logic [8:0] undo_mcast;
  fdb_t undo_set[4];
  int unsigned change_cycle = 0;

  function automatic int fdb_hash(logic [11:0] fid, logic [47:0] mac);
    logic [10:0] h;
    h = mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]} ^ fid[10:0] ^
        {10'b0, fid[11]};
    return int'(h) % FDB_SETS;
  endfunction

  function automatic vlan_t vlan_get(int vid, bit use_old);
    if (use_old && undo_kind == 1 && undo_index == vid) return undo_vlan;
    return vlan_m[vid];
  endfunction

  function automatic logic [8:0] mcast_get(int index, bit use_old);
    if (use_old && undo_kind == 2 && undo_index == index) return undo_mcast;
    return mcast_m[index];
  endfunction

  function automatic fdb_t fdb_way(int set, int way, bit use_old);
    if (use_old && undo_kind == 3 && undo_index == set) return undo_set[way];
    return fdb_m[set][way];
  endfunction

  function automatic int fdb_find(logic [11:0] fid, logic [47:0] mac, bit use_old);
    int set = fdb_hash(fid, mac);
    for (int w = 0; w < 4; w++) begin
      fdb_t e = fdb_way(set, w, use_old);
      if (e.valid && e.fid == fid && e.mac == mac) return w;
    end
    return -1;
  endfunction

  // Forwarding rules
  function automatic bj_fwd_res_t predict(bj_hdr_t h, bit use_old);
    bj_fwd_res_t r;
    logic [7:0] o[32];
    logic [47:0] da;
    logic [15:0] tci;
    bit has_tag, vid_tagged, prio_tagged, drop_vlan;
    int port, vid, way;
    vlan_t v;
    bj_port_cfg_t pc;
    logic [8:0] mask, ingress, enabled;
    fdb_t e;

    for (int i = 0; i < 32; i++) o[i] = h.data[8*i+:8];
    da = {o[0], o[1], o[2], o[3], o[4], o[5]};
    has_tag = {o[12], o[13]} == 16'h8100;
    tci = {o[14], o[15]};
    vid_tagged = has_tag && tci[11:0] != 0;
    prio_tagged = has_tag && tci[11:0] == 0;
    port = int'(h.stream) / 2;
    pc = cfg.port[port];
    vid = vid_tagged ? int'(tci[11:0]) : int'(pc.pvid);

    r = '0;
    r.stream = h.stream;
    r.tag = h.tag;
    r.vid = 12'(vid);
    r.pcp = has_tag ? tci[15:13] : pc.default_pcp;
    r.qclass = h.aclass;
    r.aclass = h.aclass;
    r.ts_req = h.host.ts_req;
    r.ts_tag = h.host.ts_tag;
    r.cut = 1'b0;
    r.drop = DROP_NONE;

    if (port == 8 && h.host.directed) begin
      for (int p = 0; p < 9; p++) enabled[p] = cfg.port[p].enable;
      r.dest   = {1'b0, h.host.dest} & enabled;
      r.reason = REASON_FORWARD;
    end else if (da[47:4] == 44'h0180_C200_000) begin
      r.dest   = 9'h100;
      r.reason = REASON_TRAP;
    end else begin
      v = vlan_get(vid, use_old);
      drop_vlan = 0;
      if (pc.accept == ACCEPT_TAGGED && !vid_tagged) drop_vlan = 1;
      if (pc.accept == ACCEPT_UNTAGGED && vid_tagged) drop_vlan = 1;
      if (pc.ingress_filter && !v.member[port]) drop_vlan = 1;
      way = fdb_find(v.fid, da, use_old);
      if (way >= 0 && da != '1) begin
        e = fdb_way(fdb_hash(v.fid, da), way, use_old);
        mask = e.group ?
            mcast_get(int'(e.dest), use_old) : (e.dest[3:0] < 9 ? 9'(1) << e.dest[3:0] : 9'd0);
        r.reason = REASON_FORWARD;
      end else begin
        mask = v.member;
        r.reason = REASON_FLOOD;
      end
      ingress = 9'(1) << port;
      for (int p = 0; p < 9; p++) enabled[p] = cfg.port[p].enable;
      r.dest = mask & v.member & ~ingress & enabled;
      for (int p = 0; p < 9; p++) begin
        if (r.dest[p]) begin
          if (!has_tag) r.edit[p] = v.untag[p] ? EDIT_KEEP : EDIT_PUSH;
          else if (prio_tagged) r.edit[p] = v.untag[p] ? EDIT_POP : EDIT_REWRITE;
          else r.edit[p] = v.untag[p] ? EDIT_POP : EDIT_KEEP;
        end
      end
      if (drop_vlan) r.drop = DROP_VLAN;
    end
    if (r.drop == DROP_NONE && r.dest == 0) r.drop = DROP_NO_DEST;
    if (r.drop != DROP_NONE) begin
      r.dest = '0;
      r.edit = '0;
    end

    // Learning fields
    begin
      logic [47:0] sa;
      fdb_t se;
      int sway;
      sa = {o[6], o[7], o[8], o[9], o[10], o[11]};
      v = vlan_get(vid, use_old);
      r.sa = sa;
      r.fid = v.fid;
      sway = fdb_find(v.fid, sa, use_old);
      if (sway >= 0) se = fdb_way(fdb_hash(v.fid, sa), sway, use_old);
      r.learn = port < 8 && pc.learn_enable && !sa[40] && da[47:4] != 44'h0180_C200_000 &&
          (sway < 0 || (!se.is_static && !se.group && se.dest != 9'(port)));
    end
    return r;
  endfunction

  // Expected table response, updating the model
  task automatic model_table(input bj_tbl_req_t q, output logic err, output logic [95:0] rdata);
    int index;
    index = int'(q.index);
    err   = 0;
    rdata = '0;
    case (q.target)
      TBL_VLAN: begin
        if (index >= VLAN_ENTRIES || !(q.op inside {TBL_OP_READ, TBL_OP_WRITE})) err = 1;
        else if (q.op == TBL_OP_READ) rdata[29:0] = vlan_m[index];
        else begin
          undo_kind = 1;
          undo_index = index;
          undo_vlan = vlan_m[index];
          vlan_m[index] = q.wdata[29:0];
        end
      end
      TBL_MCAST: begin
        if (index >= MCAST_GROUPS || !(q.op inside {TBL_OP_READ, TBL_OP_WRITE})) err = 1;
        else if (q.op == TBL_OP_READ) rdata[8:0] = mcast_m[index];
        else begin
          undo_kind = 2;
          undo_index = index;
          undo_mcast = mcast_m[index];
          mcast_m[index] = q.wdata[8:0];
        end
      end
      TBL_FDB: begin
        fdb_t n;
        int set, way, free;
        n = {1'b1, q.wdata[70:0]};
        set = fdb_hash(n.fid, n.mac);
        way = fdb_find(n.fid, n.mac, 0);
        free = -1;
        for (int w = 3; w >= 0; w--) if (!fdb_m[set][w].valid) free = w;
        undo_kind  = 3;
        undo_index = set;
        undo_set   = fdb_m[set];
        case (q.op)
          TBL_OP_WRITE: begin
            if (way >= 0) fdb_m[set][way] = n;
            else if (free >= 0) fdb_m[set][free] = n;
            else err = 1;
          end
          TBL_OP_DELETE: begin
            if (way >= 0) fdb_m[set][way] = '0;
            else err = 1;
          end
          TBL_OP_READ: begin
            rdata[84:74] = 11'(set);
            if (way >= 0) begin
              rdata[70:0] = fdb_m[set][way][70:0];
              rdata[71] = 1;
              rdata[73:72] = 2'(way);
            end
          end
          default: err = 1;
        endcase
      end
      default: err = 1;
    endcase
  endtask

  // Cycles from the request handshake to the response, as the design note gives them
  function automatic int tbl_latency_bound(bj_tbl_req_t q);
    if (q.target == TBL_FDB && q.op != bj_tbl_op_e'(2'd3)) return 8;
    if (q.target == TBL_VLAN && q.op == TBL_OP_WRITE && q.index < VLAN_ENTRIES) return 4;
    if (q.op != TBL_OP_READ) return 2;
    if (q.target == TBL_VLAN && q.index < VLAN_ENTRIES) return 3;
    if (q.target == TBL_MCAST && q.index < MCAST_GROUPS) return 3;
    return 2;
  endfunction

  // Table bus driver; checks every response against the model
  int tbl_latency_max = 0;
  bit every_slot = 0;
  int full_slots = 0;
  int full_slot_cmds = 0;

  task automatic tbl_op(input bj_tbl_e target, input bj_tbl_op_e op, input int index,
                        input logic [95:0] wdata, output logic err, output logic [95:0] rdata);
    bj_tbl_req_t q;
    int unsigned start;
    logic exp_err;
    logic [95:0] exp_rdata;
    q.target = target;
    q.op = op;
    q.index = 16'(index);
    q.wdata = wdata;
    // Driven and sampled at the falling edge, away from the DUT's own updates
    tbl_valid = 1'b1;
    tbl_req = q;
    while (!tbl_ready) @(negedge clk);
    start = cycle;
    @(negedge clk);
    tbl_valid = 1'b0;
    tbl_req   = bj_tbl_req_t'({$urandom, $urandom, $urandom, $urandom});
    while (!tbl_rsp_valid) @(negedge clk);
    if (cycle - start > tbl_latency_bound(q))
      $fatal(1, "table latency %0d over %0d", cycle - start, tbl_latency_bound(q));
    if (cycle - start > tbl_latency_max) tbl_latency_max = cycle - start;
    err   = tbl_rsp.err;
    rdata = tbl_rsp.rdata;
    model_table(q, exp_err, exp_rdata);
    change_cycle = cycle;
    if (err !== exp_err || rdata !== exp_rdata)
      $fatal(
          1,
          "table target %0d op %0d index %0d: got err %b rdata %h, want err %b rdata %h",
          target,
          op,
          index,
          err,
          rdata,
          exp_err,
          exp_rdata
      );
    checks++;
  endtask

  // Table helpers
  logic t_err;
  logic [95:0] t_rdata;

  task automatic vlan_write(int vid, logic [8:0] member, logic [8:0] untag, logic [11:0] fid);
    tbl_op(TBL_VLAN, TBL_OP_WRITE, vid, {66'd0, fid, untag, member}, t_err, t_rdata);
  endtask

  task automatic fdb_cmd(bj_tbl_op_e op, logic [11:0] fid, logic [47:0] mac, logic group,
                         logic [8:0] dest, logic is_static);
    tbl_op(TBL_FDB, op, $urandom_range(65535), {25'($urandom), is_static, dest, group, fid, mac},
           t_err, t_rdata);
  endtask

  // Keys used by the traffic
  logic [11:0] key_fid[$];
  logic [47:0] key_mac[$];
  int vids[VidPool];

  function automatic logic [47:0] mac_in_set(logic [11:0] fid, int set);
    logic [47:0] mac;
    logic [10:0] rest;
    mac = 48'({$urandom, $urandom});
    mac[40] = 1'b0;
    rest = mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]} ^ fid[10:0] ^ {10'b0, fid[11]};
    mac[10:0] = rest ^ 11'(set) ^ (11'($urandom) & ~11'(FDB_SETS - 1));
    return mac;
  endfunction

  // Header sources
  bit traffic_on = 0;
  int rate[NUM_STREAMS];
  logic [7:0] frame_tag[NUM_STREAMS];
  pending_t pending_q[$];
  int learn_flags = 0;
  logic [NUM_STREAMS-1:0] exp_ready = '0;
  // A VLAN write skips the grant of its first busy cycle, which frees a lookup slot
  bit vlan_write_accepted = 0;
  bit grant_skipped = 0;
  int skipped_grants = 0;
  int last_express = NUM_PORTS - 1;
  int last_preempt = NUM_PORTS - 1;
  int express_run = 0;

  function automatic bj_hdr_t random_header();
    logic [383:0] bits;
    for (int i = 0; i < 12; i++) bits[32*i+:32] = $urandom;
    return bj_hdr_t'(bits[$bits(bj_hdr_t)-1:0]);
  endfunction

  function automatic bj_hdr_t make_header(int s);
    bj_hdr_t h;
    logic [7:0] o[32];
    logic [47:0] da;
    logic [47:0] sa;
    int pick;
    int vid;
    h = random_header();
    pick = $urandom_range(99);
    if (pick < 45 && key_mac.size() > 0) da = key_mac[$urandom_range(key_mac.size()-1)];
    else if (pick < 55) da = '1;
    else if (pick < 63) da = {44'h0180_C200_000, 4'($urandom)};
    else if (pick < 66) da = {44'h0180_C200_001, 4'($urandom)};
    else if (pick < 80) da = 48'({$urandom, $urandom}) | 48'h0100_0000_0000;
    else da = 48'({$urandom, $urandom}) & ~48'h0100_0000_0000;
    sa = $urandom_range(1) ? key_mac[$urandom_range(key_mac.size()-1)] : 48'({$urandom, $urandom});
    for (int i = 0; i < 6; i++) begin
      o[i]   = da[47-8*i-:8];
      o[6+i] = sa[47-8*i-:8];
    end
    for (int i = 12; i < 32; i++) o[i] = 8'($urandom);
    pick = $urandom_range(99);
    vid  = vids[$urandom_range(VidPool-1)];
    if (pick < 50) begin
      o[12] = 8'h81;
      o[13] = 8'h00;
      o[14] = {3'($urandom), 1'($urandom), 4'(vid >> 8)};
      o[15] = 8'(vid);
    end else if (pick < 62) begin
      o[12] = 8'h81;
      o[13] = 8'h00;
      o[14] = {3'($urandom), 1'($urandom), 4'd0};
      o[15] = 8'd0;
    end else if (pick < 65) begin
      o[12] = 8'h81;
      o[13] = 8'h01;
    end else if (o[12] == 8'h81 && o[13] == 8'h00) begin
      o[13] = 8'h06;
    end
    for (int i = 0; i < 32; i++) h.data[8*i+:8] = o[i];
    h.len = 6'($urandom_range(32, 17));
    h.stream = 5'(s);
    h.tag = frame_tag[s];
    frame_tag[s] = frame_tag[s] + 1;
    if (s / 2 == 8) h.host.directed = $urandom_range(3) == 0;
    return h;
  endfunction

  function automatic int rr_pick(logic [8:0] req, int last);
    for (int k = 1; k <= 9; k++) begin
      int i = (last + k) % 9;
      if (req[i]) return i;
    end
    return -1;
  endfunction

  // Handshakes, arbitration, results and new headers, all sampled before the edge
  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_STREAMS-1:0] taken;
      logic [NUM_STREAMS-1:0] waiting;
      logic [8:0] express_req;
      logic [8:0] preempt_req;
      int winner;

      // Arbitration against the model grant
      if (hdr_ready !== exp_ready)
        $fatal(1, "cycle %0d: ready %b, model grant %b", cycle, hdr_ready, exp_ready);
      checks++;

      taken = hdr_valid & hdr_ready;
      if (!$onehot0(taken)) $fatal(1, "two headers in one cycle");
      if (every_slot && hdr_valid == '1 && !grant_skipped) begin
        if (taken == '0) $fatal(1, "cycle %0d: no header taken under full load", cycle);
        full_slots++;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (taken[s]) begin
          pending_q.push_back('{hdr: hdr[s], cycle: cycle});
          headers++;
        end
      end

      // Next grant: express group first unless two express grants
      // have passed a waiting preemptable header, round-robin in each group
      waiting = hdr_valid & ~hdr_ready;
      for (int p = 0; p < 9; p++) begin
        express_req[p] = waiting[2*p];
        preempt_req[p] = waiting[2*p+1];
      end
      exp_ready = '0;
      grant_skipped = vlan_write_accepted;
      vlan_write_accepted = tbl_valid && tbl_ready && tbl_req.target == TBL_VLAN &&
          tbl_req.op == TBL_OP_WRITE && 32'(tbl_req.index) < VLAN_ENTRIES;
      if (grant_skipped) skipped_grants++;
      if (init_done && !grant_skipped) begin
        if (preempt_req != 0 && (express_req == 0 || express_run == ExpressRun)) begin
          winner = rr_pick(preempt_req, last_preempt);
          last_preempt = winner;
          exp_ready[2*winner+1] = 1'b1;
          express_run = 0;
        end else if (express_req != 0) begin
          winner = rr_pick(express_req, last_express);
          last_express = winner;
          exp_ready[2*winner] = 1'b1;
          if (preempt_req != 0) express_over_preempt++;
          express_run = preempt_req != 0 ? express_run + 1 : 0;
        end else begin
          express_run = 0;
        end
      end

      // Results in order, FWD_LAT after the handshake
      if (res_valid) begin
        pending_t e;
        bj_fwd_res_t want;
        bj_fwd_res_t want_old;
        if (pending_q.size() == 0) $fatal(1, "result without a header");
        e = pending_q.pop_front();
        if (cycle != e.cycle + FWD_LAT)
          $fatal(1, "result latency %0d, want %0d", cycle - e.cycle, FWD_LAT);
        want = predict(e.hdr, 0);
        if (res !== want) begin
          want_old = predict(e.hdr, 1);
          if (change_cycle + 3 < e.cycle || res !== want_old)
            $fatal(
                1,
                "stream %0d tag %0d:\n got  %p\n want %p\n old  %p",
                e.hdr.stream,
                e.hdr.tag,
                res,
                want,
                want_old
            );
          table_races++;
        end
        if (res.learn) learn_flags++;
        checks += 2;
        results++;
        count_reason[res.reason]++;
        count_drop[res.drop]++;
        for (int p = 0; p < 9; p++) if (res.dest[p]) count_edit[res.edit[p]]++;
      end

      // Sources hold a header until it is taken
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!hdr_valid[s] || taken[s]) begin
          if (traffic_on && $urandom_range(99) < rate[s]) begin
            hdr_valid[s] <= 1'b1;
            hdr[s] <= make_header(s);
          end else begin
            hdr_valid[s] <= 1'b0;
            hdr[s] <= random_header();
          end
        end
      end
    end
  end

  // Configuration
  task automatic random_cfg();
    cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      int a = $urandom_range(9);
      cfg.port[p].enable = $urandom_range(9) != 0;
      cfg.port[p].pvid = 12'(vids[$urandom_range(VidPool-1)]);
      cfg.port[p].default_pcp = 3'($urandom);
      cfg.port[p].accept = a < 6 ? ACCEPT_ALL : (a < 8 ? ACCEPT_TAGGED : ACCEPT_UNTAGGED);
      cfg.port[p].ingress_filter = 1'($urandom);
      cfg.port[p].prio_map = 24'($urandom);
      cfg.port[p].adm_threshold = 15'($urandom);
      cfg.port[p].learn_enable = 1'($urandom);
    end
  endtask

  task automatic run_traffic(int cycles, int load);
    for (int s = 0; s < NUM_STREAMS; s++) rate[s] = $urandom_range(load);
    traffic_on = 1;
    repeat (cycles) @(negedge clk);
    traffic_on = 0;
    while (hdr_valid != 0 || pending_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  task automatic clear_model();
    for (int i = 0; i < VLAN_ENTRIES; i++) vlan_m[i] = '0;
    for (int i = 0; i < MCAST_GROUPS; i++) mcast_m[i] = '0;
    for (int i = 0; i < FDB_SETS; i++) for (int w = 0; w < 4; w++) fdb_m[i][w] = '0;
    undo_kind = 0;
  endtask

  // No ready of any kind until the tables are clear
  task automatic release_reset();
    int unsigned start;
    rst_n = 1'b1;
    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      if (!init_done && (tbl_ready || hdr_ready != 0)) $fatal(1, "ready during initialization");
      if (cycle - start > InitCyclesMax) $fatal(1, "no init_done");
    end
    checks++;
  endtask

  task automatic program_keys();
    logic group;
    logic [8:0] dest;
    for (int i = 0; i < key_mac.size(); i++) begin
      if (key_mac[i][40]) group = $urandom_range(3) != 0;
      else group = $urandom_range(5) == 0;
      dest = group ? 9'($urandom_range(15)) : 9'($urandom_range(10));
      fdb_cmd(TBL_OP_WRITE, key_fid[i], key_mac[i], group, dest, 1'($urandom));
    end
    fdb_cmd(TBL_OP_WRITE, 0, 48'hFFFF_FFFF_FFFF, 0, 9'd2, 1);
  endtask

  // Random table changes while traffic runs
  task automatic table_churn(int ops);
    for (int i = 0; i < ops; i++) begin
      int k;
      int vid;
      int group;
      int kind;
      logic [8:0] dest;
      k = $urandom_range(key_mac.size() - 1);
      vid = vids[$urandom_range(VidPool-1)];
      group = $urandom_range(15);
      dest = 9'($urandom_range(15));
      kind = $urandom_range(7);
      case (kind)
        0: vlan_write(vid, 9'($urandom), 9'($urandom), 12'($urandom_range(3)));
        1: tbl_op(TBL_MCAST, TBL_OP_WRITE, group, 96'($urandom), t_err, t_rdata);
        2: fdb_cmd(TBL_OP_DELETE, key_fid[k], key_mac[k], 0, 0, 0);
        3: tbl_op(TBL_VLAN, TBL_OP_READ, vid, '0, t_err, t_rdata);
        4: tbl_op(TBL_MCAST, TBL_OP_READ, group, '0, t_err, t_rdata);
        5: fdb_cmd(TBL_OP_READ, key_fid[k], key_mac[k], 0, 0, 0);
        default: fdb_cmd(TBL_OP_WRITE, key_fid[k], key_mac[k], dest[0], dest, 1'($urandom));
      endcase
      repeat (TblGap + $urandom_range(8)) @(negedge clk);
    end
  endtask

  initial begin
    logic [11:0] fid;
    logic [47:0] mac;
    logic [47:0] colliding[6];
    int set;
    int unsigned seed;

    seed = 32'h5eed_0f0d;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    clear_model();
    for (int i = 0; i < VidPool; i++) vids[i] = i < 8 ? i + 1 : $urandom_range(4095, 9);
    hdr_valid = '0;
    hdr = '0;
    tbl_valid = 1'b0;
    tbl_req = '0;
    random_cfg();

    // Reset and initialization
    repeat (5) @(negedge clk);
    release_reset();

    // Tables are clear after initialization
    for (int i = 0; i < 64; i++) begin
      tbl_op(TBL_VLAN, TBL_OP_READ, i < 32 ? i : $urandom_range(4095), '0, t_err, t_rdata);
      tbl_op(TBL_MCAST, TBL_OP_READ, $urandom_range(511), '0, t_err, t_rdata);
      fdb_cmd(TBL_OP_READ, 12'($urandom), 48'({$urandom, $urandom}), 0, 0, 0);
      if (t_rdata[71]) $fatal(1, "FDB entry valid after init");
    end

    // Bad requests
    tbl_op(TBL_VLAN, TBL_OP_WRITE, 4096, '1, t_err, t_rdata);
    tbl_op(TBL_VLAN, TBL_OP_DELETE, 5, '1, t_err, t_rdata);
    tbl_op(TBL_MCAST, TBL_OP_WRITE, 512, '1, t_err, t_rdata);
    tbl_op(TBL_MCAST, TBL_OP_FLUSH, 3, '1, t_err, t_rdata);

    // VLAN and multicast write and read back
    for (int i = 0; i < 32; i++) begin
      int index;
      index = $urandom_range(4095);
      tbl_op(TBL_VLAN, TBL_OP_WRITE, index, {$urandom, $urandom, $urandom}, t_err, t_rdata);
      tbl_op(TBL_VLAN, TBL_OP_READ, index, '0, t_err, t_rdata);
      index = $urandom_range(511);
      tbl_op(TBL_MCAST, TBL_OP_WRITE, index, {$urandom, $urandom, $urandom}, t_err, t_rdata);
      tbl_op(TBL_MCAST, TBL_OP_READ, index, '0, t_err, t_rdata);
    end

    // Six keys in one set: four fit, the fifth is refused
    fid = 12'($urandom);
    set = $urandom_range(FDB_SETS - 1);
    for (int i = 0; i < 6; i++) begin
      colliding[i] = mac_in_set(fid, set);
      if (fdb_hash(fid, colliding[i]) != set) $fatal(1, "test key not in its set");
    end
    for (int i = 0; i < 4; i++) begin
      fdb_cmd(TBL_OP_WRITE, fid, colliding[i], 0, 9'(i), 0);
      fdb_cmd(TBL_OP_READ, fid, colliding[i], 0, 0, 0);
      if (!t_rdata[71] || t_rdata[73:72] != 2'(i) || int'(t_rdata[84:74]) != set)
        $fatal(1, "key %0d not at way %0d of set %0d", i, i, set);
    end
    fdb_cmd(TBL_OP_WRITE, fid, colliding[4], 0, 9'd5, 0);
    if (!t_err) $fatal(1, "insert into a full set without err");
    fdb_cmd(TBL_OP_WRITE, fid, colliding[2], 0, 9'd7, 1);
    if (t_err) $fatal(1, "update of a present key failed");
    fdb_cmd(TBL_OP_READ, fid, colliding[2], 0, 0, 0);
    fdb_cmd(TBL_OP_DELETE, fid, colliding[1], 0, 0, 0);
    fdb_cmd(TBL_OP_DELETE, fid, colliding[1], 0, 0, 0);
    if (!t_err) $fatal(1, "delete of an absent key without err");
    fdb_cmd(TBL_OP_WRITE, fid, colliding[4], 0, 9'd3, 0);
    fdb_cmd(TBL_OP_READ, fid, colliding[4], 0, 0, 0);
    if (t_rdata[73:72] != 2'd1) $fatal(1, "insert did not take the lowest free way");
    fdb_cmd(TBL_OP_WRITE, fid, colliding[5], 0, 9'd3, 0);
    fdb_cmd(TBL_OP_READ, fid, colliding[1], 0, 0, 0);
    fdb_cmd(TBL_OP_READ, fid ^ 12'h800, colliding[0], 0, 0, 0);

    // Traffic tables: VLANs, groups, FDB keys
    for (int i = 0; i < VidPool; i++)
    vlan_write(vids[i], 9'($urandom), 9'($urandom), i < 8 ? 12'(i % 3) : 12'(vids[i]));
    for (int g = 0; g < 16; g++) tbl_op(TBL_MCAST, TBL_OP_WRITE, g, 96'($urandom), t_err, t_rdata);
    for (int i = 0; i < 4; i++) begin
      key_fid.push_back(fid);
      key_mac.push_back(colliding[i]);
    end
    for (int i = 0; i < 6; i++) begin
      key_fid.push_back(12'(i % 3));
      key_mac.push_back(mac_in_set(12'(i % 3), 5));
    end
    while (key_mac.size() < MacPool) begin
      key_fid.push_back(12'($urandom_range(2)));
      key_mac.push_back(48'({$urandom, $urandom}) & ~48'h0100_0000_0000 | ($urandom_range(4
                        ) == 0 ? 48'h0100_0000_0000 : 48'h0));
    end
    program_keys();

    // Static tables, light and full load
    for (int round = 0; round < 6; round++) begin
      random_cfg();
      run_traffic(3000, 20);
      run_traffic(3000, 100);
    end

    // Table changes under traffic
    for (int round = 0; round < 4; round++) begin
      random_cfg();
      for (int s = 0; s < NUM_STREAMS; s++) rate[s] = $urandom_range(100);
      traffic_on = 1;
      table_churn(200);
      traffic_on = 0;
      while (hdr_valid != 0 || pending_q.size() != 0) @(negedge clk);
    end

    // Every header slot taken while VLAN and multicast commands run back to back. The
    // model takes back only the last change, so a write leaves the headers in flight
    // time to pass.
    random_cfg();
    for (int s = 0; s < NUM_STREAMS; s++) rate[s] = 100;
    traffic_on = 1;
    repeat (4) @(negedge clk);
    every_slot = 1;
    for (int i = 0; i < 400; i++) begin
      int vid;
      int group;
      vid = vids[$urandom_range(VidPool-1)];
      group = $urandom_range(15);
      case ($urandom_range(3))
        0: tbl_op(TBL_VLAN, TBL_OP_READ, vid, '0, t_err, t_rdata);
        1: tbl_op(TBL_MCAST, TBL_OP_READ, group, '0, t_err, t_rdata);
        2: begin
          vlan_write(vid, 9'($urandom), 9'($urandom), 12'($urandom_range(3)));
          repeat (FWD_LAT + 2) @(negedge clk);
        end
        default: begin
          tbl_op(TBL_MCAST, TBL_OP_WRITE, group, 96'($urandom), t_err, t_rdata);
          repeat (FWD_LAT + 2) @(negedge clk);
        end
      endcase
      full_slot_cmds++;
    end
    every_slot = 0;
    traffic_on = 0;
    while (hdr_valid != 0 || pending_q.size() != 0) @(negedge clk);
    if (full_slots < 1000) $fatal(1, "only %0d full-load cycles checked", full_slots);
    checks++;

    // Reset under full load, then the tables must be clear again
    for (int s = 0; s < NUM_STREAMS; s++) rate[s] = 100;
    traffic_on = 1;
    repeat (500) @(negedge clk);
    rst_n = 1'b0;
    traffic_on = 0;
    hdr_valid = '0;
    pending_q.delete();
    exp_ready = '0;
    last_express = NUM_PORTS - 1;
    last_preempt = NUM_PORTS - 1;
    clear_model();
    repeat (3) @(negedge clk);
    release_reset();
    for (int i = 0; i < VidPool; i++) tbl_op(TBL_VLAN, TBL_OP_READ, vids[i], '0, t_err, t_rdata);
    for (int i = 0; i < 16; i++) tbl_op(TBL_MCAST, TBL_OP_READ, i, '0, t_err, t_rdata);
    for (int i = 0; i < key_mac.size(); i++) fdb_cmd(TBL_OP_READ, key_fid[i], key_mac[i], 0, 0, 0);
    run_traffic(1000, 100);
    for (int i = 0; i < VidPool; i++) begin
      vlan_write(vids[i], 9'($urandom), 9'($urandom), i < 8 ? 12'(i % 3) : 12'(vids[i]));
    end
    program_keys();
    run_traffic(3000, 100);

    // Every outcome must have been seen
    if (count_reason[REASON_FORWARD] < 200 || count_reason[REASON_FLOOD] < 200 ||
        count_reason[REASON_TRAP] < 200)
      $fatal(1, "reason coverage %0d %0d %0d", count_reason[0], count_reason[1], count_reason[2]);
    if (count_drop[DROP_NONE] < 200 || count_drop[DROP_VLAN] < 200 || count_drop[DROP_NO_DEST] < 200)
      $fatal(1, "drop coverage %0d %0d %0d", count_drop[0], count_drop[5], count_drop[6]);
    for (int k = 0; k < 4; k++)
    if (count_edit[k] < 100) $fatal(1, "edit %0d seen %0d", k, count_edit[k]);
    if (learn_flags < 1000) $fatal(1, "learn flags %0d", learn_flags);
    if (express_over_preempt < 100)
      $fatal(1, "express priority exercised %0d", express_over_preempt);
    checks++;

    $display("headers %0d, forward %0d, flood %0d, trap %0d, vlan drop %0d, no dest %0d", headers,
             count_reason[0], count_reason[1], count_reason[2], count_drop[5], count_drop[6]);
    $display("learn flags %0d, express over preemptable %0d, table races %0d, table latency max %0d",
             learn_flags, express_over_preempt, table_races, tbl_latency_max);
    $display("full-load cycles with a header taken %0d, table commands meanwhile %0d", full_slots,
             full_slot_cmds);
    $display("grants skipped for VLAN writes %0d", skipped_grants);
    $display("PASS tb_fwd_pipeline: %0d checks", checks);
    $finish;
  end

endmodule
