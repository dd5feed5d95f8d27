// Cut-through reference model: which frames cut through, which leave stomped, and how soon

localparam int CT_ENABLE_BIT = 9;
localparam int CT_LATENCY_MAX = 64;
localparam int CT_GATE_OCTETS = MAX_FRAME_OCTETS;

// Windows of the dynamic conditions, in cycles. The decision comes 10 to 20 cycles after the
// header's second beat (a header can wait up to 10 cycles for forwarding). A stored frame's
// pending count drops no sooner than 17 cycles after its last beat, and the enqueue of an
// express copy makes commit count that egress busy for CT_ENQUEUE_GUARD cycles. A condition
// whose state may change inside the decision window gives CT_EITHER.
localparam int CT_DECIDE_AFTER = 10;
localparam int CT_DECIDE_SLACK = 10;
localparam int CT_COMMIT_MIN = 16;
localparam int CT_ENQUEUE_GUARD = 16;
localparam int CT_IDLE_MARGIN = 24;
localparam int CT_PENDING_CLEAR = 64;
localparam int CT_GATE_MARGIN_NS = 50;

// A stored frame with n copies holds the queue manager's enqueue port for n - 1 cycles after
// its handshake. A stored frame offered then waits, and a decision that finds a request
// waiting from an earlier cycle is refused. The link window of such a frame runs from its
// earliest enqueue over CT_LINK_SLACK cycles of commit delay and its copies.
localparam int CT_LINK_SLACK = 32;
localparam int CT_RECENT_CYCLES = 2000;

class bj_ct_frame;
  int id;
  int ingress;
  int ctx;
  int in_speed;
  int octets;
  longint t_first;
  longint decide_min;
  longint decide_max;
  logic [8:0] dest;
  logic [8:0] exp_dest;
  int pred;
  string reason;
  bit stomp;
  int stomp_cause;
  bit counted_cut;
endclass

