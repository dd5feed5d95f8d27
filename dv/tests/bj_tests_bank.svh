// Buffer fill, bank balance and discard at line rate

// Every cell a receive context holds ahead of its next frame
localparam int HELD_AHEAD_CELLS = 3;

// Cells the fill pool keeps for the pre-allocation beyond ADM_HEADROOM
localparam int FILL_MARGIN_CELLS = 64;

// Cells by which the banks' free counts may differ, per bank. Admission measures the pool by
// its emptiest bank, so a fill bound allows this much per bank on top.
localparam int BANK_SLACK_CELLS = 8;

localparam int ADM_HEADROOM_DEFAULT = NUM_CELLS * 27 / 1024;

localparam int FULL_OCTETS = 1518;
localparam longint FULL_CLOSED_NS = 80_000;
localparam longint FULL_OPEN_NS = 120_000;
localparam longint FULL_FEED_STOP_NS = 10_000;
localparam int FULL_POLL_CYCLES = 256;
localparam int FULL_START_WATCH = 200;

bj_frame full_sent[NUM_NET_PORTS][NUM_SIDES][$];

// Frames of a round without a copy, booked as refusals or truncations from the port counters.
// Refusals per side are what the receive counters of that side miss. A truncated frame is
// counted with whole cells short of its length, and its octets and size bucket are taken from
// the counters once that is checked.
task full_book(int p, bit trunc_allowed, output int refused_total, output int trunc_total);
  int admission;
  int commit_full;
  int trunc;
  int lost[NUM_SIDES];
  int refused[NUM_SIDES];
  bj_frame none[NUM_SIDES][$];
  logic [31:0] value;
  read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION, admission);
  read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_COMMIT_FULL, commit_full);
  read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC, trunc);
  admission -= int'(model.rx_drop[p][DROP_IDX_ADMISSION]);
  commit_full -= int'(model.rx_drop[p][DROP_IDX_COMMIT_FULL]);
  trunc -= int'(model.rx_err[p][ERR_IDX_TRUNC]);
  for (int s = 0; s < NUM_SIDES; s++) begin
    foreach (full_sent[p][s][k]) if (copies_left(full_sent[p][s][k]) == 0) none[s].push_back(full_sent[p][s][k]);
    lost[s] = none[s].size();
    reg_read(port_addr(p, PREG_RX_FRAMES + 4 * s), value);
    refused[s] = int'(model.rx_frames[p][s]) - int'(value);
  end
  $display("bank_full_order: port %0d sent %0d + %0d, %0d + %0d without a copy, %0d refused, %0d commit full, %0d truncated",
           p, full_sent[p][0].size(), full_sent[p][1].size(), lost[0], lost[1], admission,
           commit_full, trunc);
  check(commit_full == 0, $sformatf(
        "port %0d dropped %0d frames of 1,518 octets for a full commit FIFO", p, commit_full));
  check(refused[0] + refused[1] == admission, $sformatf(
        "port %0d counts %0d refusals, its RX_FRAMES miss %0d and %0d", p, admission, refused[0],
        refused[1]));
  check(lost[0] + lost[1] == admission + trunc, $sformatf(
        "port %0d: %0d frames left no copy, counted %0d refused and %0d truncated", p,
        lost[0] + lost[1], admission, trunc));
  if (!trunc_allowed)
    check(trunc == 0, $sformatf(
          "port %0d truncated %0d frames that admission with its headroom must take whole", p,
          trunc));
  for (int s = 0; s < NUM_SIDES; s++) begin
    check(refused[s] >= 0 && refused[s] <= lost[s], $sformatf(
          "port %0d side %0d: %0d refusals by RX_FRAMES, %0d frames without a copy", p, s,
          refused[s], lost[s]));
    foreach (none[s][k])
      if (k < refused[s]) expect_refused(none[s][k]);
      else expect_truncated(none[s][k], none[s][k].data.size());
  end
  if (trunc > 0) adopt_truncated_octets(p, trunc, FULL_OCTETS);
  refused_total = admission;
  trunc_total = trunc;
endtask

