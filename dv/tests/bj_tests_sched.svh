// Scheduled traffic and transmission selection

localparam int REG_GATE_PORT = 16'h2000;
localparam int GATE_STRIDE = 16'h80;
localparam int GREG_CTRL = 8'h00;
localparam int GREG_ADMIN_STATES = 8'h04;
localparam int GREG_LIST_LENGTH = 8'h08;
localparam int GREG_CYCLE_TIME = 8'h0C;
localparam int GREG_CYCLE_EXT = 8'h10;
localparam int GREG_BASE_NS = 8'h14;
localparam int GREG_STATUS = 8'h20;
localparam int GREG_CHANGE_NS = 8'h30;
localparam int GREG_HOLD_ADVANCE = 8'h3C;
localparam int REG_GATE_SETUP_LEAD = 16'h2400;
localparam int REG_GATE_ENGINE_STATUS = 16'h2404;
localparam int PREG_CBS_ENABLE = 8'h14;
localparam int PREG_IDLE_SLOPE = 8'hC0;
localparam int TBL_TARGET_GCL = 3;
localparam int GATE_STATUS_PENDING = 0;
localparam int GATE_STATUS_RUNNING = 1;
localparam int GATE_STATUS_CONFIG_ERR = 2;
localparam int GATE_STATUS_LOCKED = 3;
localparam int GATE_STATUS_SCHEDULED = 5;
localparam int CCT_CYCLES_MAX = 25000;
localparam int STEP_CYCLES_MAX = 10500;
localparam longint STEP_RESTART_NS = 65536;

// Classes of the scheduled tests: one express and one preemptable class per port
localparam int SCHED_EXP_CLASS = 6;
localparam int SCHED_PRE_CLASS = 2;
localparam int SELECT_TO_BEAT = 4;
localparam int LAG_PIPE = 3;
localparam int LAG_MARGIN_NS = 32;

function int gate_addr(int p, int off);
  return REG_GATE_PORT + GATE_STRIDE * p + off;
endfunction

