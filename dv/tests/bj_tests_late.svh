// First beats kept back past the 4 cycles of the check at selection

localparam int LATE_HOLD_PORT = 1;
localparam int LATE_INACTIVE_PORT = 2;
localparam int LATE_SET_PORT = 3;
localparam int LATE_PRE_LOW = 2;
localparam int LATE_PRE_HIGH = 3;
localparam int LATE_EXP_LOW = 6;
localparam int LATE_EXP_HIGH = 7;
localparam int LATE_HOLD_ROUNDS = 16;
localparam int LATE_INACTIVE_ROUNDS = 16;
localparam int LATE_SET_ROUNDS = 20;
localparam int LATE_MIN = 3;
localparam int LATE_RECHECK_NS = 10;
localparam int LATE_SET_BAND = 8;

int late_class_of[int];
longint late_write_lead = 1;
longint late_skip_from[NUM_NET_PORTS][$];
longint late_skip_to[NUM_NET_PORTS][$];
int late_waited;

// A register write whose handshake should come in cycle target, using the lead of the last one
task late_write(int addr, logic [31:0] data, longint target, output longint t_handshake);
  longint issued;
  while (cycle < target - late_write_lead) wait_cycles(1);
  issued = cycle;
  reg_write_timed(addr, data, 4'hF, t_handshake);
  late_write_lead = t_handshake - issued;
endtask

// SW_HOLD set or cleared; shown is the first cycle hold_req_o shows it
task late_hold(int p, bit hold, longint target, output longint shown);
  logic [31:0] value;
  longint t;
  value = model.port_reg(p, PREG_CTRL);
  value[8] = hold;
  late_write(port_addr(p, PREG_CTRL), value, target - 2, t);
  shown = t + 2;
endtask

function bit late_lag_applies(int p, int side, longint t);
  if (side == SIDE_EXP) return 1;
  return gates.active_at[p].exists(t - 1) && !gates.active_at[p][t-1] && !gates.active_at[p][t];
endfunction

// A first beat may go out in cycle t from the fifth cycle after its selection
function bit late_fits(int p, int side, int tclass, longint w, longint t);
  if (!gates.states_at[p].exists(t) || !gates.states_at[p][t][tclass]) return 0;
  if (side == SIDE_PRE && gates.hold_at[p][t]) return 0;
  if (!late_lag_applies(p, side, t)) return 1;
  return gates.ttc_at[p][tclass].exists(t - 3) && gates.ttc_at[p][tclass][t-3] >= w + LATE_RECHECK_NS;
endfunction

function bj_frame late_frame(int p, int octets, int tclass);
  bj_frame f;
  f = sent_size_frame(octets, p, tclass);
  late_class_of[f.id] = tclass;
  send(sched_source(p), SIDE_EXP, f);
  return f;
endfunction

// One round. The low frame x was queued beside the high frame y, whose gate was closed while
// x could be selected. When x was selected before the hold or the close, it was still selected
// when both gates opened, so it leaves ahead of y; a frame selected afresh would be y. Returns
// 1 for such a round, after checking x against the rule from the release on.
function bit late_round(string label, int p, int side, int round, bj_frame x, bj_frame y,
                        longint kept_from, longint from, longint stop_at, output longint lag);
  bj_tx_start sx;
  bj_tx_start sy;
  int tclass;
  longint w;
  longint fit;
  longint t;
  lag = -1;
  sx = start_of(p, x.id);
  sy = start_of(p, y.id);
  check(sx != null, $sformatf(
        "%s round %0d: frame id %0d still kept back at cycle %0d, through the window it fits after its release at %0d",
        label, round, x.id, stop_at, from));
  check(sy != null, $sformatf("%s round %0d: frame id %0d of the higher class never left by cycle %0d",
                              label, round, y.id, stop_at));
  check(sx.side == side && sy.side == side, $sformatf("%s round %0d: frames left on sides %0d and %0d",
                                                      label, round, sx.side, sy.side));
  tclass = late_class_of[x.id];
  w = wire_ns(p, sx.octets);
  t = sx.t_start;
  if (t < kept_from || t > sy.t_start) begin
    $display("%s: round %0d frame of %0d ns offered at cycle %0d, %s", label, round, w, t,
             (t < kept_from) ? "before the hold or close" : "after the higher class frame");
    return 0;
  end
  check(t >= from, $sformatf("%s round %0d: frame offered at cycle %0d, before its release at %0d",
                             label, round, t, from));
  fit = -1;
  for (longint u = from; u <= stop_at && fit < 0; u++) if (late_fits(p, side, tclass, w, u)) fit = u;
  $display("%s: round %0d frame of %0d octets (W %0d ns) kept back, released at cycle %0d, fits from %0d, offered at %0d with %0d ns to close",
           label, round, sx.octets, w, from, fit, t, gates.ttc_at[p][tclass][t]);
  check(gates.states_at[p][t][tclass], $sformatf(
        "%s round %0d: frame kept back was offered at cycle %0d with its gate closed", label, round, t));
  check(gates.ttc_at[p][tclass][t] >= w, $sformatf(
        "%s round %0d: frame of %0d octets kept back was offered at cycle %0d with %0d ns to close, its wire time is %0d ns",
        label, round, sx.octets, t, gates.ttc_at[p][tclass][t], w));
  check(gates.ttc_at[p][tclass][t-3] >= w + LATE_RECHECK_NS, $sformatf(
        "%s round %0d: frame kept back was offered at cycle %0d with %0d ns to close 3 cycles before, it needs %0d",
        label, round, t, gates.ttc_at[p][tclass][t-3], w + LATE_RECHECK_NS));
  check(fit >= 0 && t == fit, $sformatf(
        "%s round %0d: frame kept back fits from cycle %0d and was offered at %0d", label, round, fit, t));
  lag = fit - from;
  return 1;
endfunction

// Every first beat on the port: gate open and, under length-aware gating, the wire done by the
// close. Starts inside a skipped band are counted apart.
task late_check_starts(string label, int p, longint from, longint stop_at, output int checked,
                       output int skipped);
  checked = 0;
  skipped = 0;
  foreach (tx_starts[p][i]) begin
    bj_tx_start st;
    int tclass;
    bit skip;
    longint w;
    st = tx_starts[p][i];
    if (st.t_start < from || st.t_start >= stop_at) continue;
    skip = 0;
    foreach (late_skip_from[p][k])
      if (st.t_start >= late_skip_from[p][k] && st.t_start <= late_skip_to[p][k]) skip = 1;
    if (skip) begin
      skipped++;
      continue;
    end
    check(late_class_of.exists(st.id), $sformatf("%s: port %0d sent frame id %0d of no round", label,
                                                 p, st.id));
    tclass = late_class_of[st.id];
    w = wire_ns(p, st.octets);
    check(gates.states_at[p].exists(st.t_start) && gates.states_at[p][st.t_start][tclass], $sformatf(
          "%s: port %0d class %0d frame offered at cycle %0d with its gate closed", label, p, tclass,
          st.t_start));
    if (late_lag_applies(p, st.side, st.t_start))
      check(gates.ttc_at[p][tclass][st.t_start] >= w, $sformatf(
            "%s: port %0d class %0d frame of %0d octets offered at cycle %0d with %0d ns to close, wire time %0d ns",
            label, p, tclass, st.octets, st.t_start, gates.ttc_at[p][tclass][st.t_start], w));
    checked++;
  end
endtask

task late_phase_end(string label, int p, longint from, int late, int rounds);
  int checked;
  int skipped;
  wait_quiet();
  check(sb.outstanding == 0, $sformatf("%s: %0d frames still expected", label, sb.outstanding));
  late_check_starts(label, p, from, cycle, checked, skipped);
  check_idle();
  $display("FIGURE lag_late_offer %s %0d of %0d rounds reached the late release, %0d of them waited for a later window, %0d first beats checked, %0d at a time set unchecked",
           label, late, rounds, late_waited, checked, skipped);
  check(late >= LATE_MIN, $sformatf("%s: only %0d of %0d rounds kept a selected frame back", label,
                                    late, rounds));
endtask

// Phase 1. Preemption is inactive, so the preemptable side applies length-aware gating. Class
// 2 opens at 2,000 ns into the cycle and we raise SW_HOLD a few cycles after its opening, where
// a frame waiting for it is selected. The hold is cleared near the end of that window, mostly
// with less time to close than the frame's wire time. Unless it fits what is left, the frame
// must wait for class 2 to open again at 4,500 ns, and it leaves ahead of the class 3 frame
// that waited beside it.
task late_hold_phase(longint base, bj_gate_list l, output int late);
  int p;
  p = LATE_HOLD_PORT;
  late = 0;
  late_waited = 0;
  for (int k = 0; k < LATE_HOLD_ROUNDS; k++) begin
    longint c0;
    longint open;
    longint rise;
    longint fall;
    longint lag;
    longint w;
    longint to_close;
    int octets;
    bj_frame x;
    bj_frame y;
    c0 = base + k * l.cycle_time;
    while (cycle < gates.cycle_at(c0) + 2) wait_cycles(1);
    octets = rnd_range(700, 1200);
    x = late_frame(p, octets, LATE_PRE_LOW);
    y = late_frame(p, rnd_range(64, 120), LATE_PRE_HIGH);
    w = wire_ns(p, octets);
    open = gates.cycle_at(c0 + 2000);
    late_hold(p, 1, open + 2 + k % 8, rise);
    // Mostly shorter than the wire time, and now and then up to 32 ns longer, on either side of
    // the 10 ns the check after release needs
    to_close = (k % 4 == 3) ? rnd_range(w, w + LAG_MARGIN_NS - 1) : rnd_range(40, w - 1);
    late_hold(p, 0, gates.cycle_at(c0 + 4000 - to_close), fall);
    while (cycle < gates.cycle_at(c0 + l.cycle_time) - 10) wait_cycles(10);
    if (late_round("software hold", p, SIDE_PRE, k, x, y, rise, fall, cycle, lag)) begin
      late++;
      if (lag > 0) late_waited++;
    end
  end
endtask

// Phase 2. Preemption is active when class 2 opens for 250 ns at 2,000 ns into the cycle, so
// the frame waiting for it is selected without a length check. SW_HOLD keeps its first beat
// back, preemption goes inactive, and the hold is cleared while the window is still open and
// too short. The frame must wait for the window at 2,750 ns.
task late_inactive_phase(longint base, bj_gate_list l, output int late);
  int p;
  p = LATE_INACTIVE_PORT;
  late = 0;
  late_waited = 0;
  for (int k = 0; k < LATE_INACTIVE_ROUNDS; k++) begin
    longint c0;
    longint open;
    longint rise;
    longint fall;
    longint lag;
    bj_frame x;
    bj_frame y;
    c0 = base + k * l.cycle_time;
    while (cycle < gates.cycle_at(c0) + 2) wait_cycles(1);
    preempt_active[p] = 1;
    x = late_frame(p, rnd_range(700, 1200), LATE_PRE_LOW);
    y = late_frame(p, rnd_range(64, 120), LATE_PRE_HIGH);
    open = gates.cycle_at(c0 + 2000);
    late_hold(p, 1, open - 1 + k % 8, rise);
    while (cycle < rise + 8) wait_cycles(1);
    preempt_active[p] = 0;
    late_hold(p, 0, open + rnd_range(40, 60), fall);
    while (cycle < gates.cycle_at(c0 + l.cycle_time) - 10) wait_cycles(10);
    if (late_round("preemption going inactive", p, SIDE_PRE, k, x, y, rise, fall, cycle, lag)) begin
      late++;
      if (lag > 0) late_waited++;
    end
  end
  preempt_active[p] = 1;
endtask

// Phase 3. Class 6 opens at 5,000 ns into the cycle with class 7 closed, and a TIME_CTRL.SET
// lands a few cycles after its opening, where the class 6 frame waiting for it is selected.
// The SET stops the list and leaves the admin states, with classes 6 and 7 closed, until a new
// list starts. Its entry 0 opens class 6 for 300 ns, shorter than the frame, and the frame must
// wait for the window at 500 ns.
task late_set_phase(longint base, bj_gate_list l, output int late);
  int p;
  longint cct;
  bj_frame x;
  bj_frame y;
  p = LATE_SET_PORT;
  late = 0;
  late_waited = 0;
  cct = base;
  for (int k = 0; k < LATE_SET_ROUNDS; k++) begin
    longint open;
    longint t_request;
    longint next;
    longint set_at;
    longint band_to;
    longint lag;
    while (cycle < gates.cycle_at(cct + 3000) + 2) wait_cycles(1);
    x = late_frame(p, rnd_range(1000, 1200), LATE_EXP_LOW);
    y = late_frame(p, rnd_range(64, 120), LATE_EXP_HIGH);
    reg_write(REG_TIME_SET_FRAC, 0);
    reg_write(REG_TIME_SET_NS, 0);
    reg_write(REG_TIME_SET_SEC_LO, k + 1);
    reg_write(REG_TIME_SET_SEC_HI, 0);
    open = gates.cycle_at(cct + 5000);

    // The counter shows the set value 3 cycles after the handshake
    late_write(REG_TIME_CTRL, 32'h2, open - 5 + k % 10, set_at);
    gates.add_fixed(p, set_at + 3, 8'h3F);
    band_to = set_at + LATE_SET_BAND;
    if (cycle + 2 > band_to) band_to = cycle + 2;
    late_skip_from[p].push_back(set_at - 1);
    late_skip_to[p].push_back(band_to);
    wait_cycles(20);
    raw_set(gate_addr(p, GREG_STATUS), 1 << GATE_STATUS_CONFIG_ERR);
    gate_request(p, l, longint'(k + 1) * NS_PER_SECOND, t_request);
    gate_change_time(p, t_request, next);
    check(next >= longint'(k + 1) * NS_PER_SECOND &&
            (next - longint'(k + 1) * NS_PER_SECOND) % l.cycle_time == 0, $sformatf(
          "port %0d CCT %0d ns after the time set is not a cycle start of the new time line", p, next));
    void'(gates.add_list(p, l, next));
    $display("time set: round %0d class 6 opened at cycle %0d, SET handshake at %0d, new list from cycle %0d",
             k, open, set_at, gates.cycle_at(next));
    while (cycle < gates.cycle_at(next + 3000)) wait_cycles(10);
    if (late_round("time set", p, SIDE_EXP, k, x, y, band_to + 1, gates.cycle_at(next), cycle, lag))
    begin
      late++;
      if (lag > 0) late_waited++;
    end
    cct = next;
  end
endtask

task test_lag_late_offer();
  bj_gate_list hold_list;
  bj_gate_list inactive_list;
  bj_gate_list set_list;
  longint base;
  longint from;
  int late;
  int phases;
  sched_setup();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  if (!$value$plusargs("LATE_PHASES=%d", phases)) phases = 7;
  reg_write(port_addr(LATE_HOLD_PORT, PREG_PREEMPT), 32'h0C);
  reg_write(port_addr(LATE_INACTIVE_PORT, PREG_PREEMPT), 32'h0C);

  // Classes 2 and 3 on ports 1 and 2, both closed, class 2 alone, both closed, both open
  hold_list = make_list('{2000, 2000, 500, 1500}, '{8'hF3, 8'hF7, 8'hF3, 8'hFF},
                        '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET, GATE_OP_SET}, 0);
  inactive_list = make_list('{2000, 250, 500, 2000}, '{8'hF3, 8'hF7, 8'hF3, 8'hFF},
                            '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET, GATE_OP_SET}, 0);
  if (phases & 3) begin
    preempt_active[LATE_HOLD_PORT] = 0;
    gate_start_all('{LATE_HOLD_PORT, LATE_INACTIVE_PORT}, '{hold_list, inactive_list}, base);
    gates.ttc_classes[LATE_HOLD_PORT] = (1 << LATE_PRE_LOW) | (1 << LATE_PRE_HIGH);
    gates.ttc_classes[LATE_INACTIVE_PORT] = (1 << LATE_PRE_LOW) | (1 << LATE_PRE_HIGH);
    from = gates.cycle_at(base);
    if (phases & 1) begin
      late_hold_phase(base, hold_list, late);
      late_phase_end("software hold", LATE_HOLD_PORT, from, late, LATE_HOLD_ROUNDS);
    end
    preempt_active[LATE_HOLD_PORT] = 1;
    if (phases & 2) begin
      longint start;
      start = gates.now_ns(cycle) + 4000;
      if (start < base) start = base;
      start = base + (start - base + inactive_list.cycle_time - 1) / inactive_list.cycle_time *
          inactive_list.cycle_time;
      late_inactive_phase(start, inactive_list, late);
      late_phase_end("preemption going inactive", LATE_INACTIVE_PORT, from, late,
                     LATE_INACTIVE_ROUNDS);
    end
    gate_stop(LATE_HOLD_PORT);
    gate_stop(LATE_INACTIVE_PORT);
  end

  // Classes 6 and 7 on port 3: class 6 alone for 300 ns, both closed, both open, both closed,
  // class 6 alone, both closed. The admin states close both.
  set_list = make_list('{300, 200, 2500, 2000, 2000, 500},
                       '{8'h7F, 8'h3F, 8'hFF, 8'h3F, 8'h7F, 8'h3F},
                       '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET, GATE_OP_SET, GATE_OP_SET,
                         GATE_OP_SET}, 0);
  if (phases & 4) begin
    gate_start_all('{LATE_SET_PORT}, '{set_list}, base);
    gates.ttc_classes[LATE_SET_PORT] = (1 << LATE_EXP_LOW) | (1 << LATE_EXP_HIGH);
    from = gates.cycle_at(base);
    while (cycle < from + 10) wait_cycles(10);
    raw_set(gate_addr(LATE_SET_PORT, GREG_ADMIN_STATES), 8'h3F);
    late_set_phase(base, set_list, late);
    late_phase_end("time set", LATE_SET_PORT, from, late, LATE_SET_ROUNDS);
    gate_stop(LATE_SET_PORT);
  end
  finish_traffic();
endtask
