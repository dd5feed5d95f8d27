// Transmit order of the two sides and length-aware gating behind a paced MAC

// Frames of exactly octets on the wire after the egress pops their priority tag
function bj_frame wire_frame(int octets, int egress, int source, int pcp);
  return sized_frame(octets + 4, station_mac(egress), source, pcp);
endfunction

// Express frame behind a preemptable backlog, preemption inactive

localparam int INACTIVE_PORT = 4;
localparam int INACTIVE_ROUNDS = 8;
localparam int INACTIVE_BACKLOG = 12;
localparam int EXPRESS_SOURCE = 0;
localparam int EXPRESS_DELAY_MAX = 8;

// The express frame counts as staged this many cycles after its last beat in. Commit enqueues
// a stored frame 16 cycles after its last beat at the earliest and holds an express frame
// behind at most 24 preemptable copies, the copy reaches its queue head 2 cycles after the
// enqueue and is popped within 3 more. Staging at 10 Gb/s needs 2 cells: the first read waits
// at most one turn of 22 cycles and its row 3 more, the second waits for the next turn, and we
// give a third turn for the preemptable frame's reads on the same banks. That is 117 cycles,
// well under the 343 cycles of the shortest preemptable frame here.
localparam int STAGED_CYCLES = 16 + 24 + 2 + 3 + 3 * 22 + 2 * 3;

// The next preemptable frame can be selected while the last beat of the one before waits in
// the output register, at most one 10 Gb/s beat time and a cycle of margin before its handshake
localparam int LAST_BEAT_WAIT = 6;

function bj_tx_start start_of(int p, int id);
  foreach (tx_starts[p][i]) if (tx_starts[p][i].id == id) return tx_starts[p][i];
  return null;
endfunction

// One round: the express start against the preemptable starts of the same round. Returns the
// number of preemptable frames that started ahead of the express frame without being allowed
// to, and sets waiting to the preemptable frames still unselected when it was staged.
function int inactive_round_check(int round, int express_id, int pre_ids[$], output int waiting);
  bj_tx_start express;
  bj_tx_start pre[$];
  longint rx_end;
  longint staged;
  longint boundary;
  longint express_sel;
  int allowed;
  int overtaken;
  waiting = 0;
  express = start_of(INACTIVE_PORT, express_id);
  check(express != null && rx_end_cycle.exists(express_id), $sformatf(
        "round %0d: express frame id %0d never left port %0d", round, express_id, INACTIVE_PORT));
  check(express.side == SIDE_EXP, $sformatf("round %0d: express frame left on side %0d", round,
                                            express.side));
  foreach (pre_ids[i]) begin
    bj_tx_start st;
    st = start_of(INACTIVE_PORT, pre_ids[i]);
    check(st != null && st.side == SIDE_PRE, $sformatf(
          "round %0d: preemptable frame id %0d missing on side 1", round, pre_ids[i]));
    pre.push_back(st);
  end
  pre.sort() with (item.t_start);
  rx_end = rx_end_cycle[express_id];
  staged = rx_end + STAGED_CYCLES;
  express_sel = express.t_start - SELECT_TO_BEAT;

  // Allowed ahead: frames selected by the time of staging, and the next one when the frame in
  // flight had only its last beat left then
  allowed = 0;
  while (allowed < pre.size() && pre[allowed].t_start - SELECT_TO_BEAT <= staged) allowed++;
  if (allowed > 0 && allowed < pre.size() && pre[allowed-1].t_end >= staged &&
      pre[allowed-1].t_end - staged <= LAST_BEAT_WAIT)
    allowed++;
  boundary = (allowed > 0 && pre[allowed-1].t_end > staged) ? pre[allowed-1].t_end : staged;
  foreach (pre[i]) if (pre[i].t_start - SELECT_TO_BEAT > staged) waiting++;

  overtaken = 0;
  for (int i = allowed; i < pre.size(); i++) if (pre[i].t_start < express.t_start) overtaken++;
  $display("inactive_express_first: round %0d express id %0d last beat in at %0d, staged by %0d, boundary %0d, first beat %0d, %0d preemptable frames waiting, %0d started ahead of it",
           round, express_id, rx_end, staged, boundary, express.t_start, waiting, overtaken);
  if (overtaken == 0)
    check(express.t_start <= boundary + 1 + EXPRESS_DELAY_MAX, $sformatf(
          "round %0d: express frame started at cycle %0d, more than %0d cycles after the frame boundary at %0d",
          round, express.t_start, 1 + EXPRESS_DELAY_MAX, boundary));

  // One transmitter: no selection while the other side has a frame in flight
  foreach (pre[i]) begin
    longint sel;
    sel = pre[i].t_start - SELECT_TO_BEAT;
    check(!(sel <= express_sel && express_sel <= pre[i].t_end) &&
            !(express_sel <= sel && sel <= express.t_end), $sformatf(
          "round %0d: express frame in flight %0d to %0d overlaps preemptable frame %0d to %0d",
          round, express_sel, express.t_end, sel, pre[i].t_end));
  end
  return overtaken;
