// Statistics, interrupts and egress timestamps

// Wide table commands of the 256-bit tables
task table_cmd_wide(int target, int op, int index, logic [255:0] entry, output bit err,
                    output logic [255:0] result);
  logic [31:0] value;
  for (int k = 0; k < TBL_WORDS; k++) reg_write(REG_TBL_WDATA + 4 * k, entry[32*k+:32]);
  reg_write(REG_TBL_INDEX, index);
  reg_write(REG_TBL_CMD, {26'b0, 2'(op), 4'(target)});
  for (int n = 0;; n++) begin
    reg_read(REG_TBL_CMD, value);
    if (!value[8]) break;
    check(n < 4000, "table command stays BUSY");
  end
  err = value[9];
  check(err == model.tbl_err, $sformatf(
        "table command target %0d op %0d index %0d: ERR %0d, expected %0d",
        target,
        op,
        index,
        err,
        model.tbl_err
        ));
  for (int k = 0; k < TBL_WORDS; k++) begin
    reg_read(REG_TBL_RDATA + 4 * k, value);
    result[32*k+:32] = value;
  end
  if (op == TBL_OP_READ || target >= TBL_STREAM_ID || err)
    check(result == model.tbl_rdata, $sformatf(
          "table command target %0d op %0d index %0d: TBL_RDATA 0x%064x, expected 0x%064x",
          target,
          op,
          index,
          result,
          model.tbl_rdata
          ));
endtask

// One 64-bit counter, low word first so the high word comes from the snapshot
task stats_read64(int addr, output longint unsigned value);
  logic [31:0] low;
  logic [31:0] high;
  reg_read(addr, low);
  reg_read(addr + 4, high);
  value = {high, low};
endtask

task stats_check(int addr, string what);
  longint unsigned seen;
  longint unsigned expected;
  int group;
  int row;
  int index;
  bit high;
  bit known;
  check(model.stats_decode(addr, known, group, row, index, high), $sformatf(
        "no counter at 0x%04x", addr));
  expected = model.stats_counter(group, row, index, known);
  stats_read64(addr, seen);
  if (known)
    check(seen == expected, $sformatf(
          "%s (0x%04x): %0d, expected %0d", what, addr, seen, expected));
  else
    check(seen[63:32] == 0, $sformatf("%s (0x%04x): high word %0d", what, addr, seen[63:32]));
endtask

function int stats_addr(int group, int row, int index);
  case (group)
    STATS_GROUP_FILTER: return STATS_FILTER_BASE + STATS_FILTER_STRIDE * row + 8 * index;
    STATS_GROUP_SGATE: return STATS_SGATE_BASE + STATS_SGATE_STRIDE * row + 8 * index;
    STATS_GROUP_SWITCH: return STATS_SWITCH_BASE + 8 * index;
    default: return STATS_RX_BASE + 16'h1000 * group + STATS_ROW_STRIDE * row + 8 * index;
  endcase
endfunction

// Every counter of the receive, transmit, class and switch groups, and the filter and gate
// rows in use (or all of them)
task check_stats(bit tail_drops_zero = 1, bit all_rows = 0);
  longint unsigned value;
  longint unsigned other;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < NUM_RX_STATS; i++)
      stats_check(stats_addr(STATS_GROUP_RX, p, i), $sformatf("receive counter %0d of port %0d", i, p));
    for (int i = 0; i < NUM_TX_STATS; i++)
      stats_check(stats_addr(STATS_GROUP_TX, p, i), $sformatf("transmit counter %0d of port %0d", i, p));
    for (int i = 0; i < NUM_CLASS_STATS; i++)
      stats_check(stats_addr(STATS_GROUP_CLASS, p, i), $sformatf("class counter %0d of port %0d", i, p));
    if (tail_drops_zero)
      for (int c = 0; c < NUM_CLASSES; c++) begin
        stats_read64(stats_addr(STATS_GROUP_CLASS, p, CLS_TAIL_DROP + c), value);
        check(value == 0, $sformatf("TAIL_DROP[%0d] of port %0d counts %0d", c, p, value));
      end
  end
  stats_read64(stats_addr(STATS_GROUP_TX, MGMT_PORT, TXS_FRAMES), value);
  stats_read64(stats_addr(STATS_GROUP_TX, MGMT_PORT, TXS_FRAMES + 1), other);
  check(value + other == sb.tx_frames[MGMT_PORT][0], $sformatf(
        "port 8 transmit frames %0d + %0d, expected %0d", value, other, sb.tx_frames[MGMT_PORT][0]));
  for (int i = 0; i < NUM_SWITCH_STATS; i++)
    stats_check(stats_addr(STATS_GROUP_SWITCH, 0, i), $sformatf("switch counter %0d", i));
  for (int f = 0; f < NUM_FILTERS; f++) begin
    bit used;
    used = all_rows;
    for (int i = 0; i < NUM_FILTER_STATS; i++) if (stats.filter[f][i] != 0) used = 1;
    if (used)
      for (int i = 0; i < NUM_FILTER_STATS; i++)
        stats_check(stats_addr(STATS_GROUP_FILTER, f, i), $sformatf("filter %0d counter %0d", f, i));
  end
  for (int g = 0; g < NUM_SGATES; g++) begin
    bit used;
    used = all_rows;
    for (int i = 0; i < NUM_SGATE_STATS; i++) if (stats.sgate[g][i] != 0) used = 1;
    if (used)
      for (int i = 0; i < NUM_SGATE_STATS; i++)
        stats_check(stats_addr(STATS_GROUP_SGATE, g, i), $sformatf("stream gate %0d counter %0d", g, i));
  end
endtask

task check_irq_status(string what);
  logic [31:0] status;
  logic [31:0] enable;
  reg_check(REG_IRQ_STATUS);
  reg_read(REG_IRQ_STATUS, status);
  reg_read(REG_IRQ_ENABLE, enable);
  wait_cycles(2);
  check(vif.irq == |(status[10:0] & enable[10:0]), $sformatf(
        "%s: irq_o %0d, status 0x%03x enable 0x%03x", what, vif.irq, status[10:0], enable[10:0]));
endtask

// Counters from reset, at every size, cast and outcome, cleared by group, read in halves
task test_stats_lines();
  bj_axil_cmd first[$];
  bj_case_file cf;
  int addrs[4] = '{16'h8000, 16'h9010, 16'hB000, 16'h1080};
  int latency_max;

  // Counters that held values read zero in the first cycle after reset
  reset_and_init();
  setup_switch();
  for (int p = 0; p < NUM_NET_PORTS; p++)
    send(p, 0, frame_from("smoke", p, station_mac(fast_peer(p)), p));
  wait_quiet();
  foreach (addrs[i]) begin
    logic [31:0] value;
    reg_read(addrs[i], value);
    check(value != 0, $sformatf("counter 0x%04x holds nothing before the reset", addrs[i]));
  end
  reset_dut();
  foreach (addrs[i]) begin
    first.push_back(new_cmd(0, addrs[i], 32'hDEAD, 0));
    axil_read_q.push_back(first[i]);
  end
  foreach (first[i]) while (!first[i].done) @(posedge vif.clk);
  check(first[0].t_issue < release_cycle, "first counter read not issued before the reset release");
  foreach (first[i])
    check(first[i].resp == RESP_OKAY && first[i].data == 0, $sformatf(
          "counter 0x%04x read %0d cycles after reset: 0x%08x response %0d",
          first[i].addr,
          first[i].t_handshake - release_cycle,
          first[i].data,
          first[i].resp
          ));
  wait_init();
  check_stats(1, 1);

  // Every size bucket, cast and receive outcome
  setup_switch();
  record_idle_cells();
  mcast_set(3, 9'h0F6);
  fdb_add(GROUP_MAC | 48'd3, 1, 1, 3);
  cf = load_cases(case_dir, "smoke");
  for (int i = 0; i < cf.items.size(); i++) begin
    int p;
    p = i % NUM_FAST_PORTS;
    send(p, i % 2, frame_from("smoke", i, station_mac(fast_peer(p)), p));
  end
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    send(p, 0, frame_from("smoke", rnd() % 22, BROADCAST, p));
    send(p, 1, frame_from("smoke", rnd() % 22, GROUP_MAC | 48'd3, p));
    send(p, 1, frame_from("smoke", rnd() % 22, UNKNOWN_UNICAST, p));
  end
  cf = load_cases(case_dir, "errored");
  for (int i = 0; i < cf.items.size(); i++)
    send(i % NUM_NET_PORTS, i % 2, frame_from("errored", i, station_mac(1), i % NUM_NET_PORTS));
  wait_quiet();
  port_set(7, 0, 2);
  for (int i = 0; i < 3; i++) send(7, i % 2, frame_from("smoke", i, station_mac(4), 7));
  wait_quiet();
  sb.final_check();
  check_counters();
  check_stats(1, 1);

  // Read latency of the counters
  latency_max = 0;
  for (int n = 0; n < 40; n++) begin
    bj_axil_cmd c;
    c = new_cmd(0, stats_addr(n % 4, n % NUM_PORTS, n % 12), 0, 0);
    axil_access(c);
    if (c.t_done - c.t_handshake > latency_max) latency_max = c.t_done - c.t_handshake;
  end
  $display("FIGURE stats_read_latency %0d cycles", latency_max);
  check(latency_max <= 8, $sformatf("a counter read took %0d cycles", latency_max));

  // High words: the snapshot of the low read, or the live word of another counter
  begin
    logic [31:0] low;
    logic [31:0] high;
    reg_read(stats_addr(STATS_GROUP_RX, 0, RXS_OCTETS), low);
    reg_read(stats_addr(STATS_GROUP_TX, 1, TXS_OCTETS) + 4, high);
    check(high == 0, "high word of another counter");
    reg_read(stats_addr(STATS_GROUP_RX, 0, RXS_OCTETS) + 4, high);
    check(high == 0 && low == 32'(stats.rx[0][RXS_OCTETS]), $sformatf(
          "octet counter halves: high %0d low %0d, expected %0d", high, low,
          stats.rx[0][RXS_OCTETS]));
    reg_read(port_addr(2, PREG_RX_FRAMES), low);
    reg_read(stats_addr(STATS_GROUP_RX, 2, RXS_FRAMES) + 4, high);
    check(high == 0, "high word after a read at the older address");
  end

  // Statistics writes are refused, holes are unmapped
  reg_write(stats_addr(STATS_GROUP_RX, 0, 0), 32'h1234);
  reg_check(stats_addr(STATS_GROUP_RX, 0, NUM_RX_STATS));
  reg_check(stats_addr(STATS_GROUP_TX, 3, NUM_TX_STATS));
  reg_check(stats_addr(STATS_GROUP_SWITCH, 0, NUM_SWITCH_STATS));
  reg_check(stats_addr(STATS_GROUP_FILTER, 7, NUM_FILTER_STATS));
  reg_check(STATS_SWITCH_BASE + 16'h400);
  reg_check(16'h8900);

  // Clear one group at a time, then all
  for (int g = 0; g < 6; g++) begin
    reg_write(REG_STATS_CLEAR, 1 << g);
    check_stats(1, 0);
    send(g % NUM_NET_PORTS, 0, frame_from("smoke", g, station_mac(fast_peer(g)), g));
    wait_quiet();
  end
  reg_write(REG_STATS_CLEAR, 32'h3F);
  check_counters();
  check_stats(1, 1);
  finish_traffic();
endtask

// Every interrupt source at the top level: set, masked, cleared, and irq_o
task irq_round(int bit_mask, string what);
  reg_write(REG_IRQ_ENABLE, 0);
  check_irq_status({what, ", masked"});
  check((model.regs[REG_IRQ_STATUS] & bit_mask) != 0, {what, ": the model saw no event"});
  reg_write(REG_IRQ_ENABLE, bit_mask);
  check_irq_status({what, ", enabled"});
  reg_write(REG_IRQ_STATUS, bit_mask);
  check_irq_status({what, ", cleared"});
  reg_write(REG_IRQ_ENABLE, 0);
endtask

task test_irq();
  bit err;
  logic [255:0] wide;
  bj_host_rx_sb_t host;
  logic [47:0] base;
  reset_and_init();
  check_irq_status("after reset");
  setup_switch();
  record_idle_cells();
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  check_irq_status("after clearing every bit");

  // Table done and error
  vlan_set(7, 9'h1FF, 9'h1FF, 1);
  irq_round(IRQ_TBL_DONE, "TBL_DONE");
  table_cmd_wide(9, TBL_OP_READ, 0, '0, err, wide);
  irq_round(IRQ_TBL_ERR, "TBL_ERR");
  reg_write(REG_IRQ_STATUS, IRQ_MASK);

  // Receive error and receive drop
  send(2, 0, frame_bad_fcs(frame_from("smoke", 3, station_mac(1), 2)));
  wait_quiet();
  irq_round(IRQ_RX_ERR, "RX_ERR");
  port_set(5, 0, 2);
  send(5, 1, frame_from("smoke", 3, station_mac(1), 5));
  wait_quiet();
  irq_round(IRQ_RX_DROP, "RX_DROP");
  port_set(5, 1, 2);

  // Set full and learn queue full
  port_set(3, 1, 3, 32'h400);
  base = 48'h0200_0077_0000;
  for (int k = 1; k <= 4; k++) fdb_write(same_set_mac(base, k), 1, 0, 6, 1);
  reg_write(REG_IRQ_STATUS, IRQ_MASK);
  send(3, 0, frame_sa(station_mac(1), same_set_mac(base, 5), 3));
  learn_settle();
  irq_round(IRQ_FDB_SET_FULL, "FDB_SET_FULL");
  reg_write(REG_TBL_WDATA, 32'h0100_0FA0);
  reg_write(REG_TBL_WDATA + 4, 0);
  reg_write(REG_TBL_WDATA + 8, 0);
  model.learn_undecided = 1;
  reg_write(REG_TBL_CMD, {26'b0, 2'(TBL_OP_FLUSH), 4'(TBL_FDB)});
  for (int n = 0; n < 24; n++) send(3, n % 2, frame_sa(station_mac(1), learn_mac(600 + n), 3));
  begin
    logic [31:0] value;
    do reg_read(REG_TBL_CMD, value); while (value[8]);
  end
  learn_settle();
  begin
    int dropped;
    learn_burst_resolve(dropped);

    // The engine may keep up with the burst, and then LEARN_DROP must stay clear
    if (dropped != 0) irq_round(IRQ_LEARN_DROP, "LEARN_DROP");
    else check_irq_status("learn burst without a FIFO drop");
  end
  reg_write(REG_IRQ_STATUS, IRQ_MASK);

  // Timestamp placed
  time_set(48'd3, 32'd100, 16'h0, 3'b010);
  host = '0;
  host.directed = 1'b1;
  host.dest = 8'h10;
  host.ts_req = 1'b1;
  host.ts_tag = 8'h5A;
  send_host(frame_from("smoke", 2, station_mac(4), MGMT_PORT), host);
  wait_quiet();
  model.irq_event(IRQ_TS_AVAIL);
  irq_round(IRQ_TS_AVAIL, "TS_AVAIL");
  finish_traffic();
endtask

// Egress timestamps against the time model, overflow, and a step in the middle
bj_time_model ts_models[$];
longint ts_switch[$];

function bj_time_value ts_expected(longint c);
  for (int i = ts_switch.size() - 1; i >= 0; i--) if (c >= ts_switch[i]) return ts_models[i].at(c);
  return ts_models[0].at(c);
endfunction

function void ts_model_mark();
  bj_time_model m;
  m = new();
  m.known = model.tm.known;
  m.base = model.tm.base.copy();
  m.base_cycle = model.tm.base_cycle;
  m.incr = model.tm.incr;
  ts_models.push_back(m);
  ts_switch.push_back(m.base_cycle);
endfunction

task ts_send(int p, int tag, int index = 0);
  bj_host_rx_sb_t host;
  bj_frame f;
  host = '0;
  host.directed = 1'b1;
  host.dest = 8'(1 << p);
  host.ts_req = 1'b1;
  host.ts_tag = 8'(tag);
  host.tclass = 3'(tag % 8);
  f = frame_from("smoke", index, station_mac(p), MGMT_PORT);
  send_host(f, host);
  ts_ids[p].push_back(f.id);
  ts_tags[p].push_back(tag);
endtask

int ts_ids[NUM_NET_PORTS][$];
int ts_tags[NUM_NET_PORTS][$];

// Pop every entry of a port and compare it with the frames in the order they started
task ts_drain(int p, int expect_count, bit overflow);
  logic [31:0] status;
  int order[$];
  int base;
  base = REG_TS_BASE + TS_STRIDE * p;
  reg_read(base, status);
  check(status[3:0] == expect_count && status[8] == overflow, $sformatf(
        "port %0d TS_STATUS 0x%03x, expected count %0d overflow %0d",
        p,
        status,
        expect_count,
        overflow
        ));
  order = ts_ids[p];
  order.sort() with (tx_start_cycle[longint'(item)*16+p]);
  for (int n = 0; n < expect_count; n++) begin
    logic [31:0] tag;
    logic [31:0] ns;
    logic [31:0] lo;
    logic [31:0] hi;
    bj_time_value t;
    int id;
    id = order[n];
    reg_read(base + 4, tag);
    reg_read(base + 8, ns);
    reg_read(base + 12, lo);
    reg_read(base + 16, hi);
    t = ts_expected(tx_start_cycle[longint'(id)*16+p]);
    foreach (ts_ids[p][k])
      if (ts_ids[p][k] == id)
        check(tag == {1'b1, 23'b0, 8'(ts_tags[p][k])}, $sformatf(
              "port %0d timestamp %0d: TS_TAG 0x%08x, expected tag %0d", p, n, tag, ts_tags[p][k]));
    check(ns == t.ns() && {hi[15:0], lo} == t.sec[47:0] && hi[31:16] == 0, $sformatf(
          "port %0d timestamp of tag %0d: %0d s %0d ns, expected %0d s %0d ns (start at cycle %0d)",
          p,
          tag[7:0],
          {hi[15:0], lo},
          ns,
          t.sec,
          t.ns(),
          tx_start_cycle[longint'(id)*16+p]
          ));
  end
  reg_read(base, status);
  check(status[3:0] == 0, $sformatf("port %0d TS_STATUS count %0d after draining", p, status[3:0]));
  reg_read(base + 4, status);
  check(status == 0, "TS_TAG of an empty FIFO");
  reg_read(base + 16, status);
  check(status == 0, "TS_SEC_HI of an empty FIFO");
  ts_ids[p].delete();
  ts_tags[p].delete();
endtask

task test_egress_ts();
  reset_and_init();
  setup_switch();
  record_idle_cells();
  time_set(48'd1000, 32'd999_990_000, 16'h8000, 3'b010);
  ts_models.delete();
  ts_switch.delete();
  ts_model_mark();
  reg_write(REG_IRQ_ENABLE, IRQ_TS_AVAIL | IRQ_TS_OVERFLOW);
  foreach (tx_backpressure_pct[p]) tx_backpressure_pct[p] = 20;

  // One to three frames per port, with other traffic on the same ports
  for (int p = 0; p < NUM_NET_PORTS; p++)
    for (int n = 0; n <= p % 3; n++) ts_send(p, 16 * p + n, rnd() % 22);
  for (int p = 0; p < NUM_NET_PORTS; p++)
    send(p, 0, frame_from("smoke", rnd() % 22, station_mac(fast_peer(p)), p));
  wait_quiet();
  model.irq_event(IRQ_TS_AVAIL);
  check_irq_status("after timestamps");
  for (int p = 0; p < NUM_NET_PORTS; p++) ts_drain(p, 1 + p % 3, 0);

  // Ten to one port: two are dropped and flagged
  for (int n = 0; n < 10; n++) ts_send(2, 100 + n, n % 16);
  wait_quiet();
  model.irq_event(IRQ_TS_OVERFLOW);
  check_irq_status("after a timestamp overflow");
  begin
    int ids[$];
    ids = ts_ids[2];
    ts_drain(2, 8, 1);
  end
  reg_write(REG_TS_BASE + TS_STRIDE * 2, 32'h100);
  begin
    logic [31:0] status;
    reg_read(REG_TS_BASE + TS_STRIDE * 2, status);
    check(status == 0, $sformatf("TS_STATUS 0x%03x after clearing OVERFLOW", status));
  end
  reg_write(REG_IRQ_STATUS, IRQ_TS_OVERFLOW | IRQ_TS_AVAIL);

  // Steps forward and back while timestamped frames leave
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 6; n++) ts_send(5, 50 + 8 * round + n, 20 + n % 4);
    wait_cycles(120 + 40 * round);
    time_step(round == 1, 48'd2, 32'd400_000_000, 3'b100);
    ts_model_mark();
    wait_quiet();
    begin
      int earlier;
      int later;
      longint nearest;
      earlier = 0;
      later = 0;
      nearest = -1;
      foreach (ts_ids[5][k]) begin
        longint distance;
        distance = tx_start_cycle[longint'(ts_ids[5][k])*16+5] - ts_switch[ts_switch.size()-1];
        if (distance < 0) earlier++;
        else later++;
        if (distance < 0) distance = -distance;
        if (nearest < 0 || distance < nearest) nearest = distance;
      end
      $display("FIGURE egress_ts_step round %0d: %0d timestamps before the step and %0d after, nearest start %0d cycles from it",
               round, earlier, later, nearest);
      check(earlier > 0 && later > 0, $sformatf(
            "step round %0d: %0d frames started before the step and %0d after, so the step was not crossed",
            round, earlier, later));
    end
    ts_drain(5, 6, 0);
  end
  finish_traffic();
endtask

// Every counter read back to back from the first cycle after a reset that followed traffic on
// every port, stream filter and stream gate. Each read must be 0 with OKAY, and the whole set
// again after initialization.
task test_stats_reset();
  bj_axil_cmd reads[$];
  int addrs[$];
  int nonzero;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int s = 1; s <= 6; s++) psfp_write(TBL_STREAM_ID, s, sid_da_vid(station_mac(s), 1, s));
  for (int f = 1; f <= 6; f++) psfp_write(TBL_FILTER, f, filter_word(f == 6 ? 100 : 0, f));
  sgate_set(5, 0);
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    send(p, p % 2, frame_from("smoke", p, station_mac(fast_peer(p)), p));
    send(p, 0, frame_from("smoke", p + 8, BROADCAST, p));
    send(p, 1, frame_len(station_mac(1 + p % 6), p, 64 + 200 * p));
  end
  cf_send_errored(station_mac(7));
  wait_quiet();
  sb.final_check();
  check_stats(1, 1);

  // Counters that now hold values, read from the first cycle after reset
  nonzero = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int i = 0; i < NUM_RX_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_RX, p, i));
    for (int i = 0; i < NUM_TX_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_TX, p, i));
    for (int i = 0; i < NUM_CLASS_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_CLASS, p, i));
  end
  for (int i = 0; i < NUM_SWITCH_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_SWITCH, 0, i));
  for (int f = 0; f < NUM_FILTERS; f++)
    for (int i = 0; i < NUM_FILTER_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_FILTER, f, i));
  for (int g = 0; g < NUM_SGATES; g++)
    for (int i = 0; i < NUM_SGATE_STATS; i++) addrs.push_back(stats_addr(STATS_GROUP_SGATE, g, i));
  foreach (addrs[i]) begin
    int group;
    int row;
    int index;
    bit high;
    bit known;
    void'(model.stats_decode(addrs[i], known, group, row, index, high));
    if (model.stats_counter(group, row, index, known) != 0) nonzero++;
  end
  check(nonzero >= 100, $sformatf("only %0d counters held a value before the reset", nonzero));

  reset_dut();
  foreach (addrs[i]) begin
    bj_axil_cmd low;
    bj_axil_cmd high;
    low  = new_cmd(0, addrs[i], 32'hDEAD, 0);
    high = new_cmd(0, addrs[i] + 4, 32'hDEAD, 0);
    reads.push_back(low);
    reads.push_back(high);
    axil_read_q.push_back(low);
    axil_read_q.push_back(high);
  end
  foreach (reads[i]) while (!reads[i].done) @(posedge vif.clk);
  check(reads[0].t_handshake == release_cycle, $sformatf(
        "first counter read handshaked at cycle %0d, reset released at %0d", reads[0].t_handshake,
        release_cycle));
  foreach (reads[i])
    check(reads[i].resp == RESP_OKAY && reads[i].data == 0, $sformatf(
          "counter word 0x%04x read %0d cycles after reset: 0x%08x response %0d",
          reads[i].addr,
          reads[i].t_handshake - release_cycle,
          reads[i].data,
          reads[i].resp
          ));
  $display("FIGURE stats_reset %0d counter words read from the first cycle after reset, the last %0d cycles after it (%0d held a value before)",
           reads.size(), reads[reads.size()-1].t_handshake - release_cycle, nonzero);
  wait_init();
  check_stats(1, 1);

  // The same traffic counts from zero again
  setup_switch();
  for (int p = 0; p < NUM_NET_PORTS; p++)
    send(p, p % 2, frame_from("smoke", p, station_mac(fast_peer(p)), p));
  wait_quiet();
  sb.final_check();
  check_stats(1, 1);
  finish_traffic();
endtask

task cf_send_errored(logic [47:0] da);
  bj_case_file cf;
  cf = load_cases(case_dir, "errored");
  for (int i = 0; i < cf.items.size(); i++)
    send(i % NUM_NET_PORTS, i % 2, frame_from("errored", i, da, i % NUM_NET_PORTS));
endtask

// Header lookups beside table reads. The same single frames cross an idle switch twice, once
// alone and once while VLAN, multicast group and stream filter entries are read back to back.
// Lookups are never paused by table commands, so the worst latency from the last ingress beat
// to the first egress beat must not grow, and every read must return the model's entry.
task latency_run(int frames, ref longint latency[$]);
  for (int k = 0; k < frames; k++) begin
    bj_frame f;
    longint key;
    int p;
    p = k % NUM_FAST_PORTS;
    f = frame_from("tput_64", k % 4, station_mac(fast_peer(p)), p);
    key = longint'(f.id) * 16 + fast_peer(p);
    send(p, k % 2, f);
    while (!tx_start_cycle.exists(key)) @(posedge vif.clk);
    check(rx_last_beat.exists(f.id), $sformatf("no last ingress beat of frame %0d", f.id));
    latency.push_back(tx_start_cycle[key] - rx_last_beat[f.id]);
    wait_cycles(20 + k % 7);
  end
endtask

task table_read_once(int target, int index);
  logic [31:0] value;
  logic [95:0] result;
  logic [95:0] expected;
  reg_write(REG_TBL_INDEX, index);
  reg_write(REG_TBL_CMD, {26'b0, 2'(TBL_OP_READ), 1'b0, 3'(target)});
  for (int n = 0;; n++) begin
    reg_read(REG_TBL_CMD, value);
    if (!value[8]) break;
    check(n < 2000, "table read stays BUSY");
  end
  expected = model.tbl_rdata;
  for (int k = 0; k < 3; k++) begin
    reg_read(REG_TBL_RDATA + 4 * k, value);
    result[32*k+:32] = value;
  end
  check(!value[9] && result == expected, $sformatf(
        "table read target %0d index %0d: 0x%024x, expected 0x%024x", target, index, result,
        expected));
endtask

task test_table_reads();
  localparam int Frames = 200;
  longint alone[$];
  longint beside[$];
  longint worst_alone;
  longint worst_beside;
  longint sum_alone;
  longint sum_beside;
  int reads;
  bit done;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int g = 1; g < 8; g++) mcast_set(g, 9'(g * 37));
  for (int s = 1; s <= 4; s++) psfp_write(TBL_FILTER, s, filter_word(1000 + s, s));
  measure = 1;

  latency_run(Frames, alone);
  done = 0;
  reads = 0;
  fork
    begin
      latency_run(Frames, beside);
      done = 1;
    end
    while (!done) begin
      case (reads % 3)
        0: table_read_once(TBL_VLAN, reads % 5);
        1: table_read_once(TBL_MCAST, reads % 8);
        default: table_read_once(TBL_FILTER, reads % 6);
      endcase
      reads++;
    end
  join
  measure = 0;

  worst_alone = 0;
  worst_beside = 0;
  sum_alone = 0;
  sum_beside = 0;
  foreach (alone[i]) begin
    sum_alone += alone[i];
    sum_beside += beside[i];
    if (alone[i] > worst_alone) worst_alone = alone[i];
    if (beside[i] > worst_beside) worst_beside = beside[i];
  end
  $display("FIGURE table_reads %0d table reads beside %0d frames, worst latency %0d cycles alone (sum %0d), %0d beside the reads (sum %0d)",
           reads, Frames, worst_alone, sum_alone, worst_beside, sum_beside);
  check(reads >= 100, $sformatf("only %0d table reads ran beside the frames", reads));
  check(worst_beside <= worst_alone, $sformatf(
        "frames took up to %0d cycles (sum %0d) beside table reads and %0d (sum %0d) alone",
        worst_beside, sum_beside, worst_alone, sum_alone));
  finish_traffic();
endtask
