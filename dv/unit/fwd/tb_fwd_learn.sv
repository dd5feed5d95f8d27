// Unit testbench of FDB learning, aging and flush in the forwarding pipeline

module tb_fwd_learn;

  import bj_pkg::*;

  localparam int MaxCycles = 400000;
  localparam int AgeUnit = 1024;
  localparam int ScanBound = 2 * FDB_SETS + 64;
  localparam int LearnBound = 80;
  localparam int FifoDepth = 16;
  localparam int TblBound = 8;
  localparam int BackgroundFirst = 12;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done;
  bj_cfg_t cfg;
  logic [NUM_STREAMS-1:0] hdr_valid = '0;
  logic [NUM_STREAMS-1:0] hdr_ready;
  bj_hdr_t [NUM_STREAMS-1:0] hdr = '0;
  logic res_valid;
  bj_fwd_res_t res;
  logic tbl_valid = 1'b0;
  logic tbl_ready;
  bj_tbl_req_t tbl_req = '0;
  logic tbl_rsp_valid;
  bj_tbl_rsp_t tbl_rsp;
  logic learn_valid = 1'b0;
  bj_learn_req_t learn_req = '0;
  bj_fdb_evt_t fdb_evt;

  bj_fwd_pipeline dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .init_done_o      (init_done),
      .cfg_i            (cfg),
      .hdr_valid_i      (hdr_valid),
      .hdr_ready_o      (hdr_ready),
      .hdr_i            (hdr),
      .res_valid_o      (res_valid),
      .res_o            (res),
      .tbl_valid_i      (tbl_valid),
      .tbl_ready_o      (tbl_ready),
      .tbl_req_i        (tbl_req),
      .tbl_rsp_valid_o  (tbl_rsp_valid),
      .tbl_rsp_o        (tbl_rsp),
      .learn_valid_i    (learn_valid),
      .learn_i          (learn_req),
      .fdb_evt_o        (fdb_evt),
      .psfp_look_valid_o(),
      .psfp_look_key_o  (),
      .psfp_look_dei_o  (),
      .psfp_look_i      ('0)
  );

  always #1 clk = ~clk;

  int unsigned cycle = 0;
  int checks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MaxCycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Events
  int n_learned = 0;
  int n_moved = 0;
  int n_aged = 0;
  int n_drop_full = 0;
  int n_drop_fifo = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      n_learned   += int'(fdb_evt.learned);
      n_moved     += int'(fdb_evt.moved);
      n_aged      += int'(fdb_evt.aged);
      n_drop_full += int'(fdb_evt.learn_drop_full);
      n_drop_fifo += int'(fdb_evt.learn_drop_fifo);
    end
  end

  // Scan starts, for the period check
  int unsigned tick_cycles[$];

  always @(posedge clk) begin
    if (rst_n && dut.u_age.scan_start_o) tick_cycles.push_back(cycle);
  end

  // Cycle of the latest scan step of each set, taken at its read (E0)
  int unsigned scan_read_cycle[int];

  always @(posedge clk) begin
    if (rst_n && dut.u_engine.pick_walk && !dut.u_engine.walk_is_flush)
      scan_read_cycle[int'(dut.u_engine.e0_op.set)] = cycle;
  end

  // Keys and sets
  function automatic int fdb_hash(logic [11:0] fid, logic [47:0] mac);
    logic [10:0] h;
    h = mac[10:0] ^ mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]} ^ fid[10:0] ^
        {10'b0, fid[11]};
    return int'(h) % FDB_SETS;
  endfunction

  function automatic logic [47:0] mac_in_set(logic [11:0] fid, int set);
    logic [47:0] mac;
    logic [10:0] rest;
    mac = 48'({$urandom, $urandom});
    mac[40] = 1'b0;
    rest = mac[21:11] ^ mac[32:22] ^ mac[43:33] ^ {7'b0, mac[47:44]} ^ fid[10:0] ^ {10'b0, fid[11]};
    mac[10:0] = rest ^ 11'(set) ^ (11'($urandom) & ~11'(FDB_SETS - 1));
    return mac;
  endfunction

  // A group SA never learns, so probes of the DA lookup use one
  function automatic logic [47:0] quiet_sa();
    return 48'({$urandom, $urandom}) | 48'h0100_0000_0000;
  endfunction

  function automatic logic [47:0] unicast_mac();
    logic [47:0] mac;
    mac = 48'({$urandom, $urandom});
    mac[40] = 1'b0;
    return mac;
  endfunction

  // Header sources. Probes wait in a queue per stream; background streams
  // send a header every cycle.
  typedef struct {
    bj_hdr_t hdr;
    int      id;
  } probe_t;

  probe_t probe_q[NUM_STREAMS][$];
  bit background = 0;
  int probe_of[NUM_STREAMS][256];
  logic [7:0] next_tag[NUM_STREAMS];
  bj_fwd_res_t probe_res[int];
  int unsigned probe_taken[int];
  int probe_count = 0;
  int stalls = 0;
  int waiting_before = 0;
  int busy_cycles = 0;
  int headers = 0;

  function automatic bj_hdr_t make_header(int stream, logic [47:0] da, logic [47:0] sa, int vid);
    bj_hdr_t h;
    logic [7:0] o[32];
    h = '0;
    for (int i = 0; i < 32; i++) o[i] = 8'($urandom);
    for (int i = 0; i < 6; i++) begin
      o[i]   = da[47-8*i-:8];
      o[6+i] = sa[47-8*i-:8];
    end
    o[12] = 8'h81;
    o[13] = 8'h00;
    o[14] = {4'd0, 4'(vid >> 8)};
    o[15] = 8'(vid);
    for (int i = 0; i < 32; i++) h.data[8*i+:8] = o[i];
    h.len = 6'd32;
    h.stream = 5'(stream);
    return h;
  endfunction

  function automatic bj_hdr_t background_header(int stream);
    logic [47:0] da;
    da = unicast_mac();
    return make_header(stream, da, unicast_mac(), 1);
  endfunction

  function automatic bit is_background(int stream);
    return stream >= BackgroundFirst;
  endfunction

  // Load a header into a source, keeping its tag
  function automatic bj_hdr_t with_tag(int stream, bj_hdr_t h, int id);
    h.tag = next_tag[stream];
    probe_of[stream][next_tag[stream]] = id;
    next_tag[stream] = next_tag[stream] + 1;
    return h;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NUM_STREAMS-1:0] taken;
      taken = hdr_valid & hdr_ready;
      if (!$onehot0(taken)) $fatal(1, "two headers in one cycle");

      // With two or more headers waiting for two cycles, one is taken every
      // cycle (the arbiter grants a cycle after it sees a request)
      if (init_done && $countones(hdr_valid) >= 2 && waiting_before >= 2) begin
        busy_cycles++;
        if (taken == '0) begin
          stalls++;
          $display("cycle %0d: no header taken, valid %b", cycle, hdr_valid);
        end
      end
      waiting_before = $countones(hdr_valid & ~hdr_ready);

      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (taken[s]) begin
          int id;
          id = probe_of[s][hdr[s].tag];
          if (id >= 0) probe_taken[id] = cycle;
          headers++;
        end
        if (!hdr_valid[s] || taken[s]) begin
          if (probe_q[s].size() != 0) begin
            probe_t p;
            p = probe_q[s].pop_front();
            hdr_valid[s] <= 1'b1;
            hdr[s] <= with_tag(s, p.hdr, p.id);
          end else if (background && is_background(s)) begin
            hdr_valid[s] <= 1'b1;
            hdr[s] <= with_tag(s, background_header(s), -1);
          end else begin
            hdr_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Commit model: a good frame that asks for learning sends its request a
  // few cycles after its result, and tests may inject requests directly
  typedef struct {
    bj_learn_req_t req;
    int unsigned   due;
  } learn_item_t;

  learn_item_t learn_out_q[$];
  int unsigned last_learn_cycle = 0;
  int results = 0;

  always @(posedge clk) begin
    if (rst_n && res_valid) begin
      int id;
      id = probe_of[res.stream][res.tag];
      results++;
      if (id >= 0) probe_res[id] = res;
      if (res.learn) begin
        if (port_of(res.stream) >= 8 || !cfg.port[port_of(res.stream)].learn_enable || res.sa[40])
          $fatal(1, "learn flag on stream %0d", res.stream);
        if (res.drop == DROP_NONE && res.dest != '0)
          learn_out_q.push_back('{req: '{fid: res.fid, mac: res.sa, port: port_of(res.stream)},
                                  due: cycle + 4});
      end
    end
    if (rst_n && learn_out_q.size() != 0 && learn_out_q[0].due <= cycle) begin
      learn_item_t item;
      item = learn_out_q.pop_front();
      learn_valid <= 1'b1;
      learn_req <= item.req;
      last_learn_cycle = cycle;
    end else begin
      learn_valid <= 1'b0;
    end
  end

  task automatic inject_learn(logic [11:0] fid, logic [47:0] mac, int port);
    learn_out_q.push_back('{req: '{fid: fid, mac: mac, port: 4'(port)}, due: 0});
  endtask

  task automatic wait_learns_sent();
    while (learn_out_q.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);
    while (dut.u_engine.learn_valid) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Probes
  task automatic send_probe(int port, logic [47:0] da, logic [47:0] sa, int vid, output int id);
    id = probe_count++;
    probe_q[2*port].push_back('{hdr: make_header(2 * port, da, sa, vid), id: id});
  endtask

  task automatic wait_probe(int id, output bj_fwd_res_t r);
    int unsigned start;
    start = cycle;
    while (!probe_res.exists(id)) begin
      @(negedge clk);
      if (cycle - start > 2000) $fatal(1, "probe %0d got no result", id);
    end
    r = probe_res[id];
  endtask

  task automatic probe(int port, logic [47:0] da, logic [47:0] sa, int vid,
                       output bj_fwd_res_t r);
    int id;
    send_probe(port, da, sa, vid, id);
    wait_probe(id, r);
  endtask

  // Table bus
  logic t_err;
  logic [TBL_DATA_W-1:0] t_rdata;
  int tbl_latency_max = 0;

  task automatic tbl_op(input bj_tbl_e target, input bj_tbl_op_e op, input int index,
                        input logic [TBL_DATA_W-1:0] wdata, input int bound);
    int unsigned start;
    tbl_valid = 1'b1;
    tbl_req.target = target;
    tbl_req.op = op;
    tbl_req.index = 16'(index);
    tbl_req.wdata = wdata;
    while (!tbl_ready) @(negedge clk);
    start = cycle;
    @(negedge clk);
    tbl_valid = 1'b0;
    while (!tbl_rsp_valid) begin
      @(negedge clk);
      if (cycle - start > bound) $fatal(1, "table command took over %0d cycles", bound);
    end
    if (op != TBL_OP_FLUSH && cycle - start > tbl_latency_max) tbl_latency_max = cycle - start;
    t_err   = tbl_rsp.err;
    t_rdata = tbl_rsp.rdata;
  endtask

  function automatic logic [TBL_DATA_W-1:0] fdb_data(logic [11:0] fid, logic [47:0] mac,
                                                    int dest, logic group, logic is_static);
    return TBL_DATA_W'({is_static, 9'(dest), group, fid, mac});
  endfunction

  task automatic fdb_write(logic [11:0] fid, logic [47:0] mac, int dest, logic group,
                           logic is_static);
    tbl_op(TBL_FDB, TBL_OP_WRITE, 0, fdb_data(fid, mac, dest, group, is_static), TblBound);
    if (t_err) $fatal(1, "FDB write of %h failed", mac);
  endtask

  // Entry of a key: {found, static, dest}
  task automatic fdb_read(logic [11:0] fid, logic [47:0] mac, output bit found,
                          output bit is_static, output int dest);
    tbl_op(TBL_FDB, TBL_OP_READ, 0, fdb_data(fid, mac, 0, 0, 0), TblBound);
    if (t_err) $fatal(1, "FDB read failed");
    found = t_rdata[71];
    is_static = t_rdata[70];
    dest = int'(t_rdata[69:61]);
    if (found && (t_rdata[59:48] != fid || t_rdata[47:0] != mac))
      $fatal(1, "FDB read returned another key");
  endtask

  task automatic expect_entry(logic [11:0] fid, logic [47:0] mac, bit want_found, int want_dest,
                              string what);
    bit found;
    bit is_static;
    int dest;
    fdb_read(fid, mac, found, is_static, dest);
    if (found != want_found || (found && dest != want_dest))
      $fatal(1, "%s: key %h found %0d dest %0d, want found %0d dest %0d", what, mac, found, dest,
             want_found, want_dest);
    checks++;
  endtask

  task automatic flush(int fid, int port, bit by_fid, bit by_port, bit with_static,
                       int want_removed);
    logic [TBL_DATA_W-1:0] w;
    w = '0;
    w[11:0] = 12'(fid);
    w[19:16] = 4'(port);
    w[24] = by_fid;
    w[25] = by_port;
    w[26] = with_static;
    tbl_op(TBL_FDB, TBL_OP_FLUSH, 0, w, ScanBound + TblBound);
    if (t_err || (want_removed >= 0 && int'(t_rdata[15:0]) != want_removed) ||
        t_rdata[TBL_DATA_W-1:16] != '0)
      $fatal(1, "flush fid %0d port %0d sel %b%b%b: err %b removed %0d, want %0d", fid, port,
             by_fid, by_port, with_static, t_err, t_rdata[15:0], want_removed);
    checks++;
  endtask

  // Flush model
  typedef struct {
    logic [11:0] fid;
    logic [47:0] mac;
    logic        group;
    int          dest;
    bit          is_static;
    bit          present;
  } flush_key_t;

  flush_key_t flush_keys[$];

  task automatic flush_checked(int fid, int port, bit by_fid, bit by_port, bit with_static);
    int removed;
    removed = 0;
    for (int i = 0; i < flush_keys.size(); i++) begin
      flush_key_t k;
      k = flush_keys[i];
      if (k.present && (with_static || !k.is_static) && (!by_fid || k.fid == 12'(fid)) &&
          (!by_port || (!k.group && k.dest == port))) begin
        flush_keys[i].present = 0;
        removed++;
      end
    end
    flush(fid, port, by_fid, by_port, with_static, removed);
    for (int i = 0; i < flush_keys.size(); i++)
      expect_entry(flush_keys[i].fid, flush_keys[i].mac, flush_keys[i].present,
                   flush_keys[i].dest, "entry after a flush");
  endtask

  // Events since a snapshot
  int snap[5];

  task automatic snapshot();
    snap = '{n_learned, n_moved, n_aged, n_drop_full, n_drop_fifo};
  endtask

  task automatic expect_events(int learned, int moved, int aged, int drop_full, int drop_fifo,
                               string what);
    int got[5];
    got = '{n_learned - snap[0], n_moved - snap[1], n_aged - snap[2], n_drop_full - snap[3],
            n_drop_fifo - snap[4]};
    if (got != '{learned, moved, aged, drop_full, drop_fifo})
      $fatal(1, "%s: events learned %0d moved %0d aged %0d full %0d fifo %0d, want %0d %0d %0d %0d %0d",
             what, got[0], got[1], got[2], got[3], got[4], learned, moved, aged, drop_full,
             drop_fifo);
    checks++;
  endtask

  // Aging watch of one key: it must stay until its last use plus 2P and be
  // gone by its last use plus 3P + S
  typedef struct {
    logic [11:0] fid;
    logic [47:0] mac;
    int unsigned last_use;
    bit          expect_kept;
    bit          gone;
    int unsigned gone_seen;
  } watch_t;

  watch_t watch[$];

  task automatic poll_watch(int period);
    for (int i = 0; i < watch.size(); i++) begin
      bit found;
      bit is_static;
      int dest;
      int unsigned start;
      if (watch[i].gone) continue;
      start = cycle;
      fdb_read(watch[i].fid, watch[i].mac, found, is_static, dest);
      if (!found) begin
        if (watch[i].expect_kept) $fatal(1, "kept key %h aged out", watch[i].mac);
        if (start < watch[i].last_use + 2 * period)
          $fatal(1, "key %h gone %0d cycles after its last use, before 2P = %0d", watch[i].mac,
                 start - watch[i].last_use, 2 * period);
        watch[i].gone = 1;
        watch[i].gone_seen = cycle;
      end else if (!watch[i].expect_kept && cycle > watch[i].last_use + 3 * period + ScanBound) begin
        $fatal(1, "key %h still present %0d cycles after its last use, past 3P + S = %0d",
               watch[i].mac, cycle - watch[i].last_use, 3 * period + ScanBound);
      end
      checks++;
    end
  endtask

  // Configuration
  task automatic set_cfg();
    cfg = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      cfg.port[p].enable = 1'b1;
      cfg.port[p].pvid = 12'd1;
      cfg.port[p].accept = ACCEPT_ALL;
      cfg.port[p].prio_map = 24'h00FAC688;
      cfg.port[p].learn_enable = p < 6;
    end
  endtask

  initial begin
    bj_fwd_res_t r;
    logic [47:0] m1;
    logic [47:0] m2;
    logic [47:0] keys[$];
    int set;
    int static_set;
    int id;
    int unsigned c;
    int unsigned age_start;
    int period;
    int seed;

    seed = 7;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int s = 0; s < NUM_STREAMS; s++) begin
      next_tag[s] = '0;
      for (int t = 0; t < 256; t++) probe_of[s][t] = -1;
    end
    set_cfg();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    // VLANs 1 and 3 share FID 1, VLAN 2 has FID 2; every port a member, untagged
    tbl_op(TBL_VLAN, TBL_OP_WRITE, 1, TBL_DATA_W'({12'd1, 9'h1FF, 9'h1FF}), TblBound);
    tbl_op(TBL_VLAN, TBL_OP_WRITE, 2, TBL_DATA_W'({12'd2, 9'h1FF, 9'h1FF}), TblBound);
    tbl_op(TBL_VLAN, TBL_OP_WRITE, 3, TBL_DATA_W'({12'd1, 9'h1FF, 9'h1FF}), TblBound);
    background = 1;
    repeat (20) @(negedge clk);

    // Learning off by default: a new SA on port 6 asks for nothing
    m1 = unicast_mac();
    probe(6, unicast_mac(), m1, 1, r);
    if (r.learn) $fatal(1, "learn flag with learning off");
    probe(2, unicast_mac(), m1 | 48'h0100_0000_0000, 1, r);
    if (r.learn) $fatal(1, "learn flag for a group SA");
    checks += 2;

    // A new SA is learned and then found by the DA lookup
    snapshot();
    probe(2, unicast_mac(), m1, 1, r);
    if (!r.learn || r.sa != m1 || r.fid != 12'd1 || r.drop != DROP_NONE)
      $fatal(1, "learn fields of a new SA %h: learn %b sa %h fid %0d drop %0d reason %0d", m1,
             r.learn, r.sa, r.fid, r.drop, r.reason);
    wait_learns_sent();
    expect_events(1, 0, 0, 0, 0, "first learn");
    expect_entry(1, m1, 1, 2, "learned key");
    probe(4, m1, quiet_sa(), 3, r);
    if (r.dest != 9'(1 << 2) || r.reason != REASON_FORWARD)
      $fatal(1, "DA of a learned key: dest %b reason %0d", r.dest, r.reason);
    probe(4, m1, quiet_sa(), 2, r);
    if (r.reason != REASON_FLOOD) $fatal(1, "learned key found in another FID");
    checks += 3;

    // The same SA on its own port asks for nothing; on another port it moves
    probe(2, unicast_mac(), m1, 1, r);
    if (r.learn) $fatal(1, "learn flag for a known SA on its port");
    snapshot();
    probe(5, unicast_mac(), m1, 3, r);
    if (!r.learn) $fatal(1, "no learn flag for a station move");
    wait_learns_sent();
    expect_events(0, 1, 0, 0, 0, "station move");
    expect_entry(1, m1, 1, 5, "moved key");
    probe(0, m1, quiet_sa(), 1, r);
    if (r.dest != 9'(1 << 5)) $fatal(1, "DA of a moved key: dest %b", r.dest);
    checks += 2;

    // Static entries are neither replaced nor moved by learning
    m2 = unicast_mac();
    fdb_write(1, m2, 1, 0, 1);
    static_set = fdb_hash(1, m2);
    probe(4, unicast_mac(), m2, 1, r);
    if (r.learn) $fatal(1, "learn flag for an SA with a static entry");
    snapshot();
    inject_learn(1, m2, 4);
    wait_learns_sent();
    expect_events(0, 0, 0, 0, 0, "learn on a static entry");
    expect_entry(1, m2, 1, 1, "static key after a learn");
    checks++;

    // Two frames with one new SA: two requests, one entry
    m2 = unicast_mac();
    snapshot();
    send_probe(3, unicast_mac(), m2, 2, id);
    send_probe(3, unicast_mac(), m2, 2, id);
    wait_probe(id, r);
    wait_learns_sent();
    expect_events(1, 0, 0, 0, 0, "duplicate learn");
    expect_entry(2, m2, 1, 3, "key learned twice");
    snapshot();
    inject_learn(2, m2, 1);
    inject_learn(2, m2, 1);
    inject_learn(2, m2, 1);
    wait_learns_sent();
    expect_events(0, 1, 0, 0, 0, "back-to-back learns of one key");
    expect_entry(2, m2, 1, 1, "key learned three times");

    // A full set drops the learn and keeps its four entries. The keys above
    // stay in the table, so the set must hold none of them.
    do set = $urandom_range(FDB_SETS - 1);
    while (set inside {fdb_hash(1, m1), static_set, fdb_hash(2, m2)});
    keys.delete();
    for (int i = 0; i < 5; i++) keys.push_back(mac_in_set(12'd2, set));
    snapshot();
    for (int i = 0; i < 5; i++) inject_learn(2, keys[i], i);
    wait_learns_sent();
    expect_events(4, 0, 0, 1, 0, "learn into a full set");
    for (int i = 0; i < 4; i++) expect_entry(2, keys[i], 1, i, "key of a full set");
    expect_entry(2, keys[4], 0, 0, "key dropped at a full set");

    // Forty requests in forty cycles into one set overflow the learn FIFO
    set = $urandom_range(FDB_SETS - 1);
    keys.delete();
    for (int i = 0; i < 40; i++) keys.push_back(mac_in_set(12'd1, set));
    snapshot();
    for (int i = 0; i < 40; i++) inject_learn(1, keys[i], 3);
    wait_learns_sent();
    repeat (200) @(negedge clk);
    if (n_learned - snap[0] > 4 || n_drop_fifo - snap[4] == 0 ||
        n_learned - snap[0] + n_drop_full - snap[3] + n_drop_fifo - snap[4] != 40)
      $fatal(1, "FIFO overflow: learned %0d full %0d fifo %0d of 40", n_learned - snap[0],
             n_drop_full - snap[3], n_drop_fifo - snap[4]);
    $display("learn FIFO overflow: %0d of 40 dropped at the FIFO", n_drop_fifo - snap[4]);
    checks++;

    // Learn latency with a full FIFO ahead and a scan running: fifteen
    // requests into one set, then the probed key in another
    flush(0, 0, 0, 0, 1, -1);
    cfg.age_period = 32'd1;
    repeat (AgeUnit + 8) @(negedge clk);
    if (!dut.u_engine.scan_active_q) $fatal(1, "no scan running");
    set = $urandom_range(FDB_SETS - 1);
    for (int i = 0; i < FifoDepth - 1; i++) inject_learn(1, mac_in_set(12'd1, set), 0);
    m1 = mac_in_set(12'd1, (set + 1) % FDB_SETS);
    inject_learn(1, m1, 4);

    // Count from the request, not from the drained FIFO, so a learn that
    // waits for the scan to end is late
    while (learn_out_q.size() != 0) @(negedge clk);
    c = last_learn_cycle;
    while (cycle < c + LearnBound) @(negedge clk);
    probe(1, m1, quiet_sa(), 1, r);
    if (r.dest != 9'(1 << 4))
      $fatal(1, "key not visible %0d cycles after its learn request: dest %b", LearnBound,
             r.dest);
    checks++;
    cfg.age_period = 32'd0;
    repeat (2 * ScanBound) @(negedge clk);

    // Flushes by port, by FID and all, with and without static entries
    flush(0, 0, 0, 0, 1, -1);
    flush_keys.delete();
    for (int i = 0; i < 40; i++) begin
      flush_key_t k;
      k.fid = 12'(1 + $urandom_range(1));
      k.mac = unicast_mac();
      k.group = $urandom_range(7) == 0;
      k.dest = k.group ? $urandom_range(15) : $urandom_range(8);
      k.is_static = $urandom_range(2) == 0;
      k.present = 1;
      flush_keys.push_back(k);
      fdb_write(k.fid, k.mac, k.dest, k.group, k.is_static);
    end
    flush_checked(0, 2, 0, 1, 0);
    flush_checked(2, 0, 1, 0, 1);
    flush_checked(1, 3, 1, 1, 0);
    flush_checked(1, 1, 1, 1, 1);
    flush_checked(0, 0, 0, 0, 0);
    flush_checked(0, 0, 0, 0, 1);

    // A flush while learns stream in: every key ends up once, learned after
    // the flush or removed by it
    for (int i = 0; i < 64; i++) inject_learn(2, unicast_mac(), i % 6);
    flush(0, 0, 0, 0, 0, -1);
    wait_learns_sent();
    repeat (200) @(negedge clk);

    // Aging at the shortest exact period
    flush(0, 0, 0, 0, 1, -1);
    period = 5 * AgeUnit;
    snapshot();
    tick_cycles.delete();
    age_start = cycle;
    cfg.age_period = 32'd5;
    repeat (10) @(negedge clk);
    watch.delete();
    begin
      logic [47:0] kept_da;
      logic [47:0] kept_sa;
      logic [47:0] idle_learned;
      logic [47:0] idle_written;
      logic [47:0] kept_static;
      logic [47:0] same_set[4];
      int set_aged;
      logic [47:0] way_key[4][FDB_WAYS];
      int way_dest[4][FDB_WAYS];
      bit way_kept[4][FDB_WAYS];
      bit set_taken[int];

      kept_da = unicast_mac();
      kept_sa = unicast_mac();
      idle_learned = unicast_mac();
      idle_written = unicast_mac();
      kept_static = unicast_mac();

      // The four keys of set_aged fill it, so no single key may share it
      do set_aged = $urandom_range(FDB_SETS - 1);
      while (set_aged inside {fdb_hash(1, kept_da), fdb_hash(1, kept_sa), fdb_hash(1, idle_learned),
                              fdb_hash(1, idle_written), fdb_hash(1, kept_static)});
      inject_learn(1, kept_da, 0);
      inject_learn(1, kept_sa, 1);
      inject_learn(1, idle_learned, 2);
      for (int i = 0; i < 4; i++) begin
        same_set[i] = mac_in_set(12'd2, set_aged);
        inject_learn(2, same_set[i], 3);
      end
      wait_learns_sent();
      fdb_write(1, idle_written, 4, 0, 0);
      fdb_write(1, kept_static, 5, 0, 1);

      // Four full sets of dynamic entries. Sets 0 and 1 take DA hits and
      // sets 2 and 3 SA hits, on the even ways in sets 0 and 2 and on the
      // odd ways in sets 1 and 3. Every way of each side is then kept in one
      // set and left idle in another, next to ways that are hit.
      set_taken[set_aged] = 1;
      set_taken[fdb_hash(1, kept_da)] = 1;
      set_taken[fdb_hash(1, kept_sa)] = 1;
      set_taken[fdb_hash(1, idle_learned)] = 1;
      set_taken[fdb_hash(1, idle_written)] = 1;
      set_taken[fdb_hash(1, kept_static)] = 1;
      for (int s = 0; s < 4; s++) begin
        int way_set;
        do way_set = $urandom_range(FDB_SETS - 1); while (set_taken.exists(way_set));
        set_taken[way_set] = 1;
        for (int i = 0; i < FDB_WAYS; i++) begin
          way_key[s][i] = mac_in_set(12'd1, way_set);
          way_dest[s][i] = $urandom_range(5);
          fdb_write(1, way_key[s][i], way_dest[s][i], 0, 0);
        end
      end
      for (int s = 0; s < 4; s++) begin
        bit way_seen[FDB_WAYS];
        way_seen = '{default: 0};
        for (int i = 0; i < FDB_WAYS; i++) begin
          bit found;
          bit is_static;
          int dest;
          int way;
          fdb_read(1, way_key[s][i], found, is_static, dest);
          way = int'(t_rdata[73:72]);
          if (!found || way_seen[way])
            $fatal(1, "key %h of a full set: found %0d way %0d", way_key[s][i], found, way);
          way_seen[way] = 1;
          way_kept[s][i] = way % 2 == s % 2;
        end
      end
      c = cycle;
      watch.push_back('{1, kept_da, c, 1, 0, 0});
      watch.push_back('{1, kept_sa, c, 1, 0, 0});
      watch.push_back('{1, idle_learned, c, 0, 0, 0});
      watch.push_back('{1, idle_written, c, 0, 0, 0});
      watch.push_back('{1, kept_static, c, 1, 0, 0});
      for (int i = 0; i < 4; i++) watch.push_back('{2, same_set[i], c, 0, 0, 0});
      for (int s = 0; s < 4; s++)
        for (int i = 0; i < FDB_WAYS; i++)
          watch.push_back('{1, way_key[s][i], c, way_kept[s][i], 0, 0});

      // DA hits from port 6 and SA hits from the key's own port keep two keys
      while (cycle < c + 4 * period + ScanBound) begin
        if ((cycle - c) % 1500 < 100) begin
          probe(6, kept_da, quiet_sa(), 1, r);
          if (r.dest != 9'(1 << 0)) $fatal(1, "kept key lost its port");
          probe(1, unicast_mac(), kept_sa, 1, r);
          if (r.learn) $fatal(1, "learn flag for a kept key on its port");
          for (int s = 0; s < 4; s++) begin
            for (int i = 0; i < FDB_WAYS; i++) begin
              if (!way_kept[s][i]) continue;
              if (s < 2) begin
                probe(6, way_key[s][i], quiet_sa(), 1, r);
                if (r.dest != 9'(1 << way_dest[s][i]))
                  $fatal(1, "kept key %h lost its port", way_key[s][i]);
              end else begin
                probe(way_dest[s][i], unicast_mac(), way_key[s][i], 1, r);
                if (r.learn) $fatal(1, "learn flag for kept key %h on its port", way_key[s][i]);
              end
            end
          end
          repeat (100) @(negedge clk);
        end
        poll_watch(period);
        repeat (40) @(negedge clk);
      end
      for (int i = 0; i < watch.size(); i++) begin
        if (!watch[i].expect_kept && !watch[i].gone)
          $fatal(1, "key %h never aged out", watch[i].mac);
        if (watch[i].gone)
          $display("key %h gone between %0d and %0d cycles after its last use", watch[i].mac,
                   watch[i].gone_seen - watch[i].last_use - 80, watch[i].gone_seen - watch[i].last_use);
      end
      expect_events(7, 0, 14, 0, 0, "aging");

      // The first tick comes one period after the write, then every period
      if (tick_cycles.size() < 4 || tick_cycles[0] < age_start + period ||
          tick_cycles[0] > age_start + period + 2)
        $fatal(1, "first tick %0d cycles after the period write, want %0d",
               tick_cycles[0] - age_start, period);
      for (int i = 1; i < tick_cycles.size(); i++)
        if (tick_cycles[i] - tick_cycles[i-1] != period)
          $fatal(1, "ticks %0d cycles apart, want %0d", tick_cycles[i] - tick_cycles[i-1], period);
      checks++;
    end

    // Turning aging off keeps what is left
    cfg.age_period = 32'd0;
    repeat (3 * period) @(negedge clk);
    flush(0, 0, 0, 0, 1, 11);

    // A hit in the cycles around its entry's removal. The age-out wins: a
    // header whose lookup reads the set in the cycle of the scan's read (E0)
    // or later is forwarded as unknown and its entry goes, and one that reads
    // it earlier is forwarded with the entry and keeps it. Each idle key gets
    // one probe, sent a little before or after the removing scan reaches its
    // set, and its lookup cycle is measured against that scan step.
    begin
      localparam int Spacing = 16;
      localparam int Keys = FDB_SETS / Spacing;
      localparam int LookupStage = 3;
      logic [47:0] near_key[Keys];
      int near_set[Keys];
      int near_id[Keys];
      int offset_seen[int];
      int first_tick;
      int next_key;

      flush(0, 0, 0, 0, 1, -1);
      cfg.age_period = 32'd5;
      first_tick = tick_cycles.size();
      while (tick_cycles.size() == first_tick) @(negedge clk);
      repeat (2) @(negedge clk);
      while (dut.u_engine.scan_active_q) @(negedge clk);
      for (int i = 0; i < Keys; i++) begin
        near_set[i] = Spacing * i + Spacing / 2;
        near_key[i] = mac_in_set(12'd1, near_set[i]);
        fdb_write(1, near_key[i], 0, 0, 0);
      end

      // Written in period 0: scan 1 clears fresh, scan 2 marks idle, scan 3 removes
      first_tick = tick_cycles.size();
      while (tick_cycles.size() < first_tick + 3) @(negedge clk);

      // Background headers would lock every probe to one phase of the express
      // round robin, and with it one offset in three
      background = 0;
      next_key = 0;
      while (next_key < Keys) begin
        int lead;
        lead = next_key % Spacing - 2;
        if (int'(dut.u_engine.scan_set_q) >= near_set[next_key] - lead ||
            !dut.u_engine.scan_active_q) begin
          send_probe(4, near_key[next_key], quiet_sa(), 1, near_id[next_key]);
          next_key++;
        end else begin
          @(negedge clk);
        end
      end
      while (dut.u_engine.scan_active_q) @(negedge clk);
      for (int i = 0; i < Keys; i++) wait_probe(near_id[i], r);
      background = 1;
      repeat (10) @(negedge clk);

      for (int i = 0; i < Keys; i++) begin
        bit found;
        bit is_static;
        bit forwarded;
        int dest;
        int offset;
        r = probe_res[near_id[i]];
        offset = int'(probe_taken[near_id[i]]) + LookupStage - int'(scan_read_cycle[near_set[i]]);
        forwarded = r.reason == REASON_FORWARD && r.dest == 9'b1;
        fdb_read(1, near_key[i], found, is_static, dest);
        if (offset < 0 && !(forwarded && found))
          $fatal(1, "key %0d read %0d cycles before its scan step: forwarded %0d, kept %0d", i,
                 -offset, forwarded, found);
        if (offset >= 0 && !(r.reason == REASON_FLOOD && !found))
          $fatal(1, "key %0d read %0d cycles after its scan step: reason %0d, kept %0d", i,
                 offset, r.reason, found);
        if (offset_seen.exists(offset)) offset_seen[offset]++;
        else offset_seen[offset] = 1;
        checks++;
      end
      for (int off = -2; off <= 3; off++)
        if (!offset_seen.exists(off))
          $fatal(1, "no probe read its set %0d cycles from the scan step", off);
      $display("hits around a removal: %0d probes, %0d distinct offsets from the scan read", Keys,
               offset_seen.num());
      cfg.age_period = 32'd0;
      repeat (2 * ScanBound) @(negedge clk);
      flush(0, 0, 0, 0, 1, -1);
    end

    background = 0;
    repeat (50) @(negedge clk);
    if (stalls != 0) $fatal(1, "%0d lookup stalls in %0d busy cycles", stalls, busy_cycles);
    if (busy_cycles < int'(cycle / 2)) $fatal(1, "only %0d busy cycles of %0d", busy_cycles, cycle);
    checks++;
    $display("headers %0d, results %0d, busy cycles %0d without a stall, table latency max %0d",
             headers, results, busy_cycles, tbl_latency_max);
    $display("events: learned %0d moved %0d aged %0d set full %0d FIFO full %0d", n_learned,
             n_moved, n_aged, n_drop_full, n_drop_fifo);
    $display("PASS tb_fwd_learn: %0d checks", checks);
    $finish;
  end

endmodule