task adopt_truncated_octets(int p, int trunc, int length);
  longint unsigned octets;
  longint unsigned bucket_sum;
  longint short_by;
  stats_read64(stats_addr(STATS_GROUP_RX, p, RXS_OCTETS), octets);
  short_by = longint'(stats.rx[p][RXS_OCTETS]) - longint'(octets);
  check(short_by >= longint'(trunc) * CELL_OCTETS &&
        short_by <= longint'(trunc) * (length - CELL_OCTETS) && short_by % CELL_OCTETS == 0,
        $sformatf("port %0d RX_OCTETS %0d, %0d short of whole frames for %0d truncated frames",
                  p, octets, short_by, trunc));
  stats.rx[p][RXS_OCTETS] = octets;
  stats.rx[p][RXS_SIZE+size_bucket(length)] -= trunc;
  bucket_sum = 0;
  for (int b = 0; b < 7; b++) begin
    longint unsigned n;
    stats_read64(stats_addr(STATS_GROUP_RX, p, RXS_SIZE + b), n);
    check(n >= stats.rx[p][RXS_SIZE+b], $sformatf(
          "port %0d size bucket %0d reads %0d, below the %0d whole frames", p, b, n,
          stats.rx[p][RXS_SIZE+b]));
    bucket_sum += n - stats.rx[p][RXS_SIZE+b];
    stats.rx[p][RXS_SIZE+b] = n;
  end
  check(bucket_sum == trunc, $sformatf(
        "port %0d size buckets hold %0d truncated frames, %0d counted", p, bucket_sum, trunc));
endtask

