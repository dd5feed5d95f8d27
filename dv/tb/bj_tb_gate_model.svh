// Port gate schedules, hold and time to close, predicted per cycle

localparam longint NS_PER_SECOND = 64'd1_000_000_000;
localparam longint TTC_NONE = 64'hFFFF_FFFF;

class bj_gate_list;
  longint cycle_time;
  longint hold_advance;
  longint interval[$];
  logic [7:0] states[$];
  int op[$];

  function int length();
    return interval.size();
  endfunction

  // Entry boundaries of one cycle as offsets from the cycle start, and the hold events of a
  // cycle (a rise may fall into the cycle before), worked out once per list
  bit ready;
  longint starts[$];
  int index[$];
  longint event_at[$];
  bit event_rise[$];

  function void prepare();
    longint t;
    if (ready) return;
    t = 0;
    for (int i = 0; i < length(); i++) begin
      longint stop;
      if (t >= cycle_time) break;
      stop = (i == length() - 1 || t + interval[i] > cycle_time) ? cycle_time : t + interval[i];
      if (stop > t) begin
        starts.push_back(t);
        index.push_back(i);
      end
      t = stop;
    end
    foreach (starts[i]) begin
      int e;
      e = op[index[i]];
      if (e == GATE_OP_HOLD) begin
        event_at.push_back(starts[i] - hold_advance);
        event_rise.push_back(1);
      end else if (e == GATE_OP_RELEASE) begin
        bit cancelled;
        cancelled = 0;
        for (int n = 0; n < 2; n++)
          foreach (starts[j]) begin
            longint s;
            s = starts[j] + n * cycle_time;
            if (op[index[j]] == GATE_OP_HOLD && s > starts[i] && s <= starts[i] + hold_advance)
              cancelled = 1;
          end
        if (!cancelled) begin
          event_at.push_back(starts[i]);
          event_rise.push_back(0);
        end
      end
    end
    ready = 1;
  endfunction

  // Position of an offset within the cycle
  function int slot_of(longint offset);
    int low;
    int high;
    low  = 0;
    high = starts.size() - 1;
    while (low < high) begin
      int mid;
      mid = (low + high + 1) / 2;
      if (starts[mid] <= offset) low = mid;
      else high = mid - 1;
    end
    return low;
  endfunction
endclass

// One stretch of time during which the gates of a port follow one rule
class bj_gate_phase;
  longint from_cycle;
  bit running;
  logic [7:0] fixed_states;
  bj_gate_list list;
  longint origin;
  longint shift;
endclass

