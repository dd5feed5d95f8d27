// Express frames beside a kept-back preemptable frame, preemption inactive

localparam int BLOCKED_PORT = 5;
localparam int BLOCKED_SOURCE = 6;
localparam int BLOCKED_PRE_CLASS = 0;
localparam int BLOCKED_EXP_CLASS = 7;
localparam int BLOCKED_ROUNDS_SHORT = 6;
localparam int BLOCKED_ROUNDS_LONG = 6;
localparam int BLOCKED_SHORT_OCTETS = 681;
localparam int BLOCKED_LONG_OCTETS = 2906;
localparam int BLOCKED_EXP_OCTETS = 147;
localparam int BLOCKED_EXP_LOW = 64;
localparam int BLOCKED_EXP_HIGH = 200;
localparam longint BLOCKED_ADVANCE_NS = 1000;
localparam longint BLOCKED_ARRIVAL_NS = 100;
localparam longint BLOCKED_ARRIVAL_SPREAD_NS = 50;
localparam longint BLOCKED_SEND_SPREAD_NS = 300;
localparam longint BLOCKED_INACTIVE_NS = 500;
localparam longint BLOCKED_SHORT_D_NS = 14;
localparam longint BLOCKED_LONG_D_NS = 4;
localparam int BLOCKED_DRAIN_CYCLES = 3;

// Figures of one case
class bj_blocked_figures;
  int rounds;
  longint first_min = -1;
  longint first_max = -1;
  longint last_max = -1;
  longint pre_min = -1;
  longint pre_max = -1;
  longint kept_ns;
  longint after_active = -1;

  function void note_express(longint first_ns, longint last_ns);
    rounds++;
    if (first_min < 0 || first_ns < first_min) first_min = first_ns;
    if (first_ns > first_max) first_max = first_ns;
    if (last_ns > last_max) last_max = last_ns;
  endfunction

  function void note_pre(longint after_open);
    if (pre_min < 0 || after_open < pre_min) pre_min = after_open;
    if (after_open > pre_max) pre_max = after_open;
  endfunction
endclass

int blocked_class_of[int];

// Classes 0 to 3 closed, all open, hold with 0 to 3 closed, release all open, 0 to 3 closed,
// then entry 5. Class 7 is open throughout, so its time to close never runs out.
function bj_gate_list blocked_list(longint d, logic [7:0] last_states);
  return make_list('{2000, 1000 + d, 1500, 300, 200, 1500},
                   '{8'hFE, 8'hFF, 8'hF0, 8'hFF, 8'hF0, last_states},
                   '{GATE_OP_SET, GATE_OP_SET, GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET,
                     GATE_OP_SET}, BLOCKED_ADVANCE_NS);
endfunction

function longint blocked_entry_ns(bj_gate_list l, int entry);
  longint t;
  t = 0;
  for (int i = 0; i < entry; i++) t += l.interval[i];
  return t;
endfunction

function bj_frame blocked_frame(int octets, int tclass);
  bj_frame f;
  f = wire_frame(octets, BLOCKED_PORT, BLOCKED_SOURCE, tclass);
  blocked_class_of[f.id] = tclass;
  return f;
endfunction

// Last beat taken on the port before cycle t, on either side
function longint blocked_wire_free(longint t);
  longint last;
  last = -1;
  foreach (tx_starts[BLOCKED_PORT][i])
    if (tx_starts[BLOCKED_PORT][i].t_end < t && tx_starts[BLOCKED_PORT][i].t_end > last)
      last = tx_starts[BLOCKED_PORT][i].t_end;
  return last;
endfunction

// The kept-back class 0 frame must have been staged before its gate opened, and the hold must
// rise after the cycle that selects it and by the cycle its first beat would be offered
task blocked_setup_check(string label, int round, bj_frame y, longint c0, bj_gate_list l,
                         longint select_after);
  longint open;
  longint rise;
  open = gates.cycle_at(c0 + blocked_entry_ns(l, 1));
  rise = gates.cycle_at(c0 + blocked_entry_ns(l, 2) - BLOCKED_ADVANCE_NS);
  check(rx_end_cycle.exists(y.id) && rx_end_cycle[y.id] + STAGED_CYCLES < open, $sformatf(
        "%s round %0d: class 0 frame id %0d had its last beat in at cycle %0d, staged by %0d, and class 0 opened at %0d, so the round does not keep a selected frame back",
        label, round, y.id, rx_end_cycle.exists(y.id) ? rx_end_cycle[y.id] : -1,
        rx_end_cycle.exists(y.id) ? rx_end_cycle[y.id] + STAGED_CYCLES : -1, open));
  check(!gates.hold_at[BLOCKED_PORT][rise-1] && gates.hold_at[BLOCKED_PORT][rise], $sformatf(
        "%s round %0d: the schedule hold did not rise at cycle %0d", label, round, rise));
  check(rise > open + select_after && rise <= open + select_after + SELECT_TO_BEAT, $sformatf(
        "%s round %0d: class 0 opened at cycle %0d, is selected at %0d and the hold rose at %0d",
        label, round, open, open + select_after, rise));
  $display("%s: round %0d class 0 frame id %0d last beat in at cycle %0d, class 0 opened at %0d, hold rose at %0d",
           label, round, y.id, rx_end_cycle[y.id], open, rise);
