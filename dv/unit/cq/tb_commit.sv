// Unit test of bj_commit against a reference model

module tb_commit;
  import bj_pkg::*;

  localparam int Cycles = 40000;
  localparam int Watchdog = 3 * Cycles + 20000;

  logic clk_i;
  logic rst_ni;

  logic res_valid_i;
  bj_fwd_res_t res_i;
  logic [NUM_STREAMS-1:0] end_valid_i;
  bj_end_t [NUM_STREAMS-1:0] end_i;
  logic [NUM_STREAMS-1:0] retire_o;
  logic [NUM_STREAMS-1:0][COMMIT_CNT_W-1:0] pending_o;
  logic enq_valid_o;
  logic enq_ready_i;
  bj_enq_req_t enq_req_o;
  logic enq_rsp_valid_i;
  logic [NUM_PORTS-1:0] enq_rsp_accept_i;
  logic link_done_i;
  bj_stream_t link_stream_i;
  logic disc_valid_o;
  logic disc_ready_i;
  bj_disc_req_t disc_req_o;
  bj_commit_stat_t stat_o;
  logic learn_valid_o;
  bj_learn_req_t learn_o;
  logic pol_valid_o;
  bj_police_req_t pol_req_o;
  logic pol_hold_i;
  bj_drop_e answer_drop;
  logic answer_yellow;
  logic [POLICE_LAT-1:0] pol_delay_q;
  bj_drop_e [POLICE_LAT-1:0] drop_delay_q;
  logic [POLICE_LAT-1:0] yellow_delay_q;

  // Cut-through inputs and claims
  logic [NUM_NET_PORTS-1:0] ct_enable_i;
  logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] preempt_i;
  bj_speed_e [NUM_NET_PORTS-1:0] speed_i;
  logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0][TTC_W-1:0] ttc_i;
  logic [NUM_NET_PORTS-1:0] ct_idle_i;
  logic [NUM_FILTERS-1:0] psfp_filter_hold_i;
  logic [NUM_SGATES-1:0] psfp_gate_hold_i;
  logic [NUM_NET_PORTS-1:0] hdr_take_i;
  bj_cell_t [NUM_NET_PORTS-1:0] hdr_head_i;
  bj_ct_count_t [NUM_NET_PORTS-1:0] ct_count_i;
  bj_ct_claim_t [NUM_NET_PORTS-1:0] ct_claim_o;
  logic ct_late_o;

  bj_commit dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ct_enable_i     (ct_enable_i),
      .preempt_i       (preempt_i),
      .speed_i         (speed_i),
      .ttc_i           (ttc_i),
      .ct_idle_i       (ct_idle_i),
      .psfp_filter_hold_i(psfp_filter_hold_i),
      .psfp_gate_hold_i(psfp_gate_hold_i),
      .hdr_take_i      (hdr_take_i),
      .hdr_head_i      (hdr_head_i),
      .ct_count_i      (ct_count_i),
      .ct_claim_o      (ct_claim_o),
      .ct_late_o       (ct_late_o),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .end_valid_i     (end_valid_i),
      .end_i           (end_i),
      .retire_o        (retire_o),
      .pending_o       (pending_o),
      .enq_valid_o     (enq_valid_o),
      .enq_ready_i     (enq_ready_i),
      .enq_req_o       (enq_req_o),
      .enq_rsp_valid_i (enq_rsp_valid_i),
      .enq_rsp_accept_i(enq_rsp_accept_i),
      .link_done_i     (link_done_i),
      .link_stream_i   (link_stream_i),
      .disc_valid_o    (disc_valid_o),
      .disc_ready_i    (disc_ready_i),
      .disc_req_o      (disc_req_o),
      .pol_valid_o     (pol_valid_o),
      .pol_req_o       (pol_req_o),
      .pol_hold_i      (pol_hold_i),
      .pol_valid_i     (pol_delay_q[POLICE_LAT-1]),
      .pol_drop_i      (drop_delay_q[POLICE_LAT-1]),
      .pol_yellow_i    (yellow_delay_q[POLICE_LAT-1]),
      .stat_o          (stat_o),
      .learn_valid_o   (learn_valid_o),
      .learn_o         (learn_o)
  );

  // Policing stand-in: the answer chosen by the model for every frame taken
  // comes back after the policing latency. Answer fields are random in the
  // cycles without a valid answer.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pol_delay_q    <= '0;
      drop_delay_q   <= '0;
      yellow_delay_q <= '0;
    end else begin
      pol_delay_q    <= {pol_delay_q[POLICE_LAT-2:0], pol_valid_o && !pol_hold_i};
      drop_delay_q   <= {drop_delay_q[POLICE_LAT-2:0], answer_drop};
      yellow_delay_q <= {yellow_delay_q[POLICE_LAT-2:0], answer_yellow};
    end
  end

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // Model state
  typedef struct {
    bj_fwd_res_t          res;
    bj_end_t              fin;
    bit                   issued;
    logic [NUM_PORTS-1:0] mask;
    bj_cell_t             head;
    bit                   cut;
    bit                   policed;
    bj_drop_e             verdict;
    bit                   yellow;
    bit                   budgeted;
  } frame_t;

  frame_t frames[NUM_STREAMS][$];
  bj_fwd_res_t res_queue[$];
  bj_end_t end_queue[NUM_STREAMS][$];
  bj_disc_req_t disc_expect[$];
  int headers[NUM_STREAMS];
  int results_sent[NUM_STREAMS];
  int ends_sent[NUM_STREAMS];
  int retired[NUM_STREAMS];
  int settled[NUM_STREAMS];
  logic [TAG_W-1:0] next_tag[NUM_STREAMS];

  int checks = 0;
  int cycle = 0;
  int enqueued = 0;
  int learn_requests = 0;
  bit learn_expected;
  bj_learn_req_t learn_want;
  int refused = 0;
  int discarded = 0;
  bit answer_due = 1'b0;
  bit [NUM_PORTS-1:0] answer_mask;
  bit last_enq_valid = 1'b0;
  bj_enq_req_t last_enq_req;
  bit generate_frames = 1'b1;

  // Traffic knobs, changed per phase
  int p_header = 40;
  int p_result = 70;
  int p_end = 30;
  int p_enq_ready = 70;
  int p_disc_ready = 70;
  int p_refuse = 25;

  // Linker stand-in: accepted stored frames in order, with their copies
  // left to link. A frame stays pending until its last copy is linked.
  typedef struct {
    int stream;
    int copies;
  } link_t;

  link_t link_queue[$];
  int linking[NUM_STREAMS];
  int link_lag = -1;
  int p_link = 60;
  int link_holds = 0;

  // Cut-through knobs and model
  bit ct_on = 1'b0;
  int p_ct_frame = 0;
  int p_idle = 90;
  int p_ttc_short = 10;
  int res_lag1 = -1;
  int res_lag2 = -1;
  bit cand_valid = 1'b0;
  bit cand_static = 1'b0;
  int cand_stream;
  logic [TAG_W-1:0] cand_tag;
  int last_fire[NUM_NET_PORTS];
  bit cut_answer_due = 1'b0;
  bit cut_answer_now = 1'b0;
  bj_ct_claim_t cut_claim;
  bit cut_stat_due = 1'b0;
  bit cut_stat_enqueued;
  int cuts = 0;
  int cuts_refused = 0;
  int cuts_multi = 0;
  int cuts_bad_end = 0;
  int cut_misses = 0;
  int psfp_held = 0;
  int p_late = 8;
  bit late_due = 1'b0;
  int lates = 0;
  int late_edges = 0;

  // Express-first model of the frame choice
  int taken[NUM_STREAMS];
  int last_express = NUM_PORTS - 1;
  int last_preempt = NUM_PORTS - 1;
  int express_over_preempt = 0;
  int preempt_grants = 0;

  // Policing requests and the preemptable copy budget
  localparam int PreemptCopyBudget = 16;
  int police_checks = 0;
  int police_early = 0;
  int police_gate = 0;
  int police_no_dest = 0;
  int police_drops = 0;
  int police_yellow = 0;
  int held_ready = 0;
  int p_hold = 0;
  int p_police_drop = 20;
  int yellow_enqueued = 0;
  int preempt_copies = 0;
  int budget_closed = 0;

  function automatic logic [TTC_W-1:0] ttc_needed(bj_speed_e speed);
    // Wire time of 9,216 octets plus 128 ns
    case (speed)
      SPEED_1G: return 32'd74016;
      SPEED_2G5: return 32'd29684;
      SPEED_10G: return 32'd7517;
      default: return 32'd3084;
    endcase
  endfunction

  // Conditions of a result that do not change from cycle to cycle
  function automatic bit ct_static(bj_fwd_res_t r);
    int i = int'(r.stream) / 2;
    if (r.stream[0] != 1'b0 || i >= NUM_NET_PORTS || !ct_enable_i[i]) return 1'b0;
    if (r.drop != DROP_NONE || r.dest == '0 || r.dest[MGMT_PORT] || r.meter_en) return 1'b0;
    if (r.psfp && (psfp_filter_hold_i[r.filter] || psfp_gate_hold_i[r.sgate])) return 1'b0;
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      if (r.dest[e]) begin
        if (!ct_enable_i[e] || preempt_i[e][r.qclass] || speed_i[e] > speed_i[i]) return 1'b0;
        if (ttc_i[e][r.qclass] < ttc_needed(speed_i[e])) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic bj_drop_e expected_cause(frame_t f);
    if (f.fin.err != RXERR_NONE) return DROP_RX_ERROR;
    if (f.verdict != DROP_NONE) return f.verdict;
    if (f.res.drop != DROP_NONE) return f.res.drop;
    if (f.res.dest == '0) return DROP_NO_DEST;
    return DROP_NONE;
  endfunction

  // Policing request of a frame, from its result and end record
  function automatic bj_police_req_t police_expected(frame_t f);
    bj_police_req_t want;
    want.psfp        = f.res.psfp;
    want.filter      = f.res.filter;
    want.sgate       = f.res.sgate;
    want.meter_en    = f.res.meter_en;
    want.meter       = f.res.meter;
    want.max_sdu     = f.res.max_sdu;
    want.dei         = f.res.dei;
    want.gate_closed = f.res.drop == DROP_STREAM_GATE;
    want.early_drop  = f.fin.err != RXERR_NONE || f.res.drop == DROP_VLAN ||
        f.res.drop == DROP_NO_DEST || (f.res.drop == DROP_NONE && f.res.dest == '0);
    want.len         = f.fin.len;
    return want;
  endfunction

  task automatic fail(string what);
    $fatal(1, "tb_commit: cycle %0d: %s", cycle, what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  // New frame on stream s: header now, result and end record queued
  task automatic new_frame(bj_stream_t s);
    frame_t   f;
    bj_drop_e drops[5] = '{DROP_VLAN, DROP_NO_DEST, DROP_STREAM_GATE, DROP_MAX_SDU, DROP_METER};
    f.res = bj_fwd_res_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                           $urandom});
    f.fin = bj_end_t'({$urandom, $urandom, $urandom});
    // Forwarding never sets cut, and reason has three values
    f.res.cut = 1'b0;
    f.res.reason = bj_reason_e'($urandom % 3);
    if (chance(60)) f.res.dest = NUM_PORTS'(1) << ($urandom % NUM_PORTS);
    f.res.stream = s;
    f.res.tag = next_tag[s];
    f.fin.tag = next_tag[s];
    next_tag[s] = next_tag[s] + 1'b1;
    f.fin.err = chance(15) ? bj_rxerr_e'(1 + $urandom % 5) : RXERR_NONE;
    f.res.drop = chance(15) ? drops[$urandom%5] : DROP_NONE;
    if (f.res.drop != DROP_NONE) f.res.dest = '0;
    else if (chance(3)) f.res.dest = '0;
    else if (f.res.dest == '0) f.res.dest = 9'h1;
    if (ct_on && chance(p_ct_frame)) begin
      // A frame that can cut through when the egress allows it
      f.res.drop = DROP_NONE;
      f.res.meter_en = 1'b0;
      f.res.psfp = chance(50);
      f.res.filter = FILTER_W'($urandom);
      f.res.sgate = SGATE_W'($urandom);
      f.res.dest = NUM_PORTS'($urandom) & NUM_PORTS'(8'hFF);
      if (chance(60)) f.res.dest = NUM_PORTS'(1) << ($urandom % NUM_NET_PORTS);
      if (f.res.dest == '0) f.res.dest = NUM_PORTS'(2);
    end
    f.issued   = 1'b0;
    f.mask     = '0;
    f.cut      = 1'b0;
    f.policed  = 1'b0;
    f.verdict  = DROP_NONE;
    f.yellow   = 1'b0;
    f.budgeted = 1'b0;
    f.head     = bj_cell_t'($urandom);
    if (s % 2 == 0 && s / 2 < NUM_NET_PORTS) begin
      hdr_take_i[s/2] = 1'b1;
      hdr_head_i[s/2] = f.head;
    end
    frames[s].push_back(f);
    res_queue.push_back(f.res);
    end_queue[s].push_back(f.fin);
    headers[s]++;
  endtask

  // One retire observed on stream s
  task automatic take_outcome(int s);
    frame_t f;
    bj_drop_e cause;
    bj_disc_req_t d;
    check(frames[s].size() != 0, "retire without a frame");
    f = frames[s].pop_front();
    retired[s]++;
    if (!f.cut && f.issued && f.mask != '0) begin
      link_queue.push_back('{stream: s, copies: $countones(f.mask)});
      linking[s]++;
    end else begin
      settled[s]++;
    end
    check(f.policed, $sformatf("stream %0d tag %0h retired without a policing request", s,
                               f.res.tag));
    check(retired[s] <= results_sent[s] && retired[s] <= ends_sent[s],
          "retire before result and end record");
    cause = expected_cause(f);
    if (f.cut) begin
      // Counted at its enqueue; its end only learns or discards
      check(!stat_o.valid, "cut-through frame counted again at its end");
      if (cause != DROP_NONE) cuts_bad_end++;
      if (f.mask != '0) begin
        if (f.res.learn && cause == DROP_NONE) begin
          learn_expected = 1'b1;
          learn_want = '{fid: f.res.fid, mac: f.res.sa, port: port_of(f.res.stream)};
        end
        return;
      end
      d.cell0  = f.fin.cell0;
      d.cell1  = f.fin.cell1;
      d.cell2  = f.fin.cell2;
      d.cells  = f.fin.cells;
      d.stream = bj_stream_t'(s);
      d.aclass = f.res.aclass;
      disc_expect.push_back(d);
      discarded++;
      return;
    end
    check(stat_o.valid, "stat not valid with retire");
    if (cause == DROP_NONE) begin
      check(f.issued, "good frame retired without an enqueue");
      if (f.mask != '0) begin
        check(stat_o.enqueued && stat_o.drop == DROP_NONE, "enqueued outcome wrong");
        enqueued++;
        // An enqueued frame asks for learning with its outcome
        if (f.res.learn) begin
          learn_expected = 1'b1;
          learn_want = '{fid: f.res.fid, mac: f.res.sa, port: port_of(f.res.stream)};
        end
        return;
      end
      cause = DROP_QUEUE;
      refused++;
    end else begin
      check(!f.issued, "dropped frame was enqueued");
    end
    check(!stat_o.enqueued && stat_o.drop == cause, $sformatf(
          "stream %0d drop cause %0d expected %0d", s, stat_o.drop, cause));
    d.cell0  = f.fin.cell0;
    d.cell1  = f.fin.cell1;
    d.cell2  = f.fin.cell2;
    d.cells  = f.fin.cells;
    d.stream = bj_stream_t'(s);
    d.aclass = f.res.aclass;
    disc_expect.push_back(d);
    discarded++;
  endtask

  // Enqueue offered: it must be the oldest unissued frame of its stream
  task automatic check_enqueue();
    int s;
    int k;
    frame_t f;
    bj_desc_t want;
    s = int'(enq_req_o.desc.stream);
    check(s < NUM_STREAMS, "enqueue stream out of range");
    k = 0;
    while (k < frames[s].size() && frames[s][k].issued) k++;
    check(k < frames[s].size(), "enqueue with no frame left");
    check(k <= 1, "enqueue overtakes an earlier frame");
    if (enq_req_o.desc.cut) begin
      check_cut(s, 0);
      return;
    end
    f = frames[s][k];
    check(f.policed, "frame offered for enqueue before it was policed");
    check(expected_cause(f) == DROP_NONE, "bad frame offered for enqueue");
    want = '0;
    want.head = f.fin.cell0;
    want.second = f.fin.cell1;
    want.len = f.fin.len;
    want.cells = f.fin.cells;
    want.stream = f.res.stream;
    want.tag = f.res.tag;
    want.qclass = f.res.qclass;
    want.aclass = f.res.aclass;
    want.vid = f.res.vid;
    want.pcp = f.res.pcp;
    want.reason = f.res.reason;
    want.cut = 1'b0;
    want.ts_req = f.res.ts_req;
    want.ts_tag = f.res.ts_tag;
    want.yellow = f.yellow;
    check(enq_req_o.desc == want, "enqueue descriptor differs");
    check(enq_req_o.dest == f.res.dest && enq_req_o.edit == f.res.edit,
          "enqueue dest or edit differs");
    if (enq_ready_i) begin
      frames[s][k].issued = 1'b1;
      yellow_enqueued += int'(f.yellow);
      release_budget(s, k);
      answer_mask = chance(p_refuse) ? '0 : (f.res.dest & NUM_PORTS'($urandom));
      frames[s][k].mask = answer_mask;
      answer_due = 1'b1;
    end
  endtask

  // The decision for the result registered last cycle
  function automatic bit cut_expected();
    frame_t f;
    bit ok;
    if (!cand_valid || !cand_static) return 1'b0;
    // No earlier frame of the context may be waiting, in commit or in the
    // linker
    if (frames[cand_stream].size() == 0 || linking[cand_stream] != 0) return 1'b0;
    f = frames[cand_stream][0];
    if (f.res.tag != cand_tag) return 1'b0;
    ok = !last_enq_valid;
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      if (f.res.dest[e] && (!ct_idle_i[e] || cycle - last_fire[e] < 17)) ok = 1'b0;
    end
    return ok && !cand_late();
  endfunction

  // The ring has lost the first beat of the candidate
  function automatic bit cand_late();
    bj_ct_count_t count;
    count = ct_count_i[cand_stream/2];
    return count.active && count.tag == cand_tag && int'(count.beats) > CT_CLAIM_MAX_BEATS;
  endfunction

  // Progress records in the decision cycle, often showing the candidate near the limit
  task automatic drive_counts();
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      bj_ct_count_t count;
      count = bj_ct_count_t'({$urandom, $urandom});
      count.active = chance(95);
      if (cand_valid && cand_stream / 2 == e && chance(80)) count.tag = cand_tag;
      if (chance(p_late)) count.beats = BEAT_IDX_W'(CT_CLAIM_MAX_BEATS + 1 + $urandom % 200);
      else if (chance(20)) count.beats = BEAT_IDX_W'(CT_CLAIM_MAX_BEATS - int'(chance(50)));
      else count.beats = BEAT_IDX_W'($urandom % CT_CLAIM_MAX_BEATS);
      ct_count_i[e] = count;
    end
  endtask

  // A frame is taken only when it is ready in its context, and an express
  // context goes before every preemptable one, round-robin in each group.
  // The taken frame is offered for policing in the same cycle.
  task automatic check_choice();
    int s;
    int p;
    int index;
    frame_t f;
    bit express_ready;
    bit preempt_ready;
    int want;
    bj_police_req_t police_want;
    bj_drop_e verdict;
    bit yellow;
    bj_drop_e causes[3] = '{DROP_MAX_SDU, DROP_STREAM_GATE, DROP_METER};
    // An offer while PSFP holds is not a take
    if (pol_hold_i) begin
      for (int t = 0; t < NUM_STREAMS; t++) begin
        if (taken[t] < results_sent[t] && taken[t] < ends_sent[t]) begin
          held_ready++;
          break;
        end
      end
    end
    if (!pol_valid_o || pol_hold_i) return;
    s = int'(dut.grant_index);
    p = s / 2;
    check(s < NUM_STREAMS && taken[s] < results_sent[s] && taken[s] < ends_sent[s],
          $sformatf("stream %0d taken before its result and end record are in", s));
    express_ready = 1'b0;
    preempt_ready = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (taken[2*q] < results_sent[2*q] && taken[2*q] < ends_sent[2*q]) express_ready = 1'b1;
      if (taken[2*q+1] < results_sent[2*q+1] && taken[2*q+1] < ends_sent[2*q+1])
        preempt_ready = 1'b1;
    end
    if (express_ready) begin
      check(s % 2 == 0, $sformatf("preemptable stream %0d taken while an express frame waits", s));
      if (preempt_ready) express_over_preempt++;
    end
    // Next ready context after the last one taken in the group
    want = -1;
    for (int k = 1; k <= NUM_PORTS && want < 0; k++) begin
      int q;
      int t;
      q = ((s % 2 == 0 ? last_express : last_preempt) + k) % NUM_PORTS;
      t = 2 * q + s % 2;
      if (taken[t] < results_sent[t] && taken[t] < ends_sent[t] &&
          (s % 2 == 0 || preempt_copies < PreemptCopyBudget)) want = q;
    end
    check(want == p, $sformatf("stream %0d taken, round-robin expects port %0d", s, want));
    if (s % 2 == 0) last_express = p;
    else begin
      last_preempt = p;
      preempt_grants++;
    end

    // Policing request of the oldest frame of the context not yet taken
    index = taken[s] - retired[s];
    check(index >= 0 && index < frames[s].size(),
          $sformatf("policing request on stream %0d without a frame", s));
    f = frames[s][index];
    police_want = police_expected(f);
    check(pol_req_o == police_want, $sformatf(
          "policing request of stream %0d tag %0h is %h, expected %h (err %0d, drop %0d, dest %h)",
          s, f.res.tag, pol_req_o, police_want, f.fin.err, f.res.drop, f.res.dest));
    frames[s][index].policed = 1'b1;
    police_checks++;
    police_early += int'(police_want.early_drop);
    police_gate += int'(police_want.gate_closed && !police_want.early_drop);
    police_no_dest += int'(f.res.drop == DROP_NONE && f.res.dest == '0);

    // Answer of the stand-in. Frames without a filter and frames already lost
    // pass, and a cut-through frame can only fail its maximum SDU.
    verdict = DROP_NONE;
    yellow  = 1'b0;
    if (police_want.psfp && !police_want.early_drop) begin
      if (chance(p_police_drop)) verdict = f.cut ? DROP_MAX_SDU : causes[$urandom%3];
      else if (police_want.meter_en && chance(30)) yellow = 1'b1;
    end
    frames[s][index].verdict = verdict;
    frames[s][index].yellow = yellow;
    answer_drop = verdict;
    answer_yellow = yellow;
    police_drops += int'(verdict != DROP_NONE);
    police_yellow += int'(yellow);

    // Copies of a preemptable frame count against the budget until it leaves
    if (s % 2 == 1) begin
      preempt_copies += $countones(f.res.dest);
      frames[s][index].budgeted = 1'b1;
    end
    taken[s]++;
  endtask

  // A frame's copies leave the preemptable budget once
  task automatic release_budget(int s, int k);
    if (frames[s][k].budgeted) begin
      preempt_copies -= $countones(frames[s][k].res.dest);
      frames[s][k].budgeted = 1'b0;
    end
  endtask

  // The preemptable frames between the arbiter and the end of the frame
  // register. An enqueued frame leaves at its handshake and a discarded one
  // when its discard is pushed, one cycle before its retire pulse.
  task automatic check_budget();
    for (int s = 1; s < NUM_STREAMS; s += 2) begin
      if (retire_o[s] && frames[s].size() != 0) release_budget(s, 0);
    end
    check(preempt_copies >= 0, "preemptable copy count below zero");
    check(dut.preempt_open == (preempt_copies < PreemptCopyBudget), $sformatf(
          "preemptable budget open is %0d with %0d copies in flight", dut.preempt_open,
          preempt_copies));
    budget_closed += int'(preempt_copies >= PreemptCopyBudget);
  endtask


  task automatic check_cut(int s, int k);
    frame_t f = frames[s][k];
    bj_desc_t want;
    if (cut_waiting) begin
      check(f.res.tag == enq_req_o.desc.tag, "held cut-through request lost its frame");
    end else begin
      check(cand_valid && cand_stream == s, "cut-through enqueue without a result last cycle");
      check(cut_expected(), "cut-through enqueue while a condition fails");
    end
    if (!enq_ready_i) begin
      cut_waiting = 1'b1;
      cut_waits++;
    end
    want = '0;
    want.head = f.head;
    want.stream = f.res.stream;
    want.tag = f.res.tag;
    want.qclass = f.res.qclass;
    want.aclass = f.res.aclass;
    want.vid = f.res.vid;
    want.pcp = f.res.pcp;
    want.reason = f.res.reason;
    want.cut = 1'b1;
    want.ts_req = f.res.ts_req;
    want.ts_tag = f.res.ts_tag;
    check(enq_req_o.desc == want, "cut-through descriptor differs");
    check(enq_req_o.dest == f.res.dest && enq_req_o.edit == f.res.edit,
          "cut-through dest or edit differs");
    if (!enq_ready_i) return;
    cut_waiting = 1'b0;
    frames[s][k].issued = 1'b1;
    frames[s][k].cut = 1'b1;
    answer_mask = chance(p_refuse / 2) ? '0 : (f.res.dest & NUM_PORTS'($urandom));
    if (answer_mask == '0 && chance(70)) answer_mask = f.res.dest;
    frames[s][k].mask = answer_mask;
    answer_due = 1'b1;
    cut_answer_due = 1'b1;
    cut_claim = '{valid: 1'b1, ingress: PORT_W'(s / 2), tag: f.res.tag, max_sdu: f.res.max_sdu};
    cuts++;
    if (answer_mask == '0) cuts_refused++;
    if ($countones(answer_mask) > 1) cuts_multi++;
  endtask

  // Everything happens at the falling edge: outputs are settled and the
  // inputs driven here are sampled at the next rising edge.
  bit retire_was_cut;
  bit cut_waiting = 1'b0;
  int cut_waits = 0;

  task automatic step();
    bit answer_now;
    int outcomes;
    bit cut_stat_now;
    cycle++;

    // A linked frame leaves the pending count one cycle after its pulse
    if (link_lag >= 0) begin
      settled[link_lag]++;
      linking[link_lag]--;
      link_lag = -1;
    end

    // Results reach the pending counts two cycles after they are driven
    if (res_lag2 >= 0) results_sent[res_lag2]++;
    res_lag2 = res_lag1;
    res_lag1 = -1;
    cut_stat_now = cut_stat_due;
    cut_stat_due = 1'b0;

    // PSFP hold and idle answer fields, settled before the frame choice
    pol_hold_i = chance(p_hold);
    answer_drop = bj_drop_e'($urandom % 12);
    answer_yellow = chance(50);
    #0.1;

    // Frame taken in this cycle
    check_budget();
    check_choice();

    // Claims refused as late, counted one cycle after the decision
    check(ct_late_o == late_due, $sformatf("late count pulse is %0d, expected %0d", ct_late_o,
                                           late_due));
    late_due = 1'b0;

    // Outcomes of the last cycle
    outcomes = 0;
    learn_expected = 1'b0;
    retire_was_cut = 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (retire_o[s]) begin
        outcomes++;
        retire_was_cut = frames[s].size() != 0 && frames[s][0].cut;
        take_outcome(s);
      end
    end
    check(outcomes <= 1, "more than one retire in a cycle");
    check(learn_valid_o == learn_expected, "learn request without an enqueued learning frame");
    check(!learn_valid_o || learn_o == learn_want, "learn request fields differ");
    learn_requests += int'(learn_valid_o);
    if (cut_stat_now) begin
      check(outcomes == 0, "cut-through count with a retire");
      check(stat_o.valid && stat_o.enqueued == cut_stat_enqueued &&
            stat_o.drop == (cut_stat_enqueued ? DROP_NONE : DROP_QUEUE),
            "cut-through frame not counted at its answer");
    end else begin
      check(stat_o.valid == (outcomes == 1 && !retire_was_cut), "stat valid without retire");
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(int'(pending_o[s]) == results_sent[s] - settled[s], $sformatf(
            "pending of stream %0d is %0d, expected %0d",
            s,
            pending_o[s],
            results_sent[s] - settled[s]
            ));
    end

    // Linker, one copy per cycle when it moves
    link_done_i = 1'b0;
    link_stream_i = bj_stream_t'($urandom);
    if (link_queue.size() != 0 && chance(p_link)) begin
      link_queue[0].copies--;
      if (link_queue[0].copies == 0) begin
        link_done_i = 1'b1;
        link_stream_i = bj_stream_t'(link_queue[0].stream);
        link_lag = link_queue[0].stream;
        void'(link_queue.pop_front());
      end
    end

    // Discards
    disc_ready_i = chance(p_disc_ready);
    if (disc_valid_o && disc_ready_i) begin
      check(disc_expect.size() != 0, "unexpected discard");
      check(disc_req_o == disc_expect.pop_front(), "discard request differs");
    end

    // Answer to last cycle's enqueue
    answer_now = answer_due;
    answer_due = 1'b0;
    enq_rsp_valid_i = answer_now;
    enq_rsp_accept_i = answer_now ? answer_mask : NUM_PORTS'($urandom);
    cut_answer_now = cut_answer_due;
    cut_answer_due = 1'b0;
    if (cut_answer_now) begin
      cut_stat_due = 1'b1;
      cut_stat_enqueued = answer_mask != '0;
    end

    // Inputs of this cycle's decision, then its outputs once settled
    // The queue manager takes no frame while it links one
    enq_ready_i = chance(p_enq_ready) && link_queue.size() == 0;
    // A side stays idle while nothing is enqueued to it, which is the case
    // while a cut-through request waits
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      ct_idle_i[e] = chance(p_idle) || (cut_waiting && last_enq_req.dest[e]);
    end
    drive_counts();
    #0.2;

    // Claims, with the answer to a cut-through enqueue
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      bit want = cut_answer_now && answer_mask[e];
      check(ct_claim_o[e].valid == want, $sformatf("claim of port %0d is %0d, want %0d", e,
                                                   ct_claim_o[e].valid, want));
      if (want) begin
        check(ct_claim_o[e].ingress == cut_claim.ingress && ct_claim_o[e].tag == cut_claim.tag &&
              ct_claim_o[e].max_sdu == cut_claim.max_sdu, "claim fields differ");
      end
    end

    // Enqueue
    if (last_enq_valid) begin
      check(enq_valid_o && enq_req_o == last_enq_req, "enqueue dropped or changed before ready");
    end
    if (cand_valid && cut_expected()) begin
      check(enq_valid_o && enq_req_o.desc.cut, $sformatf(
            "stream %0d tag %0h can cut through but was not cut (ok %0d idle %0d pending %0d hold %0d wait %0d late %0d)",
            cand_stream, cand_tag, dut.u_ct.cand_ok_q, dut.u_ct.idle_ok, dut.u_ct.pending_ok,
            dut.u_ct.enq_hold_i, dut.u_ct.wait_q, dut.u_ct.late));
      if (int'(ct_count_i[cand_stream/2].beats) == CT_CLAIM_MAX_BEATS) late_edges++;
    end else if (cand_valid && cand_static) begin
      cut_misses++;
      if (linking[cand_stream] != 0 && frames[cand_stream].size() != 0 &&
          frames[cand_stream][0].res.tag == cand_tag)
        link_holds++;
      // Every other condition holds, so only the ring refuses it
      if (!cut_waiting && cand_late() && frames[cand_stream].size() != 0 &&
          linking[cand_stream] == 0 &&
          frames[cand_stream][0].res.tag == cand_tag) begin
        bit others_ok;
        others_ok = !last_enq_valid;
        for (int e = 0; e < NUM_NET_PORTS; e++) begin
          if (frames[cand_stream][0].res.dest[e] && (!ct_idle_i[e] || cycle - last_fire[e] < 17))
            others_ok = 1'b0;
        end
        if (others_ok) begin
          late_due = 1'b1;
          lates++;
          check(!(enq_valid_o && enq_req_o.desc.cut && enq_req_o.desc.tag == cand_tag),
                "frame cut through after its ring lost the first beat");
        end
      end
    end
    if (enq_valid_o) check_enqueue();
    if (enq_valid_o && enq_ready_i) begin
      for (int e = 0; e < NUM_NET_PORTS; e++) begin
        if (enq_req_o.dest[e] && !preempt_i[e][enq_req_o.desc.qclass]) last_fire[e] = cycle;
      end
    end
    last_enq_valid = enq_valid_o && !enq_ready_i;
    last_enq_req = enq_req_o;

    // Gate times and the next result
    for (int e = 0; e < NUM_NET_PORTS; e++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (chance(p_ttc_short)) ttc_i[e][c] = ttc_needed(speed_i[e]) - 1 + ($urandom % 3);
        else if (chance(50)) ttc_i[e][c] = TTC_NEVER;
        else ttc_i[e][c] = TTC_W'($urandom);
      end
    end
    hdr_take_i = '0;

    // Filters and gates that can still discard at the end record
    if (chance(5)) psfp_filter_hold_i[$urandom % NUM_FILTERS] ^= 1'b1;
    if (chance(5)) psfp_gate_hold_i[$urandom % NUM_SGATES] ^= 1'b1;

    // Results, one per cycle in header order
    res_valid_i = 1'b0;
    res_i = bj_fwd_res_t'({$urandom, $urandom, $urandom});
    cand_valid = 1'b0;
    if (res_queue.size() != 0 && chance(p_result)) begin
      res_valid_i = 1'b1;
      res_i = res_queue.pop_front();
      res_lag1 = int'(res_i.stream);
      cand_valid = 1'b1;
      cand_stream = int'(res_i.stream);
      cand_tag = res_i.tag;
      cand_static = ct_static(res_i);
      if (!cand_static && res_i.psfp) begin
        bj_fwd_res_t free_res;
        free_res = res_i;
        free_res.psfp = 1'b0;
        if (ct_static(free_res)) psfp_held++;
      end
    end

    // End records
    for (int s = 0; s < NUM_STREAMS; s++) begin
      end_valid_i[s] = 1'b0;
      end_i[s] = bj_end_t'({$urandom, $urandom, $urandom});
      if (end_queue[s].size() != 0 && chance(p_end)) begin
        end_valid_i[s] = 1'b1;
        end_i[s] = end_queue[s].pop_front();
        ends_sent[s]++;
      end
    end

    // New headers within the adapter's credit
    if (generate_frames) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (headers[s] - retired[s] < COMMIT_DEPTH && chance(p_header)) new_frame(bj_stream_t'(s));
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 7;
    void'($urandom(seed));
    res_valid_i = 1'b0;
    res_i = '0;
    pol_hold_i = 1'b0;
    answer_drop = DROP_NONE;
    answer_yellow = 1'b0;
    end_valid_i = '0;
    end_i = '0;
    enq_ready_i = 1'b0;
    enq_rsp_valid_i = 1'b0;
    enq_rsp_accept_i = '0;
    link_done_i = 1'b0;
    link_stream_i = '0;
    disc_ready_i = 1'b0;
    ct_enable_i = '0;
    preempt_i = '0;
    speed_i = '{default: SPEED_25G};
    ttc_i = '1;
    ct_idle_i = '0;
    psfp_filter_hold_i = '0;
    psfp_gate_hold_i = '0;
    hdr_take_i = '0;
    hdr_head_i = '0;
    ct_count_i = '0;
    for (int e = 0; e < NUM_NET_PORTS; e++) last_fire[e] = -100;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      headers[s] = 0;
      taken[s] = 0;
      results_sent[s] = 0;
      ends_sent[s] = 0;
      retired[s] = 0;
      settled[s] = 0;
      linking[s] = 0;
      next_tag[s] = TAG_W'($urandom);
    end
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;

    for (int phase = 0; phase < 11; phase++) begin
      case (phase)
        0: begin
          p_header = 40;
          p_result = 90;
          p_end = 50;
          p_enq_ready = 100;
          p_disc_ready = 100;
        end
        1: begin
          p_header = 60;
          p_result = 60;
          p_end = 20;
          p_enq_ready = 50;
          p_disc_ready = 80;
        end
        2: begin
          p_header = 80;
          p_result = 95;
          p_end = 80;
          p_enq_ready = 20;
          p_disc_ready = 90;
        end
        3: begin
          p_header = 80;
          p_result = 95;
          p_end = 80;
          p_enq_ready = 90;
          p_disc_ready = 10;
        end
        4: begin
          p_header = 10;
          p_result = 30;
          p_end = 10;
          p_enq_ready = 60;
          p_disc_ready = 60;
        end
        5: begin
          p_header = 90;
          p_result = 100;
          p_end = 100;
          p_enq_ready = 100;
          p_disc_ready = 100;
        end
        6: begin
          p_header = 50;
          p_result = 70;
          p_end = 40;
          p_enq_ready = 5;
          p_disc_ready = 5;
        end
        8, 9, 10: begin
          // Sparse traffic, so egress ports are often idle for cut-through
          p_header = phase == 9 ? 2 : 1;
          p_result = 90;
          p_end = 90;
          p_enq_ready = 90;
          p_disc_ready = 90;
        end
        default: begin
          p_header = 70;
          p_result = 80;
          p_end = 60;
          p_enq_ready = 80;
          p_disc_ready = 50;
        end
      endcase
      p_refuse = phase == 2 ? 80 : 25;
      // A slow linker in phase 9 holds stored frames pending for long
      p_link = phase == 9 ? 15 : 60;
      p_hold = phase == 7 ? 20 : phase < 8 ? 3 : 0;

      // Cut-through from phase 4 on, with sparse preemptable classes and
      // mixed speeds
      ct_on = phase >= 4;
      p_ct_frame = phase >= 8 ? 90 : 60;
      p_idle = phase == 6 ? 60 : 90;
      // Phase 10 makes many decisions late
      p_late = phase == 10 ? 70 : 2;
      // The last step of the previous phase was checked against the old
      // configuration, so the design must sample that step's inputs before
      // the configuration changes
      @(posedge clk_i);
      #0.5;
      for (int e = 0; e < NUM_NET_PORTS; e++) begin
        ct_enable_i[e] = ct_on && chance(90);
        preempt_i[e] = NUM_CLASSES'($urandom & $urandom & $urandom);
        speed_i[e] = chance(60) ? SPEED_25G : bj_speed_e'($urandom % 4);
      end
      for (int f = 0; f < NUM_FILTERS; f++) psfp_filter_hold_i[f] = chance(4);
      for (int g = 0; g < NUM_SGATES; g++) psfp_gate_hold_i[g] = chance(4);
      repeat (phase == 10 ? Cycles / 4 : phase >= 8 ? Cycles / 2 : Cycles / 8) begin
        @(negedge clk_i);
        step();
      end
    end

    // Drain
    generate_frames = 1'b0;
    p_hold = 0;
    p_result = 100;
    p_end = 100;
    p_enq_ready = 100;
    p_disc_ready = 100;
    repeat (200) begin
      @(negedge clk_i);
      step();
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      check(frames[s].size() == 0, $sformatf("stream %0d has frames left", s));
      check(retired[s] == headers[s], "retire count differs from headers");
      check(taken[s] == headers[s], $sformatf("stream %0d: %0d of %0d frames policed", s, taken[s],
                                              headers[s]));
      check(pending_o[s] == '0, "pending not zero at idle");
    end
    check(disc_expect.size() == 0, "discards missing");
    check(link_queue.size() == 0, "frames left in the linker");
    check(link_holds > 20, $sformatf("only %0d cut-through candidates held by the linker",
                                     link_holds));
    check(preempt_copies == 0, "preemptable copies left at idle");
    check(police_drops > 500 && police_yellow > 100 && yellow_enqueued > 50 && held_ready > 100,
          $sformatf(
          "too few policing answers: %0d drops, %0d yellow (%0d enqueued), held %0d times with a frame ready",
          police_drops, police_yellow, yellow_enqueued, held_ready));
    check(police_checks > 10000 && police_early > 1000 && police_gate > 100 &&
          police_no_dest > 100 && budget_closed > 100, $sformatf(
          "too few policing requests: %0d checked, %0d early drops (%0d with no destination), %0d gate drops, budget closed %0d times",
          police_checks, police_early, police_no_dest, police_gate, budget_closed));
    check(!disc_valid_o && !enq_valid_o, "outputs busy at idle");
    check(enqueued > 1000 && refused > 100 && discarded > 1000, "too little traffic");
    check(learn_requests > 300, "too few learn requests");
    check(cuts > 200 && cuts_refused > 10 && cuts_multi > 10 && cuts_bad_end > 10 &&
          cut_misses > 100, $sformatf(
          "too little cut-through: %0d cut, %0d refused, %0d multi-port, %0d bad end, %0d missed",
          cuts, cuts_refused, cuts_multi, cuts_bad_end, cut_misses));
    check(cut_waits > 10, "no cut-through request waited for the queue manager");
    check(psfp_held > 10, $sformatf("only %0d frames held back by a filter or gate", psfp_held));
    check(lates > 15 && late_edges > 10, $sformatf(
          "only %0d frames refused as late, %0d cut at the limit", lates, late_edges));
    check(express_over_preempt > 500 && preempt_grants > 1000, $sformatf(
          "express first seen %0d times, %0d preemptable frames taken", express_over_preempt,
          preempt_grants));
    $display("tb_commit: %0d refused as late (%0d cut at exactly %0d beats)", lates, late_edges,
             CT_CLAIM_MAX_BEATS);
    $display("tb_commit: express taken first %0d times, %0d preemptable frames taken",
             express_over_preempt, preempt_grants);
    $display("tb_commit: %0d cut through, %0d refused, %0d multi-port, %0d ending bad, %0d missed",
             cuts, cuts_refused, cuts_multi, cuts_bad_end, cut_misses);
    $display(
        "tb_commit: %0d policing requests (%0d early drops, %0d with no destination, %0d gate drops), budget closed %0d times",
        police_checks, police_early, police_no_dest, police_gate, budget_closed);
    $display("tb_commit: %0d policing drops, %0d yellow (%0d enqueued), held %0d times with a frame ready",
             police_drops, police_yellow, yellow_enqueued, held_ready);
    $display("tb_commit: %0d stored because of their filter or gate", psfp_held);
    $display("tb_commit: %0d enqueued, %0d refused, %0d discarded, %0d learn requests", enqueued,
             refused, discarded, learn_requests);
    $display("PASS tb_commit: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "tb_commit: watchdog");
  end

endmodule