// Registers the reference model does not hold, checked for OKAY only
task raw_write(int addr, logic [31:0] data, output longint t_handshake);
  bj_axil_cmd c;
  c = new_cmd(1, addr, data, 4'hF);
  axil_access(c);
  check(c.resp == RESP_OKAY, $sformatf("write 0x%04x <= 0x%08x refused", addr, data));
  t_handshake = c.t_handshake;
endtask

task raw_set(int addr, logic [31:0] data);
  longint t;
  raw_write(addr, data, t);
endtask

task raw_read(int addr, output logic [31:0] data);
  bj_axil_cmd c;
  c = new_cmd(0, addr, 0, 0);
  axil_access(c);
  check(c.resp == RESP_OKAY, $sformatf("read 0x%04x refused", addr));
  data = c.data;
endtask

// One admin list entry through the table registers
task gcl_write(int p, int entry, longint interval, logic [7:0] states, int op);
  logic [31:0] value;
  raw_set(REG_TBL_WDATA, 32'(interval));
  raw_set(REG_TBL_WDATA + 4, {22'b0, 2'(op), states});
  raw_set(REG_TBL_WDATA + 8, 0);
  raw_set(REG_TBL_INDEX, p * 256 + entry);
  raw_set(REG_TBL_CMD, {26'b0, 2'(TBL_OP_WRITE), 4'(TBL_TARGET_GCL)});
  for (int n = 0;; n++) begin
    raw_read(REG_TBL_CMD, value);
    if (!value[8]) break;
    check(n < 2000, "gate list write stays BUSY");
  end
  check(!value[9], $sformatf("gate list write of port %0d entry %0d failed", p, entry));
endtask

task gcl_load(int p, bj_gate_list l);
  foreach (l.interval[i]) gcl_write(p, i, l.interval[i], l.states[i], l.op[i]);
endtask

function longint time_now_ns();
  return gates.now_ns(cycle);
endfunction

// Admin parameters, then CONFIG_CHANGE; returns the handshake of the request
task gate_request(int p, bj_gate_list l, longint base, output longint t_request);
  raw_set(gate_addr(p, GREG_LIST_LENGTH), l.length());
  raw_set(gate_addr(p, GREG_CYCLE_TIME), 32'(l.cycle_time));
  raw_set(gate_addr(p, GREG_CYCLE_EXT), 0);
  raw_set(gate_addr(p, GREG_BASE_NS), 32'(base % NS_PER_SECOND));
  raw_set(gate_addr(p, GREG_BASE_NS + 4), 32'(base / NS_PER_SECOND));
  raw_set(gate_addr(p, GREG_BASE_NS + 8), 0);
  raw_set(gate_addr(p, GREG_HOLD_ADVANCE), 32'(l.hold_advance));
  raw_write(gate_addr(p, GREG_CTRL), 32'h3, t_request);
endtask

// Wait for the engine to publish the config change time, at most 25,000 cycles
task gate_change_time(int p, longint t_request, output longint cct);
  logic [31:0] status;
  logic [31:0] ns;
  logic [31:0] sec;
  forever begin
    raw_read(gate_addr(p, GREG_STATUS), status);
    check(status[GATE_STATUS_PENDING], $sformatf("port %0d change not pending", p));
    check(!status[GATE_STATUS_CONFIG_ERR], $sformatf("port %0d change refused", p));
    if (status[GATE_STATUS_SCHEDULED]) break;
    check(cycle - t_request <= CCT_CYCLES_MAX + 50, $sformatf(
          "port %0d change time still unknown %0d cycles after the request", p,
          cycle - t_request));
    wait_cycles(50);
  end
  raw_read(gate_addr(p, GREG_CHANGE_NS), ns);
  raw_read(gate_addr(p, GREG_CHANGE_NS + 4), sec);
  cct = longint'(sec) * NS_PER_SECOND + ns;
endtask

// Start lists on ports that run none. Every list loads first, then all are requested with one
// base time far enough ahead to be their CCT.
task gate_start_all(int ports[$], bj_gate_list lists[$], output longint base);
  longint t_request[$];
  foreach (ports[i]) gcl_load(ports[i], lists[i]);
  base = (time_now_ns() / 1000 + 110) * 1000;
  foreach (ports[i]) begin
    longint t;
    gate_request(ports[i], lists[i], base, t);
    t_request.push_back(t);
    gates.add_fixed(ports[i], t + 1, 8'hFF);
    void'(gates.add_list(ports[i], lists[i], base));
    gates.watched[ports[i]] = 1;
    gates.ttc_classes[ports[i]] = (1 << SCHED_EXP_CLASS) | (1 << SCHED_PRE_CLASS);
  end
  foreach (ports[i]) begin
    longint cct;
    gate_change_time(ports[i], t_request[i], cct);
    check(cct == base, $sformatf("port %0d CCT %0d ns, expected the base time %0d ns", ports[i],
                                 cct, base));
  end
endtask

// Clearing ENABLE opens the gates and drops the schedule hold at once; the harness goes back
// to checking hold_req_o against SW_HOLD once that has surely happened
task gate_stop(int p);
  longint t;
  hold_tracked[p] = 0;
  gates.watched[p] = 0;
  raw_write(gate_addr(p, GREG_CTRL), 0, t);
  gates.add_fixed(p, t + 1, 8'hFF);
  wait_cycles(20);
  hold_tracked[p] = 1;
endtask

// A known time line: the counter set to zero
task sched_setup();
  reset_and_init();
  setup_switch();
  record_idle_cells();
  gates = new();
  time_set(0, 0, 0, 3'b010);
  wait_cycles(8);
  for (int p = 0; p < NUM_NET_PORTS; p++)
    reg_write(port_addr(p, PREG_PREEMPT), 32'(1 << SCHED_PRE_CLASS));
endtask

function bj_gate_list random_list(int length, int grid, int hold_advance, bit holds);
  bj_gate_list l;
  longint total;
  l = new();
  l.hold_advance = hold_advance;
  total = 0;
  for (int i = 0; i < length; i++) begin
    logic [7:0] states;
    l.interval.push_back(grid * rnd_range(1, 4));
    states = 8'(rnd());
    l.states.push_back(states);
    l.op.push_back(holds ? rnd() % 3 : GATE_OP_SET);
    total += l.interval[i];
  end
  // Lists shorter, equal or longer than their cycle
  case (rnd() % 3)
    0: l.cycle_time = total;
    1: l.cycle_time = total + grid * rnd_range(1, 3);
    default: l.cycle_time = (length > 1) ? total - grid * rnd_range(0, l.interval[length-1] / grid - 1)
        : total;
  endcase
  return l;
endfunction

function bj_gate_list make_list(longint intervals[$], logic [7:0] states[$], int ops[$],
                                longint hold_advance, longint cycle_time = 0);
  bj_gate_list l;
  l = new();
  l.hold_advance = hold_advance;
  l.interval = intervals;
  l.states = states;
  l.op = ops;
  l.cycle_time = 0;
  foreach (intervals[i]) l.cycle_time += intervals[i];
  if (cycle_time != 0) l.cycle_time = cycle_time;
  return l;
endfunction

// Traffic that keeps a few frames of both scheduled classes waiting at every egress
int sched_sent[NUM_NET_PORTS][NUM_SIDES];

function int sched_source(int egress);
  return (egress < NUM_FAST_PORTS) ? (egress + 1) % NUM_FAST_PORTS :
      NUM_FAST_PORTS + (egress - NUM_FAST_PORTS + 1) % NUM_FAST_PORTS;
endfunction

function void sched_feed(int depth, int low, int high);
  for (int e = 0; e < NUM_NET_PORTS; e++)
    for (int s = 0; s < NUM_SIDES; s++) begin
      int pcp;
      pcp = (s == SIDE_EXP) ? SCHED_EXP_CLASS : SCHED_PRE_CLASS;
      while (sched_sent[e][s] - int'(sb.tx_frames[e][s]) < depth) begin
        send(sched_source(e), s, sized_frame(rnd_range(low, high), station_mac(e),
                                             sched_source(e), pcp));
        sched_sent[e][s]++;
      end
    end
endfunction

// Wire time in ns at the port's speed, preamble and gap included
function longint wire_ns(int p, int octets);
  longint mbps;
  case (model.port_speed(p))
    0: mbps = 1000;
    1: mbps = 2500;
    2: mbps = 10000;
    default: mbps = 25000;
  endcase
  return ((octets + WIRE_OVERHEAD) * 8 * 1000 + mbps - 1) / mbps;
endfunction

// A preemptable start at b with hold_req_o high or its gate closed in one of the 4 cycles
// before it was selected earlier and kept back, because a first beat waits for both. It must
// come in the cycle the wait ends, and its selection must fit before the wait's start r, in
// one of the cycles r - 4 to r - 1 with the hold low and the gate open.
function bit waiting_at(int p, int tclass, longint t);
  return gates.hold_at[p][t] || !gates.states_at[p][t][tclass];
endfunction

function bit kept_back(int p, int tclass, bj_tx_start st);
  longint rise;
  bit held;
  bit could_select;
  held = 0;
  for (longint t = st.t_start - SELECT_TO_BEAT; t < st.t_start; t++)
    if (waiting_at(p, tclass, t)) held = 1;
  if (!held) return 0;
  check(waiting_at(p, tclass, st.t_start - 1), $sformatf(
        "port %0d class %0d frame kept back by a hold or its gate started at cycle %0d, not in the cycle the wait ended",
        p, tclass, st.t_start));
  check(gates.states_at[p][st.t_start][tclass], $sformatf(
        "port %0d class %0d frame kept back started at cycle %0d with its gate closed", p, tclass,
        st.t_start));
  rise = st.t_start - 1;
  while (gates.hold_at[p].exists(rise - 1) && waiting_at(p, tclass, rise - 1)) rise--;
  could_select = 0;
  for (longint t = rise - SELECT_TO_BEAT; t < rise; t++)
    if (gates.hold_at[p].exists(t) && !gates.hold_at[p][t] && gates.states_at[p][t][tclass])
      could_select = 1;
  check(could_select, $sformatf(
        "port %0d class %0d frame started at cycle %0d as the hold fell, but no cycle before the rise at %0d could select it",
        p, tclass, st.t_start, rise));
  return 1;
endfunction

// Frame starts against the gate states the model gave in each cycle. A start at b was
// selected at b - 4 unless a hold kept its first beat back. Express frames pass length-aware
// gating against the time to close seen 3 cycles before selection. After each opening of a
// class that has frames waiting and an idle side, the first start must come exactly 4
// (preemptable) or 7 (express) cycles after the opening, unless it is a frame kept back.
task check_starts(int p, longint start_at, longint stop_at, output int exact, output int starts);
  bj_tx_start side_starts[NUM_SIDES][$];
  exact  = 0;
  starts = 0;
  foreach (tx_starts[p][i]) begin
    bj_tx_start st;
    st = tx_starts[p][i];
    if (st.t_start >= start_at && st.t_start < stop_at) side_starts[st.side].push_back(st);
  end
  for (int s = 0; s < NUM_SIDES; s++) begin
    int tclass;
    int next;
    tclass = (s == SIDE_EXP) ? SCHED_EXP_CLASS : SCHED_PRE_CLASS;
    foreach (side_starts[s][i]) begin
      bj_tx_start st;
      longint sel;
      st = side_starts[s][i];
      sel = st.t_start - SELECT_TO_BEAT;
      if (s == SIDE_PRE) begin
        check(!gates.hold_at[p][st.t_start], $sformatf(
              "port %0d class %0d frame started at cycle %0d while hold_req_o was high", p, tclass,
              st.t_start));
        if (kept_back(p, tclass, st)) continue;
      end
      starts++;
      check(gates.states_at[p].exists(sel) && gates.states_at[p][sel][tclass], $sformatf(
            "port %0d class %0d frame started at cycle %0d, selected while its gate was closed",
            p, tclass, st.t_start));
      if (s == SIDE_EXP) begin
        int k;
        bj_gate_phase ph;
        ph = gates.phase_of(p, sel - LAG_PIPE, k);
        check(gates.ttc_at[p][tclass][sel-LAG_PIPE] >= wire_ns(p, st.octets) + LAG_MARGIN_NS,
              $sformatf(
              "port %0d express frame of %0d octets started at cycle %0d with %0d ns to close (%s, next phase from cycle %0d)",
              p, st.octets, st.t_start, gates.ttc_at[p][tclass][sel-LAG_PIPE],
              (ph != null && ph.running) ? "list running" : "no list running",
              (k + 1 < gates.phases[p].size()) ? gates.phases[p][k+1].from_cycle : -1));
      end
    end

    // First start after each opening
    next = 0;
    for (longint t = start_at + 1; t < stop_at - 16; t++) begin
      bj_tx_start first;
      longint latency;
      bit idle;
      if (!(gates.states_at[p][t][tclass] && !gates.states_at[p][t-1][tclass])) continue;
      while (next < side_starts[s].size() && side_starts[s][next].t_start < t) next++;
      if (next >= side_starts[s].size()) break;
      first = side_starts[s][next];
      idle = next == 0 || side_starts[s][next-1].t_start < t - 40;
      if (!idle || !rx_last_beat.exists(first.id) || rx_last_beat[first.id] > t - 200) continue;
      if (!gates.active_at[p][t] || !gates.active_at[p][t-1]) continue;
      latency = SELECT_TO_BEAT;
      if (s == SIDE_EXP) begin
        if (gates.ttc_at[p][tclass][t] < wire_ns(p, first.octets) + LAG_MARGIN_NS) continue;
        latency += LAG_PIPE;
      end else begin
        bit held;
        held = 0;
        for (longint u = t; u <= t + SELECT_TO_BEAT; u++) if (gates.hold_at[p][u]) held = 1;
        if (held) continue;
        for (longint u = first.t_start - SELECT_TO_BEAT; u < first.t_start; u++)
          if (waiting_at(p, tclass, u)) held = 1;
        if (held) continue;
      end
      check(first.t_start == t + latency, $sformatf(
            "port %0d class %0d gate opened at cycle %0d, first start at %0d, expected %0d",
            p, tclass, t, first.t_start, t + latency));
      exact++;
    end
  end
endtask

// Gate and hold accuracy

task test_gate_accuracy();
  bj_gate_list lists[NUM_NET_PORTS];
  longint base;
  longint start_at;
  longint stop_at;
  longint longest;
  int total_exact;
  int total_starts;
  sched_setup();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;

  // Lists of 1, 2 and 256 entries and random lengths, on a 100 ns grid
  lists[0] = make_list('{100_000}, '{8'hFF}, '{GATE_OP_HOLD}, 500);
  lists[1] = make_list('{300, 400}, '{8'h44, 8'h00}, '{GATE_OP_RELEASE, GATE_OP_HOLD}, 200);
  lists[2] = random_list(256, 100, 300, 1);
  for (int p = 3; p < NUM_NET_PORTS; p++) lists[p] = random_list(rnd_range(3, 40), 100, 100 * rnd_range(1, 4), 1);
  longest = 0;
  foreach (lists[p]) if (lists[p].cycle_time > longest) longest = lists[p].cycle_time;

  begin
    int ports[$];
    bj_gate_list all[$];
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      ports.push_back(p);
      all.push_back(lists[p]);
    end
    gate_start_all(ports, all, base);
  end

  // Two cycles of the longest list with both classes backlogged
  start_at  = gates.cycle_at(base);
  stop_at = gates.cycle_at(base + 2 * longest);
  $display("gate_accuracy: lists start at cycle %0d and are checked until cycle %0d", start_at, stop_at);
  while (cycle < stop_at) begin
    sched_feed(6, 64, 160);
    wait_cycles(20);
  end
  for (int p = 0; p < NUM_NET_PORTS; p++) gate_stop(p);
  measure = 0;
  total_exact = 0;
  total_starts = 0;
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    int exact;
    int starts;
    check_starts(p, start_at, stop_at, exact, starts);
    $display("gate_accuracy: port %0d list of %0d entries, %0d starts checked, %0d openings exact",
             p, lists[p].length(), starts, exact);
    total_exact += exact;
    total_starts += starts;
  end
  check(gates.hold_edges >= 10, $sformatf("only %0d hold edges were seen", gates.hold_edges));
  check(total_exact >= 50, $sformatf("only %0d openings could be checked", total_exact));
  $display("FIGURE gate_accuracy %0d hold edges and %0d cycles of hold_req_o exact, %0d first starts exact, %0d starts within their gates",
           gates.hold_edges, gates.cycles_checked, total_exact, total_starts);
  finish_traffic();
endtask

// A second change on a running port. The CCT must be the admin base time rolled forward by
// whole cycle times to the first start at or after the time of the request plus the setup lead
// and hold advance, and no later than the 25,000 cycles the engine may take.
task gate_swap(int p, bj_gate_list l, longint base, output longint cct);
  longint t_request;
  longint earliest;
  longint latest;
  gcl_load(p, l);
  gate_request(p, l, base, t_request);
  earliest = gates.now_ns(t_request) + 2048 + l.hold_advance;
  latest = gates.now_ns(t_request + CCT_CYCLES_MAX) + 2048 + l.hold_advance;
  gate_change_time(p, t_request, cct);
  check(cct >= base && (cct - base) % l.cycle_time == 0, $sformatf(
        "port %0d CCT %0d ns is not the base %0d ns plus whole cycles of %0d ns", p, cct, base,
        l.cycle_time));
  check(cct >= earliest && cct < latest + l.cycle_time, $sformatf(
        "port %0d CCT %0d ns outside %0d to %0d ns", p, cct, earliest, latest + l.cycle_time));
  check(cct == base || cct - l.cycle_time < latest, $sformatf(
        "port %0d CCT %0d ns is a cycle later than the first start after %0d ns", p, cct, latest));
  void'(gates.add_list(p, l, cct));
  $display("gate_swap: port %0d swaps at %0d ns (cycle %0d), requested at cycle %0d", p, cct,
           gates.cycle_at(cct), t_request);
endtask

task sched_run(longint stop_at, int low = 64, int high = 160);
  while (cycle < stop_at) begin
    sched_feed(6, low, high);
    wait_cycles(20);
  end
endtask

task sched_finish(int ports[$], longint start_at, longint stop_at, string label);
  int total_exact;
  int total_starts;
  foreach (ports[i]) gate_stop(ports[i]);
  measure = 0;
  total_exact = 0;
  total_starts = 0;
  foreach (ports[i]) begin
    int exact;
    int starts;
    check_starts(ports[i], start_at, stop_at, exact, starts);
    total_exact += exact;
    total_starts += starts;
  end
  $display("FIGURE %s %0d hold edges, %0d first starts exact, %0d starts within their gates",
           label, gates.hold_edges, total_exact, total_starts);
  check(total_starts > 0, $sformatf("%s: no frame start was checked against its gate", label));
  finish_traffic();
endtask

// Admin list swapped mid-cycle with a base time in the past

task test_gate_swap_past();
  bj_gate_list first;
  bj_gate_list no_hold;
  bj_gate_list holding;
  bj_gate_list other;
  longint base;
  longint cct;
  longint cct2;
  longint start_at;
  int ports[$];
  sched_setup();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;

  // Port 0: hold from 300 ns to each cycle end, then a list without hold entries lands in that
  // window and hold must drop at the swap. Port 5 swaps between random lists with holds.
  first = make_list('{500, 500}, '{8'h44, 8'h00}, '{GATE_OP_RELEASE, GATE_OP_HOLD}, 200);
  no_hold = make_list('{300, 200, 500}, '{8'h44, 8'h00, 8'h04},
                      '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET}, 0);
  holding = make_list('{200, 300, 400}, '{8'h40, 8'h04, 8'h44},
                      '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_SET}, 300);
  other = random_list(12, 100, 200, 1);
  ports = '{0, 5};
  gate_start_all(ports, '{first, random_list(9, 100, 300, 1)}, base);
  start_at = gates.cycle_at(base);
  sched_run(start_at + 3000);

  // Base 700 ns into a cycle of the first list, 20 us in the past
  gate_swap(0, no_hold, base + 700, cct);
  check(gates.hold_expected(0, gates.cycle_at(cct) - 1), "port 0 swap does not land in a hold window");
  gate_swap(5, other, base / 3, cct2);
  sched_run(gates.cycle_at(cct > cct2 ? cct : cct2) + 3000);

  // A list with hold entries replaces one without, again from the past
  gate_swap(0, holding, base + 100, cct);
  sched_run(gates.cycle_at(cct) + 4000);
  check(gates.hold_edges >= 8, $sformatf("only %0d hold edges were seen", gates.hold_edges));
  sched_finish(ports, start_at, cycle - 100, "gate_swap_past");
endtask

// Offset steps while 32-cycle lists run

task test_time_step_lists();
  bj_gate_list lists[NUM_NET_PORTS];
  longint base;
  longint start_at;
  int ports[$];
  longint steps[$];
  sched_setup();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;

  // Ports 0 to 3 run lists with hold entries and are stepped by whole cycles only, so their
  // restart at the new cycle start is seamless. Ports 4 to 7 have no hold entries.
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    lists[p] = random_list(rnd_range(2, 8), 100, 100 * rnd_range(1, 3), p < 4);
    lists[p].cycle_time = 0;
    foreach (lists[p].interval[i]) lists[p].cycle_time += lists[p].interval[i];
    ports.push_back(p);
  end
  for (int p = 0; p < 4; p++) lists[p] = lists[0];
  begin
    bj_gate_list all[$];
    foreach (lists[p]) all.push_back(lists[p]);
    gate_start_all(ports, all, base);
  end
  start_at = gates.cycle_at(base);
  sched_run(start_at + 2000);

  steps = '{lists[0].cycle_time * 7, -lists[0].cycle_time * 3, lists[0].cycle_time * 40};
  foreach (steps[k]) begin
    longint step;
    longint w;
    longint arm_ns;
    logic [31:0] value;
    bj_axil_cmd c;
    step = steps[k];
    reg_write(REG_TIME_STEP_NS, 32'(step < 0 ? -step : step));
    reg_write(REG_TIME_STEP_SEC_LO, 0);
    reg_write(REG_TIME_STEP_SEC_HI, {step < 0, 31'b0});
    arm_ns = 0;
    c = new_cmd(1, REG_TIME_CTRL, 32'h4, 4'hF);
    axil_access(c);
    check(c.resp == RESP_OKAY, "TIME_CTRL write refused");
    w = c.t_handshake;
    arm_ns = gates.now_ns(w + 1);
    void'(model.write(REG_TIME_CTRL, 32'h4, 4'hF, w));

    // Each list keeps its entries, shifted by the step, until its new cycle start
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      bj_gate_phase ph;
      int n;
      longint ncs;
      longint threshold;
      ph = gates.phase_of(p, cycle, n);
      ph.shift += step;
      threshold = arm_ns + step + STEP_RESTART_NS + 2048 + lists[p].hold_advance;
      ncs = base + ((threshold - base + lists[p].cycle_time - 1) / lists[p].cycle_time) *
          lists[p].cycle_time;
      if (threshold <= base) ncs = base;
      void'(gates.add_list(p, lists[p], ncs));
    end

    for (int n = 0;; n++) begin
      raw_read(REG_GATE_ENGINE_STATUS, value);
      if (!value[0]) break;
      check(cycle - w <= STEP_CYCLES_MAX + 100, "step still armed 10,500 cycles after the write");
    end
    $display("time_step_lists: step of %0d ns applied by cycle %0d, written at %0d", step, cycle, w);
    begin
      logic [31:0] frac;
      logic [31:0] ns;
      longint sec;
      longint wc;
      capture(frac, ns, sec, wc);
    end
    sched_run(cycle + 26000);
  end
  sched_finish(ports, start_at, cycle - 100, "time_step_lists");
endtask

// A release ignored when the next hold is already raised

task test_release_cancels_hold();
  bj_gate_list cancel;
  bj_gate_list plain;
  bj_gate_list swap_onto;
  longint base;
  longint cct;
  longint start_at;
  int ports[$];
  sched_setup();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;

  // Port 1: the release at 300 ns is 100 ns before the next hold entry, inside the 200 ns
  // advance, so hold never drops. Port 2: the same list with a 100 ns advance drops for 100 ns.
  cancel = make_list('{300, 100, 400}, '{8'h00, 8'h44, 8'h04},
                     '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_HOLD}, 200);
  plain = make_list('{300, 200, 400}, '{8'h00, 8'h44, 8'h04},
                    '{GATE_OP_HOLD, GATE_OP_RELEASE, GATE_OP_HOLD}, 100);
  // Port 3 swaps onto a list whose entry 0 is a short release before a hold entry
  swap_onto = make_list('{100, 600, 300}, '{8'h44, 8'h00, 8'h44},
                        '{GATE_OP_RELEASE, GATE_OP_HOLD, GATE_OP_RELEASE}, 300);
  ports = '{1, 2, 3};
  gate_start_all(ports, '{cancel, plain, make_list('{500, 500}, '{8'h44, 8'h04},
                                                   '{GATE_OP_SET, GATE_OP_RELEASE}, 0)}, base);
  start_at = gates.cycle_at(base);
  sched_run(start_at + 3000);
  gate_swap(3, swap_onto, base, cct);
  sched_run(gates.cycle_at(cct) + 4000);

  // Hold on port 1 never drops once raised, and port 3 is high across its swap
  for (longint t = start_at + 10; t < cycle - 10; t++)
    check(gates.hold_at[1][t], $sformatf("port 1 hold dropped at cycle %0d", t));
  for (longint t = gates.cycle_at(cct); t < gates.cycle_at(cct + 100); t++)
    check(gates.hold_at[3][t], "port 3 hold low after the swap onto a release entry");
  sched_finish(ports, start_at, cycle - 100, "release_cancels_hold");
endtask

// Length-aware gating

// Frames of exactly octets on the wire after the egress pops their priority tag
function bj_frame sent_size_frame(int octets, int egress, int pcp);
  return sized_frame(octets + 4, station_mac(egress), sched_source(egress), pcp);
endfunction

task test_lag();
  bj_gate_list window;
  bj_gate_list inactive;
  longint base;
  longint start_at;
  longint stop_at;
  int fit_starts;
  int ports[$];
  int exact;
  int starts;
  sched_setup();
  record_starts = 1;
  measure = 1;

  // The time line is set to 0 at a cycle, so every multiple of 25 ns is the exact time of
  // a cycle and a 100 ns window gives a time to close of exactly 100 ns at its opening. At
  // 25 Gb/s a 192-octet frame needs ceil(212 x 0.32) + 32 = 100 ns and must start, a
  // 193-octet frame needs 101 ns and must never start.
  window = make_list('{1000, 100, 900}, '{8'h04, 8'h44, 8'h04},
                     '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET}, 0);
  // Port 2 with preemption inactive: a 1,518-octet preemptable frame holds the transmitter,
  // and express frames must fit in what is left of a 1,400 ns window
  inactive = make_list('{1000, 1400, 600}, '{8'h04, 8'h44, 8'h04},
                       '{GATE_OP_SET, GATE_OP_SET, GATE_OP_SET}, 0);
  ports = '{0, 1, 2};
  preempt_active[2] = 0;
  gate_start_all(ports, '{window, window, inactive}, base);
  start_at = gates.cycle_at(base);
  stop_at = start_at + 40 * 640;

  // One express frame per window on ports 0 and 1, a stream of both kinds on port 2. Until the
  // CCT the admin gates are open with the time to the CCT as time to close, so frames queued
  // before then may leave at once; the test frames go in once the lists run.
  while (cycle < start_at) wait_cycles(20);
  for (int k = 0; k < 40; k++) begin
    send(sched_source(0), SIDE_EXP, sent_size_frame(192, 0, SCHED_EXP_CLASS));
    if (k < 3) send(sched_source(1), SIDE_EXP, sent_size_frame(193, 1, SCHED_EXP_CLASS));
  end
  while (cycle < stop_at) begin
    if (sched_sent[2][SIDE_PRE] - int'(sb.tx_frames[2][SIDE_PRE]) < 3) begin
      send(sched_source(2), SIDE_PRE, sent_size_frame(1518, 2, SCHED_PRE_CLASS));
      sched_sent[2][SIDE_PRE]++;
    end
    if (sched_sent[2][SIDE_EXP] - int'(sb.tx_frames[2][SIDE_EXP]) < 3) begin
      send(sched_source(2), SIDE_EXP, sent_size_frame(rnd_range(64, 1200), 2, SCHED_EXP_CLASS));
      sched_sent[2][SIDE_EXP]++;
    end
    wait_cycles(20);
  end
  check(sb.tx_frames[1][SIDE_EXP] == 0, $sformatf(
        "port 1 sent %0d frames of 193 octets that need 101 ns into 100 ns windows",
        sb.tx_frames[1][SIDE_EXP]));

  // Every start of port 0 is exact and each window took its frame
  check_starts(0, start_at, stop_at, exact, fit_starts);
  check(fit_starts >= 30 && exact >= 30, $sformatf(
        "port 0 started %0d frames of 192 octets that fit exactly, %0d at the opening", fit_starts,
        exact));

  // Port 2: no first beat while the other side has a frame on the wire, and an express frame,
  // which nothing keeps back here, fits before its close at its selection 4 cycles earlier
  foreach (tx_starts[2][i]) begin
    bj_tx_start st;
    longint sel;
    st = tx_starts[2][i];
    sel = st.t_start - SELECT_TO_BEAT;
    if (st.t_start < start_at || st.t_start >= stop_at || gates.active_at[2][sel] ||
        gates.active_at[2][sel-1])
      continue;
    foreach (tx_starts[2][j]) begin
      bj_tx_start other;
      other = tx_starts[2][j];
      if (other.side == st.side) continue;
      check(!(other.t_start <= st.t_start && st.t_start <= other.t_end), $sformatf(
            "port 2 side %0d offered a first beat at cycle %0d while side %0d had a frame on the wire (%0d to %0d)",
            st.side, st.t_start, other.side, other.t_start, other.t_end));
    end
    if (st.side == SIDE_EXP) begin
      check(gates.ttc_at[2][SCHED_EXP_CLASS][sel-LAG_PIPE] >= wire_ns(2, st.octets) + LAG_MARGIN_NS,
            $sformatf("port 2 express frame of %0d octets selected at cycle %0d with %0d ns to close",
                      st.octets, sel, gates.ttc_at[2][SCHED_EXP_CLASS][sel-LAG_PIPE]));
      starts++;
    end
  end
  check(starts >= 5, $sformatf("port 2 sent only %0d express frames", starts));
  $display("FIGURE lag %0d exact-fit starts, %0d of 3 over-long frames started, %0d express starts beside 1,518-octet preemptable frames with preemption inactive",
           fit_starts, sb.tx_frames[1][SIDE_EXP], starts);
  preempt_active[2] = 1;
  sched_finish(ports, start_at, stop_at, "lag_gates");
endtask

// Preemption going inactive under a scheduled hold

function void inactive_feed(bit express);
  if (sched_sent[4][SIDE_PRE] - int'(sb.tx_frames[4][SIDE_PRE]) < 3) begin
    send(sched_source(4), SIDE_PRE, sized_frame(1518, station_mac(4), sched_source(4),
                                                 SCHED_PRE_CLASS));
    sched_sent[4][SIDE_PRE]++;
  end
  if (express && sched_sent[4][SIDE_EXP] - int'(sb.tx_frames[4][SIDE_EXP]) < 2) begin
    send(sched_source(4), SIDE_EXP, sized_frame(rnd_range(64, 600), station_mac(4),
                                                 sched_source(4), SCHED_EXP_CLASS));
    sched_sent[4][SIDE_EXP]++;
  end
endfunction

task test_preempt_inactive_hold();
  bj_gate_list l;
  longint base;
  longint start_at;
  int ports[$];
  int overlaps;
  int pre_in_flight;
  int express_checked;
  sched_setup();
  record_starts = 1;
  measure = 1;

  // Hold from 1,000 ns before the hold entry at 3,000 ns until the release at 0. Class 2 is
  // open throughout, so 1,518-octet preemptable frames start right up to the hold.
  l = make_list('{3000, 2000}, '{8'hFF, 8'hFF}, '{GATE_OP_RELEASE, GATE_OP_HOLD}, 1000);
  ports = '{4};
  gate_start_all(ports, '{l}, base);
  start_at = gates.cycle_at(base);

  // Preemption goes inactive shortly after each hold rises and comes back after the release.
  // Up to the rise only 1,518-octet preemptable frames go to port 4, so the preemptable side is
  // busy when the hold cuts its frame. Express frames come only while preemption is inactive.
  for (int k = 0; k < 12; k++) begin
    longint rise;
    rise = gates.cycle_at(base + 5000 * k + 2000);
    while (cycle < rise + 40) begin
      inactive_feed(0);
      wait_cycles(10);
    end
    preempt_active[4] = 0;
    if (tx_in_frame[4][SIDE_PRE]) pre_in_flight++;
    $display("preempt_inactive_hold: round %0d preemption inactive at cycle %0d, preemptable side %s",
             k, cycle, tx_in_frame[4][SIDE_PRE] ? "in a frame" : "idle");
    while (cycle < gates.cycle_at(base + 5000 * (k + 1)) + 100) begin
      inactive_feed(1);
      wait_cycles(10);
    end
    preempt_active[4] = 1;
  end

  // With preemption inactive no express frame was selected beside a preemptable one
  overlaps = 0;
  foreach (tx_starts[4][i]) begin
    bj_tx_start st;
    longint sel;
    st = tx_starts[4][i];
    sel = st.t_start - SELECT_TO_BEAT;
    if (st.t_start < start_at || st.side != SIDE_EXP || gates.active_at[4][sel] ||
        gates.active_at[4][sel-1])
      continue;
    express_checked++;
    foreach (tx_starts[4][j]) begin
      bj_tx_start other;
      other = tx_starts[4][j];
      if (other.side != SIDE_PRE) continue;
      if (other.t_start - SELECT_TO_BEAT <= sel && sel <= other.t_end) overlaps++;
    end
    check(gates.ttc_at[4][SCHED_EXP_CLASS][sel-LAG_PIPE] >= wire_ns(4, st.octets) + LAG_MARGIN_NS,
          "port 4 express frame selected without room before its close");
  end
  check(overlaps == 0, $sformatf(
        "%0d express frames selected while a preemptable frame was in flight with preemption inactive",
        overlaps));
  check(pre_in_flight > 0 && express_checked > 0, $sformatf(
        "preemption went inactive %0d times with a preemptable frame in flight, %0d express frames after",
        pre_in_flight, express_checked));
  $display("FIGURE preempt_inactive_hold %0d of 12 switches with a preemptable frame in flight, %0d express starts checked, %0d cuts, %0d hold edges",
           pre_in_flight, express_checked, cuts[4], gates.hold_edges);
  sched_finish(ports, start_at, cycle - 100, "preempt_inactive_hold_gates");
endtask

// Credit-based shaper

task test_cbs();
  localparam int Port = 4;
  localparam int Shaped = 3;
  localparam int Lower = 1;
  localparam int Higher = 5;
  localparam longint Slope = 2_000_000;
  localparam longint Window = 64_000;
  longint t0;
  longint bits;
  longint expected;
  longint tolerance;
  int largest;
  int lower_frames;
  int higher_frames;
  longint worst_wait;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;
  reg_write(port_addr(Port, PREG_PREEMPT), 0);
  raw_set(port_addr(Port, PREG_IDLE_SLOPE + 4 * Shaped), 32'(Slope));
  raw_set(port_addr(Port, PREG_CBS_ENABLE), 32'(1 << Shaped));

  // The shaped class and a lower class stay backlogged from port 5, with tagged frames
  largest = 600 + 4;
  t0 = cycle + 4000;
  while (cycle < t0 + Window + 2000) begin
    cbs_feed(Shaped, Lower);
    wait_cycles(16);
  end

  // Wire bits of the shaped frames selected in the window
  bits = 0;
  lower_frames = 0;
  foreach (tx_starts[Port][i]) begin
    bj_tx_start st;
    longint sel;
    st = tx_starts[Port][i];
    sel = st.t_start - SELECT_TO_BEAT;
    if (sel < t0 || sel >= t0 + Window) continue;
    if (shaped_class_of(st.id, Port) == Shaped) bits += (st.octets + WIRE_OVERHEAD) * 8;
    else lower_frames++;
  end
  expected = longint'(Slope) * 1000 * Window * 3125 / 64'd1_000_000_000_000;
  tolerance = (largest + WIRE_OVERHEAD) * 8 + longint'(Slope) * 1000 * 3125 / 64'd1_000_000_000_000 + 1;
  $display("FIGURE cbs_rate %0d bits in %0d cycles, idle slope gives %0d (%0.3f %%), %0d lower frames",
           bits, Window, expected, 100.0 * bits / expected, lower_frames);
  check(bits >= expected - tolerance && bits <= expected + tolerance, $sformatf(
        "shaped class sent %0d bits in the window, %0d +- %0d expected", bits, expected, tolerance));
  check(lower_frames > 0, "the lower class never sent while the shaped class had negative credit");

  // A higher class keeps strict priority over the shaped one
  worst_wait = 0;
  higher_frames = 0;
  record_starts = 1;
  for (int k = 0; k < 20; k++) begin
    cbs_send(6, 0, rnd_range(64, 300), Higher);
    repeat (40) begin
      cbs_feed(Shaped, Lower);
      wait_cycles(16);
    end
  end
  foreach (tx_starts[Port][i]) begin
    bj_tx_start st;
    st = tx_starts[Port][i];
    if (shaped_class_of(st.id, Port) != Higher || !rx_last_beat.exists(st.id)) continue;
    higher_frames++;
    if (st.t_start - rx_last_beat[st.id] > worst_wait) worst_wait = st.t_start - rx_last_beat[st.id];
  end
  $display("FIGURE cbs_higher_wait %0d cycles worst from last ingress beat to first egress beat (%0d frames)",
           worst_wait, higher_frames);
  check(higher_frames == 20, $sformatf("%0d of 20 higher class frames were seen", higher_frames));
  check(worst_wait <= 200, $sformatf(
        "a higher class frame waited %0d cycles behind shaped and lower traffic", worst_wait));
  raw_set(port_addr(Port, PREG_CBS_ENABLE), 0);
  finish_traffic();
endtask

// Frames of the shaper test to port 4, with their class kept by id
int cbs_class_of_id[int];
int cbs_sent[NUM_CLASSES];
int cbs_left[NUM_CLASSES];
int cbs_seen;

// Frames of a class sent to port 4 and not yet out
function int cbs_backlog(int tclass);
  while (cbs_seen < tx_starts[4].size()) begin
    int c;
    c = shaped_class_of(tx_starts[4][cbs_seen].id, 4);
    if (c >= 0) cbs_left[c]++;
    cbs_seen++;
  end
  return cbs_sent[tclass] - cbs_left[tclass];
endfunction

// A few frames of each class waiting at the egress, and no more than two at the ingress
function void cbs_feed(int shaped, int lower);
  if (cbs_backlog(shaped) < 6 && rx_pending[5][0].size() < 2)
    cbs_send(5, 0, rnd_range(200, 600), shaped);
  if (cbs_backlog(lower) < 6 && rx_pending[5][1].size() < 2)
    cbs_send(5, 1, rnd_range(64, 600), lower);
endfunction

function void cbs_send(int source, int side, int length, int tclass);
  bj_frame f;
  f = sized_frame(length, station_mac(4), source, tclass);
  cbs_class_of_id[f.id] = tclass;
  cbs_sent[tclass]++;
  send(source, side, f);
endfunction

function int shaped_class_of(int id, int egress);
  return cbs_class_of_id.exists(id) ? cbs_class_of_id[id] : -1;
endfunction

// Shaper with a lower class that cannot be preempted: every class of port 4 is express, so a
// 1,518-octet lower frame keeps the shaped class waiting while its credit grows. The credit of
// the shaped class is replayed from the frame starts. Both classes stay backlogged, so the
// credit grows by the idle slope in every cycle and falls by the cost of each shaped frame at
// its selection. Every selection must then be the shaped class when its credit is zero or more
// and the lower class when it is negative, and after a lower frame the shaped class must send
// as many frames back to back as the credit gained meanwhile allows.
task test_cbs_blocked();
  localparam int Port = 4;
  localparam int Shaped = 3;
  localparam int Lower = 1;
  localparam longint Slope = 4_000_000;
  localparam longint UnitsPerBit = 320_000;
  localparam int EnableSlack = 8;
  localparam int Window = 60_000;
  longint t_enable;
  longint t_stop;
  longint tolerance;
  longint spent;
  int shaped_frames;
  int lower_frames;
  int bursts;
  int burst_frames;
  int run;
  bit after_lower;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  tx_fifo_octets = 1 << 20;
  record_starts = 1;
  measure = 1;
  reg_write(port_addr(Port, PREG_PREEMPT), 0);
  raw_set(port_addr(Port, PREG_IDLE_SLOPE + 4 * Shaped), 32'(Slope));

  // Backlog both classes from two ingress ports behind a stalled egress, so the shaped class is
  // waiting from the cycle the shaper starts
  tx_stall[Port][SIDE_EXP] = 1;
  for (int k = 0; k < 300; k++) begin
    cbs_feed_two(Shaped, Lower);
    wait_cycles(16);
  end
  begin
    longint t;
    raw_write(port_addr(Port, PREG_CBS_ENABLE), 32'(1 << Shaped), t);
    t_enable = t + 1;
  end
  tx_stall[Port][SIDE_EXP] = 0;
  t_stop = t_enable + Window;
  while (cycle < t_stop + 2000) begin
    cbs_feed_two(Shaped, Lower);
    wait_cycles(16);
  end

  // Replay: credit in cycle s is Slope x (s - t_enable) less the cost of the shaped frames
  // selected before s, within a few cycles of idle slope for when the enable took effect
  tolerance = Slope * EnableSlack;
  spent = 0;
  shaped_frames = 0;
  lower_frames = 0;
  bursts = 0;
  burst_frames = 0;
  run = 0;
  after_lower = 0;
  foreach (tx_starts[Port][i]) begin
    bj_tx_start st;
    longint sel;
    longint credit;
    int c;
    st = tx_starts[Port][i];
    sel = st.t_start - SELECT_TO_BEAT;
    c = shaped_class_of(st.id, Port);
    if (sel < t_enable || sel >= t_stop || st.side != SIDE_EXP) continue;
    credit = Slope * (sel - t_enable) - spent;
    if (c == Shaped) begin
      check(credit >= -tolerance, $sformatf(
            "shaped frame selected at cycle %0d with credit %0d units", sel, credit));
      spent += longint'(st.octets + WIRE_OVERHEAD) * 8 * UnitsPerBit;
      shaped_frames++;
      if (after_lower) run++;
    end else if (c == Lower) begin
      check(credit < tolerance, $sformatf(
            "lower frame selected at cycle %0d while the waiting shaped class had credit %0d units",
            sel, credit));
      lower_frames++;
      if (run >= 2) begin
        bursts++;
        burst_frames += run;
      end
      run = 0;
      after_lower = st.octets >= 1500;
    end
  end
  $display("FIGURE cbs_blocked %0d shaped and %0d lower frames replayed, %0d bursts of %0d shaped frames after a lower frame",
           shaped_frames, lower_frames, bursts, burst_frames);
  check(shaped_frames >= 100 && lower_frames >= 20, $sformatf(
        "only %0d shaped and %0d lower frames in the window", shaped_frames, lower_frames));
  check(bursts >= 5, $sformatf(
        "the shaped class sent two or more frames after a long lower frame only %0d times", bursts));
  raw_set(port_addr(Port, PREG_CBS_ENABLE), 0);
  finish_traffic();
endtask

// Shaped frames from port 5 and lower frames of full size from port 6, both sides express
function void cbs_feed_two(int shaped, int lower);
  if (cbs_backlog(shaped) < 8 && rx_pending[5][0].size() < 2)
    cbs_send(5, 0, rnd_range(100, 300), shaped);
  if (cbs_backlog(lower) < 4 && rx_pending[6][0].size() < 2)
    cbs_send(6, 0, (rnd() % 2) ? 1518 : rnd_range(64, 1518), lower);
endfunction

task run_sched_test(string name);
  case (name)
    "gate_accuracy": test_gate_accuracy();
    "gate_swap_past": test_gate_swap_past();
    "time_step_lists": test_time_step_lists();
    "release_cancels_hold": test_release_cancels_hold();
    "lag": test_lag();
    "preempt_inactive_hold": test_preempt_inactive_hold();
    "lag_late_offer": test_lag_late_offer();
    "cbs": test_cbs();
    "cbs_blocked": test_cbs_blocked();
    "stats_reset": test_stats_reset();
    "psfp_gate_reset": test_psfp_gate_reset();
    "psfp_errored": test_psfp_errored();
    "table_reads": test_table_reads();
    default: run_overload_test(name);
  endcase
endtask