endtask

// The class 7 frame of one list cycle: first beat offered and last beat taken inside entry 2,
// on the express side, with no other frame of the port on the stream meanwhile
task blocked_express_check(string label, int round, bj_frame x, longint arrival, longint c0,
                           bj_gate_list l, bj_blocked_figures fig);
  bj_tx_start st;
  longint entry2_ns;
  longint entry2;
  longint entry3;
  longint first_ns;
  longint last_ns;
  entry2_ns = c0 + blocked_entry_ns(l, 2);
  entry2 = gates.cycle_at(entry2_ns);
  entry3 = gates.cycle_at(c0 + blocked_entry_ns(l, 3));
  st = start_of(BLOCKED_PORT, x.id);
  if (st == null) begin
    longint free;
    string express_state;
    string pre_state;
    string stream_text;
    free = blocked_wire_free(cycle);
    express_state = tx_in_frame[BLOCKED_PORT][SIDE_EXP] ? "in a frame" : "idle";
    pre_state = tx_in_frame[BLOCKED_PORT][SIDE_PRE] ? "in a frame" : "idle";
    stream_text = (free < 0) ? "with no frame yet on the port" :
        $sformatf("with nothing on the stream since cycle %0d", free);
    $display("%s: round %0d class 7 frame id %0d of %0d octets sent in from cycle %0d (%0d ns into entry 2), not offered by cycle %0d; express side %s, preemptable side %s",
             label, round, x.id, x.data.size() - 4, arrival, gates.now_ns(arrival) - entry2_ns,
             cycle, express_state, pre_state);
    check(0, $sformatf(
          "%s round %0d: class 7 frame id %0d sent in from cycle %0d, %0d ns into entry 2 (cycles %0d to %0d), was still not offered at cycle %0d, %0d ns later, %s; expected its first and last beat inside entry 2",
          label, round, x.id, arrival, gates.now_ns(arrival) - entry2_ns, entry2, entry3 - 1,
          cycle, gates.now_ns(cycle) - gates.now_ns(arrival), stream_text));
  end
  first_ns = gates.now_ns(st.t_start) - entry2_ns;
  last_ns = gates.now_ns(st.t_end) - entry2_ns;
  $display("%s: round %0d class 7 frame id %0d of %0d octets sent in from cycle %0d, first beat at %0d (%0d ns into entry 2), last beat at %0d (%0d ns), entry 2 is cycles %0d to %0d",
           label, round, x.id, st.octets, arrival, st.t_start, first_ns, st.t_end, last_ns,
           entry2, entry3 - 1);
  check(st.side == SIDE_EXP, $sformatf("%s round %0d: class 7 frame left on side %0d", label,
                                       round, st.side));
  check(st.t_start >= entry2 && st.t_end < entry3, $sformatf(
        "%s round %0d: class 7 frame id %0d sent in from cycle %0d was offered at cycle %0d, %0d ns into entry 2, with its last beat taken at %0d, %0d ns into entry 2; expected both inside entry 2, cycles %0d to %0d (%0d ns)",
        label, round, x.id, arrival, st.t_start, first_ns, st.t_end, last_ns, entry2, entry3 - 1,
        l.interval[2]));
  foreach (tx_starts[BLOCKED_PORT][i]) begin
    bj_tx_start other;
    other = tx_starts[BLOCKED_PORT][i];
    if (other.id == x.id) continue;
    check(other.t_end < st.t_start || other.t_start > st.t_end, $sformatf(
          "%s round %0d: frame id %0d on side %0d (cycles %0d to %0d) overlaps the class 7 frame (cycles %0d to %0d)",
          label, round, other.id, other.side, other.t_start, other.t_end, st.t_start, st.t_end));
  end
  fig.note_express(first_ns, last_ns);
