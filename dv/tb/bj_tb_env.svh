// Register access, reset and traffic helpers of the test program

string case_dir = "dv/tests/cases";
int free_cells_idle = -1;
int next_id = 1;
longint host_next;

task wait_cycles(int n);
  repeat (n) @(posedge vif.clk);
endtask

task axil_access(bj_axil_cmd c);
  c.done = 0;
  if (c.write) axil_write_q.push_back(c);
  else axil_read_q.push_back(c);
  while (!c.done) @(posedge vif.clk);
endtask

function bj_axil_cmd new_cmd(bit write, int addr, logic [31:0] data, logic [3:0] strb);
  bj_axil_cmd c;
  c = new();
  c.write = write;
  c.addr = addr;
  c.data = data;
  c.strb = strb;
  return c;
endfunction

// Write checked against the model's response
task reg_write(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
  longint t_handshake;
  reg_write_timed(addr, data, strb, t_handshake);
endtask

task reg_write_timed(int addr, logic [31:0] data, logic [3:0] strb, output longint t_handshake);
  bj_axil_cmd c;
  logic [1:0] expected;
  int p;
  bit hold_write;
  bit old_hold;
  p = (addr - REG_PORT_BASE) / PORT_STRIDE;
  hold_write = addr >= REG_PORT_BASE && (addr - REG_PORT_BASE) % PORT_STRIDE == PREG_CTRL &&
      p < NUM_NET_PORTS && strb[1];
  if (hold_write) begin
    old_hold = hold_value[p];
    hold_tracked[p] = 0;
  end
  c = new_cmd(1, addr, data, strb);
  axil_access(c);
  expected = model.write(addr, data, strb, c.t_handshake);
  check(c.resp == expected, $sformatf(
        "write 0x%04x <= 0x%08x strobe %b: response %0d, expected %0d",
        addr,
        data,
        strb,
        c.resp,
        expected
        ));
  if (hold_write) begin
    bit new_hold;
    new_hold = model.port_reg(p, PREG_CTRL) >> 8 & 1;
    check(cycle - c.t_handshake < 250, "register write took too long to check hold_req_o");
    check(hold_history[p][8'(c.t_handshake+1)][0] == old_hold, $sformatf(
          "port %0d hold_req_o changed one cycle after the write handshake", p));
    for (longint t = c.t_handshake + 2; t < cycle; t++)
    check(hold_history[p][8'(t)][0] == new_hold, $sformatf(
          "port %0d hold_req_o not %0d two cycles after the write handshake", p, new_hold));
    hold_value[p]   = new_hold;
    hold_tracked[p] = 1;
  end
  t_handshake = c.t_handshake;
endtask

task reg_read_raw(int addr, output logic [31:0] data, output logic [1:0] resp,
                  output longint t_handshake);
  bj_axil_cmd c;
  c = new_cmd(0, addr, 0, 0);
  axil_access(c);
  data = c.data;
  resp = c.resp;
  t_handshake = c.t_handshake;
endtask

task reg_read(int addr, output logic [31:0] data);
  logic [1:0] resp;
  longint t;
  reg_read_raw(addr, data, resp, t);
  check(resp == RESP_OKAY, $sformatf("read 0x%04x: response %0d", addr, resp));
endtask

// Read checked against the model where the model knows the value
task reg_check(int addr);
  logic [31:0] seen;
  logic [31:0] expected;
  logic [1:0] resp;
  logic [1:0] resp_expected;
  longint t;
  bit known;
  reg_read_raw(addr, seen, resp, t);
  resp_expected = model.read(addr, expected, known);
  check(resp == resp_expected, $sformatf(
        "read 0x%04x: response %0d, expected %0d", addr, resp, resp_expected));
  if (known)
    check(seen == expected, $sformatf("read 0x%04x: 0x%08x, expected 0x%08x", addr, seen, expected
          ));
endtask

task reg_expect(int addr, logic [31:0] expected, string what);
  logic [31:0] seen;
  reg_read(addr, seen);
  check(seen == expected, $sformatf(
        "%s (0x%04x): 0x%08x, expected 0x%08x", what, addr, seen, expected));
endtask

function int port_addr(int p, int off);
  return REG_PORT_BASE + PORT_STRIDE * p + off;
endfunction

// Reset through the synchronizer; an optional read goes out in the first cycle after it.
// With now set, reset asserts at once, so a caller waiting on a negedge can cut a frame
// at an exact beat.
task reset_dut(int cycles = 8, bit now = 0);
  rx_fifo_check = 0;
  if (!now) @(negedge vif.clk);
  vif.tb_rst_n = 1'b0;
  model.reset();
  sb.flush();
  foreach (hold_tracked[p]) begin
    hold_tracked[p] = 0;
    hold_value[p]   = 0;
  end
  repeat (cycles) @(posedge vif.clk);
  @(negedge vif.clk);
  vif.tb_rst_n = 1'b1;
endtask

// Poll STATUS until INIT_DONE; no stream may be active before it
task wait_init();
  logic [31:0] status;
  logic [1:0] resp;
  longint t;
  while (!vif.dut_rst_n) @(posedge vif.clk);
  forever begin
    reg_read_raw(REG_STATUS, status, resp, t);
    check(resp == RESP_OKAY, "STATUS read refused");
    if (status[0]) break;
    check(first_active_cycle < 0 || first_active_cycle > t, $sformatf(
          "a stream was active at cycle %0d before INIT_DONE (read 0 at cycle %0d)",
          first_active_cycle,
          t
          ));
    check(t - release_cycle <= INIT_CYCLES_MAX, $sformatf(
          "INIT_DONE still 0 at %0d cycles after reset", t - release_cycle));
  end
  $display("FIGURE init_cycles %0d cycles", t - release_cycle);
  init_done = 1;
  foreach (hold_tracked[p]) hold_tracked[p] = 1;
  wait_cycles(64);
  rx_fifo_check = 1;
endtask

task reset_and_init();
  reset_dut();
  wait_init();
endtask

// Tables
task table_cmd(int target, int op, int index, logic [95:0] entry, output bit err,
               output logic [95:0] result);
  logic [31:0] value;
  reg_write(REG_TBL_WDATA, entry[31:0]);
  reg_write(REG_TBL_WDATA + 4, entry[63:32]);
  reg_write(REG_TBL_WDATA + 8, entry[95:64]);
  reg_write(REG_TBL_INDEX, index);
  reg_write(REG_TBL_CMD, {26'b0, 2'(op), 1'b0, 3'(target)});
  for (int n = 0;; n++) begin
    reg_read(REG_TBL_CMD, value);
    if (!value[8]) break;
    check(n < 2000, "table command stays BUSY");
  end
  err = value[9];
  check(err == model.tbl_err, $sformatf(
        "table command target %0d op %0d: ERR %0d, expected %0d", target, op, err, model.tbl_err));
  check(value[5:0] == {2'(op), 1'b0, 3'(target)}, "TBL_CMD does not read back its command");
  reg_read(REG_TBL_RDATA, value);
  result[31:0] = value;
  reg_read(REG_TBL_RDATA + 4, value);
  result[63:32] = value;
  reg_read(REG_TBL_RDATA + 8, value);
  result[95:64] = value;
  if (op == TBL_OP_READ) begin
    logic [95:0] expected;
    expected = model.tbl_rdata;
    if (target == TBL_FDB && !expected[71]) begin
      check(!result[71], $sformatf("FDB read found an absent key, rdata 0x%024x", result));
    end else begin
      check(result == expected, $sformatf(
            "table read target %0d index %0d: 0x%024x, expected 0x%024x",
            target,
            index,
            result,
            expected
            ));
    end
  end
endtask

task vlan_set(int vid, logic [8:0] members, logic [8:0] untag, int fid);
  bit err;
  logic [95:0] result;
  table_cmd(TBL_VLAN, TBL_OP_WRITE, vid, {66'b0, 12'(fid), untag, members}, err, result);
endtask

task mcast_set(int group, logic [8:0] ports);
  bit err;
  logic [95:0] result;
  table_cmd(TBL_MCAST, TBL_OP_WRITE, group, {87'b0, ports}, err, result);
endtask

function logic [95:0] fdb_entry(logic [47:0] mac, int fid, bit group, int dest);
  logic [95:0] e;
  e = '0;
  e[47:0] = mac;
  e[59:48] = 12'(fid);
  e[60] = group;
  e[69:61] = 9'(dest);
  e[70] = 1'b1;
  return e;
endfunction

task fdb_add(logic [47:0] mac, int fid, bit group, int dest);
  bit err;
  logic [95:0] result;
  table_cmd(TBL_FDB, TBL_OP_WRITE, 0, fdb_entry(mac, fid, group, dest), err, result);
  check(!err, "FDB insert failed");
endtask

// Ports and the default forwarding setup
task port_set(int p, bit enable, int speed, logic [31:0] extra = 0);
  reg_write(port_addr(p, PREG_CTRL), extra | 32'(enable) | 32'(speed << 1));
  if (p < NUM_NET_PORTS) wire_speed[p] = speed;
endtask

task setup_switch(int speed_fast = 3, int speed_slow = 2);
  for (int p = 0; p < NUM_PORTS; p++)
    port_set(p, 1, (p < NUM_FAST_PORTS) ? speed_fast : speed_slow);
  vlan_set(1, 9'h1FF, 9'h1FF, 1);
  for (int p = 0; p < NUM_PORTS; p++) fdb_add(station_mac(p), 1, 0, p);
endtask

// Traffic
function bj_frame frame_from(string file, int index, logic [47:0] da, int src_port, int vid = 0);
  bj_case_file cf;
  bj_frame f;
  cf = load_cases(case_dir, file);
  f  = make_frame(cf.items[index%cf.items.size()], da, station_mac(src_port), vid, next_id);
  next_id++;
  return f;
endfunction

function void send(int p, int side, bj_frame f, longint not_before = 0);
  f.port = p;
  f.side = side;
  f.not_before = not_before;
  rx_pending[p][side].push_back(f);
endfunction

// Host frames go out at most one per 32 cycles, so multicast copies never back up commit
function void send_host(bj_frame f, bj_host_rx_sb_t host_sb);
  host_next = ((host_next > cycle) ? host_next : cycle) + 32;
  f.port = MGMT_PORT;
  f.sb = host_sb;
  f.not_before = host_next;
  mgmt_pending.push_back(f);
endfunction

function bit sources_busy();
  for (int p = 0; p < NUM_NET_PORTS; p++)
  if (rx_busy[p] || rx_pending[p][0].size() != 0 || rx_pending[p][1].size() != 0) return 1;
  return mgmt_pending.size() != 0 || mgmt_busy;
endfunction

// Wait until every source is empty and every expected frame has left, or nothing moves
task wait_quiet(int stall_limit = 30000);
  longint last_change;
  int last_delivered;
  last_change = cycle;
  last_delivered = sb.delivered;
  while (sources_busy() || sb.outstanding != 0) begin
    wait_cycles(50);
    if (sb.delivered != last_delivered || sources_busy()) begin
      last_delivered = sb.delivered;
      last_change = cycle;
    end
    if (cycle - last_change > stall_limit) break;
  end
  wait_cycles(200);
endtask

// Counters against the model
task check_counters(bit tail_drops_zero = 1);
  for (int p = 0; p < NUM_PORTS; p++) begin
    logic [31:0] value;
    for (int off = PREG_RX_FRAMES; off < PREG_RX_ERR + 20; off += 4) begin
      if (p == MGMT_PORT && (off == PREG_TX_FRAMES || off == PREG_TX_FRAMES + 4)) continue;
      reg_check(port_addr(p, off));
    end
    if (tail_drops_zero)
      for (int c = 0; c < NUM_CLASSES; c++)
      reg_expect(port_addr(p, PREG_TAIL_DROP + 4 * c), 0, $sformatf("TAIL_DROP[%0d] port %0d", c, p
                 ));
  end
  begin
    logic [31:0] exp_frames;
    logic [31:0] pre_frames;
    reg_read(port_addr(MGMT_PORT, PREG_TX_FRAMES), exp_frames);
    reg_read(port_addr(MGMT_PORT, PREG_TX_FRAMES + 4), pre_frames);
    check(exp_frames + pre_frames == sb.tx_frames[MGMT_PORT][0], $sformatf(
          "port 8 TX_FRAMES %0d + %0d, expected %0d in all",
          exp_frames,
          pre_frames,
          sb.tx_frames[MGMT_PORT][0]
          ));
  end
  for (int d = 0; d < NUM_DROP_CAUSES; d++) reg_check(REG_COMMIT_COUNT + 4 * d);
endtask

// Every cell, descriptor and charge returned at idle
task check_idle();
  logic [31:0] value;
  reg_read(REG_FREE_CELLS, value);
  check(value == free_cells_idle, $sformatf(
        "FREE_CELLS at idle %0d, %0d after initialization", value, free_cells_idle));
  for (int s = 0; s < NUM_STREAMS; s++)
    reg_expect(REG_CTX_USED + 4 * s, 0, $sformatf("CTX_USED[%0d] at idle", s));
  for (int p = 0; p < NUM_PORTS; p++)
    for (int c = 0; c < NUM_CLASSES; c++) begin
      reg_expect(port_addr(p, PREG_CLASS_USED + 4 * c), 0, $sformatf(
                 "CLASS_USED[%0d] of port %0d at idle", c, p));
      reg_expect(port_addr(p, PREG_QUEUE_FRAMES + 4 * c), 0, $sformatf(
                 "QUEUE_FRAMES[%0d] of port %0d at idle", c, p));
    end
  reg_expect(REG_FREE_DESC, NUM_DESC - NUM_QUEUES, "FREE_DESC at idle, one tail entry kept per queue");
endtask

task record_idle_cells();
  logic [31:0] value;
  reg_read(REG_FREE_CELLS, value);
  free_cells_idle = value;
  $display("FIGURE free_cells_idle %0d cells", value);
  reg_read(REG_FREE_DESC, value);
  $display("FIGURE free_desc_idle %0d descriptors", value);
endtask

// End of a traffic test
task finish_traffic(bit tail_drops_zero = 1);
  wait_quiet();
  sb.final_check();
  check_counters(tail_drops_zero);
  check_stats(tail_drops_zero);
  check_idle();
endtask

// Peak receive FIFO fill of each speed class in use, against the FIFO the specification sizes
// for it. A 25 Gb/s peak must stay under 512 because the level counts the beat in flight.
task report_rx_fifo();
  string names[4] = '{"1g", "2g5", "10g", "25g"};
  bit used[4];
  foreach (wire_speed[p]) if (!rx_burst[p]) used[wire_speed[p]] = 1;
  for (int speed = 3; speed >= 0; speed--) begin
    int limit;
    int peak;
    if (!used[speed]) continue;
    limit = (speed == 3) ? rx_fifo_octets_fast : rx_fifo_octets;
    peak  = rx_fifo_peak_speed[speed];
    $display("FIGURE %s_rx_fifo_peak_%s %0d octets, FIFO %0d octets", test_name, names[speed],
             peak, limit);
    check((speed == 3) ? peak < limit : peak <= limit, $sformatf(
          "receive FIFO peak %0d octets at %s, FIFO %0d octets", peak, names[speed], limit));
  end
endtask