class bj_ct_model;
  bj_ref_model m;

  // Frames by id, with their prediction
  bj_ct_frame frames[int];

  // Express copies per egress not yet left, and when the last one left
  bj_expect exp_out[NUM_NET_PORTS][$];
  longint exp_left[NUM_NET_PORTS];

  // Last frame of each receive context
  longint ctx_last_end[NUM_STREAMS];
  int ctx_last_id[NUM_STREAMS];

  // Figures
  longint worst[4][4];
  int cut_count[4][4];
  int predicted[3];
  int seen_cut;
  int seen_stored;
  int either_cut;
  int either_stored;
  bit report_all;

  // Recent stored frames with several copies, and recent frames that may cut through
  bj_ct_frame linking[$];
  bj_ct_frame deciding[$];

  // Copies over the latency target, checked at the end so that the figures still print
  int late_count;
  string first_late;

  function new(bj_ref_model model);
    m = model;
    reset();
  endfunction

  function void reset();
    frames.delete();
    foreach (exp_out[q]) begin
      exp_out[q].delete();
      exp_left[q] = -1000;
    end
    foreach (ctx_last_end[s]) begin
      ctx_last_end[s] = -1000;
      ctx_last_id[s]  = -1;
    end
    linking.delete();
    deciding.delete();
  endfunction

  function bit ct_enabled(int p);
    return p < NUM_NET_PORTS && (m.port_reg(p, PREG_CTRL) >> CT_ENABLE_BIT & 1);
  endfunction

  // Cycles an octet count takes on a port's wire
  function longint wire_cycles(int speed, int octets);
    return (longint'(octets) * RATE_ONE + rate_of(speed) - 1) / rate_of(speed);
  endfunction

  // Time to close a class needs at the egress speed, in ns
  function longint gate_need_ns(int speed);
    case (speed)
      0: return 74_016;
      1: return 29_684;
      2: return 7_517;
      default: return 3_084;
    endcase
  endfunction

  // Last beat of a frame in, seen or estimated
  function longint rx_end_of(bj_ct_frame fr);
    if (rx_last_beat.exists(fr.id)) return rx_last_beat[fr.id];
    return fr.t_first + wire_cycles(fr.in_speed, fr.octets - KEEP_W);
  endfunction

  // Earliest cycle an outstanding express copy can have left the switch, and whether it is
  // held by a closed gate all through the decision window
  function longint earliest_leave(bj_expect e, int q, bj_ct_frame now);
    bj_ct_frame fr;
    longint start;
    longint leave;
    int rest;
    if (e.ct == null) return 0;
    fr = e.ct;
    if (gates != null && gates.watched[q] && m.tm.known && !tx_in_frame[q][SIDE_EXP] &&
        !gates.states_expected(q, now.t_first)[e.tclass] &&
        !gates.states_expected(q, now.decide_max)[e.tclass])
      return now.decide_max + 1000;
    start = (fr.pred == CT_STORED) ? rx_end_of(fr) + CT_COMMIT_MIN : fr.t_first;
    rest = e.data.size() - 2 * 128;
    leave = start + ((rest > 0) ? wire_cycles(m.port_speed(q), rest) : 0);
    if (fr.pred != CT_STORED && leave < rx_end_of(fr)) leave = rx_end_of(fr);
    return leave;
  endfunction

  // Window in which an earlier copy starts to hold its egress as commit sees it: its
  // enqueue, at the decision or after the frame's end
  function void occupancy(bj_ct_frame o, output longint from_min, output longint from_max);
    longint stored_at;
    stored_at = rx_end_of(o) + CT_COMMIT_MIN;
    from_min  = (o.pred == CT_STORED) ? stored_at : o.decide_min;
    from_max  = (o.pred == CT_CUT) ? o.decide_max : stored_at + CT_ENQUEUE_GUARD;
  endfunction

  // Time to close of a class at a port in ns, from the gate model
  function longint ttc_ns(int q, int tclass, longint c);
    if (gates == null || !gates.watched[q] || !m.tm.known) return TTC_NONE;
    return gates.ttc_expected(q, c, tclass);
  endfunction

  // Context bookkeeping at every frame's first beat; the decision sees the frame before
  int prev_id;
  longint prev_end;

  function void frame_start(bj_frame f);
    prev_id = -1;
    if (f.port >= NUM_NET_PORTS) return;
    prev_id  = ctx_last_id[f.ctx];
    prev_end = ctx_last_end[f.ctx];
    if (prev_id >= 0 && rx_last_beat.exists(prev_id)) prev_end = rx_last_beat[prev_id];
    ctx_last_id[f.ctx] = f.id;
    ctx_last_end[f.ctx] = f.t_first + wire_cycles(m.port_speed(f.port), f.data.size() - KEEP_W);
  endfunction

  // Decision for one frame with its destinations, class and filter
  function int decide(bj_frame f, int cls, logic [8:0] dest, bit metered, bj_ct_frame fr,
                      output string why);
    int p;
    int pred;
    p = f.port;
    why = "";
    if (p >= NUM_NET_PORTS || f.side != SIDE_EXP) begin
      why = "not on an express receive context";
      return CT_STORED;
    end
    if (!ct_enabled(p)) begin
      why = "cut-through disabled at the ingress";
      return CT_STORED;
    end
    if (metered) begin
      why = "metered, or its stream filter may discard it at the end";
      return CT_STORED;
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (!dest[q]) continue;
      if (!ct_enabled(q)) begin
        why = $sformatf("cut-through disabled at egress %0d", q);
        return CT_STORED;
      end
      if (m.class_preempt(q, cls)) begin
        why = $sformatf("class %0d preemptable at egress %0d", cls, q);
        return CT_STORED;
      end
      if (m.port_speed(q) > m.port_speed(p)) begin
        why = $sformatf("egress %0d faster than ingress %0d", q, p);
        return CT_STORED;
      end
    end

    // Dynamic conditions over the decision window
    pred = CT_CUT;

    // Earlier frame of the context: in commit, or just enqueued to one of our egresses. Only
    // an express copy starts the enqueue guard, a preemptable one goes to the other side.
    if (prev_id >= 0) begin
      longint held;
      int linked;
      held = prev_end + CT_COMMIT_MIN;
      linked = 0;
      if (frames.exists(prev_id) && frames[prev_id].pred == CT_STORED) begin
        // The count falls when the last accepted copy is linked, one copy a cycle, and the
        // copies of stored frames of other contexts may be linked ahead of them
        linked = $countones(frames[prev_id].dest) - 1;
        held += ((frames[prev_id].exp_dest & dest) != 0 && CT_ENQUEUE_GUARD > linked) ?
            CT_ENQUEUE_GUARD : linked;
        linked += linker_backlog(frames[prev_id]);
      end
      if (fr.decide_max < held) begin
        why = $sformatf("id %0d of the context awaits commit or was just enqueued", prev_id);
        return CT_STORED;
      end
      if (fr.decide_min < prev_end + CT_PENDING_CLEAR + linked) begin
        why  = $sformatf("id %0d of the context may await commit", prev_id);
        pred = CT_EITHER;
      end
    end

    for (int q = 0; q < NUM_NET_PORTS; q++) begin
      longint need;
      if (!dest[q]) continue;
      foreach (exp_out[q][i]) begin
        bj_expect e;
        longint from_min;
        longint from_max;
        e = exp_out[q][i];
        if (e.ct == null) continue;
        occupancy(e.ct, from_min, from_max);
        if (from_min > fr.decide_max) continue;
        if (from_max <= fr.decide_min && earliest_leave(e, q, fr) > fr.decide_max) begin
          why = $sformatf("egress %0d busy with id %0d", q, e.id);
          return CT_STORED;
        end
        why  = $sformatf("egress %0d may be busy with id %0d", q, e.id);
        pred = CT_EITHER;
      end
      if (exp_left[q] + CT_IDLE_MARGIN > fr.decide_min) begin
        why  = $sformatf("egress %0d went idle at cycle %0d", q, exp_left[q]);
        pred = CT_EITHER;
      end

      // Gate: the time to close falls while a gate is open and is 0 while it is shut
      need = gate_need_ns(m.port_speed(q));
      if (gates != null && gates.watched[q]) begin
        longint early;
        longint late;
        early = ttc_ns(q, cls, fr.decide_min);
        late  = ttc_ns(q, cls, fr.decide_max);
        if (early < need - CT_GATE_MARGIN_NS && late < need - CT_GATE_MARGIN_NS) begin
          why = $sformatf("gate of class %0d at egress %0d closes in %0d ns", cls, q, early);
          return CT_STORED;
        end
        if (early < need + CT_GATE_MARGIN_NS || late < need + CT_GATE_MARGIN_NS) begin
          why  = $sformatf("gate of class %0d at egress %0d near its close", cls, q);
          pred = CT_EITHER;
        end
      end
    end

    // Faster than the line rate the decision can come after the ring has lost the first beat
    if (pred == CT_CUT && rx_burst[p]) begin
      why  = "delivered at one beat per cycle, so the decision may be late";
      pred = CT_EITHER;
    end
    return pred;
  endfunction

  // Frame record with its decision window
  function bj_ct_frame new_frame(bj_frame f, logic [8:0] dest, bit stomp);
    bj_ct_frame fr;
    fr = new();
    fr.id = f.id;
    fr.ingress = f.port;
    fr.ctx = f.ctx;
    fr.in_speed = (f.port < NUM_NET_PORTS) ? m.port_speed(f.port) : 3;
    fr.octets = f.data.size();
    fr.t_first = f.t_first;
    fr.decide_min = f.t_first + wire_cycles(fr.in_speed, KEEP_W) - 1 + CT_DECIDE_AFTER;
    fr.decide_max = f.t_first + wire_cycles(fr.in_speed, KEEP_W) + 1 + CT_DECIDE_AFTER +
        CT_DECIDE_SLACK;
    fr.dest = dest;
    fr.exp_dest = '0;
    fr.stomp = stomp;
    return fr;
  endfunction

  // Copies of stored frames of other contexts that may be linked ahead of a stored frame
  function int linker_backlog(bj_ct_frame stored);
    int copies;
    copies = 0;
    foreach (linking[i])
      if (linking[i] != stored && linking[i].ctx != stored.ctx &&
          rx_end_of(linking[i]) <= rx_end_of(stored) &&
          rx_end_of(linking[i]) + CT_LINK_SLACK >= rx_end_of(stored))
        copies += $countones(linking[i].dest);
    return copies;
  endfunction

  // Whether a decision may meet the link of a stored frame with several copies
  function bit link_overlaps(bj_ct_frame linked, bj_ct_frame fr);
    longint from;
    longint to;
    if (linked.ctx == fr.ctx) return 0;
    from = rx_end_of(linked) + CT_COMMIT_MIN;
    to = from + CT_LINK_SLACK + $countones(linked.dest);
    return fr.decide_max >= from && fr.decide_min <= to;
  endfunction

  // Link windows against decision windows, in both directions, over recent frames only
  function void check_links(bj_ct_frame fr, ref string why);
    bj_ct_frame kept[$];
    foreach (linking[i])
      if (rx_end_of(linking[i]) + CT_RECENT_CYCLES > cycle) kept.push_back(linking[i]);
    linking = kept;
    kept.delete();
    foreach (deciding[i])
      if (deciding[i].decide_max + CT_RECENT_CYCLES > cycle) kept.push_back(deciding[i]);
    deciding = kept;
    if (fr.pred == CT_STORED) begin
      if ($countones(fr.dest) < 2) return;
      foreach (deciding[i])
        if (deciding[i].pred != CT_STORED && link_overlaps(fr, deciding[i]))
          make_either(deciding[i], $sformatf("decided while id %0d may be linked", fr.id));
      linking.push_back(fr);
      return;
    end
    foreach (linking[i])
      if (link_overlaps(linking[i], fr)) begin
        fr.pred = CT_EITHER;
        why = $sformatf("decided while id %0d may be linked", linking[i].id);
      end
    deciding.push_back(fr);
  endfunction

  // Called by the model for every frame that reaches the decision
  function bj_ct_frame predict(bj_frame f, int cls, logic [8:0] dest, bit metered, bit stomp);
    bj_ct_frame fr;
    string why;
    fr = new_frame(f, dest, stomp);
    fr.pred = decide(f, cls, dest, metered, fr, why);
    check_links(fr, why);
    fr.reason = why;
    if (f.id >= 0) frames[f.id] = fr;
    predicted[fr.pred]++;
    if (report_all)
      $display("CT cycle %0d id %0d port %0d: %s%s", cycle, f.id, f.port,
               (fr.pred == CT_CUT) ? "cut" : (fr.pred == CT_STORED) ? "stored" : "either",
               (why != "") ? {" (", why, ")"} : "");
    return fr;
  endfunction

  // A frame predicted to cut through whose outcome turns uncertain. A stomped one was counted
  // as enqueued at its prediction, so that count is taken back until a copy of it leaves, and
  // its copies may now never show.
  function void make_either(bj_ct_frame fr, string why);
    if (fr.pred == CT_CUT) begin
      predicted[CT_CUT]--;
      predicted[CT_EITHER]++;
    end
    fr.pred = CT_EITHER;
    fr.reason = why;
    if (!fr.stomp) return;
    if (fr.counted_cut) begin
      m.commit[DROP_NONE]--;
      m.commit[fr.stomp_cause]++;
      fr.counted_cut = 0;
    end
    foreach (exp_out[q, i]) if (exp_out[q][i].ct == fr) exp_out[q][i].optional = 1;
  endfunction

  // A copy the model expects. A decision close to that of an earlier frame that may cut
  // through to the same egress makes both uncertain, unless both come from one context,
  // whose results reach the decision in order.
  function void add_copy(bj_expect e, bj_ct_frame fr);
    int q;
    q = e.egress;
    e.ct = fr;
    if (q >= NUM_NET_PORTS || e.side != SIDE_EXP) return;
    fr.exp_dest[q] = 1;
    if (fr.pred != CT_STORED)
      foreach (exp_out[q][i]) begin
        bj_ct_frame other;
        other = exp_out[q][i].ct;
        if (other != null && other != fr && other.pred != CT_STORED &&
            other.ctx != fr.ctx && fr.decide_min <= other.decide_max + CT_ENQUEUE_GUARD) begin
          make_either(other, $sformatf("decided close to id %0d", fr.id));
          if (fr.pred == CT_CUT) make_either(fr, $sformatf("decided close to id %0d", other.id));
        end
      end
    if (e.stomp && fr.pred == CT_EITHER) e.optional = 1;
    exp_out[q].push_back(e);
  endfunction

  // Checks of a copy that left, called by the scoreboard
  function void copy_left(bj_expect e, int egress, int side);
    bj_ct_frame fr;
    longint t_start;
    longint latency;
    longint rx_end;
    bit cut;
    bit long_frame;
    if (observer != null) observer.copy_left(e, egress, side);
    if (e.stomp) begin
      stats.tx[egress][TXS_ERR]++;
      m.irq_event(IRQ_TX_ERR);
    end
    if (egress < NUM_NET_PORTS && side == SIDE_EXP) begin
      foreach (exp_out[egress][i])
      if (exp_out[egress][i] == e) begin
        exp_out[egress].delete(i);
        break;
      end
      exp_left[egress] = cycle;
    end
    fr = e.ct;
    if (fr == null || egress >= NUM_NET_PORTS) return;

    // A failing frame only leaves when it cut through, and then commit counts it as enqueued
    // rather than dropped. The model counted an uncertain one as dropped until now.
    if (fr.pred == CT_EITHER && fr.stomp && !fr.counted_cut &&
        tx_start_cycle.exists(longint'(e.id) * 16 + egress)) begin
      m.commit[fr.stomp_cause]--;
      m.commit[DROP_NONE]++;
      fr.counted_cut = 1;
    end
    if (!tx_start_cycle.exists(longint'(e.id) * 16 + egress)) return;
    t_start = tx_start_cycle[longint'(e.id)*16+egress];
    latency = t_start - fr.t_first;
    if (!rx_last_beat.exists(fr.id)) return;
    rx_end = rx_last_beat[fr.id];
    cut = t_start <= rx_end;
    long_frame = rx_end - fr.t_first > CT_LATENCY_MAX + 8;
    if (cut) seen_cut++;
    else seen_stored++;
    if (cut || fr.pred == CT_CUT) begin
      int a;
      int b;
      a = fr.in_speed;
      b = m.port_speed(egress);
      cut_count[a][b]++;
      if (latency > worst[a][b]) worst[a][b] = latency;
    end
    case (fr.pred)
      CT_CUT: begin
        if (long_frame)
          check(cut, $sformatf(
                "id %0d to egress %0d was stored and forwarded (first beat out %0d cycles after the first in, last in at %0d), the model expects cut-through",
                fr.id, egress, latency, rx_end - fr.t_first));
        if (latency > CT_LATENCY_MAX) late(fr.id, egress, latency);
      end
      CT_STORED:
      check(!cut, $sformatf(
            "id %0d to egress %0d cut through (first beat out %0d cycles after the first in, before the last in at %0d), the model expects store and forward: %s",
            fr.id, egress, latency, rx_end - fr.t_first, fr.reason));
      default: begin
        if (cut) either_cut++;
        else either_stored++;

        if (cut && latency > CT_LATENCY_MAX) late(fr.id, egress, latency);
      end
    endcase
  endfunction

  function void late(int id, int egress, longint latency);
    if (late_count == 0)
      first_late = $sformatf(
          "id %0d to egress %0d started %0d cycles after its first beat in, above the %0d of cut-through",
          id, egress, latency, CT_LATENCY_MAX);
    late_count++;
  endfunction

  // Whether one copy cut through, for the tests
  function bit copy_cut(int id, int egress);
    longint key;
    key = longint'(id) * 16 + egress;
    if (!tx_start_cycle.exists(key) || !rx_last_beat.exists(id)) return 0;
    return tx_start_cycle[key] <= rx_last_beat[id];
  endfunction

  function longint copy_latency(int id, int egress);
    longint key;
    key = longint'(id) * 16 + egress;
    if (!tx_start_cycle.exists(key) || !frames.exists(id)) return -1;
    return tx_start_cycle[key] - frames[id].t_first;
  endfunction

  // Every allowed speed pair is listed when all_pairs is set, measured or not
  function void report(bit all_pairs = 0);
    string speed_name[4] = '{"1", "2.5", "10", "25"};
    for (int a = 3; a >= 0; a--)
    for (int b = a; b >= 0; b--)
    if (cut_count[a][b] != 0)
      $display("FIGURE ct_latency_%s_to_%s %0d cycles worst of %0d copies", speed_name[a],
               speed_name[b], worst[a][b], cut_count[a][b]);
    else if (all_pairs)
      $display("FIGURE ct_latency_%s_to_%s none measured", speed_name[a], speed_name[b]);
    $display("FIGURE ct_predicted %0d cut %0d stored %0d either", predicted[CT_CUT],
             predicted[CT_STORED], predicted[CT_EITHER]);
    $display("FIGURE ct_seen %0d cut %0d stored, of the either cases %0d cut %0d stored",
             seen_cut, seen_stored, either_cut, either_stored);
  endfunction
endclass

