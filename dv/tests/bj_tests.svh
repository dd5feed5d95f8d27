// Top-level tests, selected by +TEST=<name>

localparam logic [47:0] BROADCAST = 48'hFFFF_FFFF_FFFF;
localparam logic [47:0] UNKNOWN_UNICAST = 48'h0200_0000_1000;
localparam logic [47:0] GROUP_MAC = 48'h0100_5E00_0000;
localparam logic [47:0] LINK_LOCAL = 48'h0180_C200_0000;

function int fast_peer(int p);
  return (p < NUM_FAST_PORTS) ? (p + 1) % NUM_FAST_PORTS :
      NUM_FAST_PORTS + (p + 1 - NUM_FAST_PORTS) % NUM_FAST_PORTS;
endfunction

// Registers

task test_regs();
  bj_axil_cmd first_read;
  bj_axil_cmd first_write;
  logic [31:0] value;
  logic [31:0] mask;
  logic [31:0] rst;
  int addrs[$];

  // Access in the first cycle after reset
  reset_dut();
  first_read  = new_cmd(0, REG_ID, 0, 0);
  first_write = new_cmd(1, REG_ADM_RESERVE_EXP, 32'h55, 4'hF);
  axil_read_q.push_back(first_read);
  axil_write_q.push_back(first_write);
  while (!first_read.done || !first_write.done) @(posedge vif.clk);
  check(first_read.resp == RESP_OKAY && first_read.data == 32'h424A_5453, $sformatf(
        "ID read in the first cycle after reset: 0x%08x response %0d",
        first_read.data,
        first_read.resp
        ));
  check(first_write.resp == RESP_OKAY, "write in the first cycle after reset refused");
  void'(model.write(REG_ADM_RESERVE_EXP, 32'h55, 4'hF, first_write.t_handshake));
  $display("FIGURE first_read_handshake %0d cycles", first_read.t_handshake - release_cycle);
  $display("FIGURE first_write_handshake %0d cycles", first_write.t_handshake - release_cycle);
  check(first_read.t_issue < release_cycle, "first read not issued before the reset release");
  wait_init();
  reg_expect(REG_STATUS, 1, "STATUS after initialization");
  reg_check(REG_ADM_RESERVE_EXP);

  // Reset values and responses of the whole map
  for (int a = 0; a < 16'h0400; a += 4) addrs.push_back(a);
  for (int p = 0; p < NUM_PORTS + 1; p++)
    for (int off = 0; off < PORT_STRIDE; off += 4) addrs.push_back(port_addr(p, off));
  addrs.push_back(16'h2800);
  addrs.push_back(16'h8000);
  addrs.push_back(16'hFFFC);
  foreach (addrs[i]) reg_check(addrs[i]);

  // Write and read back every writable register, whole and by byte
  foreach (addrs[i]) begin
    reg_kind_e kind;
    int a;
    a = addrs[i];
    kind = model.reg_info(a, mask, rst);
    if (a == REG_TBL_CMD) continue;
    if (kind == REG_RW) begin
      logic [31:0] pattern;
      pattern = rnd();
      if (a >= REG_PORT_BASE && (a - REG_PORT_BASE) % PORT_STRIDE == PREG_CTRL) begin
        pattern[5:4] = 2'(rnd() % 3);
        pattern[0]   = 1'b0;
      end
      reg_write(a, pattern);
      reg_check(a);
      reg_write(a, ~pattern, 4'(1 << (rnd() % 4)));
      reg_check(a);
      reg_write(a, rst);
      reg_check(a);
    end else begin
      reg_write(a, 32'hFFFF_FFFF);
      reg_check(a);
    end
  end

  // Illegal speed is refused whole
  for (int p = NUM_FAST_PORTS; p < NUM_PORTS; p++) begin
    reg_write(port_addr(p, PREG_CTRL), 32'h0000_0012);
    reg_write(port_addr(p, PREG_CTRL), 32'h0000_0107);
    reg_check(port_addr(p, PREG_CTRL));
    reg_write(port_addr(p, PREG_CTRL), 32'h0000_0006, 4'h1);
    reg_check(port_addr(p, PREG_CTRL));
  end
  for (int p = 0; p < NUM_FAST_PORTS; p++) begin
    reg_write(port_addr(p, PREG_CTRL), 32'h0000_0006);
    reg_check(port_addr(p, PREG_CTRL));
  end

  // Nanosecond fields refuse one second or more
  reg_write(REG_TIME_SET_NS, 32'd999_999_999);
  reg_write(REG_TIME_SET_NS, 32'd1_000_000_000);
  reg_check(REG_TIME_SET_NS);
  reg_write(REG_TIME_STEP_NS, 32'd5);
  reg_write(REG_TIME_STEP_NS, 32'hFFFF_FFFF);
  reg_check(REG_TIME_STEP_NS);
  reg_write(REG_TIME_STEP_NS, 32'h3B00_0000, 4'h8);
  reg_check(REG_TIME_STEP_NS);

  // Read and write of one address in one cycle
  begin
    bj_axil_cmd rd;
    bj_axil_cmd wr;
    int same_cycle;
    same_cycle = 0;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] old_value;
      old_value = model.regs[REG_ADM_RESERVE_PRE];
      rd = new_cmd(0, REG_ADM_RESERVE_PRE, 0, 0);
      wr = new_cmd(1, REG_ADM_RESERVE_PRE, 32'(100 + n), 4'hF);
      wait_cycles(n % 3);
      axil_read_q.push_back(rd);
      axil_write_q.push_back(wr);
      while (!rd.done || !wr.done) @(posedge vif.clk);
      void'(model.write(REG_ADM_RESERVE_PRE, 32'(100 + n), 4'hF, wr.t_handshake));
      if (rd.t_handshake == wr.t_handshake) begin
        same_cycle++;
        check(rd.data == old_value, $sformatf(
              "read meeting a write returned 0x%08x, old value 0x%08x", rd.data, old_value));
      end
    end
    $display("FIGURE read_write_same_cycle %0d cases", same_cycle);
    check(same_cycle > 0, "no read met a write of its address in the same cycle");
  end
endtask

// Time counter

function longint time_delta_nsf(logic [31:0] ns1, logic [15:0] frac1, longint sec1,
                                logic [31:0] ns2, logic [15:0] frac2, longint sec2);
  return (sec2 - sec1) * NSF_PER_SEC + ((longint'(ns2) << 16) | frac2) -
      ((longint'(ns1) << 16) | frac1);
endfunction

task capture(output logic [31:0] frac, output logic [31:0] ns, output longint sec,
             output longint w);
  bj_axil_cmd c;
  logic [31:0] lo;
  logic [31:0] hi;
  c = new_cmd(1, REG_TIME_CTRL, 1, 4'hF);
  axil_access(c);
  check(c.resp == RESP_OKAY, "TIME_CTRL write refused");
  void'(model.write(REG_TIME_CTRL, 1, 4'hF, c.t_handshake));
  w = c.t_handshake;
  reg_read(REG_TIME_CAP_FRAC, frac);
  reg_read(REG_TIME_CAP_NS, ns);
  reg_read(REG_TIME_CAP_SEC_LO, lo);
  reg_read(REG_TIME_CAP_SEC_HI, hi);
  sec = {hi[15:0], lo};
  if (model.cap_known) begin
    check(
        frac[15:0] == model.cap_value.frac() && ns == model.cap_value.ns() &&
          sec == model.cap_value.sec,
        $sformatf(
        "capture: %0d s %0d ns frac 0x%04x, expected %0d s %0d ns frac 0x%04x",
        sec,
        ns,
        frac[15:0],
        model.cap_value.sec,
        model.cap_value.ns(),
        model.cap_value.frac()
        ));
  end
endtask

task time_set(longint sec, logic [31:0] ns, logic [15:0] frac, logic [2:0] ctl);
  reg_write(REG_TIME_SET_FRAC, frac);
  reg_write(REG_TIME_SET_NS, ns);
  reg_write(REG_TIME_SET_SEC_LO, sec[31:0]);
  reg_write(REG_TIME_SET_SEC_HI, 32'(sec[47:32]));
  reg_write(REG_TIME_CTRL, ctl);
endtask

task time_step(bit neg, longint sec, logic [31:0] ns, logic [2:0] ctl);
  reg_write(REG_TIME_STEP_NS, ns);
  reg_write(REG_TIME_STEP_SEC_LO, sec[31:0]);
  reg_write(REG_TIME_STEP_SEC_HI, {neg, 15'b0, sec[47:32]});
  reg_write(REG_TIME_CTRL, ctl);
endtask

task test_time();
  logic [31:0] frac1;
  logic [31:0] ns1;
  longint sec1;
  longint w1;
  logic [31:0] frac2;
  logic [31:0] ns2;
  longint sec2;
  longint w2;
  reset_and_init();
  reg_check(REG_TIME_INCR);

  // Free-running rate from reset
  capture(frac1, ns1, sec1, w1);
  wait_cycles(rnd_range(100, 900));
  capture(frac2, ns2, sec2, w2);
  check(time_delta_nsf(ns1, frac1[15:0], sec1, ns2, frac2[15:0], sec2) == (w2 - w1) * 64'h32000,
        "time counter does not advance 3.125 ns per cycle");
  check(sec1 == 0 && ns1 < 1_000_000, $sformatf(
        "time %0d s %0d ns is not the count since reset", sec1, ns1));

  // Set, and a carry into seconds
  time_set(48'h1234_5678_9ABC, 32'd999_999_000, 16'h8000, 3'b010);
  capture(frac1, ns1, sec1, w1);
  wait_cycles(400);
  capture(frac1, ns1, sec1, w1);

  // Steps forward and back
  time_step(0, 2, 32'd700_000_000, 3'b100);
  capture(frac1, ns1, sec1, w1);
  time_step(1, 1, 32'd999_999_999, 3'b100);
  capture(frac1, ns1, sec1, w1);
  time_step(1, 0, 32'd1, 3'b100);
  capture(frac1, ns1, sec1, w1);

  // Set and step together: the set wins
  time_step(0, 7, 32'd7, 3'b000);
  time_set(48'd100, 32'd500, 16'h0, 3'b110);
  capture(frac1, ns1, sec1, w1);

  // Capture together with set or step sees the time before the change
  reg_write(REG_TIME_SET_NS, 32'd123);
  reg_write(REG_TIME_CTRL, 3'b011);
  for (int a = REG_TIME_CAP_FRAC; a <= REG_TIME_CAP_SEC_HI; a += 4) reg_check(a);
  capture(frac1, ns1, sec1, w1);
  reg_write(REG_TIME_CTRL, 3'b101);
  for (int a = REG_TIME_CAP_FRAC; a <= REG_TIME_CAP_SEC_HI; a += 4) reg_check(a);
  capture(frac1, ns1, sec1, w1);

  // Another increment
  reg_write(REG_TIME_INCR, 32'h0004_0001);
  wait_cycles(4);
  time_set(48'd5, 32'd999_000_000, 16'hFFFF, 3'b010);
  capture(frac1, ns1, sec1, w1);
  wait_cycles(rnd_range(300, 3000));
  capture(frac1, ns1, sec1, w1);

  // Refused nanosecond values keep the old one
  reg_write(REG_TIME_SET_NS, 32'd1_000_000_000);
  reg_check(REG_TIME_SET_NS);
  reg_write(REG_TIME_STEP_NS, 32'd2_000_000_000);
  reg_check(REG_TIME_STEP_NS);
  reg_expect(REG_TIME_CTRL, 0, "TIME_CTRL reads 0");
endtask

// Tables

function logic [47:0] same_set_mac(logic [47:0] base, int k);
  logic [47:0] x;
  x = 48'(k);
  return base ^ x ^ (x << 11);
endfunction

task check_irq(string what);
  logic [31:0] status;
  logic [31:0] enable;
  reg_check(REG_IRQ_STATUS);
  reg_read(REG_IRQ_STATUS, status);
  reg_read(REG_IRQ_ENABLE, enable);
  wait_cycles(2);
  check(vif.irq == |(status[1:0] & enable[1:0]), $sformatf(
        "%s: irq_o %0d, status %b enable %b", what, vif.irq, status[1:0], enable[1:0]));
endtask

task test_tables();
  bit err;
  logic [95:0] result;
  logic [47:0] base;
  reset_and_init();
  reg_write(REG_IRQ_ENABLE, 1);

  // VLAN and multicast entries
  vlan_set(5, 9'h1A5, 9'h0F0, 12'h123);
  check_irq("after a VLAN write");
  reg_write(REG_IRQ_STATUS, 1);
  check_irq("after clearing TBL_DONE");
  vlan_set(4095, 9'h1FF, 9'h000, 12'hFFF);
  table_cmd(TBL_VLAN, TBL_OP_READ, 5, '0, err, result);
  table_cmd(TBL_VLAN, TBL_OP_READ, 4095, '0, err, result);
  table_cmd(TBL_VLAN, TBL_OP_READ, 6, '0, err, result);
  mcast_set(0, 9'h155);
  mcast_set(511, 9'h0AA);
  table_cmd(TBL_MCAST, TBL_OP_READ, 0, '0, err, result);
  table_cmd(TBL_MCAST, TBL_OP_READ, 511, '0, err, result);
  table_cmd(TBL_MCAST, TBL_OP_READ, 7, '0, err, result);

  // FDB insert, lookup and update
  base = 48'h0A1B_2C3D_4E5F;
  table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(base, 12'h801, 0, 3), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(base, 12'h801, 0, 0), err, result);
  table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(base, 12'h801, 0, 6), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(base, 12'h801, 0, 0), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(base, 12'h802, 0, 0), err, result);
  table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(48'h0100_5E00_0001, 7, 1, 300), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(48'h0100_5E00_0001, 7, 0, 0), err, result);

  // Fill the set, then one more
  reg_write(REG_IRQ_ENABLE, 2);
  for (int k = 1; k <= 4; k++) begin
    table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(same_set_mac(base, k), 12'h801, 0, k), err,
              result);
    table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(same_set_mac(base, k), 12'h801, 0, 0), err,
              result);
  end
  check(err == 0, "read reported ERR");
  check_irq("after a full set");
  reg_write(REG_IRQ_STATUS, 3);
  check_irq("after clearing both");

  // Delete, delete again, insert into the freed way
  table_cmd(TBL_FDB, TBL_OP_DELETE, 0, fdb_entry(same_set_mac(base, 2), 12'h801, 0, 0), err,
            result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(same_set_mac(base, 2), 12'h801, 0, 0), err, result);
  table_cmd(TBL_FDB, TBL_OP_DELETE, 0, fdb_entry(same_set_mac(base, 2), 12'h801, 0, 0), err,
            result);
  check_irq("after a failed delete");
  table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(same_set_mac(base, 4), 12'h801, 0, 1), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(same_set_mac(base, 4), 12'h801, 0, 0), err, result);
  table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(base, 12'h801, 0, 0), err, result);

  // Random keys against the hash
  for (int n = 0; n < 40; n++) begin
    logic [47:0] mac;
    int fid;
    mac = {rnd(), rnd()};
    mac[40] = 1'b0;
    fid = rnd() % 4096;
    table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(mac, fid, 0, rnd() % 9), err, result);
    table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(mac, fid, 0, 0), err, result);
  end

  // A second command written while the first is busy waits for it
  begin
    bj_axil_cmd first;
    bj_axil_cmd second;
    logic [47:0] mac;
    logic [95:0] entry;
    mac   = 48'h0200_0ABC_DEF0;
    entry = fdb_entry(mac, 9, 0, 5);
    reg_write(REG_TBL_WDATA, entry[31:0]);
    reg_write(REG_TBL_WDATA + 4, entry[63:32]);
    reg_write(REG_TBL_WDATA + 8, entry[95:64]);
    first  = new_cmd(1, REG_TBL_CMD, {26'b0, 2'(TBL_OP_WRITE), 1'b0, 3'(TBL_FDB)}, 4'hF);
    second = new_cmd(1, REG_TBL_CMD, {26'b0, 2'(TBL_OP_READ), 1'b0, 3'(TBL_FDB)}, 4'hF);
    axil_write_q.push_back(first);
    axil_write_q.push_back(second);
    while (!second.done) @(posedge vif.clk);
    check(first.resp == RESP_OKAY && second.resp == RESP_OKAY, "back-to-back table commands");
    void'(model.write(REG_TBL_CMD, first.data, 4'hF, first.t_handshake));
    void'(model.write(REG_TBL_CMD, second.data, 4'hF, second.t_handshake));
    table_cmd(TBL_FDB, TBL_OP_READ, 0, fdb_entry(mac, 9, 0, 0), err, result);
    check(result[71] && result[64:61] == 5, "command written while busy lost its predecessor");
  end
endtask

// Traffic: smoke and all to all

task test_smoke();
  bj_case_file cf;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  cf = load_cases(case_dir, "smoke");
  for (int speed = 0; speed < 4; speed++) begin
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      int s;
      s = (p < NUM_FAST_PORTS) ? speed : ((speed > 2) ? 2 : speed);
      port_set(p, 1, s);
    end
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      int count;
      count = (speed < 2) ? 3 : cf.items.size();
      for (int i = 0; i < count; i++) begin
        int index;
        int length;
        index  = (speed < 2) ? rnd() % 26 : i;
        length = cf.items[index].data.size();
        if (length > 1518 && !(speed == 3 || (speed == 2 && p >= NUM_FAST_PORTS && i % 2 == 0)))
          continue;
        send(p, rnd() % 2, frame_from("smoke", index, station_mac(fast_peer(p)), p));
      end
    end
    wait_quiet();
    $display("smoke: speed %0d done at cycle %0d", speed, cycle);
  end
  finish_traffic();
endtask

task test_unicast_all();
  reset_and_init();
  setup_switch();
  record_idle_cells();
  foreach (tx_backpressure_pct[p]) tx_backpressure_pct[p] = 25;
  for (int round = 0; round < 3; round++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        bj_frame f;
        if (p == q) continue;
        f = frame_from("smoke", rnd() % 22, station_mac(q), p);
        if (p == MGMT_PORT) send_host(f, '0);
        else send(p, rnd() % 2, f);
      end
    end
  end
  finish_traffic();
endtask

// Flooding, multicast, traps and host frames

task test_flood_mcast();
  bj_host_rx_sb_t host;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  time_set(48'd77, 32'd5000, 16'h0, 3'b010);
  model.ts_check = 1;
  tx_backpressure_pct[MGMT_PORT] = 30;

  // Groups: one through the FDB, one VLAN with a smaller member set
  mcast_set(3, 9'h0F6);
  fdb_add(GROUP_MAC | 48'd3, 1, 1, 3);
  mcast_set(4, 9'h003);
  fdb_add(GROUP_MAC | 48'd4, 1, 1, 4);

  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    send(p, 0, frame_from("smoke", rnd() % 16, BROADCAST, p));
    send(p, 1, frame_from("smoke", rnd() % 22, UNKNOWN_UNICAST | 48'(p), p));
    send(p, rnd() % 2, frame_from("smoke", rnd() % 16, GROUP_MAC | 48'd3, p));
    send(p, rnd() % 2, frame_from("smoke", rnd() % 16, GROUP_MAC | 48'd4, p));
    send(p, rnd() % 2, frame_from("smoke", rnd() % 16, GROUP_MAC | 48'd9, p));
    send(p, rnd() % 2, frame_from("smoke", rnd() % 16, LINK_LOCAL | 48'(p % 16), p));
    send(p, rnd() % 2, frame_from("smoke", rnd() % 16, LINK_LOCAL | 48'h0E, p));
  end

  // Directed host frames, and host frames through the lookup
  for (int n = 0; n < 12; n++) begin
    host = '0;
    host.directed = 1'b1;
    host.dest = 8'(rnd()) | 8'(1 << (n % 8));
    host.tclass = 3'(rnd());
    host.ts_req = 1'(rnd());
    host.ts_tag = 8'(n);
    send_host(frame_from("smoke", rnd() % 22, station_mac(rnd() % 8), MGMT_PORT), host);
    host = '0;
    send_host(frame_from("smoke", rnd() % 16, BROADCAST, MGMT_PORT), host);
  end

  // A disabled port gets no copy
  wait_quiet();
  port_set(6, 0, 2);
  for (int p = 0; p < 4; p++) send(p, 0, frame_from("smoke", p, BROADCAST, p));
  wait_quiet();
  sb.final_check();
  host_class_probe();
endtask

// Queue class of host frames, seen as the egress side with one class preemptable
task host_class_probe();
  bj_host_rx_sb_t host;
  reg_write(port_addr(1, PREG_PREEMPT), 32'h60);
  host = '0;
  host.tclass = 3'd5;
  for (int n = 0; n < 3; n++) send_host(frame_from("smoke", n, station_mac(1), MGMT_PORT), host);
  host.tclass = 3'd0;
  for (int n = 0; n < 3; n++) send_host(frame_from("smoke", n, station_mac(1), MGMT_PORT), host);
  host.directed = 1'b1;
  host.dest = 8'h02;
  host.tclass = 3'd6;
  for (int n = 0; n < 3; n++) send_host(frame_from("smoke", n, station_mac(5), MGMT_PORT), host);
  finish_traffic();
endtask

// VLAN rules and edits

task test_vlan_edits();
  bj_case_file cf;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int p = 0; p < NUM_NET_PORTS; p++) tx_backpressure_pct[p] = 15;
  cf = load_cases(case_dir, "vlan_edits");

  vlan_set(10, 9'h10F, 9'h003, 2);
  vlan_set(20, 9'h1F1, 9'h030, 3);
  for (int p = 0; p < NUM_PORTS; p++) begin
    fdb_add(station_mac(p), 2, 0, p);
    fdb_add(station_mac(p), 3, 0, p);
  end
  reg_write(port_addr(2, PREG_VLAN), 32'h0000_500A);
  reg_write(port_addr(5, PREG_VLAN), 32'h0000_3014);
  port_set(4, 1, 2, 32'h8);
  port_set(5, 1, 2, 32'h10);
  port_set(6, 1, 2, 32'h20);
  reg_write(port_addr(1, PREG_PRIO_MAP), 32'h0005_3977);

  for (int round = 0; round < 2; round++) begin
    for (int i = 0; i < cf.items.size(); i++) begin
      int vid;
      vid = (rnd() % 2) ? 10 : 20;
      // Port 0 reaches both VLANs; port 2 uses PVID 10
      send(0, rnd() % 2, frame_from("vlan_edits", i, station_mac(1 + rnd() % 8), 0, vid));
      send(2, rnd() % 2, frame_from("vlan_edits", i, station_mac(rnd() % 4), 2, vid));
      send(1, rnd() % 2, frame_from("vlan_edits", i, BROADCAST, 1, vid));
      // Ingress filter on port 4, acceptable frame types on 5 and 6
      send(4, rnd() % 2, frame_from("vlan_edits", i, station_mac(0), 4, vid));
      send(5, rnd() % 2, frame_from("vlan_edits", i, station_mac(4), 5, vid));
      send(6, rnd() % 2, frame_from("vlan_edits", i, BROADCAST, 6, vid));
    end
  end

  // Short tagged frames to untag ports come out padded to 64
  for (int i = 0; i < 12; i++) begin
    send(0, 0, frame_from("vlan_edits", 1 + 3 * (i % 4) + i / 4 % 2, station_mac(1), 0, 10));
    send(7, 1, frame_from("vlan_edits", 2 + 3 * (i % 4), station_mac(5), 7, 20));
  end
  finish_traffic();
endtask

// Receive errors

task test_errors();
  bj_case_file cf;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  cf = load_cases(case_dir, "errored");
  for (int p = 0; p < NUM_NET_PORTS; p++)
    for (int i = 0; i < cf.items.size(); i++)
      send(p, rnd() % 2, frame_from("errored", i, station_mac(fast_peer(p)), p));
  wait_quiet();

  // A disabled port drops at the first beat
  port_set(7, 0, 2);
  for (int i = 0; i < 6; i++) send(7, i % 2, frame_from("errored", 17 + i % 3, station_mac(4), 7));
  for (int i = 0; i < 4; i++) send(3, 0, frame_from("errored", 0, station_mac(0), 3));
  finish_traffic();
endtask

// Express frames while the same port's preemptable frame is suspended

task test_preempt_suspend();
  bj_case_file cf;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  cf = load_cases(case_dir, "preempt");
  for (int p = 0; p < NUM_NET_PORTS; p++) reg_write(port_addr(p, PREG_PREEMPT), 32'h0F);
  for (int round = 0; round < 24; round++) begin
    int src;
    int dst;
    longint start;
    src   = (round % 2) ? 4 + round % 4 : round % 4;
    dst   = fast_peer(src);
    start = cycle + 20;
    for (int k = 0; k < 2; k++)
    send(src, 1, frame_from("preempt", rnd() % 5, station_mac(dst), src), start);
    for (int k = 0; k < 1 + round % 4; k++)
    send(src, 0, frame_from("preempt", 5 + rnd() % 4, station_mac(dst), src),
         start + 30 + 20 * k + rnd() % 60);
    wait_cycles(400);
  end
  wait_quiet();
  for (int p = 0; p < NUM_NET_PORTS; p++)
    $display("FIGURE rx_cuts_port%0d %0d cuts", p, rx_cuts[p]);
  $display("FIGURE express_blocking_max %0d cycles", express_blocking_max);
  finish_traffic();
  begin
    int total;
    total = 0;
    foreach (rx_cuts[p]) total += rx_cuts[p];
    check(total > 0, "no preemptable frame was suspended on the receive wire");
  end
endtask

// Hold and class status under traffic

task test_hold();
  int Egress = 2;
  int Source = 1;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  reg_write(port_addr(Egress, PREG_PREEMPT), 32'h0F);

  for (int round = 0; round < 3; round++) begin
    for (int k = 0; k < 6; k++)
    send(Source, 1, frame_from("preempt", k % 5, station_mac(Egress), Source));
    while (!tx_in_frame[Egress][SIDE_PRE]) @(posedge vif.clk);
    wait_cycles(rnd_range(2, 40));
    port_set(Egress, 1, 3, 32'h100);
    for (int k = 0; k < 3; k++)
    send(0, 0, frame_from("preempt", 5 + k, station_mac(Egress), 0), cycle + 100 * k);
    if (round == 1) begin
      wait_cycles(300);
      preempt_active[Egress] = 0;
    end
    wait_cycles(3000);
    port_set(Egress, 1, 3);
    preempt_active[Egress] = 1;
    wait_quiet();
  end

  // Class status changed under traffic
  model.check_side = 0;
  for (int k = 0; k < 30; k++) begin
    send(Source, k % 2, frame_from("preempt", k % 9, station_mac(Egress), Source));
    send(3, 0, frame_from("preempt", (k + 3) % 9, station_mac(Egress), 3));
  end
  for (int k = 0; k < 12; k++) begin
    wait_cycles(rnd_range(50, 400));
    reg_write(port_addr(Egress, PREG_PREEMPT), 32'(rnd()));
  end
  wait_quiet();
  check(hold_starts_checked > 0, "no preemptable frame start was observed");
  $display("FIGURE hold_preemptable_starts %0d frames", hold_starts_checked);
  finish_traffic();
endtask

// Express delay

// The staging wait of each express frame runs from its arrival at the express queue, taken
// as the specification's earliest enqueue of a stored frame after its last beat in, to the
// first cycle of exp_eligible_o. Its queue is empty, no gate is set and the express side is
// idle, so the frame is at the head with its gate open from that arrival on, and the wait
// also holds any write of its last cell beyond the nominal 3 cycles.
task test_express_delay();
  bj_frame express[$];
  int egress[$];
  longint staging_max;
  longint staging_min;
  int staged;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  record_rx_end = 1;
  for (int p = 0; p < NUM_NET_PORTS; p++) reg_write(port_addr(p, PREG_PREEMPT), 32'h0F);
  for (int round = 0; round < 30; round++) begin
    longint start;
    start = cycle + 10;
    // Preemptable load on every egress
    for (int p = 0; p < NUM_NET_PORTS; p++)
    for (int k = 0; k < 2; k++)
    send(p, 1, frame_from("preempt", k % 5, station_mac(fast_peer(p)), p), start);
    // Express frames arrive on every port together
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      bj_frame f;
      f = frame_from("preempt", 5 + round % 4, station_mac(fast_peer(p)), p);
      send(p, 0, f, start + 100 + 13 * round % 200);
      express.push_back(f);
      egress.push_back(fast_peer(p));
    end
    wait_cycles(1500);
  end
  wait_quiet();

  // Staging wait of every express frame
  staging_max = -1;
  staging_min = -1;
  staged = 0;
  foreach (express[i]) begin
    longint key;
    longint eligible;
    longint staging;
    key = longint'(express[i].id) * 16 + egress[i];
    if (!tx_start_cycle.exists(key) || !rx_end_cycle.exists(express[i].id)) continue;
    if (!exp_eligible_start[egress[i]].exists(tx_start_cycle[key])) continue;
    eligible = exp_eligible_start[egress[i]][tx_start_cycle[key]];
    staging = eligible - rx_end_cycle[express[i].id] - model.stored_enqueue_cycles();
    if (staging_max < 0 || staging > staging_max) staging_max = staging;
    if (staging_min < 0 || staging < staging_min) staging_min = staging;
    staged++;
  end
  $display("FIGURE express_delay_max %0d cycles", express_delay_max);
  $display("FIGURE express_delay_cases %0d frames", express_delay_count);
  $display("FIGURE express_staging_wait %0d to %0d cycles from %0d cycles after the last beat in to exp_eligible_o (%0d frames)",
           staging_min, staging_max, model.stored_enqueue_cycles(), staged);
  $display("FIGURE express_blocking_max %0d cycles", express_blocking_max);
  check(express_delay_count > 0, "exp_eligible_o never rose");
  check(express_delay_max <= 8, $sformatf("express delay %0d cycles, above 8", express_delay_max));
  check(staged == express.size(), $sformatf(
        "staging wait measured for %0d of %0d express frames", staged, express.size()));
  report_rx_fifo();
  finish_traffic();
endtask

// Throughput

task test_throughput(string file);
  int WarmUp = 20000;
  int Window = 200000;
  bj_case_file cf;
  int index[NUM_NET_PORTS];
  longint stop;
  int largest;
  bit started;
  longint backlog_end;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  cf = load_cases(case_dir, file);
  largest = 0;
  foreach (cf.items[i]) if (cf.items[i].data.size() > largest) largest = cf.items[i].data.size();

  // Every egress starts behind a standing queue of about three of the largest frames. Ingress
  // and egress run at the same rate, so the queue stays and the variation of the store-and-forward
  // latency (about 4 cycles) can't show as idle wire. Without it, the egress waits for each
  // largest frame that beats the latency seen so far, which gave a few idle octets per window.
  backlog_end = cycle + 3 * (largest + WIRE_OVERHEAD) * RATE_ONE / rate_of(2) + 200;
  foreach (tx_stall[p, s]) if (p < NUM_NET_PORTS) tx_stall[p][s] = 1;

  stop = cycle + WarmUp + Window + 100;
  while (cycle < stop) begin
    if (cycle >= backlog_end) foreach (tx_stall[p, s]) tx_stall[p][s] = 0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      while (rx_pending[p][0].size() < 4) begin
        send(p, 0, frame_from(file, index[p], station_mac(fast_peer(p)), p));
        index[p]++;
      end
    end
    if (cycle >= stop - Window - 100 && !started) begin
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
    check(wire_idle[p] == 0, $sformatf(
          "egress %0d idle for %0d octets in the window behind a standing queue", p, wire_idle[p]));
    check(rx_wire_idle[p] == 0, $sformatf(
          "ingress %0d feeder ran short for %0d octets in the window", p, rx_wire_idle[p]));
  end
  report_rx_fifo();
  finish_traffic();
endtask

// Where the idle octets of a throughput window come from
task idle_sources();
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    longint low;
    longint high;
    int shown;
    low = -1;
    high = -1;
    shown = 0;
    foreach (wire_starts[p][i]) begin
      bj_tx_item item;
      int id;
      longint latency;
      item = wire_starts[p][i];
      id = read_id(item.data);
      if (id < 0 || !rx_last_beat.exists(id)) continue;
      latency = item.t_valid - rx_last_beat[id];
      if (item.idle_before > 0 && shown < 10) begin
        $display("idle: egress %0d cycle %0d, %0d octets before id %0d (%0d octets), latency %0d, lowest before %0d, highest before %0d, gap to previous start %0d",
                 p, item.t_wire, item.idle_before, id, item.data.size(), latency, low, high,
                 (i > 0) ? item.t_wire - wire_starts[p][i-1].t_wire : -1);
        shown++;
      end
      if (low < 0 || latency < low) low = latency;
      if (latency > high) high = latency;
    end
    $display("FIGURE %s_port%0d_latency %0d to %0d cycles (last ingress beat to first egress beat), ingress wire idle %0d octets",
             test_name, p, low, high, rx_wire_idle[p]);
  end
endtask

// Reset under traffic

task storm(int frames_per_port, int file_index);
  for (int p = 0; p < NUM_NET_PORTS; p++)
    for (int k = 0; k < frames_per_port; k++)
      send(p, k % 2, frame_from("smoke", file_index, BROADCAST, p));
endtask

task check_conservation(string when);
  logic [31:0] value;
  longint rx_total;
  longint commit_total;
  longint err_total;
  logic [31:0] rx_error;
  rx_total = 0;
  commit_total = 0;
  err_total = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    longint port_total;
    port_total = 0;
    for (int off = PREG_RX_FRAMES; off <= PREG_RX_FRAMES + 4; off += 4) begin
      reg_read(port_addr(p, off), value);
      port_total += value;
      rx_total += value;
    end
    for (int off = PREG_RX_DROP; off < PREG_RX_DROP + 16; off += 4) begin
      reg_read(port_addr(p, off), value);
      port_total += value;
    end
    for (int off = PREG_RX_ERR; off <= PREG_RX_ERR + 16; off += 4) begin
      reg_read(port_addr(p, off), value);
      err_total += value;
    end
    check(port_total == model.accepted_first_beats[p], $sformatf(
          "%s: port %0d counts %0d frames, %0d first beats were accepted",
          when,
          p,
          port_total,
          model.accepted_first_beats[p]
          ));
  end
  for (int d = 0; d < NUM_DROP_CAUSES; d++) begin
    reg_read(REG_COMMIT_COUNT + 4 * d, value);
    commit_total += value;
    if (d == DROP_RX_ERROR) rx_error = value;
  end
  check(commit_total == rx_total, $sformatf(
        "%s: %0d commit outcomes for %0d received frames", when, commit_total, rx_total));
  check(rx_error == err_total, $sformatf(
        "%s: COMMIT_COUNT[RX_ERROR] %0d, receive errors %0d", when, rx_error, err_total));
endtask

task print_drops();
  logic [31:0] value;
  longint sums[string];
  sums["tail_drop"] = 0;
  sums["rx_drop_admission"] = 0;
  sums["rx_drop_commit_full"] = 0;
  sums["rx_err_trunc"] = 0;
  sums["rx_frames"] = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(port_addr(p, PREG_TAIL_DROP + 4 * c), value);
      sums["tail_drop"] += value;
    end
    reg_read(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), value);
    sums["rx_drop_admission"] += value;
    reg_read(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_COMMIT_FULL), value);
    sums["rx_drop_commit_full"] += value;
    reg_read(port_addr(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC), value);
    sums["rx_err_trunc"] += value;
    reg_read(port_addr(p, PREG_RX_FRAMES), value);
    sums["rx_frames"] += value;
    reg_read(port_addr(p, PREG_RX_FRAMES + 4), value);
    sums["rx_frames"] += value;
  end
  foreach (sums[name]) $display("FIGURE %s %0d frames", name, sums[name]);
  for (int d = 0; d < NUM_DROP_CAUSES; d++) begin
    reg_read(REG_COMMIT_COUNT + 4 * d, value);
    if (value != 0) $display("FIGURE commit_count_%0d %0d frames", d, value);
  end
endtask

// Copies that never left match the drops counted
task check_loss_accounting(int copies_per_frame);
  logic [31:0] value;
  longint tail_drops;
  longint whole_frame_drops;
  longint queue_drops;
  tail_drops = 0;
  whole_frame_drops = 0;
  for (int p = 0; p < NUM_PORTS; p++) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(port_addr(p, PREG_TAIL_DROP + 4 * c), value);
      tail_drops += value;
    end
    reg_read(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), value);
    whole_frame_drops += value;
    reg_read(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_COMMIT_FULL), value);
    whole_frame_drops += value;
    reg_read(port_addr(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC), value);
    whole_frame_drops += value;
  end
  reg_read(REG_COMMIT_COUNT + 4 * DROP_QUEUE, value);
  queue_drops = value;
  $display("FIGURE lost_copies %0d copies (tail drops %0d, whole-frame drops %0d)",
           sb.missing_copies(), tail_drops, whole_frame_drops);
  check(sb.missing_copies() == tail_drops + copies_per_frame * whole_frame_drops, $sformatf(
        "%0d copies missing, counters explain %0d",
        sb.missing_copies(),
        tail_drops + copies_per_frame * whole_frame_drops
        ));
  check(sb.frames_without_copy() == whole_frame_drops + queue_drops, $sformatf(
        "%0d frames left no copy, counters explain %0d",
        sb.frames_without_copy(),
        whole_frame_drops + queue_drops
        ));
endtask

task test_reset_traffic();
  bj_axil_cmd first_read;
  reset_and_init();
  setup_switch();
  record_idle_cells();

  // Fill the buffer with egress blocked
  sb.allow_loss = 1;
  foreach (tx_stall[p, s]) tx_stall[p][s] = 1;
  storm(90, 25);
  while (sources_busy()) wait_cycles(100);
  wait_cycles(2000);
  begin
    logic [31:0] free_cells;
    reg_read(REG_FREE_CELLS, free_cells);
    $display("FIGURE storm_free_cells %0d cells", free_cells);
  end
  print_drops();
  check_conservation("buffer full");

  // Reset under traffic, with an access in the first cycle after it
  storm(20, 24);
  wait_cycles(1500);
  reset_dut();
  foreach (rx_pending[p, s]) rx_pending[p][s].delete();
  foreach (tx_stall[p, s]) tx_stall[p][s] = 0;
  first_read = new_cmd(0, REG_VERSION, 0, 0);
  axil_read_q.push_back(first_read);
  for (int p = 0; p < NUM_PORTS; p++) port_set(p, 1, (p < NUM_FAST_PORTS) ? 3 : 2);
  while (!first_read.done) @(posedge vif.clk);
  check(first_read.resp == RESP_OKAY && first_read.data == 32'h0001_0000,
        "VERSION read in the first cycle after reset");
  $display("FIGURE first_read_handshake %0d cycles", first_read.t_handshake - release_cycle);
  wait_init();

  // Leftovers in the MAC FIFOs meet an empty VLAN table
  sb.allow_loss = 0;
  wait_quiet();
  sb.final_check();
  check_counters();
  vlan_set(1, 9'h1FF, 9'h1FF, 1);
  for (int p = 0; p < NUM_PORTS; p++) fdb_add(station_mac(p), 1, 0, p);

  // Traffic works again and every frame is accounted for
  for (int p = 0; p < NUM_NET_PORTS; p++)
    for (int k = 0; k < 6; k++) begin
      send(p, k % 2, frame_from("smoke", rnd() % 22, station_mac(fast_peer(p)), p));
      if (k == 3) send(p, 0, frame_from("smoke", rnd() % 16, BROADCAST, p));
    end
  finish_traffic();
endtask

// Multicast into a nearly empty descriptor pool

task test_dr1_pool();
  logic [31:0] free_desc;
  int frames;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  mcast_set(1, 9'h1FF);
  fdb_add(GROUP_MAC | 48'd1, 1, 1, 1);

  sb.allow_loss = 1;
  foreach (tx_stall[p, s]) tx_stall[p][s] = 1;
  // Two 10 Gb/s sources keep the multicast rate below one queued copy per cycle
  frames = NUM_DESC / (NUM_PORTS - 1) + 24;
  for (int n = 0; n < frames; n++) begin
    int p;
    p = NUM_FAST_PORTS + n % 2;
    send(p, n / 2 % 2, frame_from("tput_64", 0, GROUP_MAC | 48'd1, p));
  end
  while (sources_busy()) wait_cycles(100);
  wait_cycles(2000);
  reg_read(REG_FREE_DESC, free_desc);
  $display("FIGURE pool_free_desc %0d descriptors", free_desc);
  print_drops();
  check_conservation("pool full");
  check(free_desc < NUM_PORTS - 1, $sformatf(
        "descriptor pool not nearly empty (%0d free)", free_desc));

  foreach (tx_stall[p, s]) tx_stall[p][s] = 0;
  wait_quiet();
  check_loss_accounting(NUM_PORTS - 1);
  check_idle();
endtask

// Frames of an exact length, untagged or priority-tagged with a PCP
function bj_frame sized_frame(int length, logic [47:0] da, int src_port, int pcp = -1);
  bj_template t;
  octets_t body;
  bj_frame f;
  t = new();
  repeat (12) body.push_back(8'h00);
  if (pcp >= 0) begin
    body.push_back(8'h81);
    body.push_back(8'h00);
    body.push_back({3'(pcp), 5'b0});
    body.push_back(8'h00);
  end
  body.push_back(8'h88);
  body.push_back(8'hB5);
  while (body.size() < length - 4) body.push_back(8'(rnd()));
  t.data = with_fcs(body);
  t.good = 1;
  f = make_frame(t, da, station_mac(src_port), 0, next_id);
  next_id++;
  return f;
endfunction

function int cells_of(int length);
  return (length + CELL_OCTETS - 1) / CELL_OCTETS;
endfunction

// Received frames that have no commit outcome yet
task frames_uncommitted(output int pending);
  logic [31:0] value;
  pending = 0;
  for (int p = 0; p < NUM_PORTS; p++)
    for (int s = 0; s < NUM_SIDES; s++) begin
      reg_read(port_addr(p, PREG_RX_FRAMES + 4 * s), value);
      pending += int'(value);
    end
  for (int d = 0; d < NUM_DROP_CAUSES; d++) begin
    reg_read(REG_COMMIT_COUNT + 4 * d, value);
    pending -= int'(value);
  end
endtask

// Wait until every source is drained and its frames are committed
task settle(int extra = 400);
  longint last_beat;
  int pending;
  while (sources_busy()) wait_cycles(20);
  last_beat = cycle;
  wait_cycles(extra);
  forever begin
    frames_uncommitted(pending);
    if (pending <= 0 || cycle - last_beat > 50000) break;
    wait_cycles(200);
  end
  $display("FIGURE settle %0d cycles from the last beat, %0d frames left without commit",
           cycle - last_beat, pending);
endtask

// Scoreboard and model edits for drops the model does not predict
function void unexpect_copy(int id, int egress);
  longint key;
  bj_expect e;
  bj_expect_list l;
  key = longint'(id) * 16 + egress;
  check(sb.by_key.exists(key), $sformatf(
        "no copy of frame id %0d predicted at egress %0d", id, egress));
  e = sb.by_key[key];
  l = sb.lists[e.order_key];
  for (int i = 0; i < l.items.size(); i++)
  if (l.items[i] == e) begin
    l.items.delete(i);
    break;
  end
  sb.remove_key(e);
  sb.predicted_copies[id]--;
  if (sb.predicted_copies[id] == 0) sb.predicted_copies.delete(id);
endfunction

int tail_expected[NUM_PORTS][NUM_CLASSES];

function void expect_tail_drop(bj_frame f, int egress, int tclass, bit last_copy);
  unexpect_copy(f.id, egress);
  tail_expected[egress][tclass]++;
  if (last_copy) begin
    model.commit[DROP_NONE]--;
    model.commit[DROP_QUEUE]++;
  end
endfunction

function void expect_refused(bj_frame f);
  check(f.accepted, $sformatf("frame id %0d never reached the switch", f.id));
  for (int q = 0; q < NUM_PORTS; q++)
  if (sb.by_key.exists(longint'(f.id) * 16 + q)) unexpect_copy(f.id, q);
  model.rx_frames[f.port][f.side]--;
  model.rx_drop[f.port][DROP_IDX_ADMISSION]++;
  stats.rx_refused(f.port, f.side, f.data);
  model.irq_event(IRQ_RX_DROP);
  model.commit[DROP_NONE]--;
endfunction

// Queue and charge state of some ports, one line each
task show_held(string label, int ports[$]);
  logic [31:0] value;
  foreach (ports[i]) begin
    string line;
    int p;
    p = ports[i];
    line = $sformatf("%s port %0d: queue frames", label, p);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(port_addr(p, PREG_QUEUE_FRAMES + 4 * c), value);
      line = {line, $sformatf(" %0d", value)};
    end
    line = {line, ", tail drops"};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(port_addr(p, PREG_TAIL_DROP + 4 * c), value);
      line = {line, $sformatf(" %0d", value)};
    end
    line = {line, ", class cells"};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_read(port_addr(p, PREG_CLASS_USED + 4 * c), value);
      line = {line, $sformatf(" %0d", value)};
    end
    line = {line, ", context cells"};
    for (int s = 0; s < NUM_SIDES; s++) begin
      reg_read(REG_CTX_USED + 4 * (2 * p + s), value);
      line = {line, $sformatf(" %0d", value)};
    end
    reg_read(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), value);
    line = {line, $sformatf(", admission drops %0d", value)};
    $display("%s", line);
  end
endtask

// Stall both sides of an egress behind frames from port 7. A blocked transmitter may still
// take frames out of its queues and read their cells, so two frames of every class a test
// uses go first and absorb that read-ahead. The test's own frames stay queued and charged.
task plug_egress(int egress, int classes[$]);
  tx_stall[egress][SIDE_EXP] = 1;
  tx_stall[egress][SIDE_PRE] = 1;
  for (int k = 0; k < 2; k++) send(7, 0, sized_frame(256, station_mac(egress), 7, 7));
  foreach (classes[i])
    for (int k = 0; k < 2; k++) send(7, 0, sized_frame(256, station_mac(egress), 7, classes[i]));
endtask

task release_egress(int egress);
  tx_stall[egress][SIDE_EXP] = 0;
  tx_stall[egress][SIDE_PRE] = 0;
endtask

// Reset in mid-frame

localparam int CUT_BEATS = 8;
localparam int CUT_OCTET = CUT_BEATS * KEEP_W;

// A 256-octet frame whose octets from the cut on read as a trapped frame with an id
function bj_frame cut_frame(int p);
  bj_frame f;
  octets_t body;
  octets_t da;
  octets_t sa;
  f = sized_frame(256, station_mac(fast_peer(p)), p);
  body = strip_fcs(f.data);
  da = mac_octets(LINK_LOCAL | 48'h0E);
  sa = mac_octets(station_mac(3));
  for (int i = 0; i < 6; i++) begin
    body[CUT_OCTET+i]   = da[i];
    body[CUT_OCTET+6+i] = sa[i];
  end
  body[CUT_OCTET+12] = 8'h88;
  body[CUT_OCTET+13] = 8'hB5;
  body[CUT_OCTET+14] = ID_MAGIC;
  body[CUT_OCTET+15] = 8'(f.id >> 16);
  body[CUT_OCTET+16] = 8'(f.id >> 8);
  body[CUT_OCTET+17] = 8'(f.id);
  f.data = with_fcs(body);
  return f;
endfunction

task test_reset_tail();
  int source[2] = '{0, 5};
  int side  [2] = '{SIDE_EXP, SIDE_PRE};
  reset_and_init();
  setup_switch();
  record_idle_cells();

  for (int round = 0; round < 2; round++) begin
    int p;
    int s;
    int base;
    longint deadline;
    bj_frame f;
    octets_t tail;
    bj_axil_cmd first_read;
    p = source[round];
    s = side[round];
    f = cut_frame(p);
    for (int i = CUT_OCTET; i < f.data.size(); i++) tail.push_back(f.data[i]);
    check(fcs_ok(f.data) && !fcs_ok(tail) && read_id(tail) == f.id,
          "cut frame not built as intended");

    // Reset once the switch has taken exactly eight beats
    base = rx_beats[p][s];
    send(p, s, f);
    deadline = cycle + 5000;
    while (rx_beats[p][s] - base < CUT_BEATS) begin
      @(negedge vif.clk);
      check(cycle < deadline, $sformatf("port %0d took no %0d beats of the frame", p, CUT_BEATS));
    end
    check(
        rx_beats[p][s] - base == CUT_BEATS, $sformatf(
        "port %0d took %0d beats before the reset, wanted %0d", p, rx_beats[p][s] - base, CUT_BEATS
        ));
    reset_dut(8, 1);

    // Access in the first cycle after reset, ports enabled before INIT_DONE
    first_read = new_cmd(0, port_addr(p, PREG_RX_ERR + 4 * ERR_IDX_FCS), 0, 0);
    axil_read_q.push_back(first_read);
    for (int q = 0; q < NUM_PORTS; q++) port_set(q, 1, (q < NUM_FAST_PORTS) ? 3 : 2);
    while (!first_read.done) @(posedge vif.clk);
    check(first_read.t_issue < release_cycle, "first read not issued before the reset release");
    check(first_read.resp == RESP_OKAY && first_read.data == 0, $sformatf(
          "RX_ERR_FCS read in the first cycle after reset: 0x%08x response %0d",
          first_read.data,
          first_read.resp
          ));
    $display("FIGURE first_read_handshake %0d cycles", first_read.t_handshake - release_cycle);
    wait_init();

    // The tail comes in after initialization and is discarded
    settle();
    check(model.accepted_first_beats[p] == 1, $sformatf(
          "port %0d: %0d frames after the reset, expected the tail only",
          p,
          model.accepted_first_beats[p]
          ));
    reg_expect(port_addr(p, PREG_RX_ERR + 4 * ERR_IDX_FCS), 1, "RX_ERR_FCS after the tail");
    reg_expect(port_addr(p, PREG_RX_FRAMES + 4 * s), 1, "RX_FRAMES after the tail");
    reg_expect(REG_COMMIT_COUNT + 4 * DROP_RX_ERROR, 1, "COMMIT_COUNT[RX_ERROR] after the tail");
    reg_expect(port_addr(MGMT_PORT, PREG_TX_FRAMES), 0, "port 8 TX_FRAMES_EXP after the tail");
    reg_expect(port_addr(MGMT_PORT, PREG_TX_FRAMES + 4), 0, "port 8 TX_FRAMES_PRE after the tail");
    check_counters();

    // The port forwards and traps as usual afterwards
    vlan_set(1, 9'h1FF, 9'h1FF, 1);
    for (int q = 0; q < NUM_PORTS; q++) fdb_add(station_mac(q), 1, 0, q);
    send(p, s, sized_frame(256, station_mac(fast_peer(p)), p));
    send(p, s, sized_frame(128, LINK_LOCAL | 48'h0E, p));
    finish_traffic();
  end
endtask

// Queue thresholds

task test_queue_thresholds();
  int Egress = 2;
  int Other = 5;
  int Cls = 5;
  int OtherCls = 1;
  int FrameLimit = 4;
  int CellLimit = 10;
  int lengths[2][$] = '{'{64, 300, 129, 1000, 64, 200, 77}, '{150, 256, 200, 129, 64, 100}};
  int other_lengths[2][$] = '{'{64, 128, 256, 64}, '{256, 256, 100}};
  logic [31:0] value;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  foreach (tail_expected[p, c]) tail_expected[p][c] = 0;

  // Class by default PCP: port 0 and 3 send class 5, port 1 class 1, port 7 class 7
  reg_write(port_addr(0, PREG_VLAN), 32'(Cls << 12 | 1));
  reg_write(port_addr(3, PREG_VLAN), 32'(Cls << 12 | 1));
  reg_write(port_addr(1, PREG_VLAN), 32'(OtherCls << 12 | 1));
  reg_write(port_addr(7, PREG_VLAN), 32'(7 << 12 | 1));

  // Phase 0 limits frames, phase 1 cells
  for (int phase = 0; phase < 2; phase++) begin
    int frame_limit;
    int cell_limit;
    int frames;
    int cells;
    int admitted;
    int other_admitted;
    bj_frame burst[$];
    bj_frame other_burst[$];
    bj_frame bcast;
    frame_limit = (phase == 0) ? FrameLimit : NUM_CELLS;
    cell_limit  = (phase == 0) ? NUM_CELLS : CellLimit;
    plug_egress(Egress, '{Cls, OtherCls});
    plug_egress(Other, '{Cls});
    settle();
    reg_write(REG_QUEUE_FRAME_THRESHOLD + 4 * Cls, frame_limit);
    reg_write(REG_QUEUE_CELL_THRESHOLD + 4 * Cls, cell_limit);
    reg_expect(port_addr(Egress, PREG_QUEUE_FRAMES + 4 * Cls), 0, "queue empty before the burst");
    reg_expect(port_addr(Other, PREG_QUEUE_FRAMES + 4 * Cls), 0, "queue empty before the burst");

    // More frames than fit, and another class into the same egress
    foreach (lengths[phase][i]) begin
      bj_frame f;
      f = sized_frame(lengths[phase][i], station_mac(Egress), 0);
      burst.push_back(f);
      send(0, SIDE_EXP, f);
    end
    for (int i = 0; i < 7; i++) send(1, i % 2, sized_frame(256, station_mac(Egress), 1));
    settle();

    // A copy is dropped when the queue would then hold more than a threshold
    frames = 0;
    cells = 0;
    admitted = 0;
    foreach (burst[i]) begin
      int n;
      n = cells_of(burst[i].data.size());
      if (frames + 1 > frame_limit || cells + n > cell_limit) begin
        expect_tail_drop(burst[i], Egress, Cls, 1);
      end else begin
        frames++;
        cells += n;
        admitted++;
      end
    end
    check(admitted < burst.size() && (frames == frame_limit || cells == cell_limit),
          "burst does not reach the threshold exactly");
    show_held($sformatf("phase %0d burst", phase), '{Egress});

    // The same class at another egress has a queue of its own, filled to the threshold
    other_admitted = 0;
    foreach (other_lengths[phase][i]) begin
      bj_frame f;
      f = sized_frame(other_lengths[phase][i], station_mac(Other), 3);
      other_burst.push_back(f);
      other_admitted++;
      send(3, SIDE_EXP, f);
    end
    settle();
    show_held($sformatf("phase %0d second egress", phase), '{Other});

    // A broadcast loses only the copies of the two full queues
    bcast = sized_frame(65, BROADCAST, 0);
    send(0, SIDE_EXP, bcast);
    settle();
    expect_tail_drop(bcast, Egress, Cls, 0);
    expect_tail_drop(bcast, Other, Cls, 0);
    show_held($sformatf("phase %0d broadcast", phase), '{Egress, Other});

    // Held state
    reg_expect(port_addr(Egress, PREG_QUEUE_FRAMES + 4 * Cls), admitted, $sformatf(
               "phase %0d QUEUE_FRAMES[%0d] of port %0d", phase, Cls, Egress));
    reg_expect(port_addr(Other, PREG_QUEUE_FRAMES + 4 * Cls), other_admitted, $sformatf(
               "phase %0d QUEUE_FRAMES[%0d] of port %0d", phase, Cls, Other));
    for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CLASSES; c++)
    reg_expect(port_addr(p, PREG_TAIL_DROP + 4 * c), tail_expected[p][c], $sformatf(
               "phase %0d TAIL_DROP[%0d] of port %0d", phase, c, p));
    reg_expect(REG_COMMIT_COUNT + 4 * DROP_QUEUE, model.commit[DROP_QUEUE], $sformatf(
               "phase %0d COMMIT_COUNT[QUEUE]", phase));
    $display("queue_thresholds: phase %0d held %0d of %0d frames at cycle %0d", phase, admitted,
             burst.size(), cycle);

    // Release: every admitted frame leaves, in order
    release_egress(Egress);
    release_egress(Other);
    wait_quiet();
    sb.final_check();
    reg_write(REG_QUEUE_FRAME_THRESHOLD + 4 * Cls, NUM_CELLS);
    reg_write(REG_QUEUE_CELL_THRESHOLD + 4 * Cls, NUM_CELLS);
  end
  finish_traffic(0);
  for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CLASSES; c++)
      reg_expect(port_addr(p, PREG_TAIL_DROP + 4 * c), tail_expected[p][c], $sformatf(
                 "TAIL_DROP[%0d] of port %0d at the end", c, p));
endtask

// Admission thresholds and reserves

class adm_run;
  int port;
  int side;
  int tclass;
  int length;
  int count;
  int limit;
  bj_frame frames[$];
endclass

function adm_run new_run(int port, int side, int tclass, int length, int count, int limit);
  adm_run r;
  r = new();
  r.port = port;
  r.side = side;
  r.tclass = tclass;
  r.length = length;
  r.count = count;
  r.limit = limit;
  return r;
endfunction

task start_run(adm_run r, int egress);
  for (int k = 0; k < r.count; k++) begin
    bj_frame f;
    f = sized_frame(r.length, station_mac(egress), r.port, r.tclass);
    r.frames.push_back(f);
    send(r.port, r.side, f);
  end
endtask

// A context is admitted while the count that limits it is below the limit, so at least
// ceil(limit / n) frames of n cells go in. The count may pass the limit by one frame in
// flight and no more, which allows one frame beyond limit / n. Nothing passes a limit of 0.
function int run_min(adm_run r);
  int n;
  n = cells_of(r.length);
  if (r.limit < 0) return r.count;
  return ((r.limit + n - 1) / n < r.count) ? (r.limit + n - 1) / n : r.count;
endfunction

function int run_max(adm_run r);
  int n;
  n = cells_of(r.length);
  if (r.limit < 0) return r.count;
  if (r.limit == 0) return 0;
  return (r.limit / n + 1 < r.count) ? r.limit / n + 1 : r.count;
endfunction

task test_adm_thresholds();
  int Egress = 2;
  int ReserveExp = 8;
  adm_run runs[$];
  adm_run late;
  int ctx_expected[NUM_STREAMS];
  int class_expected[NUM_PORTS][NUM_CLASSES];
  int refused_expected[NUM_PORTS];
  logic [31:0] value;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  reg_write(port_addr(7, PREG_VLAN), 32'(7 << 12 | 1));
  plug_egress(Egress, '{2, 3, 4, 5});
  settle();

  // Limits: port 0 by its port threshold, port 1 by class 3, port 3 by the express reserve
  reg_write(REG_ADM_RESERVE_EXP, ReserveExp);
  reg_write(REG_ADM_RESERVE_PRE, 0);
  reg_write(port_addr(0, PREG_ADM_THRESHOLD), 18);
  reg_write(port_addr(3, PREG_ADM_THRESHOLD), 0);
  reg_write(REG_CLASS_THRESHOLD + 4 * 3, 10);
  runs.push_back(new_run(0, SIDE_PRE, 2, 256, 8, 18));
  runs.push_back(new_run(1, SIDE_PRE, 3, 150, 6, 10));
  runs.push_back(new_run(1, SIDE_EXP, 4, 150, 5, -1));
  runs.push_back(new_run(3, SIDE_EXP, 5, 100, 6, ReserveExp));
  runs.push_back(new_run(3, SIDE_PRE, 5, 100, 3, 0));
  foreach (runs[i]) start_run(runs[i], Egress);
  settle();
  show_held("first runs", '{0, 1, 3});

  // Port 0 is over its threshold now, yet its express context is below the reserve
  late = new_run(0, SIDE_EXP, 2, 256, 4, ReserveExp);
  runs.push_back(late);
  start_run(late, Egress);
  settle();

  // Charges while the egress holds every admitted frame
  show_held("held", '{0, 1, 2, 3, 7});
  foreach (ctx_expected[s]) ctx_expected[s] = 0;
  foreach (class_expected[p, c]) class_expected[p][c] = 0;
  foreach (refused_expected[p]) refused_expected[p] = 0;
  foreach (runs[i]) begin
    reg_read(REG_CTX_USED + 4 * (2 * runs[i].port + runs[i].side), value);
    $display(
        "adm_thresholds: port %0d side %0d class %0d, %0d cells of %0d-cell frames, %0d sent, %0d to %0d allowed in",
        runs[i].port, runs[i].side, runs[i].tclass, value, cells_of(runs[i].length), runs[i].count,
        run_min(runs[i]), run_max(runs[i]));
  end
  foreach (runs[i]) begin
    int k;
    int n;
    int ctx;
    n   = cells_of(runs[i].length);
    ctx = 2 * runs[i].port + runs[i].side;
    reg_read(REG_CTX_USED + 4 * ctx, value);
    k = int'(value) / n;
    check(int'(value) % n == 0 && k <= runs[i].count, $sformatf(
          "CTX_USED[%0d] reads %0d, not a whole number of %0d-cell frames", ctx, value, n));
    check(k >= run_min(runs[i]) && k <= run_max(runs[i]), $sformatf(
          "port %0d side %0d: %0d of %0d frames admitted (%0d cells) against a limit of %0d, allowed %0d to %0d",
          runs[i].port,
          runs[i].side,
          k,
          runs[i].count,
          value,
          runs[i].limit,
          run_min(
              runs[i]
          ),
          run_max(
              runs[i]
          )
          ));
    ctx_expected[ctx] += k * n;
    class_expected[runs[i].port][runs[i].tclass] += k * n;
    refused_expected[runs[i].port] += runs[i].count - k;
    for (int j = k; j < runs[i].count; j++) expect_refused(runs[i].frames[j]);
  end
  for (int p = 0; p < NUM_PORTS; p++) begin
    if (p == 7) continue;
    reg_expect(port_addr(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION), refused_expected[p], $sformatf(
               "RX_DROP_ADMISSION of port %0d", p));
    for (int s = 0; s < NUM_SIDES; s++)
    reg_expect(REG_CTX_USED + 4 * (2 * p + s), ctx_expected[2*p+s], $sformatf(
               "CTX_USED[%0d] while held", 2 * p + s));
    for (int c = 0; c < NUM_CLASSES; c++)
    reg_expect(port_addr(p, PREG_CLASS_USED + 4 * c), class_expected[p][c], $sformatf(
               "CLASS_USED[%0d] of port %0d while held", c, p));
  end
  reg_read(REG_CTX_USED + 4 * 14, value);
  $display("FIGURE plug_ctx_used %0d cells", value);
  reg_read(REG_FREE_CELLS, value);
  $display("FIGURE adm_held_free_cells %0d cells", value);

  // Release: admitted frames leave, every count returns to zero
  release_egress(Egress);
  finish_traffic();
  reg_expect(REG_FREE_CELLS, NUM_CELLS - 3 * NUM_STREAMS, "FREE_CELLS at idle");
endtask

task run_test(string name);
  bit found;
  run_small_test(name, found);
  if (found) return;
  case (name)
    "regs": test_regs();
    "time": test_time();
    "tables": test_tables();
    "smoke": test_smoke();
    "unicast_all": test_unicast_all();
    "flood_mcast": test_flood_mcast();
    "vlan_edits": test_vlan_edits();
    "errors": test_errors();
    "preempt_suspend": test_preempt_suspend();
    "hold": test_hold();
    "express_delay": test_express_delay();
    "inactive_express_first", "mgmt_express_order", "lag_close_1g", "lag_close_2g5",
        "lag_hold_release":
    run_txorder_test(name);
    "tput_64": test_throughput("tput_64");
    "tput_65": test_throughput("tput_65");
    "tput_imix": test_throughput("imix");
    "reset_traffic": test_reset_traffic();
    "dr1_pool": test_dr1_pool();
    "reset_tail": test_reset_tail();
    "queue_thresholds": test_queue_thresholds();
    "adm_thresholds": test_adm_thresholds();
    "storm": test_storm();
    "learn": test_learn();
    "learn_aging": test_learn_aging();
    "psfp_ident": test_psfp_ident();
    "psfp_filter": test_psfp_filter();
    "psfp_meter": test_psfp_meter();
    "stats_lines": test_stats_lines();
    "irq": test_irq();
    "egress_ts": test_egress_ts();
    default: run_ct_test(name);
  endcase
endtask