endtask

// With preemption inactive the two sides are one transmitter, so no first beat is offered
// while the other side has a frame on the stream
task blocked_one_transmitter(string label, longint from, longint stop_at);
  foreach (tx_starts[BLOCKED_PORT][i]) begin
    bj_tx_start a;
    a = tx_starts[BLOCKED_PORT][i];
    if (a.t_start < from || a.t_start >= stop_at) continue;
    foreach (tx_starts[BLOCKED_PORT][j]) begin
      bj_tx_start b;
      b = tx_starts[BLOCKED_PORT][j];
      if (b.side == a.side || b.t_start < from || b.t_start >= stop_at) continue;
      check(b.t_end < a.t_start || b.t_start > a.t_end, $sformatf(
            "%s: side %0d frame id %0d (cycles %0d to %0d) overlaps side %0d frame id %0d (cycles %0d to %0d) with preemption inactive",
            label, a.side, a.id, a.t_start, a.t_end, b.side, b.id, b.t_start, b.t_end));
    end
  end
endtask

// Case A. Preemption is inactive throughout and entry 1 lasts 1,014 ns. The class 0 frame of
// 681 octets (561 ns) passes its length check 3 cycles after class 0 opens, and the hold rises
// 14 ns after the opening, before its first beat. The class 7 frame comes 100 ns into the hold
// entry. The class 0 frame fits the 300 ns release window no better than 0 ns, so it waits
// for entry 5 and must start there within the 4 cycles that follow its own check.
task blocked_short_case(longint base, bj_gate_list l, bj_blocked_figures fig);
  string label;
  longint from;
  label = "kept back by the hold";
  from = gates.cycle_at(base);
  for (int k = 0; k < BLOCKED_ROUNDS_SHORT; k++) begin
    longint c0;
    longint arrival;
    longint open5;
    longint t;
    longint w;
    bj_frame x;
    bj_frame y;
    bj_tx_start st;
    c0 = base + k * l.cycle_time;
    while (cycle < gates.cycle_at(c0) - 40) wait_cycles(1);
    y = blocked_frame(BLOCKED_SHORT_OCTETS, BLOCKED_PRE_CLASS);
    send(BLOCKED_SOURCE, SIDE_PRE, y, gates.cycle_at(c0 + rnd_range(0, BLOCKED_SEND_SPREAD_NS)));
    x = blocked_frame((k == 0) ? BLOCKED_EXP_OCTETS : rnd_range(BLOCKED_EXP_LOW, BLOCKED_EXP_HIGH),
                      BLOCKED_EXP_CLASS);
    arrival = gates.cycle_at(c0 + blocked_entry_ns(l, 2) + BLOCKED_ARRIVAL_NS +
                             ((k == 0) ? 0 : rnd_range(0, BLOCKED_ARRIVAL_SPREAD_NS)));
    send(BLOCKED_SOURCE, SIDE_EXP, x, arrival);
    while (cycle < gates.cycle_at(c0 + l.cycle_time) - 20) wait_cycles(10);

    blocked_setup_check(label, k, y, c0, l, LAG_PIPE);
    blocked_express_check(label, k, x, arrival, c0, l, fig);

    // The class 0 frame in the first window it fits, by its own check 3 cycles before
    st = start_of(BLOCKED_PORT, y.id);
    open5 = gates.cycle_at(c0 + blocked_entry_ns(l, 5));
    check(st != null, $sformatf(
          "%s round %0d: class 0 frame id %0d not sent by cycle %0d, expected in entry 5 from cycle %0d",
          label, k, y.id, cycle, open5));
    t = st.t_start;
    w = wire_ns(BLOCKED_PORT, st.octets);
    $display("%s: round %0d class 0 frame offered at cycle %0d, %0d cycles after entry 5 opened, %0d ns to close against %0d ns on the wire",
             label, k, t, t - open5, gates.ttc_at[BLOCKED_PORT][BLOCKED_PRE_CLASS][t], w);
    check(st.side == SIDE_PRE, $sformatf("%s round %0d: class 0 frame left on side %0d", label, k,
                                         st.side));
    check(t >= open5 + LAG_PIPE && t <= open5 + LAG_PIPE + SELECT_TO_BEAT, $sformatf(
          "%s round %0d: class 0 frame offered at cycle %0d, %0d cycles after entry 5 opened at %0d; it fits from 3 cycles after the opening and must start within 4 more",
          label, k, t, t - open5, open5));
    check(gates.states_at[BLOCKED_PORT][t][BLOCKED_PRE_CLASS] && !gates.hold_at[BLOCKED_PORT][t],
          $sformatf("%s round %0d: class 0 frame offered at cycle %0d with its gate closed or under hold",
                    label, k, t));
    check(gates.ttc_at[BLOCKED_PORT][BLOCKED_PRE_CLASS][t-LAG_PIPE] >= w + LATE_RECHECK_NS &&
            gates.ttc_at[BLOCKED_PORT][BLOCKED_PRE_CLASS][t] >= w, $sformatf(
          "%s round %0d: class 0 frame of %0d ns offered at cycle %0d with %0d ns to close, %0d ns 3 cycles before",
          label, k, w, t, gates.ttc_at[BLOCKED_PORT][BLOCKED_PRE_CLASS][t],
          gates.ttc_at[BLOCKED_PORT][BLOCKED_PRE_CLASS][t-LAG_PIPE]));
    fig.note_pre(t - open5);
  end
  blocked_one_transmitter(label, from, cycle);
