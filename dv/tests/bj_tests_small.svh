// Host ingress timestamps, gate register widths, gates enabled without a list, one-beat runts

// Host frames to a trapped address come back to port 8, each with the time of its first
// beat's handshake from the model's time counter
task test_host_ingress_ts();
  int lengths[8] = '{180, 64, 180, 1518, 65, 180, 300, 100};
  int gaps[8] = '{0, 1, 2, 0, 7, 23, 64, 3};
  int sent;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  model.ts_check = 1;

  // Set time, reset increment
  time_set(48'd300, 32'd19_000_000, 16'h4000, 3'b010);
  host_ts_round(lengths, gaps, sent);

  // Another increment, then a set
  reg_write(REG_TIME_INCR, 32'h0003_4000);
  time_set(48'd1, 32'd999_990_000, 16'h0, 3'b010);
  host_ts_round(lengths, gaps, sent);

  // A step while no list runs
  time_step(0, 0, 32'd123_456_789, 3'b100);
  host_ts_round(lengths, gaps, sent);

  check(sb.tx_frames[MGMT_PORT][0] + sb.tx_frames[MGMT_PORT][1] == sent, $sformatf(
        "%0d host frames came back to the host, %0d sent", sb.tx_frames[MGMT_PORT][0] +
        sb.tx_frames[MGMT_PORT][1], sent));
  finish_traffic();
endtask

task host_ts_round(int lengths[8], int gaps[8], inout int sent);
  localparam logic [47:0] TrapAddress = 48'h0180_C200_0005;
  check(model.tm.known, "the model does not know the time counter");
  foreach (lengths[i]) begin
    bj_frame f;
    f = sized_frame(lengths[i], TrapAddress, MGMT_PORT);
    f.first_gap = gaps[i];
    send_host(f, '0);
    sent++;
  end
  wait_quiet();
endtask

// Preemptable classes 4 to 7 on every port, then each port's gates closed and enabled without a
// list. The gates show the admin states and hold stays low. The transmit assertions here depend
// on the initial state, so the list runs this test at several seeds. The first round writes
// back to back, and later rounds move each port's writes by a few cycles.
task test_lag_reduced_init();
  localparam int GregOperStates = 8'h24;
  localparam int Rounds = 4;
  logic [31:0] value;
  reset_and_init();
  for (int p = 0; p < NUM_PORTS; p++) reg_write(port_addr(p, PREG_PREEMPT), 32'hF0);
  for (int round = 0; round < Rounds; round++) begin
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (round > 0) wait_cycles(rnd_range(0, 31));
      raw_set(gate_addr(p, GREG_ADMIN_STATES), 0);
      raw_set(gate_addr(p, GREG_CTRL), 1);
    end
    wait_cycles(2000);

    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      raw_read(gate_addr(p, GREG_STATUS), value);
      check(value == 0, $sformatf("port %0d GATE_STATUS 0x%02x with no list, expected 0", p,
                                  value));
      raw_read(gate_addr(p, GregOperStates), value);
      check(value == 0, $sformatf("port %0d OPER_GATE_STATES 0x%02x, expected the admin 0", p,
                                  value));
    end

    // Disabled gates open
    for (int p = 0; p < NUM_NET_PORTS; p++) raw_set(gate_addr(p, GREG_CTRL), 0);
    wait_cycles(50);
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      raw_read(gate_addr(p, GregOperStates), value);
      check(value == 32'hFF, $sformatf(
            "port %0d OPER_GATE_STATES 0x%02x disabled, expected 0xFF", p, value));
    end
  end
endtask

// Tagged runts of 18 to 20 octets cut through from port 0 to port 1, which pops the tag. Each
// must leave as the model's stomped copy, in one beat with tuser set. They are too short for an
// id, so port 1's frames are taken aside and matched here.
task test_ct_runt_one_beat();
  int lengths[3] = '{20, 19, 18};
  bj_frame tail;
  ct_setup(ct_fast_speeds);
  tx_capture[1] = 1;
  for (int round = 0; round < 2; round++)
    foreach (lengths[i]) ct_runt_popped(lengths[i], round);
  tx_capture[1] = 0;

  // The context still carries a full frame
  tail = ct_frame(ct_long_octets(CT_SPEED_25G), 1, 0, 0);
  ct_send(0, tail, cycle + 10);
  wait_quiet();
  ct_expect_cut(tail, 1, "frame after the runts");
  sb.final_check();
endtask

task ct_runt_popped(int length, int round);
  octets_t body;
  octets_t source;
  bj_expect e;
  bj_frame f;
  bj_tx_capture seen;
  int vid;
  logic [47:0] sa;
  longint key;

  // Body up to the TPID, and the TCI octets that fit
  for (int k = 0;; k++) begin
    body.delete();
    body = mac_octets(station_mac(1));
    sa = 48'h0200_0000_0100 | 48'(k);
    source = mac_octets(sa);
    foreach (source[i]) body.push_back(source[i]);
    body.push_back(8'h81);
    body.push_back(8'h00);
    if (length - 4 > 14) body.push_back(8'h00);
    if (length - 4 > 15) body.push_back(8'(round + 1));
    f = new();
    f.data = with_fcs(body);
    vid = {f.data[14][3:0], f.data[15]};
    if (vid != 12'hFFF) break;
  end
  f.id = next_id;
  next_id++;
  if (vid != 0) vlan_set(vid, 9'h1FF, 9'h1FF, 1);

  tx_captured[1].delete();
  ct_send(0, f, cycle + 10);
  wait_cycles(600);
  check(ct.frames.exists(f.id) && ct.frames[f.id].pred == CT_CUT, $sformatf(
        "runt of %0d octets: the model does not predict cut-through (%s)", length,
        ct.frames.exists(f.id) ? ct.frames[f.id].reason : "not seen"));

  // Expected copy, from the model
  key = longint'(f.id) * 16 + 1;
  check(sb.by_key.exists(key) && sb.by_key[key].stomp, $sformatf(
        "runt of %0d octets: the model expects no stomped copy at port 1", length));
  e = sb.by_key[key];
  check(e.data.size() == length - 4, $sformatf(
        "runt of %0d octets: the model's copy has %0d octets, expected %0d unpadded", length,
        e.data.size(), length - 4));
  for (int i = 0; i < length - 8; i++)
    check(e.data[i] == f.data[i], $sformatf(
          "runt of %0d octets: the model's octet %0d is %02x, received %02x", length, i,
          e.data[i], f.data[i]));

  // Copy seen at port 1
  check(tx_captured[1].size() == 1, $sformatf(
        "runt of %0d octets (VID %0d): %0d frames left port 1, expected 1", length, vid,
        tx_captured[1].size()));
  seen = tx_captured[1][0];
  check(seen.side == SIDE_EXP, $sformatf("runt of %0d octets left on side %0d", length, seen.side));
  check(seen.tuser, $sformatf("runt of %0d octets left without tuser", length));
  check(seen.beats == 1, $sformatf("runt of %0d octets left in %0d beats", length, seen.beats));
  check(seen.data.size() == e.data.size(), $sformatf(
        "runt of %0d octets left with %0d octets, expected %0d", length, seen.data.size(),
        e.data.size()));
  for (int i = 0; i < e.data.size() - MCRC_OCTETS; i++)
    check(seen.data[i] == e.data[i], $sformatf(
          "runt of %0d octets: octet %0d is %02x, expected %02x", length, i, seen.data[i],
          e.data[i]));
  check(fcs_stomped(seen.data), $sformatf(
        "runt of %0d octets does not end in the complement of its FCS", length));
  drop_expect(e);
endtask

function void drop_expect(bj_expect e);
  bj_expect_list l;
  bj_expect kept[$];
  l = sb.lists[e.order_key];
  for (int i = 0; i < l.items.size(); i++) if (l.items[i] != e) kept.push_back(l.items[i]);
  l.items = kept;
  sb.remove_key(e);
  kept.delete();
  for (int i = 0; i < ct.exp_out[e.egress].size(); i++)
    if (ct.exp_out[e.egress][i] != e) kept.push_back(ct.exp_out[e.egress][i]);
  ct.exp_out[e.egress] = kept;
endfunction

// One admin list entry at the index of this build's list size
task gcl_entry_write(int p, int entry, longint interval, logic [7:0] states);
  logic [31:0] value;
  raw_set(REG_TBL_WDATA, 32'(interval));
  raw_set(REG_TBL_WDATA + 4, {24'b0, states});
  raw_set(REG_TBL_WDATA + 8, 0);
  raw_set(REG_TBL_INDEX, p * GCL_ENTRIES + entry);
  raw_set(REG_TBL_CMD, {26'b0, 2'(TBL_OP_WRITE), 4'(TBL_TARGET_GCL)});
  for (int n = 0;; n++) begin
    raw_read(REG_TBL_CMD, value);
    if (!value[8]) break;
    check(n < 2000, "gate list write stays BUSY");
  end
  check(!value[9], $sformatf("gate list write of port %0d entry %0d failed", p, entry));
endtask

// A change of the given length; a refused one sets CONFIG_ERR alone and stays refused
task gate_len_request(int p, int length, bit accepted);
  localparam int GregOperLength = 8'h28;
  logic [31:0] value;
  longint t_request;
  raw_set(gate_addr(p, GREG_LIST_LENGTH), length);
  raw_read(gate_addr(p, GREG_LIST_LENGTH), value);
  check(value == 32'(length[8:0]), $sformatf(
        "ADMIN_LIST_LENGTH written %0d (0x%03x) reads 0x%03x", length, length, value));
  raw_write(gate_addr(p, GREG_CTRL), 32'h3, t_request);
  if (!accepted) begin
    for (int k = 0; k < 2; k++) begin
      wait_cycles(k == 0 ? 50 : 3000);
      raw_read(gate_addr(p, GREG_STATUS), value);
      check(value[5:0] == 6'h04, $sformatf(
            "list length %0d of %0d: GATE_STATUS 0x%02x, expected CONFIG_ERR alone (0x04)",
            length, GCL_ENTRIES, value));
    end
    raw_read(gate_addr(p, GregOperLength), value);
    check(value == 0, $sformatf("list length %0d refused, OPER_LIST_LENGTH %0d", length, value));
    raw_set(gate_addr(p, GREG_STATUS), 32'h4);
    raw_read(gate_addr(p, GREG_STATUS), value);
    check(value[5:0] == 0, $sformatf("CONFIG_ERR not cleared, GATE_STATUS 0x%02x", value));
    return;
  end
  forever begin
    raw_read(gate_addr(p, GREG_STATUS), value);
    check(!value[GATE_STATUS_CONFIG_ERR], $sformatf(
          "list length %0d of %0d refused, GATE_STATUS 0x%02x", length, GCL_ENTRIES, value));
    if (value[GATE_STATUS_RUNNING] && !value[GATE_STATUS_PENDING]) break;
    check(cycle - t_request <= CCT_CYCLES_MAX + 2000, $sformatf(
          "list length %0d not running %0d cycles after the request, GATE_STATUS 0x%02x",
          length, cycle - t_request, value));
    wait_cycles(50);
  end
  raw_read(gate_addr(p, GregOperLength), value);
  check(value == length, $sformatf("OPER_LIST_LENGTH %0d, expected %0d", value, length));
endtask

// List lengths against this build's list size
task test_gate_list_length();
  localparam int Port = 2;
  localparam longint IntervalNs = 200;
  logic [31:0] value;
  reset_and_init();
  for (int e = 0; e < GCL_ENTRIES; e++) gcl_entry_write(Port, e, IntervalNs, 8'hFF);
  raw_set(gate_addr(Port, GREG_CYCLE_TIME), 32'(IntervalNs * GCL_ENTRIES));
  raw_set(gate_addr(Port, GREG_BASE_NS), 0);

  // Above the list size
  gate_len_request(Port, 272, 0);
  gate_len_request(Port, GCL_ENTRIES + 1, 0);
  raw_set(gate_addr(Port, GREG_LIST_LENGTH), 32'h118);
  raw_read(gate_addr(Port, GREG_LIST_LENGTH), value);
  check(value == 32'h118, $sformatf("ADMIN_LIST_LENGTH written 0x118 reads 0x%03x", value));

  // At the list size
  gate_len_request(Port, GCL_ENTRIES, 1);
  raw_set(gate_addr(Port, GREG_CTRL), 0);
endtask

// GATE_SETUP_LEAD holds bits 30 to 0, and the engine rolls a change forward by that lead
task test_gate_lead_bit31();
  logic [31:0] writes[4] = '{32'hFFFF_FFFF, 32'h8000_0000, 32'h1234_5678, 32'hA5A5_A5A5};
  localparam int Port = 3;
  localparam longint CycleNs = 1_000_000;
  logic [31:0] value;
  bj_axil_cmd c;
  longint t_request;
  longint cct;
  longint low;
  longint high;
  reset_and_init();
  raw_read(REG_GATE_SETUP_LEAD, value);
  check(value == 2048, $sformatf("GATE_SETUP_LEAD resets to %0d, expected 2048", value));
  foreach (writes[i]) begin
    raw_set(REG_GATE_SETUP_LEAD, writes[i]);
    raw_read(REG_GATE_SETUP_LEAD, value);
    check(value == {1'b0, writes[i][30:0]}, $sformatf(
          "GATE_SETUP_LEAD written 0x%08x reads 0x%08x", writes[i], value));
  end

  // Top byte lane alone
  raw_set(REG_GATE_SETUP_LEAD, 32'h800);
  c = new_cmd(1, REG_GATE_SETUP_LEAD, 32'hFFFF_FFFF, 4'b1000);
  axil_access(c);
  check(c.resp == RESP_OKAY, "GATE_SETUP_LEAD top lane write refused");
  raw_read(REG_GATE_SETUP_LEAD, value);
  check(value == 32'h7F00_0800, $sformatf(
        "GATE_SETUP_LEAD top lane write of 0xFF over 0x800 reads 0x%08x", value));

  // Lead of all ones: the change time is the first cycle start at least 0x7FFFFFFF ns ahead
  time_set(48'd10, 32'd0, 16'h0, 3'b010);
  raw_set(REG_GATE_SETUP_LEAD, 32'hFFFF_FFFF);
  gcl_entry_write(Port, 0, CycleNs, 8'hFF);
  raw_set(gate_addr(Port, GREG_LIST_LENGTH), 1);
  raw_set(gate_addr(Port, GREG_CYCLE_TIME), 32'(CycleNs));
  raw_set(gate_addr(Port, GREG_BASE_NS), 0);
  raw_write(gate_addr(Port, GREG_CTRL), 32'h3, t_request);
  gate_change_time(Port, t_request, cct);
  low  = host_time_ns(t_request) + 64'h7FFF_FFFF;
  high = host_time_ns(cycle) + 64'h7FFF_FFFF + CycleNs;
  check(cct >= low && cct < high && cct % CycleNs == 0, $sformatf(
        "change time %0d ns with a lead of 0x7FFFFFFF ns, expected a cycle start in [%0d, %0d)",
        cct, low, high));
  raw_set(gate_addr(Port, GREG_CTRL), 0);
  raw_set(REG_GATE_SETUP_LEAD, 2048);
endtask

function longint host_time_ns(longint c);
  bj_time_value t;
  check(model.tm.known, "the model does not know the time counter");
  t = model.tm.at(c);
  return t.sec * 64'd1_000_000_000 + longint'(t.ns());
endfunction

task run_small_test(string name, output bit found);
  found = 1;
  case (name)
    "host_ingress_ts": test_host_ingress_ts();
    "lag_reduced_init": test_lag_reduced_init();
    "ct_runt_one_beat": test_ct_runt_one_beat();
    "gate_list_length": test_gate_list_length();
    "gate_lead_bit31": test_gate_lead_bit31();
    default: found = 0;
  endcase
endtask
