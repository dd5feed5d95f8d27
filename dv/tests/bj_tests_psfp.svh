// Per-stream filtering and policing

function logic [255:0] sid_da_vid(logic [47:0] da, int vid, int handle, bit tagged_care = 0,
                                  bit is_vid_tagged = 0);
  logic [255:0] e;
  e = '0;
  e[47:0] = da;
  e[107:96] = 12'(vid);
  e[127] = is_vid_tagged;
  e[240] = tagged_care;
  e[248:241] = 8'(handle);
  e[249] = 1'b1;
  e[255] = 1'b1;
  return e;
endfunction

function logic [255:0] sid_masked(int handle, logic [47:0] da = 0, logic [47:0] da_mask = 0,
                                  logic [47:0] sa = 0, logic [47:0] sa_mask = 0, int vid = 0,
                                  logic [11:0] vid_mask = 0, int pcp = 0,
                                  logic [2:0] pcp_mask = 0, int etype = -1,
                                  int tag_match = -1);
  logic [255:0] e;
  e = '0;
  e[47:0] = da;
  e[95:48] = sa;
  e[107:96] = 12'(vid);
  e[110:108] = 3'(pcp);
  e[175:128] = da_mask;
  e[223:176] = sa_mask;
  e[235:224] = vid_mask;
  e[238:236] = pcp_mask;
  if (etype >= 0) begin
    e[126:111] = 16'(etype);
    e[239] = 1'b1;
  end
  if (tag_match >= 0) begin
    e[127] = tag_match[0];
    e[240] = 1'b1;
  end
  e[248:241] = 8'(handle);
  e[255] = 1'b1;
  return e;
endfunction

function logic [255:0] filter_word(int max_sdu, int gate, bit meter_en = 0, int meter = 0,
                                   bit enable = 1);
  logic [255:0] e;
  e = '0;
  e[13:0] = 14'(max_sdu);
  e[19:14] = 6'(gate);
  e[20] = meter_en;
  e[28:21] = 8'(meter);
  e[31] = enable;
  return e;
endfunction

function logic [255:0] meter_word(int cir, int cbs, int eir, int ebs, bit cf = 0,
                                  bit aware = 0, bit drop_yellow = 0, bit mark_red_en = 0);
  logic [255:0] e;
  e = '0;
  e[23:0] = 24'(cir);
  e[47:24] = 24'(cbs);
  e[71:48] = 24'(eir);
  e[95:72] = 24'(ebs);
  e[96] = cf;
  e[97] = aware;
  e[98] = drop_yellow;
  e[99] = mark_red_en;
  return e;
endfunction

