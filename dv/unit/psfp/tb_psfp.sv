// Unit test of bj_psfp against a reference model

module tb_psfp;
  import bj_pkg::*;
  import bj_psfp_pkg::*;

  localparam int Watchdog = 1000000;
  localparam int LookLat = 6;
  localparam int GateSample = 5;
  localparam int TickCycles = 16;
  localparam int WriteWindow = 10;
  localparam real BitsPerUnit = 2441.40625;
  localparam real CycleNs = 3.125;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Design under test
  logic init_done;
  logic look_valid;
  bj_sid_key_t look_key;
  logic look_dei;
  bj_psfp_look_t look;
  bj_sgate_t [NUM_SGATES-1:0] sgate;
  logic pol_valid;
  bj_police_req_t pol_req;
  logic pol_hold;
  logic stat_gap = 1'b0;
  bit gap_noise = 0;
  int gap_holds = 0;
  logic pol_rsp_valid;
  bj_drop_e pol_drop;
  logic pol_yellow;
  bj_psfp_stat_t stat;
  logic tbl_valid;
  logic tbl_ready;
  bj_tbl_req_t tbl_req;
  logic tbl_rsp_valid;
  bj_tbl_rsp_t tbl_rsp;
  bj_reg_req_t reg_req;
  bj_reg_rsp_t reg_rsp;

  bj_psfp dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_o    (init_done),
      .look_valid_i   (look_valid),
      .look_key_i     (look_key),
      .look_dei_i     (look_dei),
      .look_o         (look),
      .sgate_i        (sgate),
      .pol_valid_i    (pol_valid),
      .pol_req_i      (pol_req),
      .pol_hold_o     (pol_hold),
      .stat_gap_i     (stat_gap),
      .pol_valid_o    (pol_rsp_valid),
      .pol_drop_o     (pol_drop),
      .pol_yellow_o   (pol_yellow),
      .stat_o         (stat),
      .ct_filter_hold_o(ct_filter_hold),
      .ct_gate_hold_o (ct_gate_hold),
      .tbl_valid_i    (tbl_valid),
      .tbl_ready_o    (tbl_ready),
      .tbl_req_i      (tbl_req),
      .tbl_rsp_valid_o(tbl_rsp_valid),
      .tbl_rsp_o      (tbl_rsp),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp)
  );

  // Bookkeeping
  int cycle = 0;
  int checks = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR tb_psfp: cycle %0d: %s", cycle, what);
    if (errors > 20) $fatal(1, "tb_psfp: too many errors");
  endtask

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // Filters and gates that keep frames from cutting through
  logic [NUM_FILTERS-1:0] ct_filter_hold;
  logic [NUM_SGATES-1:0] ct_gate_hold;
  int ct_holds_seen = 0;

  // Reference tables
  bj_sid_entry_t sid_m[NUM_STREAM_IDS];
  bj_filter_entry_t filter_m[NUM_FILTERS];
  bit blocked_m[NUM_FILTERS];

  // The oversize block of a filter as policing sees it. A filter write loads
  // the enable and clears the block in its table write cycle, the cycle
  // before its response, so frames in stage 1 up to that cycle still see the
  // old state, and a block set in that cycle stays.
  typedef struct {
    int index;
    bit enable;
    int c;
  } block_write_t;

  bit block_enable_m[NUM_FILTERS];
  int block_set_at[NUM_FILTERS];
  block_write_t block_writes[$];
  int tbl_rsp_cycle;
  int sdu_drops = 0;

  function automatic void apply_block_writes(input int upto);
    while (block_writes.size() > 0 && block_writes[0].c < upto) begin
      block_write_t w;
      w = block_writes.pop_front();
      block_enable_m[w.index] = w.enable;
      if (block_set_at[w.index] != w.c) blocked_m[w.index] = 0;
    end
  endfunction
  bj_meter_cfg_t meter_m[NUM_METERS];

  // Last stream identification write, for lookups that overlap it
  int sid_write_cycle = -1000;
  int sid_write_index;
  bj_sid_entry_t sid_write_old;

  // Last filter write, likewise
  int filter_write_cycle = -1000;
  int filter_write_index;
  bj_filter_entry_t filter_write_old;
  bj_filter_entry_t filter_write_new;

  // Lookups by the kind of filter they found
  int ident_hits = 0;
  int wild_hits = 0;
  int wild_refused = 0;

  // Meter state
  longint tc_m[NUM_METERS];
  longint te_m[NUM_METERS];
  longint last_m[NUM_METERS];
  bit red_m[NUM_METERS];

  // Gate state
  bit close_invalid_m[NUM_SGATES];
  bit close_octets_m[NUM_SGATES];
  int octet_max_m[NUM_SGATES];
  bit closed_invalid_m[NUM_SGATES];
  bit closed_octets_m[NUM_SGATES];
  int octets_m[NUM_SGATES];

  // History per cycle
  longint tick_at[int];
  bj_sgate_t [NUM_SGATES-1:0] sgate_at[int];

  // Outcome tallies for the rate windows
  longint pass_octets;
  longint red_octets;
  int pass_frames;
  int red_frames;
  int yellow_frames;
  int yellow_marked;

  // Identification model
  function automatic bit sid_match(input bj_sid_entry_t e, input bj_sid_key_t k);
    bj_sid_key_t care;
    if (!e.valid) return 0;
    care = '0;
    care.is_tagged = e.tagged_care;
    if (e.mode) begin
      care.da  = '1;
      care.vid = '1;
    end else begin
      care.da    = e.da_mask;
      care.sa    = e.sa_mask;
      care.vid   = e.vid_mask;
      care.pcp   = e.pcp_mask;
      care.etype = {16{e.etype_care}};
    end
    return ((k ^ e.key) & care) == '0;
  endfunction

  function automatic int sid_lookup(input bj_sid_key_t k, input bit use_old);
    for (int i = 0; i < NUM_STREAM_IDS; i++) begin
      bj_sid_entry_t e;
      e = use_old && i == sid_write_index ? sid_write_old : sid_m[i];
      if (sid_match(e, k)) return int'(e.handle);
    end
    return -1;
  endfunction

  // A filter as the table holds it now (0), before (1) or after (2) the
  // last filter write
  function automatic bj_filter_entry_t filter_at(input int i, input int which);
    if (i != filter_write_index || which == 0) return filter_m[i];
    return which == 1 ? filter_write_old : filter_write_new;
  endfunction

  // Filter of a header: its stream's own filter when identified, else the
  // first wildcard filter of its priority; -1 when not filtered
  function automatic int filter_lookup(input bj_sid_key_t k, input bit old_sid, input int which,
                                       output bit wild);
    int h;
    bj_filter_entry_t f;
    wild = 0;
    h = sid_lookup(k, old_sid);
    if (h >= 0) begin
      f = filter_at(h, which);
      return f.enable && !f.wildcard_en ? h : -1;
    end
    wild = 1;
    for (int i = 0; i < NUM_FILTERS; i++) begin
      f = filter_at(i, which);
      if (f.enable && f.wildcard_en && f.pcp == k.pcp) return i;
    end
    return -1;
  endfunction

  // Expected lookup result for a filter, or none
  function automatic bit look_ok(input int flt, input bj_filter_entry_t f, input int c,
                                 input logic dei, input bj_psfp_look_t got);
    bj_sgate_t g;
    if (flt < 0) return !got.psfp;
    g = sgate_at[c+GateSample][f.sgate];
    return got.psfp && got.filter == FILTER_W'(flt) && got.sgate == f.sgate &&
        got.meter_en == f.meter_en && got.meter == f.meter && got.max_sdu == f.max_sdu &&
        got.dei == dei && got.gate_closed == !g.open && got.ipv_valid == g.ipv_valid &&
        (!g.ipv_valid || got.ipv == g.ipv);
  endfunction

  // Lookup monitor
  typedef struct {
    int          c;
    bj_sid_key_t key;
    logic        dei;
  } look_rec_t;

  look_rec_t look_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      tick_at[cycle]  = longint'(dut.u_meter.now_q);
      sgate_at[cycle] = sgate;
      if (look_valid) look_q.push_back('{c: cycle, key: look_key, dei: look_dei});
      if (look_q.size() > 0 && look_q[0].c + LookLat == cycle) begin
        look_rec_t r;
        int now_filter;
        int flt;
        bit wild;
        bit sid_near;
        bit filter_near;
        bit ok;
        r = look_q.pop_front();
        sid_near = r.c - sid_write_cycle <= WriteWindow && r.c - sid_write_cycle >= -WriteWindow;
        filter_near = r.c - filter_write_cycle <= WriteWindow &&
            r.c - filter_write_cycle >= -WriteWindow;
        now_filter = filter_lookup(r.key, 0, 0, wild);
        ok = 0;
        for (int v = 0; v < 6 && !ok; v++) begin
          if (v % 2 == 1 && !sid_near) continue;
          if (v / 2 != 0 && !filter_near) continue;
          flt = filter_lookup(r.key, v % 2 == 1, v / 2, wild);
          ok = look_ok(flt, flt >= 0 ? filter_at(flt, v / 2) : '0, r.c, r.dei, look);
          if (ok && flt >= 0 && wild) wild_hits++;
          if (ok && flt >= 0 && !wild) ident_hits++;
          if (ok && flt < 0 && !wild && filter_at(sid_lookup(r.key, v % 2 == 1), v / 2).wildcard_en)
            wild_refused++;
        end
        check(ok, $sformatf(
              "lookup of cycle %0d: filter %0d, got psfp %0b filter %0d closed %0b",
              r.c,
              now_filter,
              look.psfp,
              look.filter,
              look.gate_closed
              ));
      end else begin
        check(!look.psfp, "lookup result with no lookup");
      end
    end
  end

  // Policing model, run in request order when the answer comes
  function automatic longint full(input logic [BURST_W-1:0] burst);
    return longint'(burst) << FRAC_BITS;
  endfunction

  function automatic void meter_frame(input int m, input int p, input int len, input bit dei,
                                      input bit charge, output bit drop, output bit yellow);
    bj_meter_cfg_t cfg;
    longint t;
    longint d;
    longint c;
    longint v;
    longint need;
    cfg = meter_m[m];
    t   = tick_at[p+2];
    d   = t - last_m[m];
    if (d > 64'hFFFF_FFFF) d = 64'hFFFF_FFFF;
    c = tc_m[m] + d * longint'(cfg.cir);
    tc_m[m] = c < full(cfg.cbs) ? c : full(cfg.cbs);
    v = c - tc_m[m];
    te_m[m] = te_m[m] + d * longint'(cfg.eir) + (cfg.coupling ? v : 0);
    if (te_m[m] > full(cfg.ebs)) te_m[m] = full(cfg.ebs);
    last_m[m] = t;
    drop = 0;
    yellow = 0;
    if (!charge) return;
    need = longint'(len) << FRAC_BITS;
    if (!red_m[m] && !(cfg.color_aware && dei) && need <= tc_m[m]) begin
      tc_m[m] -= need;
    end else if (!red_m[m] && need <= te_m[m]) begin
      te_m[m] -= need;
      yellow = 1;
      drop   = cfg.drop_yellow;
    end else begin
      drop = 1;
      if (cfg.mark_red_enable) red_m[m] = 1;
    end
  endfunction

  function automatic void police_model(input bj_police_req_t q, input int p, output bj_drop_e drop,
                                       output bit stat_valid, output bj_psfp_res_e result,
                                       output bit yellow);
    bit sdu_bad;
    bit oversize;
    bit reach;
    bit gate_drop;
    bit meter_drop;
    drop = DROP_NONE;
    stat_valid = q.psfp;
    result = PSFP_PASS;
    yellow = 0;
    apply_block_writes(p + 1);
    if (!q.psfp) return;
    oversize = q.max_sdu != 0 && q.len > q.max_sdu;
    sdu_bad = oversize || blocked_m[q.filter];
    if (!q.early_drop && oversize && block_enable_m[q.filter]) begin
      blocked_m[q.filter] = 1;
      block_set_at[q.filter] = p + 1;
    end
    reach = !q.early_drop && !sdu_bad;
    gate_drop = 0;
    if (reach) begin
      if (q.gate_closed || closed_invalid_m[q.sgate] || closed_octets_m[q.sgate]) begin
        gate_drop = 1;
        if (q.gate_closed && close_invalid_m[q.sgate]) closed_invalid_m[q.sgate] = 1;
      end else if (octet_max_m[q.sgate] != 0 && octets_m[q.sgate] + q.len > octet_max_m[q.sgate]) begin
        gate_drop = 1;
        if (close_octets_m[q.sgate]) closed_octets_m[q.sgate] = 1;
      end else begin
        octets_m[q.sgate] += q.len;
        if (octets_m[q.sgate] > 24'hFFFFFF) octets_m[q.sgate] = 24'hFFFFFF;
      end
    end
    meter_drop = 0;
    if (q.meter_en) meter_frame(q.meter, p, q.len, q.dei, reach && !gate_drop, meter_drop, yellow);
    if (q.early_drop) begin
      result = PSFP_DROP_OTHER;
    end else if (sdu_bad) begin
      result = PSFP_DROP_SDU;
      drop   = DROP_MAX_SDU;
    end else if (gate_drop) begin
      result = PSFP_DROP_GATE;
      drop   = DROP_STREAM_GATE;
    end else if (meter_drop) begin
      result = PSFP_DROP_RED;
      drop   = DROP_METER;
    end
  endfunction

  typedef struct {
    int             c;
    bj_police_req_t req;
  } pol_rec_t;

  pol_rec_t pol_q[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (pol_valid) pol_q.push_back('{c: cycle, req: pol_req});
      if (pol_q.size() > 0 && pol_q[0].c + POLICE_LAT == cycle) begin
        pol_rec_t r;
        bj_drop_e drop;
        bit stat_valid;
        bj_psfp_res_e result;
        bit yellow;
        r = pol_q.pop_front();
        police_model(r.req, r.c, drop, stat_valid, result, yellow);
        check(pol_yellow == (yellow && drop == DROP_NONE), $sformatf(
              "policing of cycle %0d: drop eligible %0b, want %0b", r.c, pol_yellow,
              yellow && drop == DROP_NONE));
        if (pol_yellow) yellow_marked++;
        check(
            pol_rsp_valid && pol_drop == drop && stat.valid == stat_valid &&
              (!stat_valid || stat.result == result && stat.filter == r.req.filter &&
               stat.sgate == r.req.sgate),
            $sformatf(
            "policing of cycle %0d: want %s/%s, got %0b %s/%s",
            r.c,
            drop.name(),
            result.name(),
            pol_rsp_valid,
            pol_drop.name(),
            stat.result.name()
            ));
        if (yellow) yellow_frames++;
        if (stat_valid && result == PSFP_DROP_SDU) sdu_drops++;
        if (stat_valid && result == PSFP_PASS) begin
          pass_octets += r.req.len;
          pass_frames++;
        end
        if (stat_valid && result == PSFP_DROP_RED) begin
          red_octets += r.req.len;
          red_frames++;
        end
      end else begin
        check(!pol_rsp_valid && !stat.valid && !pol_yellow, "policing answer with no request");
      end
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Table bus
  task automatic tbl_op(input bj_tbl_e target, input bj_tbl_op_e op, input int index,
                        input logic [TBL_DATA_W-1:0] wdata, output logic err,
                        output logic [TBL_DATA_W-1:0] rdata);
    int start;
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_req.target = target;
    tbl_req.op = op;
    tbl_req.index = TBL_INDEX_W'(index);
    tbl_req.wdata = wdata;
    start = cycle;
    #0.1;
    while (!tbl_ready) begin
      @(negedge clk);
      if (cycle - start > 200) $fatal(1, "tb_psfp: table request not taken");
    end
    @(negedge clk);
    tbl_valid = 1'b0;
    tbl_req   = '0;
    while (!tbl_rsp_valid) begin
      check(tbl_rsp == '0, "table response not zero while idle");
      @(negedge clk);
      if (cycle - start > 200) $fatal(1, "tb_psfp: no table response");
    end
    tbl_rsp_cycle = cycle;
    err   = tbl_rsp.err;
    rdata = tbl_rsp.rdata;
    @(negedge clk);
    check(!tbl_rsp_valid && tbl_rsp == '0, "table response longer than one cycle");
  endtask

  task automatic sid_write(input int index, input bj_sid_entry_t e);
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
    e.reserved = '0;
    sid_write_old = sid_m[index];
    sid_write_index = index;
    sid_write_cycle = cycle;
    sid_m[index] = e;
    tbl_op(TBL_STREAM_ID, TBL_OP_WRITE, index, e, err, rdata);
    sid_write_cycle = cycle;
    check(!err && rdata == '0, "stream identification write");
  endtask

  task automatic filter_write(input int index, input bj_filter_entry_t f);
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
    f.blocked = 1'b0;
    filter_write_index = index;
    filter_write_old = filter_m[index];
    filter_write_new = f;
    filter_write_cycle = cycle;
    tbl_op(TBL_FILTER, TBL_OP_WRITE, index, {220'($urandom), f}, err, rdata);
    filter_write_cycle = cycle;
    filter_m[index] = f;
    block_writes.push_back('{index: index, enable: f.block_oversize, c: tbl_rsp_cycle - 1});
    check(!err && rdata == '0, "filter write");
  endtask

  task automatic meter_write(input int index, input bj_meter_cfg_t cfg);
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
    tbl_op(TBL_METER, TBL_OP_WRITE, index, {156'($urandom), cfg}, err, rdata);
    check(!err && rdata == '0, "meter write");
    // The write took effect in the cycle before its response, after every
    // frame ahead of it was answered
    meter_m[index] = cfg;
    tc_m[index] = full(cfg.cbs);
    te_m[index] = full(cfg.ebs);
    red_m[index] = 0;
    last_m[index] = tick_at[cycle-2];
  endtask

  // Register bus
  task automatic reg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    int start;
    @(negedge clk);
    reg_req = '0;
    reg_req.wr = write;
    reg_req.rd = !write;
    reg_req.word = addr[AXIL_ADDR_W-1:2];
    reg_req.wdata = wdata;
    reg_req.strb = '1;
    start = cycle;
    @(negedge clk);
    reg_req = '0;
    while (!reg_rsp.ack) begin
      @(negedge clk);
      if (cycle - start > REG_ACK_MAX) $fatal(1, "tb_psfp: register answer late");
    end
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  function automatic int gate_reg(input int g, input int offset);
    return int'(REG_PSFP_BASE) + 16 * g + offset;
  endfunction

  task automatic gate_ctrl(input int g, input bit invalid, input bit octets, input int max);
    logic [31:0] rdata;
    logic err;
    reg_access(1, gate_reg(g, 0), {30'd0, octets, invalid}, rdata, err);
    reg_access(1, gate_reg(g, 4), 32'(max), rdata, err);
    close_invalid_m[g] = invalid;
    close_octets_m[g] = octets;
    octet_max_m[g] = max;
  endtask

  // Every table and register is zero after reset
  function automatic void reset_models();
    block_writes.delete();
    for (int i = 0; i < NUM_STREAM_IDS; i++) sid_m[i] = '0;
    for (int i = 0; i < NUM_FILTERS; i++) begin
      filter_m[i]  = '0;
      blocked_m[i] = 0;
      block_enable_m[i] = 0;
      block_set_at[i] = -1;
    end
    for (int i = 0; i < NUM_METERS; i++) begin
      meter_m[i] = '0;
      tc_m[i] = 0;
      te_m[i] = 0;
      last_m[i] = 0;
      red_m[i] = 0;
    end
    for (int g = 0; g < NUM_SGATES; g++) begin
      close_invalid_m[g] = 0;
      close_octets_m[g] = 0;
      octet_max_m[g] = 0;
      closed_invalid_m[g] = 0;
      closed_octets_m[g] = 0;
      octets_m[g] = 0;
    end
  endfunction

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  // Random stimulus
  function automatic logic [MAC_W-1:0] pick_mac(input int i);
    return {16'h0200, 32'(i)};
  endfunction

  function automatic bj_sid_key_t random_key(input int pool);
    bj_sid_key_t k;
    k.da = pick_mac($urandom_range(pool - 1));
    k.sa = pick_mac($urandom_range(pool - 1) + 100);
    k.vid = VID_W'($urandom_range(3) + 1);
    k.pcp = PCP_W'($urandom);
    k.etype = $urandom_range(1) ? 16'h88F7 : 16'h0800;
    k.is_tagged = 1'($urandom);
    return k;
  endfunction

  function automatic bj_sid_entry_t random_entry(input int pool);
    bj_sid_entry_t e;
    e = '0;
    e.valid = $urandom_range(7) != 0;
    e.mode = 1'($urandom);
    e.handle = SID_HANDLE_W'($urandom);
    e.key = random_key(pool);
    e.tagged_care = 1'($urandom);
    e.etype_care = 1'($urandom);
    e.pcp_mask = $urandom_range(3) == 0 ? PCP_W'($urandom) : '0;
    e.vid_mask = $urandom_range(1) ? '1 : '0;
    e.da_mask = $urandom_range(3) != 0 ? '1 : {{(MAC_W - 8) {1'b1}}, 8'h00};
    e.sa_mask = $urandom_range(2) == 0 ? '1 : '0;
    return e;
  endfunction

  task automatic drive_lookups(input int n, input int pool, input int percent);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      look_valid = $urandom_range(99) < percent;
      look_key   = random_key(pool);
      look_dei   = 1'($urandom);
      for (int g = 0; g < NUM_SGATES; g++) begin
        if ($urandom_range(15) == 0) begin
          sgate[g].open = $urandom_range(3) != 0;
          sgate[g].ipv_valid = 1'($urandom);
          sgate[g].ipv = CLASS_W'($urandom);
        end
      end
    end
    @(negedge clk);
    look_valid = 1'b0;
  endtask

  // Hold depends on the offered frame, as it does on commit's grant
  task automatic offer(input bj_police_req_t q, input bit want);
    pol_req = q;
    #0.1;
    pol_valid = want && !pol_hold;
  endtask

  task automatic send_frame(input bj_police_req_t q);
    @(negedge clk);
    offer(q, 1);
    while (!pol_valid) begin
      @(negedge clk);
      offer(q, 1);
    end
    @(negedge clk);
    pol_valid = 1'b0;
  endtask

  function automatic bj_police_req_t random_frame(input int meters, input int gates);
    bj_police_req_t q;
    q = '0;
    q.psfp = $urandom_range(9) != 0;
    q.filter = FILTER_W'($urandom);
    q.sgate = SGATE_W'($urandom_range(gates - 1));
    q.meter_en = $urandom_range(7) != 0;
    q.meter = METER_W'($urandom_range(meters - 1));
    q.max_sdu = $urandom_range(3) == 0 ? LEN_W'($urandom_range(1500, 64)) : '0;
    q.dei = 1'($urandom);
    q.gate_closed = $urandom_range(15) == 0;
    q.early_drop = $urandom_range(15) == 0;
    q.len = LEN_W'($urandom_range(1518, 64));
    return q;
  endfunction

  task automatic drive_frames(input int n, input int meters, input int gates, input int percent);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      offer(random_frame(meters, gates), $urandom_range(99) < percent);
    end
    @(negedge clk);
    pol_valid = 1'b0;
  endtask

  function automatic bj_meter_cfg_t random_meter();
    bj_meter_cfg_t cfg;
    cfg.cir = RATE_W'($urandom_range(2000000));
    cfg.cbs = BURST_W'($urandom_range(20000));
    cfg.eir = RATE_W'($urandom_range(2000000));
    cfg.ebs = BURST_W'($urandom_range(20000));
    cfg.coupling = 1'($urandom);
    cfg.color_aware = 1'($urandom);
    cfg.drop_yellow = $urandom_range(3) == 0;
    cfg.mark_red_enable = $urandom_range(7) == 0;
    return cfg;
  endfunction

  // Phases
  task automatic table_rules();
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
    logic [TBL_DATA_W-1:0] pattern;
    bj_sid_entry_t e;
    bj_filter_entry_t f;
    bj_meter_cfg_t cfg;

    // Every table is zero after reset
    tbl_op(TBL_STREAM_ID, TBL_OP_READ, 17, '0, err, rdata);
    check(!err && rdata == '0, "stream identification entry zero after reset");
    tbl_op(TBL_FILTER, TBL_OP_READ, 200, '0, err, rdata);
    check(!err && rdata == '0, "filter zero after reset");
    tbl_op(TBL_METER, TBL_OP_READ, 255, '0, err, rdata);
    check(!err && rdata == '0, "meter zero after reset");

    // Illegal commands
    tbl_op(TBL_STREAM_ID, TBL_OP_WRITE, 256, '1, err, rdata);
    check(err && rdata == '0, "stream identification index 256");
    tbl_op(TBL_FILTER, TBL_OP_DELETE, 3, '0, err, rdata);
    check(err, "filter delete");
    tbl_op(TBL_METER, TBL_OP_FLUSH, 3, '0, err, rdata);
    check(err, "meter flush");

    // Ready is never shown for another unit's target
    for (int t = 0; t < 16; t++) begin
      @(negedge clk);
      tbl_req = '0;
      tbl_req.target = bj_tbl_e'(t);
      #0.1;
      check(tbl_ready == (tbl_req.target inside {TBL_STREAM_ID, TBL_FILTER, TBL_METER}),
            "ready only for the PSFP targets");
    end
    tbl_req = '0;

    // Read back what was written
    for (int i = 0; i < 8; i++) begin
      pattern = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      e = bj_sid_entry_t'(pattern);
      e.valid = 1'b0;
      sid_write(i * 37 % NUM_STREAM_IDS, e);
      tbl_op(TBL_STREAM_ID, TBL_OP_READ, i * 37 % NUM_STREAM_IDS, '0, err, rdata);
      e.reserved = '0;
      check(!err && rdata == TBL_DATA_W'(e), "stream identification read back");
      f = bj_filter_entry_t'({$urandom, $urandom});
      filter_write(i * 31, f);
      tbl_op(TBL_FILTER, TBL_OP_READ, i * 31, '0, err, rdata);
      f.blocked = 1'b0;
      check(!err && rdata == TBL_DATA_W'(f), "filter read back");
      cfg = bj_meter_cfg_t'({$urandom, $urandom, $urandom, $urandom});
      cfg.mark_red_enable = 1'b0;
      meter_write(i * 29, cfg);
      tbl_op(TBL_METER, TBL_OP_READ, i * 29, '0, err, rdata);
      check(!err && rdata == TBL_DATA_W'(cfg), "meter read back");
    end
    for (int i = 0; i < 8; i++) begin
      sid_write(i * 37 % NUM_STREAM_IDS, '0);
      filter_write(i * 31, '0);
    end
  endtask

  task automatic identification();
    bj_sid_entry_t e;
    bj_sid_key_t   k;

    // Filters: handle h uses gate h mod 64, all enabled
    for (int h = 0; h < NUM_FILTERS; h++) begin
      bj_filter_entry_t f;
      f = '0;
      f.enable = h != 250;
      f.sgate = SGATE_W'(h);
      f.meter_en = 1'(h);
      f.meter = METER_W'(h * 7);
      f.max_sdu = LEN_W'(h * 13);
      filter_write(h, f);
    end

    // DA plus VID, tagged only, and an overlapping lower-priority catch-all
    k = random_key(4);
    e = '0;
    e.valid = 1'b1;
    e.mode = 1'b1;
    e.key = k;
    e.key.sa = '1;
    e.key.etype = 16'h1234;
    e.key.is_tagged = 1'b1;
    e.tagged_care = 1'b1;
    e.handle = 8'd10;
    sid_write(5, e);
    e = '0;
    e.valid = 1'b1;
    e.handle = 8'd250;
    sid_write(200, e);
    e = '0;
    e.valid = 1'b1;
    e.da_mask = '1;
    e.key.da = k.da;
    e.handle = 8'd11;
    sid_write(100, e);
    for (int i = 0; i < 400; i++) begin
      @(negedge clk);
      look_valid = 1'b1;
      look_key   = random_key(4);
      if (i % 3 == 0) look_key = k;
      if (i % 2 == 0) look_key.is_tagged = 1'b0;
      look_dei = 1'($urandom);
    end
    @(negedge clk);
    look_valid = 1'b0;
    idle(20);

    // Masked tuples over a small key pool, then entries changing under lookups
    for (int i = 0; i < NUM_STREAM_IDS; i++) sid_write(i, random_entry(6));
    drive_lookups(3000, 6, 90);
    fork
      drive_lookups(20000, 6, 95);
      begin
        for (int i = 0; i < 600; i++) begin
          sid_write($urandom_range(NUM_STREAM_IDS - 1), random_entry(6));
          idle($urandom_range(14, 8));
        end
      end
    join
    idle(20);
  endtask

  task automatic policing_random();
    for (int m = 0; m < 8; m++) meter_write(m, random_meter());
    for (int g = 0; g < 8; g++)
      gate_ctrl(g, 1'($urandom), 1'($urandom), $urandom_range(1) ? 0 : $urandom_range(200000, 20000
                ));
    drive_frames(20000, 8, 8, 90);
    idle(20);
    // Back-to-back frames of one meter
    drive_frames(5000, 2, 2, 100);
    idle(20);
    fork
      drive_frames(20000, 4, 4, 80);
      begin
        for (int i = 0; i < 40; i++) begin
          idle($urandom_range(400, 100));
          meter_write($urandom_range(3), random_meter());
        end
      end
    join
    idle(20);
  endtask

  // One meter, frames offered every cycle over a window; returns passed
  // and red octets
  task automatic meter_window(input bj_meter_cfg_t cfg, input bit dei, input int cycles,
                              input int len);
    bj_police_req_t q;
    meter_write(9, cfg);
    pass_octets = 0;
    red_octets = 0;
    pass_frames = 0;
    red_frames = 0;
    yellow_frames = 0;
    yellow_marked = 0;
    q = '0;
    q.psfp = 1'b1;
    q.meter_en = 1'b1;
    q.meter = 8'd9;
    q.sgate = 6'd40;
    q.dei = dei;
    q.len = LEN_W'(len);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      offer(q, 1);
    end
    @(negedge clk);
    pol_valid = 1'b0;
    idle(20);
  endtask

  function automatic real rate_octets(input logic [RATE_W-1:0] rate, input int cycles);
    return real'(rate) * BitsPerUnit / 8.0 * real'(cycles) * CycleNs * 1.0e-9;
  endfunction

  task automatic check_window(input string what, input real want, input int len);
    real got;
    real slack;
    got   = real'(pass_octets);
    slack = 2.0 * len + 0.01 * want;
    check(got >= want - slack && got <= want + slack, $sformatf(
          "%s: %0.0f octets passed, %0.0f configured", what, got, want));
  endtask

  task automatic meter_rates();
    bj_meter_cfg_t cfg;
    int cycles;
    cycles = 20000;

    // Committed only: 10 Gb/s, 3,000-octet burst
    cfg = '0;
    cfg.cir = 24'd4096000;
    cfg.cbs = 24'd3000;
    meter_window(cfg, 0, cycles, 1000);
    check_window("committed rate", rate_octets(cfg.cir, cycles) + 3000.0, 1000);
    check(pass_frames + red_frames >= cycles * 14 / 16 - 2,
          $sformatf("one meter took %0d frames in %0d cycles", pass_frames + red_frames, cycles));
    check(yellow_frames == 0 && red_frames > 0, "committed only has no yellow");

    // Excess only
    cfg = '0;
    cfg.eir = 24'd1024000;
    cfg.ebs = 24'd5000;
    meter_window(cfg, 0, cycles, 500);
    check_window("excess rate", rate_octets(cfg.eir, cycles) + 5000.0, 500);
    check(yellow_frames == pass_frames, "excess only passes yellow");
    check(yellow_marked == pass_frames && pass_frames > 0, "passed yellow frames marked");

    // Both rates, then with yellow dropped
    cfg.cir = 24'd2048000;
    cfg.cbs = 24'd2000;
    meter_window(cfg, 0, cycles, 700);
    check_window("committed and excess", rate_octets(cfg.cir + cfg.eir, cycles) + 7000.0, 700);
    cfg.drop_yellow = 1'b1;
    meter_window(cfg, 0, cycles, 700);
    check_window("yellow dropped", rate_octets(cfg.cir, cycles) + 2000.0, 700);
    check(yellow_frames > 0 && yellow_marked == 0, "dropped yellow frames not marked");

    // Coupling: yellow frames leave the committed bucket full, so its
    // overflow goes to the excess bucket only with CF
    cfg = '0;
    cfg.cir = 24'd2048000;
    cfg.cbs = 24'd2000;
    cfg.eir = 24'd1024000;
    cfg.ebs = 24'd3000;
    cfg.color_aware = 1'b1;
    meter_window(cfg, 1, cycles, 600);
    check_window("uncoupled", rate_octets(cfg.eir, cycles) + 3000.0, 600);
    cfg.coupling = 1'b1;
    meter_window(cfg, 1, cycles, 600);
    check_window("coupled", rate_octets(cfg.eir + cfg.cir, cycles) + 3000.0, 600);

    // Mark all frames red after the first red frame
    cfg = '0;
    cfg.cir = 24'd4096000;
    cfg.cbs = 24'd3000;
    cfg.mark_red_enable = 1'b1;
    meter_window(cfg, 0, 2000, 1000);
    check(pass_frames == 3 && red_frames > 1500, "mark all frames red");
  endtask

  // Blocking after an oversize frame, and its clear by a filter write
  task automatic oversize_block();
    bj_filter_entry_t f;
    bj_police_req_t q;
    logic err;
    logic [TBL_DATA_W-1:0] rdata;
    int block_drops;
    f = '0;
    f.enable = 1'b1;
    f.block_oversize = 1'b1;
    f.sgate = 6'd50;
    f.max_sdu = LEN_W'(500);
    filter_write(60, f);
    f.block_oversize = 1'b0;
    filter_write(61, f);
    q = '0;
    q.psfp = 1'b1;
    q.sgate = 6'd50;
    q.max_sdu = LEN_W'(500);
    q.filter = 8'd60;

    // An early-dropped oversize frame and frames within the limit do not block
    q.len = LEN_W'(900);
    q.early_drop = 1'b1;
    send_frame(q);
    q.early_drop = 1'b0;
    q.len = LEN_W'(500);
    send_frame(q);
    idle(12);
    tbl_op(TBL_FILTER, TBL_OP_READ, 60, '0, err, rdata);
    check(!err && !rdata[30], "filter blocked without an oversize frame");

    // One oversize frame blocks filter 60 but not filter 61, which has no enable
    q.len = LEN_W'(501);
    send_frame(q);
    q.filter = 8'd61;
    send_frame(q);
    q.len = LEN_W'(64);
    send_frame(q);
    q.filter = 8'd60;
    block_drops = 0;
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      q.len = LEN_W'($urandom_range(64, 500));
      offer(q, 1);
      if (pol_valid) block_drops++;
    end
    @(negedge clk);
    pol_valid = 1'b0;
    idle(12);
    tbl_op(TBL_FILTER, TBL_OP_READ, 60, '0, err, rdata);
    check(!err && rdata[30] && rdata[29], "BLOCKED not set by an oversize frame");
    tbl_op(TBL_FILTER, TBL_OP_READ, 61, '0, err, rdata);
    check(!err && !rdata[30], "filter without the enable blocked");
    check(blocked_m[60] && block_drops > 10, "the model saw no block");

    // A write of the filter clears the block
    f.block_oversize = 1'b1;
    filter_write(60, f);
    tbl_op(TBL_FILTER, TBL_OP_READ, 60, '0, err, rdata);
    check(!err && !rdata[30], "filter write did not clear BLOCKED");
    q.len = LEN_W'(300);
    send_frame(q);
    idle(12);
  endtask

  // Filter writes that clear a block while frames of the filter reach stage
  // 1 in every cycle around the write
  task automatic block_write_race();
    bj_filter_entry_t f;
    bj_police_req_t q;
    int drops_before;
    int passes_before;
    f = '0;
    f.enable = 1'b1;
    f.block_oversize = 1'b1;
    f.sgate = 6'd51;
    f.max_sdu = LEN_W'(500);
    filter_write(62, f);
    q = '0;
    q.psfp = 1'b1;
    q.sgate = 6'd51;
    q.max_sdu = LEN_W'(500);
    q.filter = 8'd62;
    drops_before = sdu_drops;
    passes_before = pass_frames;
    for (int round = 0; round < 6; round++) begin
      q.len = LEN_W'(501);
      send_frame(q);
      idle(12);
      fork
        filter_write(62, f);
        begin
          for (int i = 0; i < 16; i++) begin
            @(negedge clk);
            q.len = LEN_W'($urandom_range(64, 500));
            offer(q, 1);
          end
          @(negedge clk);
          pol_valid = 1'b0;
        end
      join
      idle(12);
    end
    check(sdu_drops - drops_before >= 6 * 4 && pass_frames - passes_before >= 6 * 4,
          $sformatf("block write race: %0d frames blocked, %0d passed",
                    sdu_drops - drops_before, pass_frames - passes_before));
    filter_write(62, '0);
  endtask

  // Wildcard filters by priority for headers that match no identification
  // entry, with filters and entries rewritten under the lookups
  function automatic bj_filter_entry_t random_filter(input int wild_percent);
    bj_filter_entry_t f;
    f = bj_filter_entry_t'({$urandom, $urandom});
    f.enable = $urandom_range(4) != 0;
    f.wildcard_en = $urandom_range(99) < wild_percent;
    f.block_oversize = 1'b0;
    f.blocked = 1'b0;
    return f;
  endfunction

  function automatic bj_sid_entry_t sparse_entry();
    bj_sid_entry_t e;
    e = random_entry(12);
    e.valid = $urandom_range(3) == 0;
    e.mode = 1'b1;
    e.tagged_care = 1'b0;
    return e;
  endfunction

  task automatic wildcards();
    bj_filter_entry_t f;
    bj_sid_entry_t e;
    int ident_before;
    int wild_before;
    int refused_before;

    // Three wildcards of priority 3 and one disabled of priority 0; the
    // lowest enabled index must win
    for (int h = 0; h < NUM_FILTERS; h++) filter_write(h, '0);
    for (int i = 0; i < NUM_STREAM_IDS; i++) sid_write(i, '0);
    f = '0;
    f.enable = 1'b1;
    f.wildcard_en = 1'b1;
    f.pcp = 3'd3;
    f.sgate = 6'd33;
    filter_write(40, f);
    filter_write(10, f);
    f.enable = 1'b0;
    filter_write(7, f);
    f.enable = 1'b1;
    f.pcp = 3'd0;
    f.sgate = 6'd34;
    filter_write(90, f);

    // Filter 5 is a stream's own, filter 10 is a wildcard reached by handle
    f = '0;
    f.enable = 1'b1;
    f.sgate = 6'd35;
    filter_write(5, f);
    e = '0;
    e.valid = 1'b1;
    e.mode = 1'b1;
    e.key.da = pick_mac(1);
    e.key.vid = 12'd1;
    e.handle = 8'd5;
    sid_write(0, e);
    e.key.da = pick_mac(2);
    e.handle = 8'd10;
    sid_write(1, e);
    ident_before = ident_hits;
    wild_before = wild_hits;
    refused_before = wild_refused;
    for (int i = 0; i < 512; i++) begin
      @(negedge clk);
      look_valid = 1'b1;
      look_key = random_key(4);
      look_key.vid = 12'd1;
      look_key.pcp = PCP_W'(i % 8);
      look_dei = 1'($urandom);
    end
    @(negedge clk);
    look_valid = 1'b0;
    idle(20);
    check(ident_hits - ident_before >= 80 && wild_hits - wild_before >= 40 &&
              wild_refused - refused_before >= 80,
          $sformatf("wildcard lookups: %0d identified, %0d wildcard, %0d refused",
                    ident_hits - ident_before, wild_hits - wild_before,
                    wild_refused - refused_before));

    // Random filters and sparse entries, rewritten under lookups
    for (int h = 0; h < NUM_FILTERS; h++) filter_write(h, random_filter(10));
    for (int i = 0; i < NUM_STREAM_IDS; i++) sid_write(i, sparse_entry());
    drive_lookups(3000, 12, 90);
    fork
      drive_lookups(20000, 12, 95);
      begin
        for (int i = 0; i < 800; i++) begin
          if (i % 2 == 0) filter_write($urandom_range(NUM_FILTERS - 1), random_filter(20));
          else sid_write($urandom_range(NUM_STREAM_IDS - 1), sparse_entry());
          idle($urandom_range(12, 0));
        end
      end
    join
    idle(20);
    check(wild_hits - wild_before > 2000, $sformatf("only %0d wildcard lookups",
                                                    wild_hits - wild_before));
    for (int h = 0; h < NUM_FILTERS; h++) filter_write(h, '0);
  endtask

  // Filter writes against headers one to three cycles ahead of them. Filter
  // 20 is the only wildcard of priority 5, and every rewrite moves it in or
  // out of the wildcards and changes its gate. A header that compared the
  // old flags must then read the old entry, and one that compared the new
  // flags the new entry, so a table write that lands early shows as a
  // header with the old filter and the new gate. The model knows only the
  // last write, so writes are spaced beyond its window.
  task automatic wildcard_write_race();
    bj_filter_entry_t f;
    int wild_before;
    bit writing;

    for (int i = 0; i < NUM_STREAM_IDS; i++) sid_write(i, '0);
    for (int h = 0; h < NUM_FILTERS; h++) filter_write(h, '0);
    f = '0;
    f.enable = 1'b1;
    f.wildcard_en = 1'b1;
    f.pcp = 3'd5;
    f.sgate = 6'd40;
    filter_write(20, f);
    wild_before = wild_hits;
    writing = 1'b1;
    fork
      begin
        while (writing) begin
          @(negedge clk);
          look_valid = 1'b1;
          look_key = random_key(4);
          look_key.pcp = 3'd5;
          look_dei = 1'($urandom);
        end
        @(negedge clk);
        look_valid = 1'b0;
      end
      begin
        idle(8);
        for (int i = 0; i < 60; i++) begin
          f.wildcard_en = 1'(i % 2);
          f.pcp = i % 4 == 2 ? 3'd6 : 3'd5;
          f.sgate = 6'(41 + i % 16);
          filter_write(20, f);
          idle($urandom_range(15, 12));
        end
        writing = 1'b0;
      end
    join
    idle(20);
    check(wild_hits - wild_before > 150, $sformatf("only %0d wildcard lookups beside the writes",
                                                   wild_hits - wild_before));
    filter_write(20, '0);
  endtask

  // Reset in the middle of work. The read data of the filter table and the
  // gate check registers are not reset, so they still hold the last lookup
  // and the frame offered during reset; the first cycles after reset must
  // show neither.
  task automatic reset_in_traffic();
    bj_filter_entry_t f;
    bj_sid_entry_t e;
    bj_police_req_t q;
    logic [31:0] rdata;
    logic err;
    int ident_before;

    f = '0;
    f.enable = 1'b1;
    f.sgate = 6'd7;
    filter_write(3, f);
    e = '0;
    e.valid = 1'b1;
    e.handle = 8'd3;
    sid_write(0, e);
    ident_before = ident_hits;
    @(negedge clk);
    look_valid = 1'b1;
    look_key = random_key(4);
    @(negedge clk);
    look_valid = 1'b0;
    idle(20);
    check(ident_hits == ident_before + 1, "lookup before reset");

    // Frame offered through reset and the first cycles after it
    q = '0;
    q.psfp = 1'b1;
    q.sgate = 6'd9;
    q.len = LEN_W'(700);
    pol_req = q;
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    reset_models();
    idle(3);
    pol_req = '0;

    reg_access(0, gate_reg(9, 12), '0, rdata, err);
    check(!err && rdata == '0, $sformatf("GATE_OCTETS %0d right after reset", rdata));
    while (!init_done) @(negedge clk);
    for (int g = 0; g < NUM_SGATES; g++) begin
      reg_access(0, gate_reg(g, 12), '0, rdata, err);
      check(!err && rdata == '0, $sformatf("gate %0d octets after reset", g));
    end
  endtask

  // Compared once the frames sent before have been policed
  task automatic check_ct_holds(input string where);
    idle(4);
    apply_block_writes(cycle);
    for (int f = 0; f < NUM_FILTERS; f++) begin
      bit want = block_enable_m[f] || blocked_m[f];
      check(ct_filter_hold[f] == want, $sformatf("%s: filter %0d cut-through hold %0b, want %0b",
                                                 where, f, ct_filter_hold[f], want));
      if (want) ct_holds_seen++;
    end
    for (int g = 0; g < NUM_SGATES; g++) begin
      bit want = octet_max_m[g] != 0 || close_invalid_m[g] || closed_invalid_m[g] ||
          closed_octets_m[g];
      check(ct_gate_hold[g] == want, $sformatf("%s: gate %0d cut-through hold %0b, want %0b",
                                               where, g, ct_gate_hold[g], want));
      if (want) ct_holds_seen++;
    end
  endtask

  task automatic gate_closures();
    bj_police_req_t q;
    logic [31:0] rdata;
    logic err;

    q = '0;
    q.psfp = 1'b1;
    q.sgate = 6'd20;
    q.len = LEN_W'(1000);

    // Invalid receive: one frame into a closed gate closes it for good
    gate_ctrl(20, 1, 0, 0);
    send_frame(q);
    q.gate_closed = 1'b1;
    send_frame(q);
    q.gate_closed = 1'b0;
    send_frame(q);
    idle(12);
    reg_access(0, gate_reg(20, 8), '0, rdata, err);
    check(!err && rdata == 32'd1, "invalid receive closure shown");
    reg_access(1, gate_reg(20, 8), 32'd1, rdata, err);
    closed_invalid_m[20] = 0;
    send_frame(q);
    idle(12);
    reg_access(0, gate_reg(20, 8), '0, rdata, err);
    check(!err && rdata == 32'd0, "gate reopened");

    // Closed gate without the closure enabled drops only that frame
    gate_ctrl(21, 0, 0, 0);
    q.sgate = 6'd21;
    q.gate_closed = 1'b1;
    send_frame(q);
    q.gate_closed = 1'b0;
    send_frame(q);
    idle(12);

    // Octet limit of 3,500: three 1,000-octet frames pass, the fourth is
    // dropped, and a tick starts a new interval
    gate_ctrl(22, 0, 0, 3500);
    q.sgate = 6'd22;
    repeat (5) send_frame(q);
    idle(12);
    reg_access(0, gate_reg(22, 12), '0, rdata, err);
    check(!err && rdata == 32'd3000, "octets counted");
    @(negedge clk);
    sgate[22].tick = 1'b1;
    @(negedge clk);
    sgate[22].tick = 1'b0;
    octets_m[22]   = 0;
    repeat (4) send_frame(q);
    idle(12);

    // With the octet closure the gate stays closed after the next tick
    gate_ctrl(23, 0, 1, 2500);
    q.sgate = 6'd23;
    repeat (3) send_frame(q);
    @(negedge clk);
    sgate[23].tick = 1'b1;
    @(negedge clk);
    sgate[23].tick = 1'b0;
    idle(12);
    octets_m[23] = 0;
    send_frame(q);
    idle(12);
    reg_access(0, gate_reg(23, 8), '0, rdata, err);
    check(!err && rdata == 32'd2, "octet closure shown");
    reg_access(1, gate_reg(23, 8), 32'd2, rdata, err);
    closed_octets_m[23] = 0;
    send_frame(q);
    idle(12);

    // Back-to-back frames of one gate against its octet limit
    gate_ctrl(24, 0, 1, 20000);
    q.sgate = 6'd24;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      q.len = LEN_W'($urandom_range(1500, 64));
      offer(q, 1);
    end
    @(negedge clk);
    pol_valid = 1'b0;
    idle(12);

    // Maximum SDU, checked before the gate
    q.sgate = 6'd25;
    q.max_sdu = LEN_W'(1000);
    q.len = LEN_W'(1001);
    q.gate_closed = 1'b1;
    send_frame(q);
    q.len = LEN_W'(1000);
    q.gate_closed = 1'b0;
    send_frame(q);
    idle(12);

    // Register errors
    reg_access(1, gate_reg(3, 12), 32'd5, rdata, err);
    check(err, "write to GATE_OCTETS refused");
    reg_access(0, 16'h4400, '0, rdata, err);
    check(err && rdata == '0, "unmapped PSFP address");
    reg_access(0, gate_reg(22, 4), '0, rdata, err);
    check(!err && rdata == 32'd3500, "GATE_OCTET_MAX read back");
  endtask

  initial begin
    look_valid = 1'b0;
    look_key = '0;
    look_dei = 1'b0;
    pol_valid = 1'b0;
    pol_req = '0;
    tbl_valid = 1'b0;
    tbl_req = '0;
    reg_req = '0;
    for (int g = 0; g < NUM_SGATES; g++)
    sgate[g] = '{open: 1'b1, ipv_valid: 1'b0, ipv: '0, tick: 1'b0};
    reset_models();
    rst_n = 1'b0;
    idle(5);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);

    table_rules();
    identification();
    gap_noise = 1;
    policing_random();
    gap_noise = 0;
    if (gap_holds < 100) $fatal(1, "tb_psfp: only %0d gap requests", gap_holds);
    check_ct_holds("random policing");
    meter_rates();
    gate_closures();
    check_ct_holds("gate closures");
    oversize_block();
    check_ct_holds("oversize block");
    block_write_race();
    check_ct_holds("block write race");
    check(ct_holds_seen > 0, "no filter or gate ever held cut-through back");
    wildcards();
    check_ct_holds("wildcards");
    wildcard_write_race();
    check_ct_holds("wildcard write race");
    reset_in_traffic();
    check_ct_holds("reset");
    idle(20);

    if (errors == 0) $display("PASS tb_psfp: %0d checks", checks);
    else $display("FAIL tb_psfp: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  // Gap requests of the statistics block hold commit in their own cycle
  always @(negedge clk) begin
    stat_gap <= gap_noise && $urandom_range(15) == 0;
  end

  always @(posedge clk) begin
    if (rst_n && stat_gap) begin
      check(pol_hold, "gap request without a commit hold");
      gap_holds++;
    end
  end

  initial begin
    #(2 * Watchdog);
    $fatal(1, "tb_psfp: watchdog");
  end

endmodule
