// Cut-through streams, cell release and aligned transmit starts

localparam int CT_RING_BEATS_TB = 64;
localparam int CT_RING_MARGIN = 16;
localparam int CT_IDLE_FREE_CELLS = NUM_CELLS - 3 * NUM_STREAMS;
localparam int CT_GROUP_SPEEDS = 9;
localparam int CT_GAP_CYCLES = 200;
localparam int CT_READER_LEAD = 32;

// Group of a 25 Gb/s egress, a 10 Gb/s egress and a 1 Gb/s egress
localparam logic [8:0] CT_SPEED_GROUP_PORTS = 9'h0A2;
int ct_mixed_speeds[NUM_NET_PORTS] = '{
    CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_25G,
    CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_1G, CT_SPEED_1G};

function int ct_beats(int octets);
  return (octets + KEEP_W - 1) / KEEP_W;
endfunction

// Beats the ingress was ahead of a copy's reader when the frame's last beat came in, from the
// octets on the egress wire by then. The reader can be ahead of the wire by the MAC FIFO, its
// four rows and a few beats in the editor, which the caller gives as lead.
function int ct_reader_lag(bj_frame f, int egress, int lead);
  longint key;
  longint sent;
  key = longint'(f.id) * 16 + egress;
  if (!tx_start_cycle.exists(key) || !rx_last_beat.exists(f.id)) return -1;
  sent = (rx_last_beat[f.id] - tx_start_cycle[key]) * rate_of(model.port_speed(egress)) / RATE_ONE;
  return ct_beats(f.data.size()) - int'(sent) / KEEP_W - lead;
endfunction