// Write an entry and read it back
task psfp_write(int target, int index, logic [255:0] entry);
  bit err;
  logic [255:0] result;
  table_cmd_wide(target, TBL_OP_WRITE, index, entry, err, result);
  check(!err, $sformatf("write of table %0d index %0d refused", target, index));
  table_cmd_wide(target, TBL_OP_READ, index, '0, err, result);
endtask

task sgate_set(int g, bit open, bit ipv_valid = 0, int ipv = 0);
  reg_write(REG_SGATE_BASE + SGATE_STRIDE * g + SGATE_ADMIN_STATE, {27'b0, 3'(ipv), ipv_valid,
                                                                    open});
endtask

task psfp_gate_write(int g, int off, logic [31:0] value);
  reg_write(REG_PSFP_GATE_BASE + 16 * g + off, value);
endtask

// A frame of exactly len octets, cut from the 1,518-octet template
function bj_frame frame_len(logic [47:0] da, int src_port, int len);
  bj_frame f;
  f = frame_from("smoke", 25, da, src_port);
  f.data = strip_fcs(f.data);
  while (f.data.size() > len - 4) void'(f.data.pop_back());
  f.data = with_fcs(f.data);
  return f;
endfunction

// A frame with a C-tag pushed in (VID 0 makes a priority tag)
function bj_frame frame_tag(logic [47:0] da, int src_port, int vid, int pcp, bit dei = 0,
                            int len = 0, int index = 0);
  bj_frame f;
  f = (len > 0) ? frame_len(da, src_port, len - 4) : frame_from("smoke", index, da, src_port);
  f.data = strip_fcs(f.data);
  f.data.insert(12, 8'h81);
  f.data.insert(13, 8'h00);
  f.data.insert(14, {3'(pcp), dei, 4'(vid >> 8)});
  f.data.insert(15, 8'(vid));
  f.data = with_fcs(f.data);
  return f;
endfunction

function bj_frame frame_bad_fcs(bj_frame f);
  f.data[f.data.size()-1] ^= 8'h3C;
  return f;
endfunction

// Wait for the sources and the decided copies; undecided copies still missing were not sent
task psfp_drain(int settle = 3000);
  longint last_change;
  int last_delivered;
  while (sources_busy()) wait_cycles(50);
  last_change = cycle;
  last_delivered = sb.delivered;
  while (sb.outstanding != sb.outstanding_optional && cycle - last_change < 30000) begin
    wait_cycles(50);
    if (sb.delivered != last_delivered) begin
      last_delivered = sb.delivered;
      last_change = cycle;
    end
  end
  wait_cycles(settle);
  sb.drop_optional();
endtask

task psfp_finish();
  psfp_drain();
  finish_traffic();
  check_stats(1, 1);
endtask

// Identification: DA and VID, masked tuples, priority, tag kinds, changes under traffic
task test_psfp_ident();
  logic [47:0] sa2;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  vlan_set(10, 9'h1FF, 9'h000, 1);
  sa2 = station_mac(2);
  for (int h = 1; h <= 9; h++) psfp_write(TBL_FILTER, h, filter_word(0, h % 4));
  psfp_write(TBL_FILTER, 20, filter_word(0, 0, 0, 0, 0));

  psfp_write(TBL_STREAM_ID, 3, sid_masked(1, .sa(sa2), .sa_mask('1), .etype(16'h88B5)));
  psfp_write(TBL_STREAM_ID, 4, sid_da_vid(station_mac(3), 1, 2));
  psfp_write(TBL_STREAM_ID, 6, sid_da_vid(station_mac(3), 1, 3, 1, 1));
  psfp_write(TBL_STREAM_ID, 7, sid_da_vid(station_mac(5), 10, 4, 1, 1));
  psfp_write(TBL_STREAM_ID, 8, sid_masked(5, .vid(10), .vid_mask('1), .pcp(5), .pcp_mask(3'h7)));
  psfp_write(TBL_STREAM_ID, 9, sid_masked(6, .da(station_mac(6)), .da_mask('1), .tag_match(0)));
  begin
    logic [255:0] e;
    e = sid_masked(7);
    e[255] = 1'b0;
    psfp_write(TBL_STREAM_ID, 12, e);
  end
  psfp_write(TBL_STREAM_ID, 13, sid_masked(20, .da(station_mac(4)), .da_mask('1)));
  psfp_write(TBL_STREAM_ID, 200, sid_masked(9, .pcp(3), .pcp_mask(3'h2)));
  psfp_write(TBL_STREAM_ID, 255, sid_masked(8));

  // Every kind of tag, to every station
  for (int n = 0; n < 240; n++) begin
    int src;
    int dst;
    int kind;
    bj_frame f;
    src = rnd() % NUM_NET_PORTS;
    dst = rnd() % NUM_PORTS;
    if (dst == src) dst = (dst + 1) % NUM_NET_PORTS;
    kind = rnd() % 4;
    case (kind)
      0: f = frame_from("smoke", rnd() % 22, station_mac(dst), src);
      1: f = frame_tag(station_mac(dst), src, 0, rnd() % 8, 0, 0, rnd() % 22);
      2: f = frame_tag(station_mac(dst), src, 1, rnd() % 8, 0, 0, rnd() % 22);
      default: f = frame_tag(station_mac(dst), src, 10, rnd() % 8, 0, 0, rnd() % 22);
    endcase
    send(src, rnd() % 2, f);
  end
  wait_quiet();

  // Entries changed while other streams run
  for (int n = 0; n < 60; n++)
    send(n % 4, n % 2, frame_tag(station_mac((n + 1) % 4), n % 4, 10, n % 8, 0, 0, n % 16));
  wait_cycles(200);
  psfp_write(TBL_STREAM_ID, 10, sid_da_vid(station_mac(7), 1, 10));
  psfp_write(TBL_FILTER, 10, filter_word(100, 1));
  psfp_write(TBL_STREAM_ID, 13, sid_masked(20, .da(station_mac(4)), .da_mask('1), .tag_match(1)));
  psfp_write(TBL_FILTER, 20, filter_word(0, 2));
  wait_quiet();
  for (int n = 0; n < 24; n++) begin
    send(n % 3, 0, frame_from("smoke", n % 20, station_mac(7), n % 3));
    send(5 + n % 3, 1, frame_tag(station_mac(4), 5 + n % 3, n % 2 ? 1 : 10, n % 8, 0, 0, n % 16));
  end
  psfp_finish();
endtask

int sdu_lengths[8] = '{64, 199, 200, 201, 1518, 200, 9216, 128};
bit yellow_in[6] = '{1, 0, 1, 0, 0, 0};

function int delivered_at(int p);
  return sb.tx_frames[p][0] + sb.tx_frames[p][1];
endfunction

// Maximum SDU, gate closed, IPV, closures and their reopening
task test_psfp_filter();
  reset_and_init();
  setup_switch();
  record_idle_cells();
  reg_write(port_addr(2, PREG_PREEMPT), 32'h40);
  port_set(4, 1, 2, 32'h10);
  for (int s = 1; s <= 6; s++) psfp_write(TBL_STREAM_ID, s, sid_da_vid(station_mac(s), 1, s));
  psfp_write(TBL_FILTER, 1, filter_word(200, 1));
  psfp_write(TBL_FILTER, 2, filter_word(0, 2));
  psfp_write(TBL_FILTER, 3, filter_word(0, 3));
  psfp_write(TBL_FILTER, 4, filter_word(0, 4));
  psfp_write(TBL_FILTER, 5, filter_word(1518, 5));

  // Size around the limit, with receive errors and VLAN drops on the stream
  foreach (sdu_lengths[i]) send(0, i % 2, frame_len(station_mac(1), 0, sdu_lengths[i]));
  send(0, 0, frame_bad_fcs(frame_len(station_mac(1), 0, 150)));
  send(0, 0, frame_bad_fcs(frame_len(station_mac(1), 0, 300)));
  send(4, 0, frame_len(station_mac(1), 4, 100));
  send(5, 0, frame_len(station_mac(5), 5, 1519));
  send(6, 1, frame_len(station_mac(5), 6, 1518));
  wait_quiet();

  // IPV: the queue class changes, the admission class does not
  sgate_set(2, 1, 1, 6);
  for (int n = 0; n < 16; n++) send(n % 2, n % 2, frame_from("smoke", n, station_mac(2), n % 2));
  for (int n = 0; n < 8; n++)
    send(3, 0, frame_tag(station_mac(2), 3, 1, n, 0, 0, 16 + n % 6));
  wait_quiet();
  check_idle();

  // Gate closed: frames dropped, and with the closure enabled the gate stays shut
  sgate_set(3, 0);
  for (int n = 0; n < 4; n++) send(1, 0, frame_from("smoke", n, station_mac(3), 1));
  wait_quiet();
  psfp_gate_write(3, PSFP_GATE_CTRL, 1);
  send(1, 0, frame_from("smoke", 5, station_mac(3), 1));
  wait_quiet();
  reg_check(REG_PSFP_GATE_BASE + 16 * 3 + PSFP_GATE_STATUS);
  sgate_set(3, 1);
  for (int n = 0; n < 3; n++) send(1, 0, frame_from("smoke", n, station_mac(3), 1));
  wait_quiet();
  psfp_gate_write(3, PSFP_GATE_STATUS, 1);
  reg_check(REG_PSFP_GATE_BASE + 16 * 3 + PSFP_GATE_STATUS);
  for (int n = 0; n < 3; n++) send(1, 0, frame_from("smoke", n, station_mac(3), 1));
  wait_quiet();

  // Octet limit: the frame that would pass it is dropped and closes the gate
  psfp_gate_write(4, PSFP_GATE_OCTET_MAX, 1000);
  psfp_gate_write(4, PSFP_GATE_CTRL, 2);
  for (int n = 0; n < 5; n++) send(2, 0, frame_len(station_mac(4), 2, 300));
  send(2, 0, frame_len(station_mac(4), 2, 64));
  wait_quiet();
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_STATUS);
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_OCTETS);
  psfp_gate_write(4, PSFP_GATE_STATUS, 2);
  send(2, 0, frame_len(station_mac(4), 2, 64));
  send(2, 0, frame_len(station_mac(4), 2, 100));
  send(2, 0, frame_len(station_mac(4), 2, 64));
  wait_quiet();
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_STATUS);
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_OCTETS);

  // Without the closure an oversized frame is dropped alone
  psfp_gate_write(4, PSFP_GATE_STATUS, 3);
  psfp_gate_write(4, PSFP_GATE_CTRL, 0);
  psfp_gate_write(4, PSFP_GATE_OCTET_MAX, 1100);
  send(2, 0, frame_len(station_mac(4), 2, 200));
  send(2, 0, frame_len(station_mac(4), 2, 70));
  wait_quiet();
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_STATUS);
  reg_check(REG_PSFP_GATE_BASE + 16 * 4 + PSFP_GATE_OCTETS);
  finish_traffic();
  check_stats(1, 1);
endtask

// Flow meters: buckets, colors, coupling, marking, rates over a window
task test_psfp_meter();
  localparam int Cir = 819200;
  localparam int Eir = 409600;
  localparam int Burst = 1600;
  longint written;
  longint window;
  logic [31:0] value;
  bit err;
  logic [255:0] result;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int s = 1; s <= 8; s++) begin
    psfp_write(TBL_STREAM_ID, s, sid_da_vid(station_mac(s), 1, s));
    psfp_write(TBL_FILTER, s, filter_word(0, 0, 1, s));
  end

  // Buckets alone: green, yellow, red; yellow dropped; red marking
  psfp_write(TBL_METER, 1, meter_word(0, 1000, 0, 500));
  psfp_write(TBL_METER, 2, meter_word(0, 1000, 0, 500, 0, 0, 1));
  psfp_write(TBL_METER, 3, meter_word(0, 1000, 0, 0, 0, 0, 0, 1));
  for (int n = 0; n < 6; n++) begin
    send(0, 0, frame_len(station_mac(1), 0, 300));
    send(4, 1, frame_len(station_mac(2), 4, 300));
  end
  for (int n = 0; n < 4; n++) send(5, 0, frame_len(station_mac(3), 5, 300));
  send(5, 0, frame_len(station_mac(3), 5, 64));
  wait_quiet();
  table_cmd_wide(TBL_METER, TBL_OP_READ, 3, '0, err, result);
  check(result[100], "MARK_RED not set after a red frame");
  psfp_write(TBL_METER, 3, meter_word(0, 1000, 0, 0, 0, 0, 0, 1));
  send(5, 0, frame_len(station_mac(3), 5, 64));

  // Color aware: DEI 1 comes in yellow
  psfp_write(TBL_METER, 4, meter_word(0, 1000, 0, 400, 0, 1));
  foreach (yellow_in[i]) send(6, 0, frame_tag(station_mac(4), 6, 1, 0, yellow_in[i], 300));
  wait_quiet();

  // Coupling: the overflow of the committed bucket refills the excess bucket
  psfp_write(TBL_METER, 5, meter_word(655360, 600, 0, 600, 1));
  psfp_write(TBL_METER, 6, meter_word(655360, 600, 0, 600, 0));
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 6; n++) begin
      send(1, 0, frame_len(station_mac(5), 1, 300));
      send(2, 0, frame_len(station_mac(6), 2, 300));
    end
    wait_quiet();
    wait_cycles(3000);
  end

  // Two contexts of one stream meet at commit; only the count is fixed
  psfp_write(TBL_METER, 7, meter_word(0, 2000, 0, 1000));
  model.meter_loose[7] = 1;
  for (int n = 0; n < 12; n++) begin
    send(0, 0, frame_len(station_mac(7), 0, 200));
    send(1, 1, frame_len(station_mac(7), 1, 200));
    send(2, 0, frame_len(station_mac(7), 2, 200));
  end
  psfp_drain();
  check(delivered_at(7) == 15, $sformatf(
        "meter without refill passed %0d frames of 200 octets, expected 15",
        delivered_at(7)));
  psfp_write(TBL_FILTER, 7, filter_word(0, 0, 1, 9));
  psfp_write(TBL_FILTER, 8, filter_word(0, 0, 1, 10));

  // Rates over a window: meter 9 passes green and yellow, meter 10 green only
  psfp_write(TBL_METER, 9, meter_word(Cir, Burst, Eir, Burst));
  psfp_write(TBL_METER, 10, meter_word(Cir, Burst, Eir, Burst, 0, 0, 1));
  model.meter_loose[9] = 1;
  model.meter_loose[10] = 1;
  written = cycle;
  for (int n = 0; n < 400; n++) begin
    send(0, 0, frame_len(station_mac(7), 0, 1000));
    send(1, 0, frame_len(station_mac(8), 1, 1000));
  end
  while (sources_busy()) wait_cycles(20);
  window = cycle - written;
  psfp_drain();
  begin
    longint ticks;
    longint green;
    longint both;
    longint seen_green;
    longint seen_both;
    longint slack;
    ticks = window / METER_TICK_CYCLES;
    green = Burst + ticks * Cir / 65536;
    both = green + Burst + ticks * Eir / 65536;
    seen_green = 1000 * delivered_at(8);
    seen_both = 1000 * (delivered_at(7) - 15);
    slack = 2000 + both / 100;
    $display("FIGURE meter_committed %0d octets passed, %0d expected", seen_green, green);
    $display("FIGURE meter_committed_excess %0d octets passed, %0d expected", seen_both, both);
    check(seen_green <= green + slack && seen_green + slack >= green, $sformatf(
          "committed rate: %0d octets passed in %0d ticks, expected %0d", seen_green, ticks, green));
    check(seen_both <= both + slack && seen_both + slack >= both, $sformatf(
          "committed and excess rate: %0d octets passed in %0d ticks, expected %0d",
          seen_both,
          ticks,
          both
          ));
  end

  // Counters: every frame counted once, red ones exactly the ones missing
  for (int f = 7; f <= 8; f++) begin
    longint unsigned matching;
    longint unsigned passing;
    longint unsigned red;
    stats_read64(stats_addr(STATS_GROUP_FILTER, f, FLT_MATCHING), matching);
    stats_read64(stats_addr(STATS_GROUP_FILTER, f, FLT_PASSING), passing);
    stats_read64(stats_addr(STATS_GROUP_FILTER, f, FLT_RED), red);
    check(matching == stats.filter[f][FLT_MATCHING], $sformatf(
          "filter %0d MATCHING %0d, expected %0d", f, matching, stats.filter[f][FLT_MATCHING]));
    check(passing == delivered_at(f) && passing + red == matching, $sformatf(
          "filter %0d PASSING %0d RED %0d, %0d frames delivered of %0d",
          f,
          passing,
          red,
          delivered_at(f),
          matching
          ));
  end
  wait_quiet();
  sb.final_check();
  check_idle();
  check_stats(1, 1);
  begin
    longint unsigned enq;
    longint unsigned red;
    stats_read64(stats_addr(STATS_GROUP_SWITCH, 0, DROP_NONE), enq);
    stats_read64(stats_addr(STATS_GROUP_SWITCH, 0, DROP_METER), red);
    check(enq + red == model.commit[DROP_NONE] + model.commit[DROP_METER] + model.loose_commits,
          $sformatf("COMMIT_COUNT enqueued %0d and meter %0d do not add up to %0d", enq, red,
                    model.commit[DROP_NONE] + model.commit[DROP_METER] + model.loose_commits));
  end
endtask

// Stream gate octet limits right after reset: every count reads 0, and a limit of exactly one
// frame passes that frame and drops the next
task test_psfp_gate_reset();
  reset_and_init();
  for (int g = 0; g < NUM_SGATES; g++) reg_check(REG_PSFP_GATE_BASE + 16 * g + PSFP_GATE_OCTETS);
  setup_switch();
  record_idle_cells();
  for (int s = 1; s <= 6; s++) begin
    psfp_write(TBL_STREAM_ID, s, sid_da_vid(station_mac(s), 1, s));
    psfp_write(TBL_FILTER, s, filter_word(0, s));
    psfp_gate_write(s, PSFP_GATE_OCTET_MAX, 100 + 50 * s);
    psfp_gate_write(s, PSFP_GATE_CTRL, s % 2 ? 2 : 0);
  end
  for (int g = 0; g < NUM_SGATES; g++) reg_check(REG_PSFP_GATE_BASE + 16 * g + PSFP_GATE_OCTETS);
  for (int s = 1; s <= 6; s++) send(s % 4, 0, frame_len(station_mac(s), s % 4, 100 + 50 * s));
  wait_quiet();
  for (int s = 1; s <= 6; s++) begin
    reg_check(REG_PSFP_GATE_BASE + 16 * s + PSFP_GATE_OCTETS);
    reg_check(REG_PSFP_GATE_BASE + 16 * s + PSFP_GATE_STATUS);
  end
  for (int s = 1; s <= 6; s++) send(s % 4, 0, frame_len(station_mac(s), s % 4, 64));
  wait_quiet();
  for (int s = 1; s <= 6; s++) begin
    reg_check(REG_PSFP_GATE_BASE + 16 * s + PSFP_GATE_OCTETS);
    reg_check(REG_PSFP_GATE_BASE + 16 * s + PSFP_GATE_STATUS);
  end
  finish_traffic();
  check_stats(1, 1);
endtask

// Every frame of the errored set, one at a time, on a filtered stream. Each one that reaches
// filtering counts in MATCHING only (result other), and one dropped at receive counts nowhere.
task test_psfp_errored();
  bj_case_file cf;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  psfp_write(TBL_STREAM_ID, 1, sid_da_vid(station_mac(1), 1, 1));
  psfp_write(TBL_FILTER, 1, filter_word(0, 1));
  cf = load_cases(case_dir, "errored");
  for (int i = 0; i < cf.items.size(); i++) begin
    bj_frame f;
    int p;
    p = (i % 2) ? 0 : 4;
    f = frame_from("errored", i, station_mac(1), p);
    send(p, i % 2, f);
    wait_quiet();
    $display("psfp_errored: frame %0d of %0d octets from port %0d, MATCHING now %0d in the model",
             i, f.data.size(), p, stats.filter[1][FLT_MATCHING]);
    for (int k = 0; k < NUM_FILTER_STATS; k++)
      stats_check(stats_addr(STATS_GROUP_FILTER, 1, k), $sformatf(
                  "filter 1 counter %0d after errored frame %0d of %0d octets", k, i, f.data.size()));
  end
  finish_traffic();
  check_stats(1, 1);
endtask
