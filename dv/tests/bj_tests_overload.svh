// Express isolation under a preemptable storm, and whole-frame admission under overload

localparam int ISO_GROUP = 3;
localparam int ISO_FANOUT = 7;

// Storm frames of one length, cast and class per port, so the model can stand any of a port's
// frames in for another when it books the drops
localparam int ISO_LENGTH[4] = '{64, 64, 100, 72};
localparam bit ISO_MCAST[4] = '{0, 1, 0, 1};

bj_frame iso_storm[NUM_NET_PORTS][$];
bj_frame iso_express[$];

// Wait for the sources, then until no copy has left for a while
task drain_quiet(int quiet = 4000);
  longint last_change;
  int last_delivered;
  while (sources_busy()) wait_cycles(50);
  last_change = cycle;
  last_delivered = sb.delivered;
  while (cycle - last_change < quiet) begin
    wait_cycles(100);
    if (sb.delivered != last_delivered) begin
      last_delivered = sb.delivered;
      last_change = cycle;
    end
  end
endtask

// Model and scoreboard bookings for frames the model cannot decide
function void forget_copies(bj_frame f);
  for (int q = 0; q < NUM_PORTS; q++)
    if (sb.by_key.exists(longint'(f.id) * 16 + q)) unexpect_copy(f.id, q);
endfunction

function void expect_dropped_at_receive(bj_frame f, int index);
  forget_copies(f);
  model.rx_frames[f.port][f.side]--;
  model.rx_drop[f.port][index]++;
  stats.rx_refused(f.port, f.side, f.data);
  stats.rx[f.port][RXS_DROP+DROP_IDX_ADMISSION]--;
  stats.rx[f.port][RXS_DROP+index]++;
  model.irq_event(IRQ_RX_DROP);
  model.commit[DROP_NONE]--;
endfunction

// A truncated frame was counted with the octets up to the end of its last cell written
function void expect_truncated(bj_frame f, int stored);
  int bucket;
  forget_copies(f);
  stats.rx[f.port][RXS_OCTETS] -= f.data.size() - stored;
  bucket = size_bucket(f.data.size());
  if (bucket >= 0) stats.rx[f.port][RXS_SIZE+bucket]--;
  bucket = size_bucket(stored);
  if (bucket >= 0) stats.rx[f.port][RXS_SIZE+bucket]++;
  model.rx_err[f.port][ERR_IDX_TRUNC]++;
  stats.rx_error(f.port, ERR_IDX_TRUNC);
  model.irq_event(IRQ_RX_ERR);
  model.commit[DROP_NONE]--;
  model.commit[DROP_RX_ERROR]++;
endfunction

function bit copy_left(bj_frame f, int egress);
  return sb.left_at.exists(longint'(f.id) * 16 + egress);
endfunction

function int copies_left(bj_frame f);
  return sb.delivered_copies.exists(f.id) ? sb.delivered_copies[f.id] : 0;
endfunction

task read_port_reg(int p, int off, output int value);
  logic [31:0] word;
  reg_read(port_addr(p, off), word);
  value = int'(word);
endtask

// Storm isolation

function bj_frame iso_storm_frame(int p);
  logic [47:0] da;
  da = ISO_MCAST[p-NUM_FAST_PORTS] ? (GROUP_MAC | 48'(ISO_GROUP)) : BROADCAST;
  return sized_frame(ISO_LENGTH[p-NUM_FAST_PORTS], da, p);
endfunction

task test_storm_isolation();
  int WarmUp = 12000;
  int Window = 52000;
  bj_case_file cf;
  int index[NUM_FAST_PORTS];
  int largest;
  longint backlog_end;
  longint window_start;
  longint stop;
  int storm_start[NUM_NET_PORTS];
  int storm_in_window;
  int whole[NUM_NET_PORTS];
  int tail_expected_iso[NUM_PORTS][NUM_CLASSES];
  logic [31:0] value;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  vlan_set(1, 9'h0FF, 9'h1FF, 1);
  mcast_set(ISO_GROUP, 9'h0FF);
  fdb_add(GROUP_MAC | 48'(ISO_GROUP), 1, 1, ISO_GROUP);

  // Classes 0 to 3 are preemptable everywhere. Ports 0 to 3 send express classes 4 to 7 and
  // ports 4 to 7 preemptable classes 0 to 3, each by its default PCP.
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    reg_write(port_addr(p, PREG_PREEMPT), 32'h0F);
    reg_write(port_addr(p, PREG_VLAN), 32'(((p + NUM_FAST_PORTS) % NUM_NET_PORTS) << 12 | 1));
  end

  // Queue thresholds stay at their reset values, so only the descriptor reserve keeps the
  // storm's copies off the entries the express queues need

  cf = load_cases(case_dir, "imix");
  largest = 0;
  foreach (cf.items[i]) if (cf.items[i].data.size() > largest) largest = cf.items[i].data.size();
  sb.allow_loss = 1;

  // Express egresses start behind a standing queue of about three of the largest frames
  backlog_end = cycle + 3 * (largest + WIRE_OVERHEAD) * RATE_ONE / rate_of(3) + 200;
  for (int p = 0; p < NUM_FAST_PORTS; p++) tx_stall[p][SIDE_EXP] = 1;
  window_start = cycle + WarmUp;
  stop = window_start + Window;
  foreach (index[p]) index[p] = 0;
  while (cycle < stop) begin
    if (cycle >= backlog_end) for (int p = 0; p < NUM_FAST_PORTS; p++) tx_stall[p][SIDE_EXP] = 0;
    for (int p = 0; p < NUM_FAST_PORTS; p++)
      while (rx_pending[p][SIDE_EXP].size() < 4) begin
        bj_frame f;
        f = frame_from("imix", index[p], station_mac(fast_peer(p)), p);
        index[p]++;
        iso_express.push_back(f);
        send(p, SIDE_EXP, f);
      end
    for (int p = NUM_FAST_PORTS; p < NUM_NET_PORTS; p++)
      while (rx_pending[p][SIDE_PRE].size() < 4) begin
        bj_frame f;
        f = iso_storm_frame(p);
        iso_storm[p].push_back(f);
        send(p, SIDE_PRE, f);
      end
    if (cycle >= window_start && !measure) begin
      foreach (wire_busy[p]) begin
        wire_busy[p] = 0;
        wire_idle[p] = 0;
        wire_frames[p] = 0;
        wire_underrun[p] = 0;
        wire_pre_octets[p] = 0;
        rx_wire_idle[p] = 0;
        wire_starts[p].delete();
      end
      foreach (storm_start[p]) storm_start[p] = model.accepted_first_beats[p];
      measure = 1;
    end
    wait_cycles(8);
  end
  measure = 0;
  storm_in_window = 0;
  for (int p = NUM_FAST_PORTS; p < NUM_NET_PORTS; p++)
    storm_in_window += model.accepted_first_beats[p] - storm_start[p];

  // Express egresses: every octet of the window is express
  $display("FIGURE storm_isolation_offered %0.3f copies per cycle", 1.0 * storm_in_window *
           ISO_FANOUT / Window);
  check(storm_in_window * ISO_FANOUT > Window, $sformatf(
        "storm offered %0d copies in %0d cycles, not more than one a cycle",
        storm_in_window * ISO_FANOUT, Window));
  for (int p = 0; p < NUM_FAST_PORTS; p++) begin
    longint total;
    total = wire_busy[p] + wire_idle[p];
    $display("FIGURE storm_isolation_port%0d_express %0.3f %% (%0d frames, %0d idle octets, %0d preemptable octets)",
             p, 100.0 * (wire_busy[p] - wire_pre_octets[p]) / total, wire_frames[p], wire_idle[p],
             wire_pre_octets[p]);
  end
  for (int p = 0; p < NUM_FAST_PORTS; p++) begin
    check(wire_idle[p] == 0 && wire_pre_octets[p] == 0, $sformatf(
          "express egress %0d gave %0d idle and %0d preemptable octets of the window to other than express",
          p, wire_idle[p], wire_pre_octets[p]));
    check(rx_wire_idle[p] == 0, $sformatf(
          "express ingress %0d feeder ran short for %0d octets in the window", p, rx_wire_idle[p]));
  end
  drain_quiet();
  print_drops();

  // Express: every frame left once, whole and in order (the scoreboard refuses a late copy)
  foreach (iso_express[i]) begin
    bj_frame f;
    f = iso_express[i];
    check(copies_left(f) == 1 && copy_left(f, fast_peer(f.port)), $sformatf(
          "express frame id %0d from port %0d (%0d octets) lost", f.id, f.port, f.data.size()));
  end
  for (int p = 0; p < NUM_FAST_PORTS; p++) begin
    for (int d = 0; d < 4; d++)
      reg_expect(port_addr(p, PREG_RX_DROP + 4 * d), 0, $sformatf("RX_DROP[%0d] of express port %0d", d, p));
    for (int e = 0; e < 5; e++)
      reg_expect(port_addr(p, PREG_RX_ERR + 4 * e), 0, $sformatf("RX_ERR[%0d] of express port %0d", e, p));
  end

  // Preemptable: per port, frames without a copy are receive drops, truncations, or frames
  // whose every copy was a tail drop. All frames of a port look alike, so which of them take
  // the receive drops does not change a counter.
  for (int p = NUM_FAST_PORTS; p < NUM_NET_PORTS; p++) begin
    int admission;
    int commit_full;
    int trunc;
    int without;
    bj_frame none[$];
    read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION, admission);
    read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_COMMIT_FULL, commit_full);
    read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC, trunc);
    foreach (iso_storm[p][i]) if (copies_left(iso_storm[p][i]) == 0) none.push_back(iso_storm[p][i]);
    without = none.size();
    $display("storm_isolation: port %0d sent %0d, %0d without a copy, %0d admission, %0d commit full, %0d truncated",
             p, iso_storm[p].size(), without, admission, commit_full, trunc);
    check(admission + commit_full + trunc <= without, $sformatf(
          "port %0d counts %0d receive drops and truncations, only %0d frames left no copy", p,
          admission + commit_full + trunc, without));
    whole[p] = admission + commit_full + trunc;
    for (int i = 0; i < without; i++) begin
      if (i < admission) expect_dropped_at_receive(none[i], DROP_IDX_ADMISSION);
      else if (i < admission + commit_full) expect_dropped_at_receive(none[i], DROP_IDX_COMMIT_FULL);
      else if (i < whole[p]) expect_truncated(none[i], CELL_OCTETS);
      else begin
        model.commit[DROP_NONE]--;
        model.commit[DROP_QUEUE]++;
      end
    end
  end

  // Tail drops where copies are missing and the frame was not dropped whole
  foreach (tail_expected_iso[q, c]) tail_expected_iso[q][c] = 0;
  for (int p = NUM_FAST_PORTS; p < NUM_NET_PORTS; p++)
    for (int q = 0; q < NUM_NET_PORTS; q++) begin
      if (q == p) continue;
      foreach (iso_storm[p][i]) if (!copy_left(iso_storm[p][i], q)) tail_expected_iso[q][p-NUM_FAST_PORTS]++;
      tail_expected_iso[q][p-NUM_FAST_PORTS] -= whole[p];
    end
  for (int q = 0; q < NUM_PORTS; q++)
    for (int c = 0; c < NUM_CLASSES; c++) begin
      longint unsigned counted;
      reg_expect(port_addr(q, PREG_TAIL_DROP + 4 * c), tail_expected_iso[q][c], $sformatf(
                 "TAIL_DROP[%0d] of port %0d against the copies missing there", c, q));
      stats_read64(stats_addr(STATS_GROUP_CLASS, q, CLS_TAIL_DROP + c), counted);
      check(counted == tail_expected_iso[q][c], $sformatf(
            "class statistics TAIL_DROP[%0d] of port %0d: %0d, expected %0d", c, q, counted,
            tail_expected_iso[q][c]));
    end

  // Everything the model knows, then the buffer back at idle
  sb.drop_optional();
  sb.allow_loss = 0;
  foreach (sb.lists[k]) begin
    foreach (sb.lists[k].items[i]) sb.remove_key(sb.lists[k].items[i]);
    sb.lists[k].items.delete();
  end
  check_conservation("after the storm");
  check_tx_frames();
  check_counters(0);
  check_stats(0);
  check_idle();
endtask

// Overload into one egress

bj_frame over_frames[NUM_NET_PORTS][$];

task over_feed(int sources[$], int egress, int length_min, int length_max, longint stop);
  while (cycle < stop) begin
    foreach (sources[i]) begin
      int p;
      p = sources[i];
      while (rx_pending[p][SIDE_PRE].size() < 4) begin
        bj_frame f;
        int length;
        case (rnd() % 8)
          0: length = length_min;
          1: length = length_max;
          default: length = rnd_range(length_min, length_max);
        endcase
        f = sized_frame(length, station_mac(egress), p);
        over_frames[p].push_back(f);
        send(p, SIDE_PRE, f);
      end
    end
    wait_cycles(8);
  end
endtask

task test_overload_whole();
  int Egress = 2;
  int Phase1Cycles = 60000;
  int JumboFrames = 36;
  int Headroom = 32;
  int sources[$] = '{0, 1};
  int refused_total;
  reset_and_init();
  setup_switch();
  record_idle_cells();

  // Large express reserves, which no frame here uses, leave a shared pool of about 1,700
  // cells, so the 2-to-1 overload reaches it within about 12,000 cycles
  reg_write(REG_ADM_RESERVE_EXP, 1500);
  foreach (sources[i]) reg_write(port_addr(sources[i], PREG_VLAN), 32'(1 << 12 | 1));
  sb.allow_loss = 1;

  // Phase 1: frames of 64 to 1,518 octets are refused whole or not at all
  over_feed(sources, Egress, 64, 1518, cycle + Phase1Cycles);
  drain_quiet();
  print_drops();
  refused_total = 0;
  foreach (sources[i]) begin
    int p;
    int admission;
    int trunc;
    bj_frame none[$];
    p = sources[i];
    read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC, trunc);
    read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION, admission);
    foreach (over_frames[p][k]) if (copies_left(over_frames[p][k]) == 0) none.push_back(over_frames[p][k]);
    $display("overload_whole: port %0d sent %0d, %0d refused, %0d truncated, %0d without a copy",
             p, over_frames[p].size(), admission, trunc, none.size());
    check(trunc == 0, $sformatf(
          "port %0d truncated %0d frames of at most 1,518 octets under overload", p, trunc));
    foreach (none[k]) expect_refused(none[k]);
    refused_total += none.size();
  end
  check(refused_total > 0, "the overload refused no frame, so it never filled the shared pool");
  $display("FIGURE overload_whole_refused %0d frames", refused_total);
  sb.allow_loss = 0;
  sb.final_check();
  check_counters(1);
  check_stats(1);
  check_idle();

  // Phase 2: jumbo frames with the headroom and its margin below one of them
  reg_write(REG_ADM_HEADROOM, Headroom);
  reg_check(REG_ADM_HEADROOM);
  foreach (sources[i]) over_frames[sources[i]].delete();
  sb.allow_loss = 1;
  foreach (sources[i])
    for (int k = 0; k < JumboFrames; k++) begin
      bj_frame f;
      f = sized_frame(MAX_FRAME_OCTETS, station_mac(Egress), sources[i]);
      over_frames[sources[i]].push_back(f);
      send(sources[i], SIDE_PRE, f);
    end
  drain_quiet();
  print_drops();
  begin
    int lost_total;
    lost_total = 0;
    foreach (sources[i]) begin
      int p;
      int admission_before;
      int admission;
      int trunc;
      bj_frame none[$];
      p = sources[i];
      admission_before = int'(model.rx_drop[p][DROP_IDX_ADMISSION]);
      read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION, admission);
      read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC, trunc);
      foreach (over_frames[p][k]) if (copies_left(over_frames[p][k]) == 0) none.push_back(over_frames[p][k]);
      $display("overload_whole: port %0d sent %0d jumbo frames, %0d refused, %0d truncated, %0d without a copy",
               p, over_frames[p].size(), admission - admission_before, trunc, none.size());
      $display("FIGURE overload_whole_port%0d_jumbo_truncated %0d frames", p, trunc);
      check(admission - admission_before + trunc == none.size(), $sformatf(
            "port %0d: %0d jumbo frames left no copy, counted %0d refused and %0d truncated", p,
            none.size(), admission - admission_before, trunc));
      for (int k = 0; k < none.size(); k++)
        if (k < admission - admission_before) expect_refused(none[k]);
        else expect_truncated(none[k], MAX_FRAME_OCTETS);
      lost_total += none.size();

      // A truncated frame is counted with whole cells short of its length
      if (trunc > 0) begin
        longint unsigned octets;
        longint unsigned bucket_sum;
        longint unsigned model_octets;
        longint short_by;
        stats_read64(stats_addr(STATS_GROUP_RX, p, RXS_OCTETS), octets);
        model_octets = stats.rx[p][RXS_OCTETS];
        short_by = longint'(model_octets) - longint'(octets);
        check(short_by >= longint'(trunc) * CELL_OCTETS &&
              short_by <= longint'(trunc) * (MAX_FRAME_OCTETS - CELL_OCTETS) &&
              short_by % CELL_OCTETS == 0, $sformatf(
              "port %0d RX_OCTETS %0d, %0d short of whole frames for %0d truncated frames", p,
              octets, short_by, trunc));
        stats.rx[p][RXS_OCTETS] = octets;
        stats.rx[p][RXS_SIZE+size_bucket(MAX_FRAME_OCTETS)] -= trunc;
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
      end
    end
    check(lost_total > 0, "no jumbo frame was lost, so the overload never reached the headroom");
  end
  sb.allow_loss = 0;
  sb.final_check();
  check_counters(1);
  check_stats(1);
  check_idle();
endtask

task run_overload_test(string name);
  case (name)
    "storm_isolation": test_storm_isolation();
    "overload_whole": test_overload_whole();
    default: run_psfp_marks_test(name);
  endcase
endtask