endtask

// Case B. Preemption is active when class 0 opens, so the class 0 frame of 2,906 octets
// (2,341 ns) is selected at the opening without a length check, and the hold rises 4 ns later.
// Preemption goes inactive 500 ns after the opening and stays inactive. No class 0 window is
// long enough for the frame, so it must stay back, while a class 7 frame comes 100 ns into
// each hold entry. At the end preemption goes active again and the frame drains.
task blocked_long_case(longint base, bj_gate_list l, bj_blocked_figures fig);
  string label;
  longint c1;
  longint open1;
  longint t_inactive;
  longint t_active;
  longint limit;
  longint t;
  bj_frame y;
  bj_tx_start st;
  label = "kept back with preemption going inactive";

  // The frame arrives after the release window closes and is staged while class 0 is closed
  while (cycle < gates.cycle_at(base + blocked_entry_ns(l, 4)) - 40) wait_cycles(1);
  y = blocked_frame(BLOCKED_LONG_OCTETS, BLOCKED_PRE_CLASS);
  send(BLOCKED_SOURCE, SIDE_PRE, y,
       gates.cycle_at(base + blocked_entry_ns(l, 4) + rnd_range(0, BLOCKED_SEND_SPREAD_NS)));

  c1 = base + l.cycle_time;
  open1 = gates.cycle_at(c1 + blocked_entry_ns(l, 1));
  while (cycle < gates.cycle_at(c1 + blocked_entry_ns(l, 1) + BLOCKED_LONG_D_NS +
                                BLOCKED_INACTIVE_NS))
    wait_cycles(1);
  preempt_active[BLOCKED_PORT] = 0;
  t_inactive = cycle;
  blocked_setup_check(label, 0, y, c1, l, 0);
  check(gates.active_at[BLOCKED_PORT][open1-1] && gates.active_at[BLOCKED_PORT][open1], $sformatf(
        "%s: preemption was not active when class 0 opened at cycle %0d", label, open1));
  $display("%s: preemption inactive from cycle %0d", label, t_inactive);

  for (int k = 1; k <= BLOCKED_ROUNDS_LONG; k++) begin
    longint c0;
    longint arrival;
    bj_frame x;
    c0 = base + k * l.cycle_time;
    while (cycle < gates.cycle_at(c0 + blocked_entry_ns(l, 2)) - 40) wait_cycles(1);
    x = blocked_frame(rnd_range(BLOCKED_EXP_LOW, BLOCKED_EXP_HIGH), BLOCKED_EXP_CLASS);
    arrival = gates.cycle_at(c0 + blocked_entry_ns(l, 2) + BLOCKED_ARRIVAL_NS +
                             ((k == 1) ? 0 : rnd_range(0, BLOCKED_ARRIVAL_SPREAD_NS)));
    send(BLOCKED_SOURCE, SIDE_EXP, x, arrival);
    while (cycle < gates.cycle_at(c0 + l.cycle_time) - 20) wait_cycles(10);
    blocked_express_check(label, k, x, arrival, c0, l, fig);
    check(start_of(BLOCKED_PORT, y.id) == null && !tx_in_frame[BLOCKED_PORT][SIDE_PRE], $sformatf(
          "%s round %0d: the class 0 frame of %0d ns on the wire started with preemption inactive, and no class 0 window is longer than %0d ns",
          label, k, wire_ns(BLOCKED_PORT, BLOCKED_LONG_OCTETS), l.interval[1]));
  end
  blocked_one_transmitter(label, gates.cycle_at(base), cycle);

  // Preemption active again: the frame goes with its gate open and the hold low
  preempt_active[BLOCKED_PORT] = 1;
  t_active = cycle;
  fig.kept_ns = gates.now_ns(t_active) - gates.now_ns(t_inactive);
  limit = gates.cycle_at(gates.now_ns(cycle) + BLOCKED_DRAIN_CYCLES * l.cycle_time);
  while (cycle < limit && start_of(BLOCKED_PORT, y.id) == null) wait_cycles(10);
  st = start_of(BLOCKED_PORT, y.id);
  check(st != null, $sformatf(
        "%s: class 0 frame id %0d still not sent at cycle %0d, preemption active again since %0d",
        label, y.id, cycle, t_active));
  t = st.t_start;
  $display("%s: preemption active again at cycle %0d, class 0 frame offered at %0d", label,
           t_active, t);
  check(t > t_active, $sformatf(
        "%s: class 0 frame offered at cycle %0d, before preemption went active again at %0d",
        label, t, t_active));
  check(gates.states_at[BLOCKED_PORT][t][BLOCKED_PRE_CLASS] && !gates.hold_at[BLOCKED_PORT][t],
        $sformatf("%s: class 0 frame offered at cycle %0d with its gate closed or under hold",
                  label, t));
  fig.after_active = t - t_active;