endfunction

task test_inactive_express_first();
  int failed_rounds;
  int first_failed;
  int overtaken_total;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  record_starts = 1;
  record_rx_end = 1;
  reg_write(port_addr(INACTIVE_PORT, PREG_PREEMPT), 32'h0F);
  preempt_active[INACTIVE_PORT] = 0;
  wait_cycles(20);
  failed_rounds = 0;
  first_failed = -1;
  overtaken_total = 0;
  for (int round = 0; round < INACTIVE_ROUNDS; round++) begin
    bj_frame express;
    int pre_ids[$];
    int started;
    bit was_in;
    int waiting;
    int overtaken;
    pre_ids.delete();

    // Twelve long preemptable frames from ports 5 to 7, back to back
    for (int k = 0; k < INACTIVE_BACKLOG; k++) begin
      bj_frame f;
      int source;
      source = 5 + k % 3;
      f = wire_frame(rnd_range(1300, 1500), INACTIVE_PORT, source, rnd_range(0, 3));
      send(source, SIDE_PRE, f);
      pre_ids.push_back(f.id);
    end

    // The express frame once the second of them has started
    started = 0;
    was_in = tx_in_frame[INACTIVE_PORT][SIDE_PRE];
    while (started < 2) begin
      wait_cycles(1);
      if (tx_in_frame[INACTIVE_PORT][SIDE_PRE] && !was_in) started++;
      was_in = tx_in_frame[INACTIVE_PORT][SIDE_PRE];
    end
    wait_cycles(rnd_range(0, 300));
    express = wire_frame(rnd_range(64, 300), INACTIVE_PORT, EXPRESS_SOURCE, rnd_range(4, 7));
    send(EXPRESS_SOURCE, SIDE_EXP, express);
    wait_quiet();

    overtaken = inactive_round_check(round, express.id, pre_ids, waiting);
    check(waiting >= 2, $sformatf(
          "round %0d: only %0d preemptable frames were still waiting when the express frame was staged",
          round, waiting));
    if (overtaken != 0) begin
      failed_rounds++;
      if (first_failed < 0) first_failed = round;
    end
    overtaken_total += overtaken;
  end
  $display("FIGURE inactive_express_first %0d of %0d rounds with preemptable frames started ahead of a staged express frame, %0d such frames",
           failed_rounds, INACTIVE_ROUNDS, overtaken_total);
  check(failed_rounds == 0, $sformatf(
        "in %0d of %0d rounds (first round %0d) the express frame waited behind preemptable frames selected after it was staged",
        failed_rounds, INACTIVE_ROUNDS, first_failed));
  preempt_active[INACTIVE_PORT] = 1;
  finish_traffic();
endtask

// Port 8's order with its express classes behind a stopped host

localparam int HOST_STALL_CYCLES = 3000;
localparam int HOST_SOURCE = 1;

task test_mgmt_express_order();
  // The class offered first in each round, while the host is stopped
  int firsts[4] = '{7, 1, 5, 2};
  reset_and_init();
  setup_switch();
  record_idle_cells();
  reg_write(port_addr(MGMT_PORT, PREG_PREEMPT), 32'hF0);
  wait_cycles(20);
  foreach (firsts[round]) begin
    bj_frame frames[NUM_CLASSES];
    int others[$];
    int expected[$];
    int seen[$];
    longint left_cycle[$];
    longint stall_start;
    string seen_text;
    string expected_text;
    bit same;
    others.delete();
    expected.delete();
    seen.delete();
    left_cycle.delete();

    // The first frame goes out alone and is offered, then the other seven queue behind it
    tx_stall[MGMT_PORT][0] = 1;
    stall_start = cycle;
    frames[firsts[round]] = wire_frame(rnd_range(64, 300), MGMT_PORT, HOST_SOURCE, firsts[round]);
    send(HOST_SOURCE, SIDE_EXP, frames[firsts[round]]);
    wait_cycles(400);
    for (int c = 0; c < NUM_CLASSES; c++) if (c != firsts[round]) others.push_back(c);
    others.shuffle();
    foreach (others[i]) begin
      frames[others[i]] = wire_frame(rnd_range(64, 300), MGMT_PORT, HOST_SOURCE, others[i]);
      send(HOST_SOURCE, SIDE_EXP, frames[others[i]]);
    end
    while (cycle < stall_start + HOST_STALL_CYCLES) wait_cycles(10);
    check(sb.tx_frames[MGMT_PORT][0] == 8 * round, "a host frame left while the host was stopped");
    tx_stall[MGMT_PORT][0] = 0;

    // Order in which they leave
    while (seen.size() < NUM_CLASSES) begin
      wait_cycles(1);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit known;
        known = 0;
        foreach (seen[i]) if (seen[i] == c) known = 1;
        if (!known && sb.left_at.exists(longint'(frames[c].id) * 16 + MGMT_PORT)) begin
          seen.push_back(c);
          left_cycle.push_back(cycle);
        end
      end
      check(cycle < stall_start + HOST_STALL_CYCLES + 5000, "host frames did not all leave");
    end

    // The frame already offered, then the express classes from the highest, then the
    // preemptable ones from the highest
    expected.push_back(firsts[round]);
    for (int c = NUM_CLASSES - 1; c >= 0; c--)
      if (c != firsts[round] && c < 4) expected.push_back(c);
    for (int c = NUM_CLASSES - 1; c >= 0; c--)
      if (c != firsts[round] && c >= 4) expected.push_back(c);
    seen_text = "";
    expected_text = "";
    same = 1;
    foreach (seen[i]) begin
      seen_text = $sformatf("%s %0d@%0d", seen_text, seen[i], left_cycle[i]);
      expected_text = $sformatf("%s %0d", expected_text, expected[i]);
      if (seen[i] != expected[i]) same = 0;
    end
    $display("mgmt_express_order: round %0d host released at cycle %0d, classes left (class@cycle of last beat):%s, expected:%s",
             round, stall_start + HOST_STALL_CYCLES, seen_text, expected_text);
    check(same, $sformatf("round %0d: port 8 sent classes%s, expected%s", round, seen_text,
                          expected_text));
  end
  $display("FIGURE mgmt_express_order %0d rounds of 8 classes in the expected order",
           $size(firsts));
  finish_traffic();
endtask

// Length-aware gating of back-to-back short frames at 1 and 2.5 Gb/s

localparam int LAG_TEST_CLASS = 0;
localparam int LAG_DEPTH = 4;
localparam int LAG_WINDOWS = 60;
localparam int LAG_BACK_TO_BACK = 16;
localparam int LAG_TIGHT_MIN = 20;
localparam int LAG_SIDE_MIN = 5;

// Each port runs [all open for 1,500 to 2,500 ns, class 0 closed for 500 to 1,000 ns] with
// class 0 frames of 64 to 120 octets always waiting. Ports 4 and 6 send them on the express
// side, ports 5 and 7 on the preemptable side, which applies length-aware gating too because
// preemption is inactive. A frame is tight when it follows the frame before within a few cycles
// and its first beat came less than one margin and one beat time before its last chance.
task test_lag_close(int speed);
  bj_gate_list lists[$];
  int ports[$];
  int sent[NUM_NET_PORTS];
  longint base;
  longint longest;
  longint start_at;
  longint stop_at;
  longint beat_ns;
  int checked;
  int tight;
  int tight_side[NUM_SIDES];
  int late;
  int late_side[NUM_SIDES];
  sched_setup();
  record_starts = 1;
  beat_ns = (speed == 0) ? 128 : 52;
  longest = 0;
  for (int p = 4; p < NUM_NET_PORTS; p++) begin
    bj_gate_list l;
    port_set(p, 1, speed);
    tx_paced[p] = 1;
    preempt_active[p] = 0;
    reg_write(port_addr(p, PREG_PREEMPT), (p % 2) ? 32'h01 : 32'h00);
    l = make_list('{rnd_range(1500, 2500), rnd_range(500, 1000)}, '{8'hFF, 8'hFE},
                  '{GATE_OP_SET, GATE_OP_SET}, 0);
    if (l.cycle_time > longest) longest = l.cycle_time;
    lists.push_back(l);
    ports.push_back(p);
  end
  gate_start_all(ports, lists, base);
  foreach (ports[i]) gates.ttc_classes[ports[i]] = 1 << LAG_TEST_CLASS;
  start_at = gates.cycle_at(base);
  stop_at = gates.cycle_at(base + LAG_WINDOWS * longest);
  foreach (ports[i])
    $display("%s: port %0d list of %0d ns open, %0d ns class 0 closed, from cycle %0d to %0d",
             test_name, ports[i], lists[i].interval[0], lists[i].interval[1], start_at, stop_at);

  while (cycle < start_at) wait_cycles(20);
  while (cycle < stop_at) begin
    foreach (ports[i]) begin
      int p;
      int side;
      p = ports[i];
      side = (p % 2) ? SIDE_PRE : SIDE_EXP;
      while (sent[p] - sb.tx_frames[p][side] < LAG_DEPTH) begin
        send(p - 4, SIDE_EXP, wire_frame(rnd_range(64, 120), p, p - 4, LAG_TEST_CLASS));
        sent[p]++;
      end
    end
    wait_cycles(20);
  end
  foreach (ports[i]) gate_stop(ports[i]);

  // Every first beat against the close that follows it
  checked = 0;
  tight = 0;
  late = 0;
  tight_side = '{0, 0};
  late_side = '{0, 0};
  foreach (ports[i]) begin
    int p;
    bj_tx_start prev;
    p = ports[i];
    prev = null;
    foreach (tx_starts[p][k]) begin
      bj_tx_start st;
      longint w;
      longint ttc;
      st = tx_starts[p][k];
      if (st.t_start < start_at + 8 || st.t_start >= stop_at) begin
        prev = st;
        continue;
      end
      w = wire_ns(p, st.octets);
      check(gates.ttc_at[p][LAG_TEST_CLASS].exists(st.t_start), "time to close not sampled");
      ttc = gates.ttc_at[p][LAG_TEST_CLASS][st.t_start];
      checked++;
      if (w > ttc) begin
        late++;
        late_side[st.side]++;
        if (late_side[st.side] <= 3)
          $display("%s: port %0d side %0d frame id %0d of %0d octets (W %0d ns) offered at cycle %0d (%0d ns), %0d cycles after the last beat before, gate closes at %0d ns, %0d ns past",
                   test_name, p, st.side, st.id, st.octets, w, st.t_start,
                   gates.now_ns(st.t_start), (prev == null) ? -1 : st.t_start - prev.t_end,
                   gates.now_ns(st.t_start) + ttc, w - ttc);
      end
      if (prev != null && st.t_start - prev.t_end <= LAG_BACK_TO_BACK &&
          ttc < w + LAG_MARGIN_NS + beat_ns) begin
        tight++;
        tight_side[st.side]++;
      end
      prev = st;
    end
  end
  $display("FIGURE %s %0d first beats checked against their close, %0d tight back-to-back (%0d express, %0d preemptable), %0d past the close (%0d express, %0d preemptable)",
           test_name, checked, tight, tight_side[SIDE_EXP], tight_side[SIDE_PRE], late,
           late_side[SIDE_EXP], late_side[SIDE_PRE]);
  check(tight >= LAG_TIGHT_MIN && tight_side[SIDE_EXP] >= LAG_SIDE_MIN &&
          tight_side[SIDE_PRE] >= LAG_SIDE_MIN, $sformatf(
        "only %0d tight back-to-back frames (%0d express, %0d preemptable), too few to mean anything",
        tight, tight_side[SIDE_EXP], tight_side[SIDE_PRE]));
  check(late == 0, $sformatf(
        "%0d of %0d frames had their first beat offered with a wire time past their gate's close",
        late, checked));
  foreach (ports[i]) begin
    tx_paced[ports[i]] = 0;
    preempt_active[ports[i]] = 1;
  end
  finish_traffic();
endtask

// A held preemptable frame released into a window too short for it

localparam int HOLD_PORT = 4;
localparam int HOLD_LIST_CYCLES = 32;
localparam int HOLD_SEND_SPREAD_NS = 500;
localparam int HOLD_KEPT_MIN = 6;
localparam int HOLD_DRAIN_CYCLES = 8;
localparam longint HOLD_RISE_NS = 2014;
localparam longint HOLD_ENTRY2_NS = 3014;
localparam longint HOLD_FALL_NS = 4514;

// Port 4 at 10 Gb/s runs [class 0 closed 2,000 ns, all open 1,014 ns, hold with classes 0 to 3
// closed 1,500 ns, release all open 300 ns, classes 0 to 3 closed 1,500 ns] with a hold advance
// of 1,000 ns and preemption inactive. Early in each cycle port 5 sends one preemptable frame of
// 700 to 900 octets and a class of 0 to 3, the four classes shuffled in every run of four
// cycles. A class 0 frame fits when its gate opens in entry 1 and is selected just before the
// hold rises, so its first beat waits past the release, where 300 ns are too short for it.
task test_lag_hold_release();
  bj_gate_list l;
  int ports[$];
  int class_of[int];
  int block[4];
  int source;
  int sent;
  int class0_sent;
  longint base;
  longint start_at;
  longint stop_at;
  longint last_send;
  longint limit;
  int checked;
  int late;
  int under_hold;
  int kept;
  int kept_class0;
  int at_fall;
  sched_setup();
  record_starts = 1;
  record_rx_end = 1;
  tx_paced[HOLD_PORT] = 1;
  preempt_active[HOLD_PORT] = 0;
  reg_write(port_addr(HOLD_PORT, PREG_PREEMPT), 32'h0F);
  source = sched_source(HOLD_PORT);
  l = make_list('{2000, 1014, 1500, 300, 1500}, '{8'hFE, 8'hFF, 8'hF0, 8'hFF, 8'hF0},
                '{GATE_OP_SET, GATE_OP_SET, GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET}, 1000);
  ports = '{HOLD_PORT};
  gate_start_all(ports, '{l}, base);
  gates.ttc_classes[HOLD_PORT] = 8'h0F;
  start_at = gates.cycle_at(base);
  $display("lag_hold_release: port %0d list of %0d ns from cycle %0d, base %0d ns", HOLD_PORT,
           l.cycle_time, start_at, base);

  // One frame a cycle, each queued at the source to start at its time
  sent = 0;
  class0_sent = 0;
  last_send = start_at;
  for (int k = 0; k < HOLD_LIST_CYCLES; k++) begin
    bj_frame f;
    longint at;
    if (k % 4 == 0) begin
      block = '{0, 1, 2, 3};
      for (int i = 3; i > 0; i--) begin
        int j;
        int swap;
        j = rnd_range(0, i);
        swap = block[i];
        block[i] = block[j];
        block[j] = swap;
      end
    end
    f = wire_frame(rnd_range(700, 900), HOLD_PORT, source, block[k % 4]);
    at = gates.cycle_at(base + k * l.cycle_time + rnd_range(0, HOLD_SEND_SPREAD_NS));
    send(source, SIDE_PRE, f, at);
    class_of[f.id] = block[k % 4];
    if (block[k % 4] == 0) class0_sent++;
    sent++;
    last_send = at;
  end

  // Every frame must leave while the list still runs
  limit = gates.cycle_at(base + (HOLD_LIST_CYCLES + HOLD_DRAIN_CYCLES) * l.cycle_time);
  while (cycle < last_send) wait_cycles(50);
  while (cycle < limit && sb.tx_frames[HOLD_PORT][SIDE_PRE] < sent) wait_cycles(50);
  stop_at = cycle;
  gate_stop(HOLD_PORT);

  // Every first beat against its gate, its close and the hold
  checked = 0;
  late = 0;
  under_hold = 0;
  kept = 0;
  kept_class0 = 0;
  at_fall = 0;
  foreach (tx_starts[HOLD_PORT][i]) begin
    bj_tx_start st;
    longint w;
    longint ttc;
    longint staged;
    longint k;
    longint rise;
    longint entry2;
    longint fall;
    bit open;
    string gate_text;
    int tclass;
    st = tx_starts[HOLD_PORT][i];
    if (st.t_start < start_at || st.t_start >= stop_at) continue;
    check(class_of.exists(st.id), $sformatf("port %0d sent frame id %0d that the test never sent",
                                            HOLD_PORT, st.id));
    if (!class_of.exists(st.id)) continue;
    tclass = class_of[st.id];
    check(st.side == SIDE_PRE, $sformatf("frame id %0d of class %0d left on side %0d", st.id,
                                         tclass, st.side));
    check(gates.ttc_at[HOLD_PORT][tclass].exists(st.t_start), "time to close not sampled");
    w = wire_ns(HOLD_PORT, st.octets);
    ttc = gates.ttc_at[HOLD_PORT][tclass][st.t_start];
    open = gates.states_at[HOLD_PORT][st.t_start][tclass];
    checked++;
    if (gates.hold_at[HOLD_PORT][st.t_start]) begin
      under_hold++;
      $display("lag_hold_release: frame id %0d of class %0d offered at cycle %0d (%0d ns) with hold_req_o high",
               st.id, tclass, st.t_start, gates.now_ns(st.t_start));
    end
    if (!open || w > ttc) begin
      gate_text = open ? "open" : "closed";
      late++;
      if (late <= 5)
        $display("lag_hold_release: frame id %0d of class %0d, %0d octets (W %0d ns), offered at cycle %0d (%0d ns, %0d ns into its list cycle) with its gate %s, gate closes at %0d ns, %0d ns past",
                 st.id, tclass, st.octets, w, st.t_start, gates.now_ns(st.t_start),
                 (gates.now_ns(st.t_start) - base) % l.cycle_time, gate_text,
                 gates.now_ns(st.t_start) + ttc, w - ttc);
    end

    // Waiting when the hold of its list cycle rose, first beat after entry 2 began
    check(rx_end_cycle.exists(st.id), $sformatf("frame id %0d has no last beat in", st.id));
    staged = rx_end_cycle[st.id] + STAGED_CYCLES;
    k = (gates.now_ns(staged) - base) / l.cycle_time;
    if ((gates.now_ns(staged) - base) % l.cycle_time > HOLD_RISE_NS) k++;
    rise = gates.cycle_at(base + k * l.cycle_time + HOLD_RISE_NS);
    entry2 = gates.cycle_at(base + k * l.cycle_time + HOLD_ENTRY2_NS);
    fall = gates.cycle_at(base + k * l.cycle_time + HOLD_FALL_NS);
    if (staged + SELECT_TO_BEAT <= rise && st.t_start >= entry2) begin
      kept++;
      if (tclass == 0) kept_class0++;
      if (st.t_start <= fall + SELECT_TO_BEAT) at_fall++;
      if (kept <= 5)
        $display("lag_hold_release: frame id %0d of class %0d staged by cycle %0d, hold rose at %0d and fell at %0d, first beat at %0d",
                 st.id, tclass, staged, rise, fall, st.t_start);
    end
  end
  $display("FIGURE lag_hold_release %0d frames sent (%0d of class 0), %0d first beats checked, %0d waiting at a hold rise and offered after entry 2 began (%0d of class 0), %0d of them offered as the hold fell, %0d past their close or with the gate closed, %0d under hold",
           sent, class0_sent, checked, kept, kept_class0, at_fall, late, under_hold);
  check(checked == sent, $sformatf(
        "%0d of %0d frames left port %0d while its list ran", checked, sent, HOLD_PORT));
  check(kept >= HOLD_KEPT_MIN, $sformatf(
        "only %0d frames were waiting at a hold rise and offered after entry 2 began, too few to mean anything",
        kept));
  check(under_hold == 0, $sformatf("%0d preemptable first beats offered with hold_req_o high",
                                   under_hold));
  check(late == 0, $sformatf(
        "%0d of %0d frames had their first beat offered with a closed gate or a wire time past the close",
        late, checked));
  tx_paced[HOLD_PORT] = 0;
  preempt_active[HOLD_PORT] = 1;
  finish_traffic();
endtask

task run_txorder_test(string name);
  case (name)
    "inactive_express_first": test_inactive_express_first();
    "mgmt_express_order": test_mgmt_express_order();
    "lag_close_1g": test_lag_close(0);
    "lag_close_2g5": test_lag_close(1);
    "lag_hold_release": test_lag_hold_release();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