task ct_speed_group();
  vlan_set(1, 9'h0FF, 9'h1FF, 1);
  mcast_set(CT_GROUP_SPEEDS, CT_SPEED_GROUP_PORTS);
  fdb_add(GROUP_MAC | 48'(CT_GROUP_SPEEDS), 1, 1, CT_GROUP_SPEEDS);
endtask

task ct_expect_idle_cells();
  check(free_cells_idle == CT_IDLE_FREE_CELLS, $sformatf(
        "FREE_CELLS after initialization %0d, expected %0d", free_cells_idle, CT_IDLE_FREE_CELLS));
endtask

// Largest frames from 25 Gb/s to 25, 10 and 1 Gb/s together. The two slow readers fall more
// than the ring behind and finish from the banks, the fast one stays in the ring.
task test_ct_mcast_speeds();
  int egress[3] = '{1, 5, 7};
  ct_setup(ct_mixed_speeds);
  ct_expect_idle_cells();
  ct_speed_group();
  for (int n = 0; n < 4; n++) begin
    bj_frame f;
    f = sized_frame(MAX_FRAME_OCTETS, GROUP_MAC | 48'(CT_GROUP_SPEEDS), 0);
    if (n == 2) f = ct_bad_fcs(f);
    if (n == 3) f.tuser = 1;
    ct_send(0, f, cycle + 10);
    wait_quiet();
    foreach (egress[i]) begin
      int lag;
      int q;
      q = egress[i];
      ct_expect_cut(f, q, $sformatf("9,216-octet group copy to a %0s egress",
                                    (i == 0) ? "25 Gb/s" : (i == 1) ? "10 Gb/s" : "1 Gb/s"));
      lag = ct_reader_lag(f, q, 0);
      $display("FIGURE ct_mcast_speeds_lag id %0d egress %0d %0d beats behind at the last beat in",
               f.id, q, lag);
      if (i == 0)
        check(lag < CT_RING_BEATS_TB - CT_RING_MARGIN, $sformatf(
              "id %0d to egress %0d was %0d beats behind, it should stay in the ring", f.id, q,
              lag));
      else
        check(ct_reader_lag(f, q, CT_READER_LEAD) > CT_RING_BEATS_TB + CT_RING_MARGIN, $sformatf(
              "id %0d to egress %0d was only %0d beats behind, the test wants it past the ring",
              f.id, q, lag));
    end
  end
  ct_finish();
endtask

// Runs of long frames at equal speeds, each in the ring from its first beat to its last. Every
// frame starts CT_GAP_CYCLES after the one before has come in, which is after its copy left.
task test_ct_release();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_2G5, CT_SPEED_2G5,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_1G, CT_SPEED_1G};
  int src[4] = '{0, 4, 2, 6};
  int dst[4] = '{1, 5, 3, 7};
  int low[4] = '{4000, 2000, 1000, 300};
  int high[4] = '{MAX_FRAME_OCTETS, MAX_FRAME_OCTETS, 3000, 1200};
  int count[4] = '{10, 8, 5, 5};
  bj_frame sent[$];
  ct_setup(speeds);
  ct_expect_idle_cells();
  for (int half = 0; half < 2; half++) begin
    for (int i = 0; i < 4; i++) begin
      longint at;
      at = cycle + 20;
      for (int n = 0; n < count[i]; n++) begin
        bj_frame f;
        // Every other run goes the other way
        int from;
        int to;
        from = (half == 0) ? src[i] : dst[i];
        to = (half == 0) ? dst[i] : src[i];
        f = ct_frame(rnd_range(low[i], high[i]), to, from);
        ct_send(from, f, at);
        sent.push_back(f);
        at += ct.wire_cycles(speeds[from], f.data.size() + WIRE_OVERHEAD) + CT_GAP_CYCLES;
      end
    end
    wait_quiet();
    foreach (sent[k]) ct_expect_cut(sent[k], read_egress(sent[k]), "long frame at equal speeds");
    sent.delete();
    check_idle();
  end
  ct_finish();
  check(ct.cut_count[CT_SPEED_25G][CT_SPEED_25G] >= 20 &&
        ct.cut_count[CT_SPEED_10G][CT_SPEED_10G] >= 16 &&
        ct.cut_count[CT_SPEED_2G5][CT_SPEED_2G5] >= 10 &&
        ct.cut_count[CT_SPEED_1G][CT_SPEED_1G] >= 10, "a speed pair cut through fewer frames than sent");
endtask

// Egress of a frame to a station address
function int read_egress(bj_frame f);
  for (int q = 0; q < NUM_PORTS; q++) begin
    logic [47:0] da;
    for (int i = 0; i < 6; i++) da[47-8*i-:8] = f.data[i];
    if (da == station_mac(q)) return q;
  end
  return -1;
endfunction

// One express context sends short and long frames to changing egress ports, back to back or
// with gaps. A long frame right behind a long one to the same egress meets that egress busy
// (its copy trails the ingress by 27 beats or more) and must be stored.
task test_ct_back_to_back();
  int rotation[6] = '{1, 4, 2, 5, 3, 6};
  bj_frame sent[$];
  int gap_of[$];
  int egress_of[$];
  int stored_behind;
  int behind;
  int same_checked;
  longint at;
  int next;
  ct_setup(ct_fast_speeds);
  next = 0;
  at = cycle + 20;
  for (int round = 0; round < 4; round++) begin
    for (int n = 0; n < 16; n++) begin
      bj_frame f;
      int gap;
      int q;
      bit long_frame;
      // Gaps: none, none, a short one and one long enough for every copy to have left
      case (n % 4)
        0, 1: gap = 0;
        2: gap = 40;
        default: gap = 4000;
      endcase
      long_frame = !(n % 4 == 2 || n % 8 == 7);
      if (n % 8 == 5 && egress_of.size() != 0) q = egress_of[egress_of.size()-1];
      else begin
        q = rotation[next%6];
        next++;
      end
      f = ct_frame(long_frame ? rnd_range(ct_long_octets(CT_SPEED_25G), 2500) :
                   rnd_range(MIN_FRAME_OCTETS, 300), q, 0);
      at += gap;
      ct_send(0, f, gap == 0 ? 0 : at);
      at += ct.wire_cycles(CT_SPEED_25G, f.data.size() + WIRE_OVERHEAD);
      sent.push_back(f);
      gap_of.push_back(gap);
      egress_of.push_back(q);
    end
    wait_quiet();
    at = cycle + 20;
  end

  stored_behind = 0;
  behind = 0;
  same_checked = 0;
  foreach (sent[k]) begin
    bit long_frame;
    long_frame = sent[k].data.size() >= ct_long_octets(CT_SPEED_25G);
    check(tx_start_cycle.exists(longint'(sent[k].id) * 16 + egress_of[k]), $sformatf(
          "id %0d never left egress %0d", sent[k].id, egress_of[k]));
    if (k == 0 || !long_frame) continue;
    if (gap_of[k] == 0 && sent[k-1].data.size() >= ct_long_octets(CT_SPEED_25G)) begin
      if (egress_of[k] == egress_of[k-1]) begin
        check(!ct_cut(sent[k], egress_of[k]), $sformatf(
              "id %0d cut through right behind id %0d to the same egress %0d", sent[k].id,
              sent[k-1].id, egress_of[k]));
        same_checked++;
      end else begin
        behind++;
        if (!ct_cut(sent[k], egress_of[k])) stored_behind++;
      end
    end
    if (gap_of[k] >= 4000) ct_expect_cut(sent[k], egress_of[k], "long frame after a long gap");
  end
  $display("FIGURE ct_back_to_back_stored %0d of %0d long frames right behind a long one", stored_behind,
           behind);
  check(same_checked >= 2, $sformatf("only %0d frames right behind one to the same egress",
                                     same_checked));
  check(stored_behind > 0, "no frame right behind a long frame of its context was stored");
  ct_finish();
endtask

// Reset while a copy is replayed, from the ring (the frame still coming in) or from the banks
// (the frame in, the 1 Gb/s copy still going out), then traffic again
task test_ct_reset_replay();
  ct_setup(ct_mixed_speeds);
  ct_expect_idle_cells();
  ct_speed_group();
  for (int round = 0; round < 4; round++) begin
    bj_frame f;
    bj_frame again;
    longint started;
    sb.allow_loss = 1;
    f = sized_frame(MAX_FRAME_OCTETS, GROUP_MAC | 48'(CT_GROUP_SPEEDS), 0);
    ct_send(0, f, cycle + 10);
    started = cycle;
    while (!tx_in_frame[7][SIDE_EXP]) begin
      wait_cycles(1);
      check(cycle - started < 2000, "the 1 Gb/s copy never started");
    end
    if (round % 2 == 0) begin
      wait_cycles(rnd_range(10, 500));
      check(rx_busy[0] != 0, "the frame had come in before the reset");
    end else begin
      while (rx_busy[0] != 0) wait_cycles(1);
      wait_cycles(rnd_range(50, 10000));
    end
    check(tx_in_frame[7][SIDE_EXP], "the 1 Gb/s copy was not going out at the reset");
    $display("FIGURE ct_reset_replay round %0d reset %0d cycles after the copy started", round,
             cycle - started);
    reset_dut(8, 1);
    foreach (rx_pending[p, s]) rx_pending[p][s].delete();
    wait_init();
    sb.allow_loss = 0;
    wait_quiet();
    sb.final_check();
    for (int p = 0; p < NUM_PORTS; p++) fdb_add(station_mac(p), 1, 0, p);
    for (int p = 0; p < NUM_NET_PORTS; p++) ct_port(p, ct_mixed_speeds[p], 1);
    ct_speed_group();
    check_idle();

    again = sized_frame(rnd_range(2000, 4000), GROUP_MAC | 48'(CT_GROUP_SPEEDS), 0);
    ct_send(0, again, cycle + 10);
    ct_send(2, ct_frame(rnd_range(1000, 3000), 3, 2), cycle + 10);
    wait_quiet();
    ct_expect_cut(again, 1, "group copy after the reset");
    ct_expect_cut(again, 5, "group copy after the reset");
    ct_expect_cut(again, 7, "group copy after the reset");
    check_idle();
  end
  ct_finish();
endtask

// Every transmit side starts a long frame in the same cycle, when the gates of all network
// ports open together. A context takes its cells from the banks in turn, so its k-th cell
// since reset sits in bank (h + k) mod 8, where h is where its pointer started. Before each
// round every receive context drops a frame of 0 to 7 cells that brings the long frames of all
// sixteen contexts to one bank under a guess of h: the same for every context, the stream
// index, or minus the stream index. A fourth set of rounds drops random runs instead. The
// management port has no gates and is left out.
localparam longint ALIGN_CLOSED_NS = 8_000;
localparam longint ALIGN_OPEN_NS = 6_000;
localparam int ALIGN_SPREAD_MAX = 8;
localparam int ALIGN_ROUNDS = 24;

function int align_guess(int family, int stream);
  case (family)
    0: return 0;
    1: return stream;
    2: return -stream;
    default: return rnd_range(0, NUM_BANKS - 1);
  endcase
endfunction

task test_start_align();
  bj_gate_list l;
  longint base;
  int ports[$];
  bj_gate_list lists[$];
  longint spread_worst;
  int taken[NUM_STREAMS];
  sched_setup();
  l = make_list('{ALIGN_CLOSED_NS, ALIGN_OPEN_NS}, '{8'h00, 8'hFF}, '{GATE_OP_SET, GATE_OP_SET}, 0);
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    ports.push_back(p);
    lists.push_back(l);
  end
  gate_start_all(ports, lists, base);
  foreach (ports[i]) gates.ttc_classes[ports[i]] = '0;
  foreach (taken[s]) taken[s] = 0;
  spread_worst = 0;
  for (int round = 0; round < ALIGN_ROUNDS; round++) begin
    longint closed_at;
    longint open_at;
    int family;
    int target;
    int length;
    bj_frame long_frames[$];
    int long_egress[$];
    longint first;
    longint last;

    // Next list cycle start, which is where the gates close
    closed_at = base;
    while (closed_at < time_now_ns() + 100) closed_at += ALIGN_CLOSED_NS + ALIGN_OPEN_NS;
    open_at = closed_at + ALIGN_CLOSED_NS;
    wait_cycles(int'(gates.cycle_at(closed_at) - cycle) + 10);

    family = round % 4;
    target = rnd_range(0, NUM_BANKS - 1);
    length = rnd_range(1000, 2500);
    for (int p = 0; p < NUM_NET_PORTS; p++)
      for (int s = 0; s < NUM_SIDES; s++) begin
        bj_frame f;
        int stream;
        int cells;
        int q;
        stream = NUM_SIDES * p + s;
        cells = ((target - align_guess(family, stream) - taken[stream]) % NUM_BANKS + 2 * NUM_BANKS) %
            NUM_BANKS;
        // A frame to the ingress port's own station has no destination and is dropped
        if (cells != 0) send(p, s, sized_frame(cells * CELL_OCTETS, station_mac(p), p));
        q = (p + 1) % NUM_NET_PORTS;
        f = sized_frame(length, station_mac(q), p, (s == SIDE_EXP) ? SCHED_EXP_CLASS :
                        SCHED_PRE_CLASS);
        send(p, s, f);
        taken[stream] += cells + cells_of(length);
        long_frames.push_back(f);
        long_egress.push_back(q);
      end

    wait_cycles(int'(gates.cycle_at(open_at + ALIGN_OPEN_NS) - cycle) - 10);
    first = -1;
    last = -1;
    foreach (long_frames[i]) begin
      longint key;
      key = longint'(long_frames[i].id) * 16 + long_egress[i];
      check(tx_start_cycle.exists(key), $sformatf(
            "round %0d: id %0d did not leave egress %0d in the open window", round,
            long_frames[i].id, long_egress[i]));
      if (first < 0 || tx_start_cycle[key] < first) first = tx_start_cycle[key];
      if (tx_start_cycle[key] > last) last = tx_start_cycle[key];
    end
    check(first >= gates.cycle_at(open_at), $sformatf(
          "round %0d: a frame started at cycle %0d, before the gates opened at %0d", round, first,
          gates.cycle_at(open_at)));
    check(last - first <= ALIGN_SPREAD_MAX, $sformatf(
          "round %0d: the sixteen long frames started over %0d cycles, not together", round,
          last - first));
    if (last - first > spread_worst) spread_worst = last - first;
  end
  $display("FIGURE start_align_spread %0d cycles between the first and last start of a round",
           spread_worst);
  foreach (ports[i]) gate_stop(ports[i]);
  finish_traffic();
endtask

// The specification's worst case for the latency: the express headers of all eight network
// ports arrive together at 1 Gb/s, the two contexts of the management port have headers
// waiting in the second group of the header arbiter, and a host broadcast is linked around the
// decisions. Each port sends to its neighbour, so every egress takes one cut-through copy. The
// arrivals move from round to round (all in one cycle, random offsets of up to 3 cycles, and
// the ports in rising and falling order), and so do the host frames, so that over the rounds
// every port's header is served last with the host frames at different places. A round counts
// when all eight copies cut through, and every copy that cut through must start within 64
// cycles of its first beat in.
localparam int CT_SLOW_SECOND_BEAT = 41;
localparam int WORST_ROUNDS = 48;
localparam int WORST_MEASURED_MIN = 40;
localparam int WORST_SPREAD = 3;
localparam int WORST_HOST_EXPRESS_CLASS = 0;

function int worst_offset(int family, int p);
  case (family)
    0: return 0;
    1: return rnd_range(0, WORST_SPREAD);
    2: return p % (WORST_SPREAD + 1);
    default: return WORST_SPREAD - p % (WORST_SPREAD + 1);
  endcase
endfunction

// Host frames of one round: a broadcast of the background class, linked around the decisions,
// then a frame on each context of port 8 whose header comes with the express ones
function void worst_host_load(longint second_beat, int round);
  bj_frame f;
  bj_host_rx_sb_t host;
  host = '0;
  host.tclass = 3'(CT_BACKGROUND_PCP);
  f = sized_frame(MIN_FRAME_OCTETS, BROADCAST, MGMT_PORT, CT_BACKGROUND_PCP);
  f.port = MGMT_PORT;
  f.sb = host;
  f.not_before = second_beat - rnd_range(9, 25);
  mgmt_pending.push_back(f);
  for (int k = 0; k < 2; k++) begin
    host = '0;
    host.tclass = 3'((k == 0) ? WORST_HOST_EXPRESS_CLASS : CT_BACKGROUND_PCP);
    f = sized_frame(MIN_FRAME_OCTETS, station_mac(round % NUM_NET_PORTS), MGMT_PORT,
                    CT_BACKGROUND_PCP);
    f.port = MGMT_PORT;
    f.sb = host;
    f.not_before = second_beat - rnd_range(0, 8);
    mgmt_pending.push_back(f);
  end
endfunction

task test_ct_latency_worst();
  int speeds[NUM_NET_PORTS] = '{default: CT_SPEED_1G};
  int peer[NUM_NET_PORTS] = '{1, 0, 3, 2, 5, 4, 7, 6};
  int measured;
  int cut_total;
  ct_setup(speeds);
  ct_background_class();
  reg_write(port_addr(MGMT_PORT, PREG_PREEMPT), 32'(1 << CT_BACKGROUND_PCP));
  measured = 0;
  cut_total = 0;
  for (int round = 0; round < WORST_ROUNDS; round++) begin
    longint t;
    bj_frame sent[NUM_NET_PORTS];
    int cuts;
    t = cycle + 40;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      sent[p] = ct_frame(rnd_range(100, 400), peer[p], p);
      ct_send(p, sent[p], t + worst_offset(round % 4, p));
    end
    worst_host_load(t + CT_SLOW_SECOND_BEAT, round);
    wait_quiet();
    cuts = 0;
    foreach (sent[p]) if (ct_cut(sent[p], peer[p])) cuts++;
    cut_total += cuts;
    if (cuts == NUM_NET_PORTS) measured++;
  end
  $display("FIGURE ct_latency_worst_rounds %0d of %0d with all eight copies cut through, %0d copies",
           measured, WORST_ROUNDS, cut_total);
  ct_finish(1);
  check(measured >= WORST_MEASURED_MIN, $sformatf(
        "only %0d of %0d rounds cut all eight frames through, so the last header served was not measured often enough",
        measured, WORST_ROUNDS));
endtask

// Every allowed speed pair under the load of the worst case: the second beats of the express
// frames of all eight network ports arrive together, the management port's headers wait and a
// host broadcast is linked. Two round kinds between them use every pair. The ports that send no
// measured frame send a frame to their own station, which has no destination but loads the
// header arbiter.
localparam int PAIRS_ROUNDS = 40;
localparam int PAIRS_MIN_COPIES = 10;

task test_ct_latency_pairs();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_2G5, CT_SPEED_1G,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_2G5, CT_SPEED_1G};
  ct_pair_t kinds[2][$];
  ct_setup(speeds);
  ct_background_class();
  reg_write(port_addr(MGMT_PORT, PREG_PREEMPT), 32'(1 << CT_BACKGROUND_PCP));
  // 25 to 25, 25 to 10, 10 to 10, 10 to 2.5, 2.5 to 2.5, 2.5 to 1, 1 to 1
  kinds[0] = '{'{0, 1}, '{1, 4}, '{4, 5}, '{5, 6}, '{6, 2}, '{2, 3}, '{3, 7}};
  // 25 to 2.5, 25 to 1, 10 to 1, 10 to 10, 2.5 to 2.5
  kinds[1] = '{'{0, 2}, '{1, 3}, '{4, 7}, '{5, 4}, '{2, 6}};
  for (int round = 0; round < PAIRS_ROUNDS; round++) begin
    longint second_beat;
    int dst[NUM_NET_PORTS];
    ct_pair_t pairs[$];
    second_beat = cycle + 60;
    pairs = kinds[round%2];
    foreach (dst[p]) dst[p] = -1;
    foreach (pairs[i]) dst[pairs[i].src] = pairs[i].dst;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      bj_frame f;
      int low;
      int high;
      longint first;
      first = second_beat - ct.wire_cycles(speeds[p], KEEP_W) + worst_offset(round % 4, p);
      if (dst[p] < 0) begin
        f = sized_frame(rnd_range(MIN_FRAME_OCTETS, 200), station_mac(p), p);
      end else begin
        low = (ct_long_octets(speeds[p]) > MIN_FRAME_OCTETS) ? ct_long_octets(speeds[p]) :
            MIN_FRAME_OCTETS;
        high = (speeds[p] == CT_SPEED_1G) ? low + 200 : (speeds[p] == CT_SPEED_2G5) ?
            low + 400 : 1518;
        f = ct_frame(rnd_range(low, high), dst[p], p);
      end
      ct_send(p, f, first);
    end
    worst_host_load(second_beat, round);
    wait_quiet();
  end
  ct_finish(1);
  for (int a = 0; a < 4; a++)
    for (int b = 0; b <= a; b++) begin
      check(ct.cut_count[a][b] >= PAIRS_MIN_COPIES, $sformatf(
            "only %0d cut-through copies measured from speed %0d to speed %0d", ct.cut_count[a][b],
            a, b));
      check(ct.worst[a][b] <= CT_LATENCY_MAX, $sformatf(
            "worst latency from speed %0d to speed %0d is %0d cycles, above %0d", a, b,
            ct.worst[a][b], CT_LATENCY_MAX));
    end
endtask

// Late decisions. Port 0's MAC sends short frames and then a long frame to port 1, all at one
// beat per cycle. In the loaded rounds every network port first sends a run of short
// preemptable frames, which leaves headers waiting in every preemptable header FIFO, and then
// ports 1 to 7 send short express frames. With a preemptable header waiting the arbiter makes
// two express grants for every preemptable one, so among eight busy express contexts port 0 is
// served once in 12 cycles while its frames come every 4. Its header FIFO fills, the long
// frame's header goes in behind three others and waits about 48 cycles, so the long frame has
// more than 48 beats stored at its decision and must be stored and counted. Alone, the same
// burst cuts through. The short frames go to their own port's station, so they have no
// destination.
//
// The preemptable headers are what makes the decision late. Without them port 0 would be
// served once in 8 cycles, and the long frame decided with about 42 beats stored. The gap lets
// the last short frame retire before the long frame's decision in the rounds without load,
// where the pending count of the context would otherwise still be up and store the long frame
// for that reason alone. Under load the short frames are still queued in the MAC when the gap
// ends, so it costs nothing there.
localparam int LATE_SHORT_FRAMES = 8;
localparam int LATE_GAP_CYCLES = 12;
localparam int LATE_PRIME_FRAMES = 9;
localparam int LATE_LOAD_FRAMES = 16;
localparam int LATE_LOAD_LEAD = 36;
localparam int LATE_ROUNDS = 8;
localparam int LATE_LONG_MIN = 2000;
localparam int LATE_LONG_MAX = 4000;

task test_ct_claim_late();
  logic [31:0] count_before;
  logic [31:0] count_after;
  int late_total;
  ct_setup(ct_fast_speeds);
  reg_expect(REG_CT_LATE_COUNT, 0, "CT_LATE_COUNT after reset");
  late_total = 0;
  for (int round = 0; round < LATE_ROUNDS; round++) begin
    bit loaded;
    bj_frame long_frame;
    longint t;
    loaded = round % 2;
    reg_read(REG_CT_LATE_COUNT, count_before);
    t = cycle + 20;
    for (int p = 0; p < NUM_NET_PORTS; p++) rx_burst[p] = (p == 0) || loaded;

    // Preemptable headers first, then the express load
    if (loaded)
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        for (int k = 0; k < LATE_PRIME_FRAMES; k++)
          send(p, SIDE_PRE, sized_frame(MIN_FRAME_OCTETS, station_mac(p), p), t);
        if (p != 0)
          for (int k = 0; k < LATE_LOAD_FRAMES; k++)
            ct_send(p, sized_frame(MIN_FRAME_OCTETS, station_mac(p), p), t + LATE_LOAD_LEAD);
      end

    for (int k = 0; k < LATE_SHORT_FRAMES; k++)
      ct_send(0, sized_frame(MIN_FRAME_OCTETS, station_mac(0), 0), t + LATE_LOAD_LEAD);
    long_frame = ct_frame(rnd_range(LATE_LONG_MIN, LATE_LONG_MAX), 1, 0);
    ct_send(0, long_frame, t + LATE_LOAD_LEAD + LATE_SHORT_FRAMES * ct_beats(MIN_FRAME_OCTETS) +
            LATE_GAP_CYCLES);
    wait_quiet();
    foreach (rx_burst[p]) rx_burst[p] = 0;
    reg_read(REG_CT_LATE_COUNT, count_after);
    check(tx_start_cycle.exists(longint'(long_frame.id) * 16 + 1), $sformatf(
          "round %0d: id %0d never left port 1", round, long_frame.id));
    if (!loaded) begin
      check(ct_cut(long_frame, 1), $sformatf(
            "round %0d: id %0d did not cut through with the header arbiter idle", round,
            long_frame.id));
      check(count_after == count_before, $sformatf(
            "round %0d: CT_LATE_COUNT went from %0d to %0d with the header arbiter idle", round,
            count_before, count_after));
    end else begin
      int stored;
      stored = !ct_cut(long_frame, 1);
      $display("FIGURE ct_claim_late_round %0d id %0d %0s, CT_LATE_COUNT up by %0d", round,
               long_frame.id, stored ? "stored" : "cut through", count_after - count_before);
      check(count_after - count_before == 32'(stored), $sformatf(
            "round %0d: CT_LATE_COUNT went from %0d to %0d, and id %0d was %0s", round,
            count_before, count_after, long_frame.id, stored ? "stored" : "cut through"));
      late_total += int'(count_after - count_before);
    end
  end
  $display("FIGURE ct_claim_late %0d of %0d long frames behind a busy header arbiter were late",
           late_total, LATE_ROUNDS / 2);
  check(late_total > 0, "no decision was late, the test did not reach the refusal");
  ct_finish();
endtask

task run_ct_stream_test(string name);
  case (name)
    "ct_mcast_speeds": test_ct_mcast_speeds();
    "ct_release": test_ct_release();
    "ct_back_to_back": test_ct_back_to_back();
    "ct_reset_replay": test_ct_reset_replay();
    "start_align": test_start_align();
    "ct_latency_worst": test_ct_latency_worst();
    "ct_latency_pairs": test_ct_latency_pairs();
    "ct_claim_late": test_ct_claim_late();
    default: run_sched_test(name);
  endcase
endtask