endtask

task test_inactive_blocked_express();
  bj_gate_list short_list;
  bj_gate_list long_list;
  bj_blocked_figures short_fig;
  bj_blocked_figures long_fig;
  longint base;
  int cases;
  sched_setup();
  record_starts = 1;
  record_rx_end = 1;
  tx_paced[BLOCKED_PORT] = 1;
  if (!$value$plusargs("BLOCKED_CASES=%d", cases)) cases = 3;
  reg_write(port_addr(BLOCKED_PORT, PREG_PREEMPT), 32'h0F);
  short_fig = new();
  long_fig = new();

  short_list = blocked_list(BLOCKED_SHORT_D_NS, 8'hFF);
  if (cases & 1) begin
    preempt_active[BLOCKED_PORT] = 0;
    gate_start_all('{BLOCKED_PORT}, '{short_list}, base);
    gates.ttc_classes[BLOCKED_PORT] = (1 << BLOCKED_PRE_CLASS) | (1 << BLOCKED_EXP_CLASS);
    $display("inactive_blocked_express: case A list of %0d ns from cycle %0d", short_list.cycle_time,
             gates.cycle_at(base));
    blocked_short_case(base, short_list, short_fig);
    gate_stop(BLOCKED_PORT);
    preempt_active[BLOCKED_PORT] = 1;
  end

  long_list = blocked_list(BLOCKED_LONG_D_NS, 8'hF0);
  if (cases & 2) begin
    wait_quiet();
    gate_start_all('{BLOCKED_PORT}, '{long_list}, base);
    gates.ttc_classes[BLOCKED_PORT] = (1 << BLOCKED_PRE_CLASS) | (1 << BLOCKED_EXP_CLASS);
    $display("inactive_blocked_express: case B list of %0d ns from cycle %0d", long_list.cycle_time,
             gates.cycle_at(base));
    blocked_long_case(base, long_list, long_fig);
    gate_stop(BLOCKED_PORT);
  end

  $display("FIGURE inactive_blocked_express case A: %0d class 7 frames inside entry 2, first beats %0d to %0d ns and last beats by %0d ns into it, class 0 offered %0d to %0d cycles after entry 5 opened; case B: %0d class 7 frames inside entry 2, first beats %0d to %0d ns and last beats by %0d ns into it, class 0 kept back %0d ns with preemption inactive and offered %0d cycles after it went active",
           short_fig.rounds, short_fig.first_min, short_fig.first_max, short_fig.last_max,
           short_fig.pre_min, short_fig.pre_max, long_fig.rounds, long_fig.first_min,
           long_fig.first_max, long_fig.last_max, long_fig.kept_ns, long_fig.after_active);
  check(short_fig.rounds + long_fig.rounds > 0, "no case ran");
  tx_paced[BLOCKED_PORT] = 0;
  finish_traffic();
endtask

task run_inactive_test(string name);
  case (name)
    "inactive_blocked_express": test_inactive_blocked_express();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