// One round: the gates are shut while every receive context sends 1,518-octet frames until
// admission refuses them, then all gates open in one cycle. Round 0 runs with the default
// admission settings, under which a 1,518-octet frame admitted from the shared pool always
// finds its cells. Round 1 has no headroom and no reserves, so the pool runs down to its last
// cells and a frame in flight may be truncated.
task full_round(int round, longint base);
  longint closed_at;
  longint open_at;
  longint feed_stop;
  longint open_cycle;
  int free_min;
  int bound;
  int refused;
  int truncated;
  longint first_start[NUM_NET_PORTS][NUM_SIDES];
  longint earliest;
  longint latest;
  logic [31:0] value;

  closed_at = base;
  while (closed_at < time_now_ns() + 1000) closed_at += FULL_CLOSED_NS + FULL_OPEN_NS;
  open_at = closed_at + FULL_CLOSED_NS;
  open_cycle = gates.cycle_at(open_at);
  feed_stop = gates.cycle_at(open_at - FULL_FEED_STOP_NS);
  if (round == 1) begin
    reg_write(REG_ADM_HEADROOM, 0);
    reg_write(REG_ADM_RESERVE_EXP, 0);
    reg_write(REG_ADM_RESERVE_PRE, 0);
  end
  wait_cycles(int'(gates.cycle_at(closed_at) - cycle) + 10);
  foreach (full_sent[p, s]) full_sent[p][s].delete();

  // Fill, watching the lowest FREE_CELLS
  free_min = NUM_CELLS;
  while (cycle < feed_stop) begin
    for (int p = 0; p < NUM_NET_PORTS; p++)
      for (int s = 0; s < NUM_SIDES; s++)
        while (rx_pending[p][s].size() < 2) begin
          bj_frame f;
          f = sized_frame(FULL_OCTETS, station_mac(fast_peer(p)), p,
                          (s == SIDE_EXP) ? SCHED_EXP_CLASS : SCHED_PRE_CLASS);
          full_sent[p][s].push_back(f);
          send(p, s, f);
        end
    reg_read(REG_FREE_CELLS, value);
    if (int'(value) < free_min) free_min = int'(value);
    wait_cycles(FULL_POLL_CYCLES);
  end
  while (sources_busy()) wait_cycles(20);
  check(cycle < open_cycle, $sformatf(
        "round %0d: the last frame came in at cycle %0d, after the gates opened at %0d", round,
        cycle, open_cycle));
  reg_read(REG_FREE_CELLS, value);
  if (int'(value) < free_min) free_min = int'(value);

  // Admission stops once the fill pool is down to its margin and headroom. FREE_CELLS leaves
  // out the cells held ahead and adds the unused reserves of the management port's two
  // contexts, and the bank slack.
  bound = (round == 0) ? ADM_HEADROOM_DEFAULT + 2 * (NUM_CELLS / 128 - HELD_AHEAD_CELLS) : 0;
  bound += FILL_MARGIN_CELLS + NUM_BANKS * BANK_SLACK_CELLS;
  $display("FIGURE bank_full_order_round%0d_free_min %0d cells, bound %0d", round, free_min,
           bound);
  check(free_min <= bound, $sformatf(
        "round %0d: FREE_CELLS never fell below %0d, admission stopped above its bound of %0d",
        round, free_min, bound));

  // Every side starts together when the gates open. A preemptable frame is cut on the wire
  // by the express frames behind it, so starts are taken from tvalid, not from frame ends.
  wait_cycles(int'(open_cycle - cycle) - 10);
  foreach (first_start[p, s]) begin
    first_start[p][s] = -1;
    check(!tx_in_frame[p][s], $sformatf(
          "round %0d: port %0d side %0d sends before the gates open", round, p, s));
  end
  while (cycle < open_cycle + FULL_START_WATCH) begin
    wait_cycles(1);
    foreach (first_start[p, s]) if (first_start[p][s] < 0 && tx_in_frame[p][s]) first_start[p][s] = cycle;
  end
  earliest = -1;
  latest = -1;
  foreach (first_start[p, s]) begin
    check(first_start[p][s] >= 0, $sformatf(
          "round %0d: port %0d side %0d started no frame in the %0d cycles after the gates opened",
          round, p, s, FULL_START_WATCH));
    if (earliest < 0 || first_start[p][s] < earliest) earliest = first_start[p][s];
    if (first_start[p][s] > latest) latest = first_start[p][s];
  end
  $display("FIGURE bank_full_order_round%0d_start_spread %0d cycles", round, latest - earliest);
  check(latest - earliest <= ALIGN_SPREAD_MAX, $sformatf(
        "round %0d: the sixteen sides started over %0d cycles, not together", round,
        latest - earliest));

  // Drain, then book every frame without a copy
  drain_quiet();
  print_drops();
  refused = 0;
  truncated = 0;
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    int r;
    int t;
    full_book(p, round == 1, r, t);
    refused += r;
    truncated += t;
  end
  $display("FIGURE bank_full_order_round%0d %0d refused, %0d truncated", round, refused,
           truncated);
  check(refused > 0, $sformatf("round %0d: no frame was refused, the buffer never filled", round));
  sb.allow_loss = 0;
  sb.final_check();
  check_counters(1);
  check_stats(1);
  check_idle();
  sb.allow_loss = 1;
endtask

task test_bank_full_order();
  bj_gate_list l;
  longint base;
  int ports[$];
  bj_gate_list lists[$];
  sched_setup();
  l = make_list('{FULL_CLOSED_NS, FULL_OPEN_NS}, '{8'h00, 8'hFF}, '{GATE_OP_SET, GATE_OP_SET}, 0);
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    ports.push_back(p);
    lists.push_back(l);
  end
  gate_start_all(ports, lists, base);
  foreach (ports[i]) gates.ttc_classes[ports[i]] = '0;
  sb.allow_loss = 1;
  for (int round = 0; round < 2; round++) full_round(round, base);
  sb.allow_loss = 0;
  foreach (ports[i]) gate_stop(ports[i]);
  finish_traffic();
endtask

// Port 0 alternates 64-octet frames to a congested port 4 with 7-cell frames to an idle port
// 1. Were every cell placed in the bank after the one before, the congested frames would all
// sit in one bank. The register map has no free count per bank, so the test checks FREE_CELLS
// against the cells held at port 4 and that no frame is refused or truncated: the pool never
// comes near its headroom.
localparam int BALANCE_PAIRS = 2200;
localparam int BALANCE_CONGESTED = 4;
localparam int BALANCE_IDLE = 1;
localparam int BALANCE_LONG_OCTETS = 7 * CELL_OCTETS;
localparam int BALANCE_IN_FLIGHT = 64;
localparam int BALANCE_STAGED = 8;
localparam int BALANCE_POLL_STEPS = 8;

task test_bank_balance();
  logic [31:0] value;
  int low;
  int high;
  int sent;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  tx_stall[BALANCE_CONGESTED][SIDE_EXP] = 1;
  tx_stall[BALANCE_CONGESTED][SIDE_PRE] = 1;
  low = NUM_CELLS;
  high = 0;
  sent = 0;
  for (int n = 0; sent < BALANCE_PAIRS; n++) begin
    while (rx_pending[0][SIDE_EXP].size() < 8 && sent < BALANCE_PAIRS) begin
      send(0, SIDE_EXP, sized_frame(MIN_FRAME_OCTETS, station_mac(BALANCE_CONGESTED), 0));
      send(0, SIDE_EXP, sized_frame(BALANCE_LONG_OCTETS, station_mac(BALANCE_IDLE), 0));
      sent++;
    end
    if (n % BALANCE_POLL_STEPS == 0) begin
      int held;
      reg_read(REG_FREE_CELLS, value);
      held = model.rx_frames[0][SIDE_EXP] / 2;
      check(int'(value) >= free_cells_idle - held - BALANCE_IN_FLIGHT, $sformatf(
            "FREE_CELLS %0d with about %0d cells held at port %0d, %0d at idle", value, held,
            BALANCE_CONGESTED, free_cells_idle));
      if (int'(value) < low) low = int'(value);
      if (int'(value) > high) high = int'(value);
    end
    wait_cycles(16);
  end
  settle();
  $display("FIGURE bank_balance_free_range %0d to %0d cells while port 0 sent", low, high);
  reg_read(REG_FREE_CELLS, value);
  $display("FIGURE bank_balance_free %0d cells with %0d frames held at port %0d, %0d at idle",
           value, BALANCE_PAIRS, BALANCE_CONGESTED, free_cells_idle);
  check(int'(value) >= free_cells_idle - BALANCE_PAIRS &&
        int'(value) <= free_cells_idle - BALANCE_PAIRS + BALANCE_STAGED, $sformatf(
        "FREE_CELLS %0d with %0d one-cell frames held at port %0d, expected %0d to %0d", value,
        BALANCE_PAIRS, BALANCE_CONGESTED, free_cells_idle - BALANCE_PAIRS,
        free_cells_idle - BALANCE_PAIRS + BALANCE_STAGED));
  reg_expect(port_addr(0, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), 0,
             "RX_DROP_ADMISSION of port 0 with the pool far from its headroom");
  reg_expect(port_addr(0, PREG_RX_ERR + 4 * ERR_IDX_TRUNC), 0,
             "RX_ERR_TRUNC of port 0 with the pool far from its headroom");
  tx_stall[BALANCE_CONGESTED][SIDE_EXP] = 0;
  tx_stall[BALANCE_CONGESTED][SIDE_PRE] = 0;
  finish_traffic();
endtask

// Long frames with a bad FCS on both contexts of every port at line rate, one good frame in
// eight. The discard engine must free them as fast as they come, so admission never refuses
// a frame, and every discard is counted as an FCS error.
localparam int DISCARD_CYCLES = 40_000;
localparam int DISCARD_GOOD_EVERY = 8;

task test_discard_fcs();
  logic [31:0] value;
  int free_min;
  int bad;
  int count;
  longint stop;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  free_min = NUM_CELLS;
  bad = 0;
  count = 0;
  stop = cycle + DISCARD_CYCLES;
  while (cycle < stop) begin
    for (int p = 0; p < NUM_NET_PORTS; p++)
      for (int s = 0; s < NUM_SIDES; s++)
        while (rx_pending[p][s].size() < 2) begin
          bj_frame f;
          count++;
          if (count % DISCARD_GOOD_EVERY == 0) begin
            f = sized_frame(rnd_range(MIN_FRAME_OCTETS, 1518), station_mac(fast_peer(p)), p);
          end else begin
            f = sized_frame(rnd_range(1518, MAX_FRAME_OCTETS), station_mac(fast_peer(p)), p);
            f.data[f.data.size()-1] ^= 8'h5A;
            bad++;
          end
          send(p, s, f);
        end
    reg_read(REG_FREE_CELLS, value);
    if (int'(value) < free_min) free_min = int'(value);
    wait_cycles(64);
  end
  $display("FIGURE discard_fcs %0d frames with a bad FCS, FREE_CELLS at least %0d", bad, free_min);
  finish_traffic();
  begin
    longint counted;
    counted = 0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      reg_read(port_addr(p, PREG_RX_ERR + 4 * ERR_IDX_FCS), value);
      counted += value;
      reg_expect(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), 0, $sformatf(
                 "RX_DROP_ADMISSION of port %0d while discarding", p));
    end
    check(counted == bad, $sformatf("RX_ERR_FCS counts %0d frames, %0d were sent with a bad FCS",
                                    counted, bad));
  end
endtask

task run_bank_test(string name);
  case (name)
    "bank_full_order": test_bank_full_order();
    "bank_balance": test_bank_balance();
    "discard_fcs": test_discard_fcs();
    default: run_wheel_test(name);
  endcase
endtask
