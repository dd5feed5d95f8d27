// Spare bank visits, mixed lengths to a congested port and jumbo frames from every port at once

// In each speed group of four ports a, b, c and d, a alternates unicasts to b with multicasts
// to c and d, b alternates unicasts to a with the same multicasts, c alternates unicasts to a
// and b, and d is silent. Every egress then takes exactly its line rate from two ingresses.
// The frames are 64 and 65 octets, and the head of each sits in the bank that had the most
// free cells, so a side that follows its queue in order finds its next bank anywhere on its
// lane's turn. Its own lane gives it a cell about once per half turn, which is too slow for
// 64-octet frames at line rate, and only the visits other lanes leave unused make up the rest.
localparam int SPARE_WARM_UP = 20_000;
localparam int SPARE_WINDOW = 200_000;
localparam int SPARE_GROUP_BASE = 20;
localparam int SPARE_PENDING = 4;

function int spare_dest(int group_port, int k);
  case (group_port)
    0: return (k % 2 == 0) ? 1 : -1;
    1: return (k % 2 == 0) ? 0 : -1;
    2: return k % 2;
    default: return -2;
  endcase
endfunction

task test_wheel_spare();
  int index[NUM_NET_PORTS];
  longint backlog_end;
  longint stop;
  bit started;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int g = 0; g < 2; g++) begin
    int first;
    first = g * NUM_FAST_PORTS;
    mcast_set(SPARE_GROUP_BASE + g, 9'(12 << first));
    fdb_add(GROUP_MAC | 48'(SPARE_GROUP_BASE + g), 1, 1, SPARE_GROUP_BASE + g);
  end
  foreach (index[p]) index[p] = 0;

  // A standing queue of a few frames on every egress, so the small jitter of two merged
  // sources can't show as idle wire
  backlog_end = cycle + 3 * (65 + WIRE_OVERHEAD) * RATE_ONE / rate_of(2) + 200;
  foreach (tx_stall[p, s]) if (p < NUM_NET_PORTS) tx_stall[p][s] = 1;

  stop = cycle + SPARE_WARM_UP + SPARE_WINDOW + 100;
  started = 0;
  while (cycle < stop) begin
    if (cycle >= backlog_end) foreach (tx_stall[p, s]) tx_stall[p][s] = 0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      int group_first;
      group_first = (p < NUM_FAST_PORTS) ? 0 : NUM_FAST_PORTS;
      if (spare_dest(p - group_first, 0) == -2) continue;
      while (rx_pending[p][SIDE_EXP].size() < SPARE_PENDING) begin
        int dest;
        int length;
        logic [47:0] da;
        dest = spare_dest(p - group_first, index[p]);
        length = (index[p] / 2 % 2 == 0) ? MIN_FRAME_OCTETS : MIN_FRAME_OCTETS + 1;
        if (dest < 0) da = GROUP_MAC | 48'(SPARE_GROUP_BASE + group_first / NUM_FAST_PORTS);
        else da = station_mac(group_first + dest);
        send(p, SIDE_EXP, sized_frame(length, da, p));
        index[p]++;
      end
    end
    if (cycle >= stop - SPARE_WINDOW - 100 && !started) begin
      started = 1;
      foreach (wire_busy[p]) begin
        wire_busy[p] = 0;
        wire_idle[p] = 0;
        wire_frames[p] = 0;
        wire_underrun[p] = 0;
        rx_wire_idle[p] = 0;
        wire_starts[p].delete();
      end
      rx_last_beat.delete();
      measure = 1;
    end
    if (cycle >= stop - 100 && measure) measure = 0;
    wait_cycles(8);
  end
  measure = 0;
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    longint total;
    total = wire_busy[p] + wire_idle[p];
    $display("FIGURE %s_port%0d_rate %0.3f %% (%0d frames, %0d idle octets, %0d underruns)",
             test_name, p, 100.0 * wire_busy[p] / total, wire_frames[p], wire_idle[p],
             wire_underrun[p]);
  end
  idle_sources();
  print_drops();
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    int group_port;
    group_port = p % NUM_FAST_PORTS;
    check(wire_frames[p] > 0, $sformatf("egress %0d sent no frame in the window", p));
    check(wire_idle[p] == 0, $sformatf(
          "egress %0d idle for %0d octets in the window behind a standing queue", p, wire_idle[p]));
    if (spare_dest(group_port, 0) != -2)
      check(rx_wire_idle[p] == 0, $sformatf(
            "ingress %0d feeder ran short for %0d octets in the window", p, rx_wire_idle[p]));
  end
  report_rx_fifo();
  finish_traffic();
endtask

// Port 0 alternates frames to a congested port 4 with frames of random length to an idle port
// 1. The congested frames are mostly 64 octets with every fourth one of 2 to 7 cells, so the
// heads of port 4's frames land wherever the idle frames left the banks. Reserves keep their
// defaults, and the fill pool is worked out from FREE_CELLS and CTX_USED by the admission rule
// of the reference model.
//   1. Port 4 stalled, default headroom: nothing refused, and FREE_CELLS follows the cells
//      held at port 4, so every cell left over at a frame's end went back.
//   2. Headroom just under the fill pool less the exact cells of the next pairs, the idle
//      frames in flight and eight cells per bank: still nothing refused or truncated.
//   3. Default headroom, port 4 released at 10 Gb/s while port 5 adds short frames to it, so
//      it stays congested by its rate: nothing refused.
//   4. Port 4 stalled again and the headroom 16 cells above the fill pool less its margin: the
//      rule refuses every frame that port 0 sends from the shared pool.
localparam int MIXED_CONGESTED = 4;
localparam int MIXED_IDLE = 1;
localparam int MIXED_EXTRA = 5;
localparam int MIXED_PAIRS = 1500;
localparam int MIXED_TIGHT_PAIRS = 64;
localparam int MIXED_SLOW_PAIRS = 300;
localparam int MIXED_EXTRA_FRAMES = 600;
localparam int MIXED_IDLE_MAX = 1024;
localparam int MIXED_IN_FLIGHT = 64;
localparam int MIXED_STAGED = 16;
localparam int MIXED_PROBES = 16;
localparam int MIXED_POLL_STEPS = 8;
localparam int MIXED_BRACKET_SLACK = 16;

function int mixed_congested_length(int k);
  return (k % 4 == 3) ? rnd_range(MIN_FRAME_OCTETS + 1, 7 * CELL_OCTETS) : MIN_FRAME_OCTETS;
endfunction

task read_charges(output int charged[NUM_STREAMS], output int free_cells);
  logic [31:0] value;
  for (int s = 0; s < NUM_STREAMS; s++) begin
    reg_read(REG_CTX_USED + 4 * s, value);
    charged[s] = int'(value);
  end
  reg_read(REG_FREE_CELLS, value);
  free_cells = int'(value);
endtask

task mixed_lengths(int pairs, output int lengths[$], output int cells);
  lengths.delete();
  cells = 0;
  for (int k = 0; k < pairs; k++) begin
    lengths.push_back(mixed_congested_length(k));
    cells += cells_of(lengths[k]);
  end
endtask

// Pairs from port 0 with the congested lengths given, and extra frames from port 5, all adding
// their cells to held_cells. With poll set, FREE_CELLS must cover every cell held at the
// congested port.
task mixed_pairs(int lengths[$], int extra, bit poll, ref int held_cells, ref int free_low);
  int sent;
  int extra_sent;
  logic [31:0] value;
  sent = 0;
  extra_sent = 0;
  for (int n = 0; sent < lengths.size() || extra_sent < extra; n++) begin
    while (rx_pending[0][SIDE_EXP].size() < 8 && sent < lengths.size()) begin
      send(0, SIDE_EXP, sized_frame(lengths[sent], station_mac(MIXED_CONGESTED), 0));
      held_cells += cells_of(lengths[sent]);
      send(0, SIDE_EXP, sized_frame(rnd_range(MIN_FRAME_OCTETS, MIXED_IDLE_MAX),
                                    station_mac(MIXED_IDLE), 0));
      sent++;
    end
    while (rx_pending[MIXED_EXTRA][SIDE_EXP].size() < 4 && extra_sent < extra) begin
      int length;
      length = rnd_range(MIN_FRAME_OCTETS, 3 * CELL_OCTETS);
      send(MIXED_EXTRA, SIDE_EXP, sized_frame(length, station_mac(MIXED_CONGESTED), MIXED_EXTRA));
      held_cells += cells_of(length);
      extra_sent++;
    end
    if (n % MIXED_POLL_STEPS == 0) begin
      reg_read(REG_FREE_CELLS, value);
      if (int'(value) < free_low) free_low = int'(value);
      if (poll)
        check(int'(value) >= free_cells_idle - held_cells - MIXED_IN_FLIGHT, $sformatf(
              "FREE_CELLS %0d with at most %0d cells held at port %0d, %0d at idle", value,
              held_cells, MIXED_CONGESTED, free_cells_idle));
    end
    wait_cycles(16);
  end
  settle();
endtask

task mixed_no_refusal(int p, string when);
  int admission;
  int trunc;
  port_counts(p, admission, trunc);
  check(admission == 0 && trunc == 0, $sformatf("port %0d refused %0d and truncated %0d frames %s",
                                                p, admission, trunc, when));
endtask

task test_bank_mixed_congested();
  int held;
  int free_low;
  int charged[NUM_STREAMS];
  int free_cells;
  int fill;
  int headroom;
  int admission;
  int trunc;
  int lengths[$];
  int phase_cells;
  bit predicted;
  logic [31:0] value;
  bj_frame probe[$];
  reset_and_init();
  setup_switch();
  record_idle_cells();
  tx_stall[MIXED_CONGESTED][SIDE_EXP] = 1;
  tx_stall[MIXED_CONGESTED][SIDE_PRE] = 1;

  // Phase 1
  held = 0;
  free_low = NUM_CELLS;
  mixed_lengths(MIXED_PAIRS, lengths, phase_cells);
  mixed_pairs(lengths, 0, 1, held, free_low);
  read_charges(charged, free_cells);
  fill = model.adm_fill_pool(free_cells, charged, HELD_AHEAD_CELLS);
  $display("FIGURE bank_mixed_congested_held %0d cells at port %0d, FREE_CELLS %0d, fill pool %0d, floor %0d",
           held, MIXED_CONGESTED, free_cells, fill, model.adm_fill_floor());
  check(free_cells >= free_cells_idle - held && free_cells <= free_cells_idle - held + MIXED_STAGED,
        $sformatf("FREE_CELLS %0d with %0d cells held at port %0d, expected %0d to %0d",
                  free_cells, held, MIXED_CONGESTED, free_cells_idle - held,
                  free_cells_idle - held + MIXED_STAGED));
  mixed_no_refusal(0, $sformatf("with the fill pool at %0d against a floor of %0d", fill,
                                model.adm_fill_floor()));

  // Phase 2
  mixed_lengths(MIXED_TIGHT_PAIRS, lengths, phase_cells);
  headroom = fill - ADM_POOL_MARGIN_CELLS - phase_cells - MIXED_IN_FLIGHT -
      NUM_BANKS * BANK_SLACK_CELLS;
  $display("FIGURE bank_mixed_congested_tight_headroom %0d cells, fill pool %0d, %0d cells to come",
           headroom, fill, phase_cells);
  reg_write(REG_ADM_HEADROOM, 32'(headroom));
  mixed_pairs(lengths, 0, 1, held, free_low);
  mixed_no_refusal(0, $sformatf("with the fill pool %0d cells above its floor",
                                fill - headroom - ADM_POOL_MARGIN_CELLS - phase_cells));

  // Phase 3
  reg_write(REG_ADM_HEADROOM, 32'(ADM_HEADROOM_DEFAULT));
  tx_stall[MIXED_CONGESTED][SIDE_EXP] = 0;
  tx_stall[MIXED_CONGESTED][SIDE_PRE] = 0;
  mixed_lengths(MIXED_SLOW_PAIRS, lengths, phase_cells);
  mixed_pairs(lengths, MIXED_EXTRA_FRAMES, 1, held, free_low);
  mixed_no_refusal(0, "behind a slow congested port");
  mixed_no_refusal(MIXED_EXTRA, "behind a slow congested port");
  $display("FIGURE bank_mixed_congested_free_low %0d cells", free_low);

  // Phase 4
  tx_stall[MIXED_CONGESTED][SIDE_EXP] = 1;
  tx_stall[MIXED_CONGESTED][SIDE_PRE] = 1;
  wait_cycles(2000);
  read_charges(charged, free_cells);
  fill = model.adm_fill_pool(free_cells, charged, HELD_AHEAD_CELLS);
  reg_write(REG_ADM_HEADROOM, 32'(fill - ADM_POOL_MARGIN_CELLS + MIXED_BRACKET_SLACK));
  reg_read(port_addr(0, PREG_CLASS_USED), value);
  predicted = model.adm_admit(0, charged, int'(value), 0, free_cells + MIXED_BRACKET_SLACK,
                              HELD_AHEAD_CELLS);
  $display("FIGURE bank_mixed_congested_bracket fill pool %0d, headroom %0d, port 0 charged %0d",
           fill, fill - ADM_POOL_MARGIN_CELLS + MIXED_BRACKET_SLACK, charged[0]);
  check(!predicted, "the model admits the probes, so the bracket is not reached");
  for (int k = 0; k < MIXED_PROBES; k++) begin
    bj_frame f;
    f = sized_frame(MIN_FRAME_OCTETS, station_mac(MIXED_IDLE), 0);
    probe.push_back(f);
    send(0, SIDE_EXP, f, cycle + 4 * k * ct_beats(MIN_FRAME_OCTETS));
  end
  settle();
  port_counts(0, admission, trunc);
  $display("FIGURE bank_mixed_congested_refused %0d of %0d probes at the bracket", admission,
           MIXED_PROBES);
  check(admission == MIXED_PROBES && trunc == 0, $sformatf(
        "port 0 refused %0d and truncated %0d of %0d probes with the fill pool at its floor",
        admission, trunc, MIXED_PROBES));
  foreach (probe[k]) expect_refused(probe[k]);

  // Drain, then every cell and charge back
  reg_write(REG_ADM_HEADROOM, 32'(ADM_HEADROOM_DEFAULT));
  tx_stall[MIXED_CONGESTED][SIDE_EXP] = 0;
  tx_stall[MIXED_CONGESTED][SIDE_PRE] = 0;
  report_rx_fifo();
  finish_traffic();
endtask

// All eight network ports start a 9,216-octet frame in the same cycle, each to another port
// of its speed. In the gated rounds both contexts of every port receive one behind closed
// gates, and all gates open in one cycle, so the sixteen transmit sides start together. The
// transmit MAC model takes beats at line rate and fails the test on any underrun. Where a
// frame's head cell lies is the buffer manager's choice, so the rounds can't put the heads in
// one bank.
localparam longint JUMBO_CLOSED_NS = 30_000;
localparam longint JUMBO_OPEN_NS = 40_000;
localparam int JUMBO_GATED_ROUNDS = 2;

// A 10 Gb/s wire needs 5 cycles for the first beat and a 25 Gb/s wire 2
localparam int JUMBO_FIRST_BEAT_SPREAD = 8;

function int jumbo_peer(int p, int shift);
  return (p < NUM_FAST_PORTS) ? (p + shift) % NUM_FAST_PORTS :
      NUM_FAST_PORTS + (p - NUM_FAST_PORTS + shift) % NUM_FAST_PORTS;
endfunction

task jumbo_spread(string round, bj_frame frames[$], int egress[$], output longint first,
                  output longint last);
  first = -1;
  last  = -1;
  foreach (frames[i]) begin
    longint key;
    key = longint'(frames[i].id) * 16 + egress[i];
    check(tx_start_cycle.exists(key), $sformatf(
          "%s: id %0d did not leave egress %0d", round, frames[i].id, egress[i]));
    if (!tx_start_cycle.exists(key)) continue;
    if (first < 0 || tx_start_cycle[key] < first) first = tx_start_cycle[key];
    if (tx_start_cycle[key] > last) last = tx_start_cycle[key];
  end
  $display("FIGURE jumbo_start_all_%s_start_spread %0d cycles", round, last - first);
endtask

task test_jumbo_start_all();
  bj_gate_list l;
  longint base;
  int ports[$];
  bj_gate_list lists[$];
  bj_frame frames[$];
  int egress[$];
  longint first;
  longint last;
  longint start;
  sched_setup();

  // Ungated round: the first beats in the same cycle
  start = cycle + 20;
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    bj_frame f;
    f = sized_frame(MAX_FRAME_OCTETS, station_mac(jumbo_peer(p, 1)), p, SCHED_EXP_CLASS);
    send(p, SIDE_EXP, f, start);
    frames.push_back(f);
    egress.push_back(jumbo_peer(p, 1));
  end
  wait_quiet();
  first = -1;
  last  = -1;
  foreach (frames[i]) begin
    if (first < 0 || frames[i].t_first < first) first = frames[i].t_first;
    if (frames[i].t_first > last) last = frames[i].t_first;
  end
  $display("FIGURE jumbo_start_all_ungated_first_beats %0d cycles apart, wire start at %0d",
           last - first, start);
  check(first > start && last - first <= JUMBO_FIRST_BEAT_SPREAD, $sformatf(
        "ungated round: first beats taken from cycle %0d to %0d, wire start at %0d", first, last,
        start));
  jumbo_spread("ungated", frames, egress, first, last);

  // Gated rounds
  l = make_list('{JUMBO_CLOSED_NS, JUMBO_OPEN_NS}, '{8'h00, 8'hFF}, '{GATE_OP_SET, GATE_OP_SET}, 0);
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    ports.push_back(p);
    lists.push_back(l);
  end
  gate_start_all(ports, lists, base);
  foreach (ports[i]) gates.ttc_classes[ports[i]] = '0;
  for (int round = 0; round < JUMBO_GATED_ROUNDS; round++) begin
    longint closed_at;
    longint open_at;
    frames.delete();
    egress.delete();
    closed_at = base;
    while (closed_at < time_now_ns() + 100) closed_at += JUMBO_CLOSED_NS + JUMBO_OPEN_NS;
    open_at = closed_at + JUMBO_CLOSED_NS;
    wait_cycles(int'(gates.cycle_at(closed_at) - cycle) + 10);
    start = cycle + 10;
    for (int p = 0; p < NUM_NET_PORTS; p++)
      for (int s = 0; s < NUM_SIDES; s++) begin
        bj_frame f;
        int q;
        q = jumbo_peer(p, 2 + round);
        f = sized_frame(MAX_FRAME_OCTETS, station_mac(q), p,
                        (s == SIDE_EXP) ? SCHED_EXP_CLASS : SCHED_PRE_CLASS);
        send(p, s, f, start);
        frames.push_back(f);
        egress.push_back(q);
      end
    wait_cycles(int'(gates.cycle_at(open_at + JUMBO_OPEN_NS) - cycle) - 10);
    jumbo_spread($sformatf("gated%0d", round), frames, egress, first, last);
    check(first >= gates.cycle_at(open_at), $sformatf(
          "gated round %0d: a frame started at cycle %0d, before the gates opened at %0d", round,
          first, gates.cycle_at(open_at)));
    check(last - first <= ALIGN_SPREAD_MAX, $sformatf(
          "gated round %0d: the sixteen jumbo frames started over %0d cycles, not together",
          round, last - first));
  end
  foreach (ports[i]) gate_stop(ports[i]);
  $display("FIGURE jumbo_start_all_underruns %0d", tx_underruns);
  check(tx_underruns == 0, $sformatf("%0d transmit underruns", tx_underruns));
  report_rx_fifo();
  finish_traffic();
endtask

task run_lanes_test(string name);
  case (name)
    "wheel_spare": test_wheel_spare();
    "bank_mixed_congested": test_bank_mixed_congested();
    "jumbo_start_all": test_jumbo_start_all();
    default: run_churn_test(name);
  endcase
endtask