class bj_gate_model;
  bj_gate_phase phases[NUM_NET_PORTS][$];
  bit watched[NUM_NET_PORTS];
  logic [NUM_CLASSES-1:0] ttc_classes[NUM_NET_PORTS];

  // What the monitor saw, per port
  logic [7:0] states_at[NUM_NET_PORTS][longint];
  longint ttc_at[NUM_NET_PORTS][NUM_CLASSES][longint];
  bit hold_at[NUM_NET_PORTS][longint];
  bit active_at[NUM_NET_PORTS][longint];
  int hold_edges;
  int cycles_checked;

  function longint now_ns(longint c);
    bj_time_value t;
    t = model.tm.at(c);
    return t.sec * NS_PER_SECOND + longint'(t.ns());
  endfunction

  // First cycle whose time, less a shift, is at or after t
  function longint cycle_at(longint t, longint shift = 0);
    longint c;
    longint step_ns;
    c = cycle;
    step_ns = 4;
    while (now_ns(c) - shift >= t) c -= 1 + (now_ns(c) - shift - t) / step_ns;
    while (now_ns(c) - shift < t) c += 1 + (t - (now_ns(c) - shift)) / step_ns;
    while (now_ns(c - 1) - shift >= t) c--;
    return c;
  endfunction

  function void add_fixed(int p, longint from, logic [7:0] states);
    bj_gate_phase ph;
    ph = new();
    ph.from_cycle = from;
    ph.running = 0;
    ph.fixed_states = states;
    phases[p].push_back(ph);
  endfunction

  // A list that starts at time start (its first cycle start), on the time line less shift
  function bj_gate_phase add_list(int p, bj_gate_list l, longint start, longint shift = 0);
    bj_gate_phase ph;
    ph = new();
    ph.from_cycle = cycle_at(start, shift);
    ph.running = 1;
    ph.list = l;
    ph.origin = start;
    ph.shift = shift;
    phases[p].push_back(ph);
    return ph;
  endfunction

  function bj_gate_phase phase_of(int p, longint c, output int k);
    k = -1;
    foreach (phases[p][i]) if (phases[p][i].from_cycle <= c) k = i;
    return (k < 0) ? null : phases[p][k];
  endfunction

  function longint floor_div(longint a, longint b);
    return (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function longint offset_in_cycle(bj_gate_phase ph, longint t);
    return t - ph.origin - floor_div(t - ph.origin, ph.list.cycle_time) * ph.list.cycle_time;
  endfunction

  // Entry running at list time t
  function int entry_at(bj_gate_phase ph, longint t);
    ph.list.prepare();
    return ph.list.index[ph.list.slot_of(offset_in_cycle(ph, t))];
  endfunction

  // Hold at list time t from the events of a phase, none before earliest; any tells whether
  // an event was found
  function bit hold_events(bj_gate_phase ph, longint t, longint earliest, output bit any,
                           input longint rise_limit = 64'h7FFF_FFFF_FFFF_FFFF);
    longint cyc;
    longint best;
    bit value;
    ph.list.prepare();
    any = 0;
    value = 0;
    best = 0;
    cyc = floor_div(t - ph.origin, ph.list.cycle_time);
    for (longint k = cyc - 1; k <= cyc + 1; k++) begin
      if (k < 0) continue;
      foreach (ph.list.event_at[i]) begin
        longint when;
        when = ph.origin + k * ph.list.cycle_time + ph.list.event_at[i];
        if (when > t || when < earliest) continue;
        if (ph.list.event_rise[i] && when >= rise_limit) continue;
        if (!any || when > best || (when == best && ph.list.event_rise[i])) begin
          best = when;
          value = ph.list.event_rise[i];
          any = 1;
        end
      end
    end
    return value;
  endfunction

  function bit hold_expected(int p, longint c);
    bj_gate_phase ph;
    bit value;
    bit any;
    int k;
    ph = phase_of(p, c, k);
    value = 0;
    // From the next list's start less its hold advance, its hold entries are seen and the
    // running list raises hold for none of its own
    if (ph != null && ph.running) begin
      longint limit;
      limit = 64'h7FFF_FFFF_FFFF_FFFF;
      if (k + 1 < phases[p].size() && phases[p][k+1].running)
        limit = phases[p][k+1].origin - phases[p][k+1].list.hold_advance + phases[p][k+1].shift -
            ph.shift;
      value = hold_events(ph, now_ns(c) - ph.shift, ph.origin - ph.list.hold_advance, any, limit);
    end
    if (k + 1 < phases[p].size() && phases[p][k+1].running) begin
      bj_gate_phase next;
      next = phases[p][k+1];
      if (hold_events(next, now_ns(c) - next.shift, next.origin - next.list.hold_advance, any) &&
          any)
        value = 1;
    end
    return value;
  endfunction

  function logic [7:0] states_expected(int p, longint c);
    bj_gate_phase ph;
    int k;
    ph = phase_of(p, c, k);
    if (ph == null) return 8'hFF;
    if (!ph.running) return ph.fixed_states;
    return ph.list.states[entry_at(ph, now_ns(c) - ph.shift)];
  endfunction

  // Time to the next close of a class, following the running list
  function longint ttc_expected(int p, longint c, int tclass);
    bj_gate_phase ph;
    bj_gate_list l;
    longint t;
    longint cyc;
    int k;
    int slot;
    ph = phase_of(p, c, k);
    if (ph == null) return TTC_NONE;
    if (!ph.running) return ph.fixed_states[tclass] ? pending_ttc(p, k, c, tclass, TTC_NONE) : 0;
    l = ph.list;
    l.prepare();
    t = now_ns(c) - ph.shift;
    cyc = floor_div(t - ph.origin, l.cycle_time);
    slot = l.slot_of(offset_in_cycle(ph, t));
    if (!l.states[l.index[slot]][tclass]) return 0;
    for (int n = 1; n <= 2 * l.starts.size(); n++) begin
      int s;
      longint at;
      s = (slot + n) % l.starts.size();
      at = ph.origin + (cyc + (slot + n) / l.starts.size()) * l.cycle_time + l.starts[s];
      if (!l.states[l.index[s]][tclass]) return pending_ttc(p, k, c, tclass, at - t);
    end
    return pending_ttc(p, k, c, tclass, TTC_NONE);
  endfunction

  // While a change is pending, the close may come from the new list
  function longint pending_ttc(int p, int k, longint c, int tclass, longint own);
    bj_gate_phase next;
    longint to_start;
    longint first;
    if (k + 1 >= phases[p].size() || !phases[p][k+1].running) return own;
    next = phases[p][k+1];
    next.list.prepare();
    to_start = next.origin - (now_ns(c) - next.shift);
    first = -1;
    foreach (next.list.starts[i])
      if (first < 0 && !next.list.states[next.list.index[i]][tclass]) first = next.list.starts[i];
    if (first < 0) return own;
    return (to_start + first < own) ? to_start + first : own;
  endfunction

  // Called every cycle by the harness
  function void sample(logic [NUM_NET_PORTS-1:0] hold_req, logic [NUM_NET_PORTS-1:0] active);
    if (!model.tm.known) return;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      bit expected;
      if (!watched[p]) continue;
      expected = hold_expected(p, cycle) | hold_value[p];
      // While a PORT_CTRL write is in flight the writer checks the software hold, so we check
      // only that the schedule's hold shows, and keep what was seen
      if (hold_tracked[p]) begin
        check(hold_req[p] == expected, $sformatf(
              "port %0d hold_req_o is %0d at %0d ns, the schedule gives %0d", p, hold_req[p],
              now_ns(cycle), expected));
      end else begin
        check(hold_req[p] || !hold_expected(p, cycle), $sformatf(
              "port %0d hold_req_o is low at %0d ns during a PORT_CTRL write, the schedule holds",
              p, now_ns(cycle)));
        expected = hold_req[p];
      end
      if (hold_at[p].exists(cycle - 1) && hold_at[p][cycle-1] != expected) hold_edges++;
      hold_at[p][cycle] = expected;
      active_at[p][cycle] = active[p];
      states_at[p][cycle] = states_expected(p, cycle);
      for (int c = 0; c < NUM_CLASSES; c++)
        if (ttc_classes[p][c]) ttc_at[p][c][cycle] = ttc_expected(p, cycle, c);
      cycles_checked++;
    end
  endfunction
endclass

bj_gate_model gates;

// Frame starts on the network transmit interfaces, with the octets each frame sent
class bj_tx_start;
  int port;
  int side;
  longint t_start;
  longint t_end;
  int octets;
  int id;
endclass

bj_tx_start tx_starts[NUM_NET_PORTS][$];
bit record_starts;
