// Cut-through tests
//
// A copy cut through when its first beat left the switch before the last beat of its frame
// came in. A stored copy can only start after its frame's last beat, so for frames that take
// longer on the ingress wire than the 64-cycle latency target the two are told apart by
// that alone. The model's prediction of each frame is checked against it as the copy leaves.

localparam int CT_SPEED_1G = 0;
localparam int CT_SPEED_2G5 = 1;
localparam int CT_SPEED_10G = 2;
localparam int CT_SPEED_25G = 3;
localparam int CT_BACKGROUND_PCP = 3;

// Every network port at a speed of its own, cut-through set as given
task ct_setup(int speeds[NUM_NET_PORTS], bit enable = 1);
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int p = 0; p < NUM_NET_PORTS; p++) ct_port(p, speeds[p], enable);
  measure = 1;
endtask

task ct_port(int p, int speed, bit enable);
  port_set(p, 1, speed, 32'(enable) << CT_ENABLE_BIT);
endtask

// Shortest frame that takes longer on an ingress wire than the latency target and its margin
function int ct_long_octets(int speed);
  return (CT_LATENCY_MAX + 16) * rate_of(speed) / RATE_ONE + 2 * KEEP_W;
endfunction

function bj_frame ct_frame(int octets, int egress, int src, int pcp = -1);
  return sized_frame(octets, station_mac(egress), src, pcp);
endfunction

function void ct_send(int p, bj_frame f, longint not_before = 0);
  send(p, SIDE_EXP, f, not_before);
endfunction

function bj_frame ct_bad_fcs(bj_frame f);
  f.data[f.data.size()-1] ^= 8'h5A;
  return f;
endfunction

// Preemptable frames of the background class between the given ports
function void ct_background(int ports[$], int count, int low, int high);
  foreach (ports[i])
    for (int k = 0; k < count; k++)
      send(ports[i], SIDE_PRE, ct_frame(rnd_range(low, high), ports[(i+1)%ports.size()],
                                        ports[i], CT_BACKGROUND_PCP));
endfunction

task ct_background_class();
  for (int p = 0; p < NUM_NET_PORTS; p++)
    reg_write(port_addr(p, PREG_PREEMPT), 32'(1 << CT_BACKGROUND_PCP));
endtask

function bit ct_cut(bj_frame f, int egress);
  return ct.copy_cut(f.id, egress);
endfunction

task ct_expect_cut(bj_frame f, int egress, string what);
  check(ct.frames.exists(f.id) && ct.frames[f.id].pred == CT_CUT, $sformatf(
        "%s: the model does not predict cut-through for id %0d (%s)", what, f.id,
        ct.frames.exists(f.id) ? ct.frames[f.id].reason : "not seen"));
  check(ct_cut(f, egress), $sformatf(
        "%s: id %0d of %0d octets to egress %0d did not cut through (%s)", what, f.id,
        f.data.size(), egress, tx_start_cycle.exists(longint'(f.id) * 16 + egress) ?
        $sformatf("first beat out %0d cycles after the first in", ct.copy_latency(f.id, egress)) :
        "no copy left"));
endtask

// For a frame whose background traffic may make its egress busy at the decision: the model
// must not predict store and forward, and a predicted cut-through must happen
task ct_expect_not_stored(bj_frame f, int egress, string what, inout int cuts);
  check(ct.frames.exists(f.id) && ct.frames[f.id].pred != CT_STORED, $sformatf(
        "%s: the model predicts store and forward for id %0d (%s)", what, f.id,
        ct.frames.exists(f.id) ? ct.frames[f.id].reason : "not seen"));
  if (ct.frames[f.id].pred == CT_CUT) ct_expect_cut(f, egress, what);
  if (ct_cut(f, egress)) cuts++;
endtask

task ct_expect_stored(bj_frame f, int egress, string what);
  check(ct.frames.exists(f.id) && ct.frames[f.id].pred == CT_STORED, $sformatf(
        "%s: the model does not predict store and forward for id %0d (%s)", what, f.id,
        ct.frames.exists(f.id) ? ct.frames[f.id].reason : "not seen"));
  check(tx_start_cycle.exists(longint'(f.id) * 16 + egress) && !ct_cut(f, egress), $sformatf(
        "%s: id %0d to egress %0d was not stored and forwarded", what, f.id, egress));
endtask

task ct_finish(bit all_pairs = 0);
  finish_traffic();
  ct.report(all_pairs);
  check(ct.late_count == 0, $sformatf("%0d cut-through copies above the latency target, first: %s",
                                      ct.late_count, ct.first_late));
endtask

// Latency at every allowed speed pair, preemptable traffic on the same ports

typedef struct {
  int src;
  int dst;
} ct_pair_t;

task test_ct_latency();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_2G5, CT_SPEED_1G,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_2G5, CT_SPEED_1G};
  ct_pair_t rounds[4][$];
  int all_ports[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  ct_setup(speeds);
  ct_background_class();

  // Pairs with distinct sources and egresses in each round
  rounds[0] = '{'{0, 1}, '{4, 5}, '{2, 6}, '{3, 7}, '{1, 0}};
  rounds[1] = '{'{0, 4}, '{5, 7}, '{6, 3}, '{1, 2}, '{4, 6}};
  rounds[2] = '{'{1, 3}, '{5, 4}, '{6, 2}, '{7, 3}, '{0, 5}};
  // The 4 to 1 pair has a faster egress, and its frames are stored
  rounds[3] = '{'{4, 1}, '{0, 6}, '{1, 7}, '{2, 3}, '{5, 2}};
  for (int n = 0; n < 20; n++) begin
    longint start;
    ct_pair_t pairs[$];
    pairs = rounds[n%4];
    start = cycle + 20;
    ct_background(all_ports, 2, 64, 200);
    foreach (pairs[i]) begin
      int src;
      int dst;
      int low;
      int high;
      src = pairs[i].src;
      dst = pairs[i].dst;
      low = (ct_long_octets(speeds[src]) > MIN_FRAME_OCTETS) ? ct_long_octets(speeds[src]) :
          MIN_FRAME_OCTETS;
      high = (speeds[src] == CT_SPEED_1G) ? low + 200 : (speeds[src] == CT_SPEED_2G5) ?
          low + 400 : 1518;
      ct_send(src, ct_frame(rnd_range(low, high), dst, src), start + rnd_range(0, 40));
    end
    wait_quiet();
  end
  ct_finish(1);
  for (int a = 0; a < 4; a++)
    for (int b = 0; b <= a; b++)
      if (ct_pair_used(speeds, rounds, a, b))
        check(ct.cut_count[a][b] > 0, $sformatf(
              "no cut-through copy measured from speed %0d to speed %0d", a, b));
  check(ct.predicted[CT_CUT] >= 40, $sformatf("only %0d frames predicted to cut through",
                                             ct.predicted[CT_CUT]));
endtask

function bit ct_pair_used(int speeds[NUM_NET_PORTS], ct_pair_t rounds[4][$], int a, int b);
  foreach (rounds[r, i])
  if (speeds[rounds[r][i].src] == a && speeds[rounds[r][i].dst] == b) return 1;
  return 0;
endfunction

// Conditions: each case has a control frame that must cut through, and a frame that fails
// one condition and must be stored

int ct_fast_speeds[NUM_NET_PORTS] = '{
    CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_25G,
    CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_10G};

// One frame from src to dst on an idle switch, with the outcome checked
task ct_single(int src, int dst, bit cut, string what, int octets = 1200, int pcp = -1);
  bj_frame f;
  f = ct_frame(octets, dst, src, pcp);
  ct_send(src, f, cycle + 10);
  wait_quiet();
  if (cut) ct_expect_cut(f, dst, what);
  else ct_expect_stored(f, dst, what);
endtask

task test_ct_cond_preempt();
  ct_setup(ct_fast_speeds);
  ct_single(0, 1, 1, "class 0 express at the egress");
  reg_write(port_addr(1, PREG_PREEMPT), 32'h01);
  ct_single(0, 1, 0, "class 0 preemptable at the egress");
  // Class 5 stays express
  reg_write(port_addr(0, PREG_VLAN), 32'h5001);
  ct_single(0, 1, 1, "class 5 express at an egress where class 0 is preemptable");
  reg_write(port_addr(1, PREG_PREEMPT), 32'h20);
  ct_single(0, 1, 0, "class 5 preemptable at the egress");
  // Preemptable at the ingress only does not matter
  reg_write(port_addr(1, PREG_PREEMPT), 32'h00);
  reg_write(port_addr(0, PREG_PREEMPT), 32'h20);
  ct_single(0, 1, 1, "class 5 preemptable at the ingress only");
  // Frames on the preemptable receive context are stored
  begin
    bj_frame f;
    f = ct_frame(1200, 1, 0);
    send(0, SIDE_PRE, f, cycle + 10);
    wait_quiet();
    ct_expect_stored(f, 1, "frame on the preemptable receive context");
  end
  ct_finish();
endtask

task test_ct_cond_faster();
  ct_setup(ct_fast_speeds);
  ct_single(4, 5, 1, "10 to 10 Gb/s");
  ct_single(4, 0, 0, "10 to 25 Gb/s");
  ct_port(5, CT_SPEED_1G, 1);
  ct_single(5, 6, 0, "1 to 10 Gb/s", 300);
  ct_single(6, 5, 1, "10 to 1 Gb/s");
  ct_port(1, CT_SPEED_2G5, 1);
  ct_single(1, 0, 0, "2.5 to 25 Gb/s", 400);
  ct_single(1, 5, 1, "2.5 to 1 Gb/s", 400);
  ct_finish();
endtask

// A long express frame holds the egress; a second frame from another port arrives while it
// is on the wire
task test_ct_cond_busy();
  ct_setup(ct_fast_speeds);
  for (int n = 0; n < 6; n++) begin
    bj_frame first;
    bj_frame second;
    longint start;
    start = cycle + 10;
    first = ct_frame(1518, 2, 0);
    second = ct_frame(1000, 2, 1);
    ct_send(0, first, start);
    ct_send(1, second, start + 30 + 8 * n);
    wait_quiet();
    ct_expect_cut(first, 2, "first frame to an idle egress");
    ct_expect_stored(second, 2, "second frame while the egress sends the first");
  end
  // A stored frame in flight holds the egress as well
  begin
    bj_frame first;
    bj_frame second;
    longint start;
    start = cycle + 10;
    ct_port(3, CT_SPEED_25G, 0);
    first = ct_frame(1518, 2, 3);
    ct_send(3, first, start);
    wait_cycles(200);
    second = ct_frame(1000, 2, 1);
    ct_send(1, second, cycle);
    wait_quiet();
    ct_expect_stored(first, 2, "frame from a port without cut-through");
    ct_expect_stored(second, 2, "frame while the egress sends a stored frame");
    ct_port(3, CT_SPEED_25G, 1);
  end
  ct_single(1, 2, 1, "frame to the egress once idle again");
  ct_finish();
endtask

// A frame of a closed class waits in its express queue while the side is otherwise idle
task test_ct_cond_queued();
  bj_gate_list l;
  longint base;
  int ports[$];
  bj_gate_list lists[$];
  ct_setup(ct_fast_speeds);
  gates = new();
  time_set(0, 0, 0, 3'b010);
  wait_cycles(8);
  // Class 2 at port 2 opens for 2 us in every 40 us
  l = make_list('{38_000, 2_000}, '{8'hFB, 8'hFF}, '{GATE_OP_SET, GATE_OP_SET}, 0);
  ports = '{2};
  lists = '{l};
  gate_start_all(ports, lists, base);
  gates.ttc_classes[2] = 8'h05;
  ct_single(0, 2, 1, "class 0 to an idle egress");
  for (int n = 0; n < 4; n++) begin
    bj_frame waiting;
    bj_frame f;
    longint after;
    // Start right after an opening, so the class 2 frame surely waits. The list only runs
    // from base on, and every gate is open before it.
    after = (time_now_ns() >= base) ? (time_now_ns() - base) / 40_000 + 1 : 0;
    wait_cycles(int'(gates.cycle_at(base + after * 40_000) - cycle));
    waiting = ct_frame(200, 2, 1, 2);
    send(1, SIDE_PRE, waiting, cycle);
    wait_cycles(200);
    f = ct_frame(1200, 2, 0);
    ct_send(0, f, cycle);
    wait_quiet();
    check(tx_start_cycle.exists(longint'(waiting.id) * 16 + 2), "class 2 frame never left");
    ct_expect_stored(f, 2, "class 0 frame while a class 2 frame waits in its express queue");
    ct_single(0, 2, 1, "class 0 frame once the queue has emptied");
  end
  gate_stop(2);
  ct_finish();
endtask

// The gate of the class must stay open for a 9,216-octet frame at the egress speed
task test_ct_cond_gate();
  bj_gate_list l;
  longint base;
  int ports[$];
  bj_gate_list lists[$];
  longint need;
  ct_setup(ct_fast_speeds);
  gates = new();
  time_set(0, 0, 0, 3'b010);
  wait_cycles(8);
  // Class 0 at port 1 (25 Gb/s) and port 5 (10 Gb/s) closes for 1 us every 20 us
  l = make_list('{19_000, 1_000}, '{8'hFF, 8'hFE}, '{GATE_OP_SET, GATE_OP_SET}, 0);
  ports = '{1, 5};
  lists = '{l, l};
  gate_start_all(ports, lists, base);
  gates.ttc_classes[1] = 8'h01;
  gates.ttc_classes[5] = 8'h01;
  foreach (ports[i]) begin
    int dst;
    int src;
    dst = ports[i];
    src = (dst == 1) ? 0 : 4;
    need = ct.gate_need_ns(model.port_speed(dst));
    // Start times before the close: far, just enough, too close, and inside the closed window
    for (int n = 0; n < 8; n++) begin
      bj_frame f;
      longint close_ns;
      longint lead;
      longint at;
      lead = (n < 2) ? need + 3000 : (n < 4) ? need + 400 : (n < 6) ? need - 400 : -300;
      close_ns = base + ((time_now_ns() - base) / 20_000 + 2) * 20_000 + 19_000;
      at = gates.cycle_at(close_ns - lead);
      wait_cycles(int'(at - cycle - 20));
      f = ct_frame(1200, dst, src);
      ct_send(src, f, at);
      wait_quiet();
    end
  end
  check(ct.predicted[CT_CUT] >= 8 && ct.predicted[CT_STORED] >= 8, $sformatf(
        "gate cases: %0d predicted to cut through, %0d stored, 8 of each expected",
        ct.predicted[CT_CUT], ct.predicted[CT_STORED]));
  foreach (ports[i]) gate_stop(ports[i]);
  ct_finish();
endtask

// A runt sent to port 8 is stored and awaits its commit (it is dropped there) while the next
// frame of its context, sent right behind it, reaches its decision. The model cannot say how
// many of those frames find the runt still in commit, so the test asks for at least one
// stored, and every frame that did cut through must have left in order and intact.
task test_ct_cond_pending();
  int stored;
  int total;
  ct_setup(ct_fast_speeds);
  ct_single(0, 1, 1, "frame without a frame before it");
  stored = 0;
  total = 0;
  for (int n = 0; n < 24; n++) begin
    bj_frame runt;
    bj_frame f;
    bj_frame g;
    longint start;
    start = cycle + 10;
    runt = ct_frame(22 + n % 8, MGMT_PORT, 0);
    f = ct_frame(1000, 1, 0);
    ct_send(0, runt, start);
    ct_send(0, f, start);
    // A good frame to port 8 first gives a pending frame that is enqueued
    g = ct_frame(64, MGMT_PORT, 2);
    ct_send(2, g, start);
    ct_send(2, ct_frame(1000, 3, 2), start);
    wait_quiet();
    total++;
    if (!ct_cut(f, 1)) stored++;
  end
  $display("FIGURE ct_pending_stored %0d of %0d frames behind a runt", stored, total);
  check(stored > 0, "no frame behind a runt in commit was stored; the pending condition never held");
  ct_finish();
endtask

task test_ct_cond_disabled();
  ct_setup(ct_fast_speeds);
  ct_single(0, 1, 1, "cut-through enabled on both ports");
  ct_port(0, CT_SPEED_25G, 0);
  ct_single(0, 1, 0, "cut-through disabled at the ingress");
  ct_port(0, CT_SPEED_25G, 1);
  ct_port(1, CT_SPEED_25G, 0);
  ct_single(0, 1, 0, "cut-through disabled at the egress");
  // A group with one member without cut-through is stored whole
  mcast_set(3, 9'h006);
  fdb_add(GROUP_MAC | 48'd3, 1, 1, 3);
  begin
    bj_frame f;
    f = sized_frame(1200, GROUP_MAC | 48'd3, 0);
    ct_send(0, f, cycle + 10);
    wait_quiet();
    ct_expect_stored(f, 1, "group copy to the port without cut-through");
    ct_expect_stored(f, 2, "group copy to a port with cut-through");
  end
  ct_port(1, CT_SPEED_25G, 1);
  // A copy to port 8 makes the whole frame stored
  mcast_set(4, 9'h104);
  fdb_add(GROUP_MAC | 48'd4, 1, 1, 4);
  begin
    bj_frame f;
    f = sized_frame(1200, GROUP_MAC | 48'd4, 0);
    ct_send(0, f, cycle + 10);
    wait_quiet();
    ct_expect_stored(f, 2, "group with port 8");
  end
  // A disabled port drops out of the destinations, and the rest cut through
  mcast_set(5, 9'h00E);
  fdb_add(GROUP_MAC | 48'd5, 1, 1, 5);
  port_set(3, 0, CT_SPEED_25G, 32'(1) << CT_ENABLE_BIT);
  begin
    bj_frame f;
    f = sized_frame(1200, GROUP_MAC | 48'd5, 0);
    ct_send(0, f, cycle + 10);
    wait_quiet();
    ct_expect_cut(f, 1, "group with a disabled member");
    ct_expect_cut(f, 2, "group with a disabled member");
  end
  ct_port(3, CT_SPEED_25G, 1);
  ct_single(0, 1, 1, "cut-through enabled again");
  ct_finish();
endtask

// Stomped endings: bad FCS, tuser, over the stream's max SDU (frames to port 3 above 1,000
// octets); the frames around them must be intact. The checked frames are long enough on the
// wire for a cut-through copy to start before their last beat.
task test_ct_fcs_stomp();
  int all_ports[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  int bad_cuts;
  int neighbour_cuts;
  ct_setup(ct_fast_speeds);
  ct_background_class();
  // Frames to port 3 pass stream filter 1, with a max SDU of 1,000 octets and no meter
  psfp_write(TBL_STREAM_ID, 1, sid_da_vid(station_mac(3), 1, 1));
  psfp_write(TBL_FILTER, 1, filter_word(1000, 1));
  sgate_set(1, 1);
  bad_cuts = 0;
  neighbour_cuts = 0;
  for (int n = 0; n < 12; n++) begin
    bj_frame bad;
    bj_frame after;
    bj_frame neighbour;
    longint start;
    start = cycle + 10;
    ct_background(all_ports, 1, 64, 300);
    bad = ct_frame(rnd_range(ct_long_octets(CT_SPEED_25G), 1518), 1, 0);
    if (n % 3 == 1) bad.tuser = 1;
    else bad = ct_bad_fcs(bad);
    after = ct_frame(rnd_range(300, 1200), 1, 0);
    neighbour = ct_frame(rnd_range(ct_long_octets(CT_SPEED_25G), 1200), 3, 2);
    ct_send(0, bad, start);
    ct_send(0, after, start);
    ct_send(2, neighbour, start);
    ct_send(4, ct_frame(rnd_range(100, 600), 5, 4), start);
    wait_quiet();
    ct_expect_not_stored(bad, 1, "frame that fails at its end", bad_cuts);
    ct_expect_not_stored(neighbour, 3, "frame on another port alongside", neighbour_cuts);
  end
  ct_finish();
  check(bad_cuts >= 6 && neighbour_cuts >= 6, $sformatf(
        "only %0d of 12 failing frames and %0d of 12 neighbours cut through", bad_cuts,
        neighbour_cuts));
endtask

// Stream filtering: a filter that may still discard a frame at its end holds it for store
// and forward, a max SDU alone does not. Frames from port 0 to port 1 pass filter 2 and its
// stream gate 2.
task test_ct_cond_psfp();
  ct_setup(ct_fast_speeds);
  psfp_write(TBL_STREAM_ID, 2, sid_da_vid(station_mac(1), 1, 2));
  sgate_set(2, 1);

  // No max SDU, then one above the frame
  psfp_write(TBL_FILTER, 2, filter_word(0, 2));
  ct_single(0, 1, 1, "filter without max SDU");
  psfp_write(TBL_FILTER, 2, filter_word(1500, 2));
  ct_single(0, 1, 1, "filter with only a max SDU");

  // Gate octet limit, set far above the traffic so no frame is discarded
  psfp_gate_write(2, PSFP_GATE_OCTET_MAX, GATE_OCTETS_MAX);
  ct_single(0, 1, 0, "stream gate with GATE_OCTET_MAX");
  psfp_gate_write(2, PSFP_GATE_OCTET_MAX, 0);
  ct_single(0, 1, 1, "stream gate with GATE_OCTET_MAX cleared");

  // Unfiltered frames to another egress are not affected
  psfp_gate_write(2, PSFP_GATE_OCTET_MAX, GATE_OCTETS_MAX);
  ct_single(0, 2, 1, "unfiltered frame while filter 2 holds");
  psfp_gate_write(2, PSFP_GATE_OCTET_MAX, 0);

  // Oversize blocking
  psfp_write(TBL_FILTER, 2, filter_word(1500, 2) | (256'(1) << 29));
  ct_single(0, 1, 0, "filter with BLOCK_OVERSIZE");
  psfp_write(TBL_FILTER, 2, filter_word(1500, 2));
  ct_single(0, 1, 1, "filter with BLOCK_OVERSIZE cleared");

  ct_finish();
endtask

// The 16-cycle enqueue guard counts express copies only. A short stored frame is enqueued to
// the egress just before the decision of a cut-through frame to the same egress, at offsets
// that sweep the guard window. A preemptable copy must not stop the cut-through, and an
// express copy must stop it at least once.
task test_ct_guard_preempt();
  int express_stored;
  longint first_offset;
  longint last_offset;
  ct_setup(ct_fast_speeds);
  ct_background_class();
  ct_port(3, CT_SPEED_25G, 0);
  ct_single(0, 2, 1, "frame to an idle egress");
  first_offset = 1000;
  last_offset = -1000;
  for (int n = 0; n < 16; n++) begin
    bj_frame ahead;
    bj_frame f;
    longint start;
    longint offset;
    start = cycle + 60;
    ahead = ct_frame(64, 2, 3, CT_BACKGROUND_PCP);
    f = ct_frame(1200, 2, 0);
    send(3, SIDE_PRE, ahead, start - 4 - 2 * n);
    ct_send(0, f, start);
    wait_quiet();
    ct_expect_cut(f, 2, $sformatf("frame %0d cycles behind a preemptable copy to its egress",
                                  4 + 2 * n));
    offset = tx_start_cycle[longint'(ahead.id)*16+2] - f.t_first;
    if (offset < first_offset) first_offset = offset;
    if (offset > last_offset) last_offset = offset;
  end
  $display("FIGURE ct_guard_preempt_offsets %0d to %0d cycles %s", first_offset, last_offset,
           "from the cut-through first beat in to the preemptable copy out");

  // The preemptable frame comes from the ingress port of the cut-through frame
  for (int n = 0; n < 16; n++) begin
    bj_frame ahead;
    bj_frame f;
    longint start;
    start = cycle + 60;
    ahead = ct_frame(64 + 16 * n, 2, 0, CT_BACKGROUND_PCP);
    f = ct_frame(1200, 2, 0);
    send(0, SIDE_PRE, ahead, start - 4 - 2 * n);
    ct_send(0, f, start);
    wait_quiet();
    ct_expect_cut(f, 2, $sformatf(
                  "frame %0d cycles behind a preemptable copy from its own port to its egress",
                  4 + 2 * n));
  end
  express_stored = 0;
  for (int n = 0; n < 16; n++) begin
    bj_frame ahead;
    bj_frame f;
    longint start;
    start = cycle + 60;
    ahead = ct_frame(64, 2, 3);
    f = ct_frame(1200, 2, 0);
    ct_send(3, ahead, start - 4 - 2 * n);
    ct_send(0, f, start);
    wait_quiet();
    ct_expect_stored(ahead, 2, "frame from a port without cut-through");
    if (!ct_cut(f, 2)) express_stored++;
  end
  $display("FIGURE ct_guard_express_stored %0d of 16 frames behind an express copy",
           express_stored);
  check(express_stored > 0, "no frame behind a just enqueued express copy was stored");
  ct_port(3, CT_SPEED_25G, 1);
  ct_finish();
endtask

// R1: a long run of 1 Gb/s frames through the ring frees every cell
task test_ct_ring_free();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_1G, CT_SPEED_1G,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_1G, CT_SPEED_1G};
  int src[4] = '{2, 3, 6, 7};
  int dst[4] = '{3, 2, 7, 6};
  ct_setup(speeds);
  for (int n = 0; n < 40; n++)
    for (int i = 0; i < 4; i++) ct_send(src[i], ct_frame(rnd_range(64, 400), dst[i], src[i]));
  ct_finish();
  check(ct.cut_count[CT_SPEED_1G][CT_SPEED_1G] >= 100, $sformatf(
        "only %0d of 160 frames at 1 Gb/s cut through", ct.cut_count[CT_SPEED_1G][CT_SPEED_1G]));
endtask

// R2: a runt that cut through leaves stomped, and the next frame of its context is intact
task test_ct_runt();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_1G, CT_SPEED_1G,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_2G5, CT_SPEED_2G5};
  int src[4] = '{0, 2, 4, 6};
  int dst[4] = '{1, 3, 5, 7};
  ct_setup(speeds);
  for (int n = 0; n < 10; n++) begin
    for (int i = 0; i < 4; i++) begin
      bj_frame runt;
      // 22 octets is the least that still carries the testbench id
      runt = ct_frame(rnd_range(22, MIN_FRAME_OCTETS - 1), dst[i], src[i]);
      ct_send(src[i], runt, cycle + 10);
      ct_send(src[i], ct_frame(rnd_range(64, 300), dst[i], src[i]), cycle + 10);
    end
    wait_quiet();
  end
  ct_finish();
endtask

// R6: two frames to one egress, decided in consecutive cycles; one cuts through
task test_ct_two_claims();
  int both;
  ct_setup(ct_fast_speeds);
  both = 0;
  for (int n = 0; n < 16; n++) begin
    bj_frame first;
    bj_frame second;
    longint start;
    int cuts;
    start = cycle + 10;
    first = ct_frame(1200, 2, 0);
    second = ct_frame(1200, 2, 1);
    ct_send(0, first, start);
    ct_send(1, second, start + n % 4);
    wait_quiet();
    cuts = ct_cut(first, 2) + ct_cut(second, 2);
    check(cuts == 1, $sformatf(
          "frames %0d and %0d to one egress %0d cycles apart: %0d cut through, one expected",
          first.id, second.id, n % 4, cuts));
  end
  ct_finish();
endtask

// DR3: a stored frame of the same class and context to the same egress is still in commit
// when the next frame's result arrives; the next frame must not overtake it
task test_ct_order();
  ct_setup(ct_fast_speeds);
  mcast_set(6, 9'h102);
  fdb_add(GROUP_MAC | 48'd6, 1, 1, 6);
  // The copy to port 8 keeps the first frame of each pair from cutting through. A long one
  // still holds the egress at the next frame's decision, so that frame must be stored. Behind
  // a short one the next frame may cut through once the first has left, and the scoreboard
  // checks the order.
  for (int n = 0; n < 16; n++) begin
    bj_frame stored;
    bj_frame next;
    longint start;
    start = cycle + 10;
    stored = sized_frame((n % 2) ? rnd_range(64, 80) : rnd_range(800, 1518), GROUP_MAC | 48'd6,
                         0);
    next = ct_frame(1200, 1, 0);
    ct_send(0, stored, start);
    ct_send(0, next, start);
    wait_quiet();
    ct_expect_stored(stored, 1, "frame with a copy to port 8");
    if (n % 2 == 0) ct_expect_stored(next, 1, "frame behind a long stored frame of its context");
  end
  ct_single(0, 1, 1, "frame once the egress is idle");
  ct_finish();
endtask

// RV8: frame A, a class 6 broadcast from the express context of port 0, waits in the linker
// behind the 16 copies of two broadcasts from ports 2 and 3, and frame B, class 6 unicast to
// port 1, follows it on the same context. B must not leave port 1 ahead of A, whether its
// decision comes before A's copies are linked or after. The two broadcasts ahead are of a
// class that is preemptable everywhere, so their copies to port 1 leave the express side
// idle, and B's gap behind A sweeps its decision over A's link.
localparam int LINK_AHEAD_PORTS[2] = '{2, 3};
localparam int LINK_AHEAD_COPIES = 16;
localparam int LINK_ORDER_CLASS = 6;
localparam int LINK_ORDER_ROUNDS = 32;
localparam int LINK_GAP_STEPS = 16;
localparam int LINK_A_DELAY = 4;
localparam int LINK_REACHED_MIN = 8;
localparam int LINK_A_COPIES = NUM_PORTS - 1;

task test_ct_order_linker();
  int reached;
  int b_cut;
  ct_setup(ct_fast_speeds);
  ct_background_class();

  // B alone cuts through, so every condition but its context's pending frame holds
  ct_single(0, 1, 1, "class 6 unicast on an idle switch", 1200, LINK_ORDER_CLASS);
  reached = 0;
  b_cut = 0;
  for (int n = 0; n < LINK_ORDER_ROUNDS; n++) begin
    bj_frame ahead[2];
    bj_frame a;
    bj_frame b;
    longint t;
    longint ahead_end;
    longint link_end_min;
    longint key_a;
    longint key_b;
    bj_ct_frame fb;
    t = cycle + 20;
    foreach (ahead[i]) begin
      ahead[i] = sized_frame(MIN_FRAME_OCTETS, BROADCAST, LINK_AHEAD_PORTS[i], CT_BACKGROUND_PCP);
      ct_send(LINK_AHEAD_PORTS[i], ahead[i], t);
    end
    a = sized_frame(MIN_FRAME_OCTETS, BROADCAST, 0, LINK_ORDER_CLASS);
    b = ct_frame(rnd_range(ct_long_octets(CT_SPEED_25G), 1518), 1, 0, LINK_ORDER_CLASS);
    ct_send(0, a, t + LINK_A_DELAY);
    ct_send(0, b, t + LINK_A_DELAY + 2 * (n % LINK_GAP_STEPS));
    wait_quiet();

    key_a = longint'(a.id) * 16 + 1;
    key_b = longint'(b.id) * 16 + 1;
    check(tx_start_cycle.exists(key_a) && tx_start_cycle.exists(key_b), $sformatf(
          "round %0d: A (id %0d) or B (id %0d) never left port 1", n, a.id, b.id));
    check(tx_start_cycle[key_a] < tx_start_cycle[key_b], $sformatf(
          "round %0d: B (id %0d) started on port 1 at cycle %0d, ahead of A (id %0d) at %0d", n,
          b.id, tx_start_cycle[key_b], a.id, tx_start_cycle[key_a]));
    if (ct_cut(b, 1)) b_cut++;

    // By the specification's stage counts, the first copy ahead is linked 17 cycles after its
    // frame's last beat at the earliest, one copy a cycle, so A's last copy is linked no sooner
    // than the 16 copies ahead and A's own 8 after that. B's decision window lies wholly
    // between A's last beat and that cycle in the rounds that reach the case.
    ahead_end = rx_last_beat[ahead[0].id];
    if (rx_last_beat[ahead[1].id] < ahead_end) ahead_end = rx_last_beat[ahead[1].id];
    link_end_min = ahead_end + CT_COMMIT_MIN + 1 + LINK_AHEAD_COPIES + LINK_A_COPIES - 1;
    check(ct.frames.exists(b.id), $sformatf("round %0d: B (id %0d) reached no decision", n, b.id));
    fb = ct.frames[b.id];
    if (fb.decide_min > rx_last_beat[a.id] && rx_last_beat[a.id] > ahead_end &&
        fb.decide_max < link_end_min)
      reached++;
  end
  $display("FIGURE ct_order_linker %0d of %0d rounds decided B while A was surely being linked, B cut through in %0d",
           reached, LINK_ORDER_ROUNDS, b_cut);
  check(reached >= LINK_REACHED_MIN, $sformatf(
        "only %0d rounds decided B while A was surely being linked, %0d wanted", reached,
        LINK_REACHED_MIN));
  ct_single(0, 1, 1, "class 6 unicast once the switch is idle again", 1200, LINK_ORDER_CLASS);
  ct_finish();
endtask

// DR6: slow ports, where whole frames pass through the ring
task test_ct_slow();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_2G5, CT_SPEED_1G, CT_SPEED_2G5, CT_SPEED_1G,
      CT_SPEED_10G, CT_SPEED_1G, CT_SPEED_2G5, CT_SPEED_2G5};
  ct_pair_t pairs[$];
  int all_ports[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
  ct_setup(speeds);
  ct_background_class();
  pairs = '{'{0, 2}, '{1, 3}, '{4, 5}, '{6, 7}, '{2, 1}};
  for (int n = 0; n < 6; n++) begin
    longint start;
    start = cycle + 10;
    ct_background(all_ports, 1, 64, 120);
    foreach (pairs[i])
    ct_send(pairs[i].src, ct_frame((n == 5 && i == 0) ? 4000 : rnd_range(64, 700),
                                   pairs[i].dst, pairs[i].src), start + rnd_range(0, 50));
    wait_quiet();
  end
  ct_finish();
  check(ct.cut_count[CT_SPEED_1G][CT_SPEED_1G] > 0 &&
        ct.cut_count[CT_SPEED_2G5][CT_SPEED_2G5] > 0 &&
        ct.cut_count[CT_SPEED_2G5][CT_SPEED_1G] > 0 &&
        ct.cut_count[CT_SPEED_10G][CT_SPEED_1G] > 0,
        "a slow speed pair saw no cut-through copy");
endtask

// Multicast and broadcast copies cut through together
task test_ct_mcast();
  int speeds[NUM_NET_PORTS] = '{
      CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_25G, CT_SPEED_10G,
      CT_SPEED_10G, CT_SPEED_10G, CT_SPEED_2G5, CT_SPEED_1G};
  ct_setup(speeds);
  // Port 8 leaves the VLAN, so broadcasts stay on the network ports
  vlan_set(1, 9'h0FF, 9'h1FF, 1);
  mcast_set(7, 9'h01A);
  fdb_add(GROUP_MAC | 48'd7, 1, 1, 7);
  for (int n = 0; n < 8; n++) begin
    bj_frame f;
    f = sized_frame(rnd_range(800, 1518), (n % 2) ? BROADCAST : GROUP_MAC | 48'd7, 0);
    ct_send(0, f, cycle + 10);
    wait_quiet();
    for (int q = 1; q < NUM_NET_PORTS; q++)
      if (n % 2 || q == 1 || q == 3 || q == 4) ct_expect_cut(f, q, "group copy");
  end
  ct_finish();
endtask

// Edited copies: tag removed or added, FCS recomputed; a bad one still leaves stomped
task test_ct_edit();
  ct_setup(ct_fast_speeds);
  // Port 2 and 5 send tagged, the rest untagged
  vlan_set(1, 9'h1FF, 9'h1DB, 1);
  for (int n = 0; n < 12; n++) begin
    bj_frame with_tag;
    bj_frame plain;
    bj_frame bad;
    with_tag = ct_frame(rnd_range(600, 1518), 1, 0, 0);
    plain = ct_frame(rnd_range(600, 1518), 2, 3);
    bad = ct_frame(rnd_range(600, 1518), 5, 4, 0);
    if (n % 3 == 2) bad = ct_bad_fcs(bad);
    ct_send(0, with_tag, cycle + 10);
    ct_send(3, plain, cycle + 10);
    ct_send(4, bad, cycle + 10);
    wait_quiet();
    ct_expect_cut(with_tag, 1, "tag removed");
    ct_expect_cut(plain, 2, "tag added");
    ct_expect_cut(bad, 5, "tag removed, maybe stomped");
  end
  ct_finish();
endtask

// Reset in the middle of cut-through traffic, then traffic again
task test_ct_reset();
  int src[6] = '{0, 1, 2, 4, 5, 6};
  int dst[6] = '{1, 0, 3, 5, 4, 7};
  ct_setup(ct_fast_speeds);
  for (int round = 0; round < 3; round++) begin
    sb.allow_loss = 1;
    for (int n = 0; n < 6; n++)
      for (int i = 0; i < 6; i++) ct_send(src[i], ct_frame(rnd_range(64, 1518), dst[i], src[i]));
    wait_cycles(rnd_range(300, 1500));
    reset_dut(8, 1);
    foreach (rx_pending[p, s]) rx_pending[p][s].delete();
    wait_init();
    sb.allow_loss = 0;
    wait_quiet();
    sb.final_check();
    vlan_set(1, 9'h1FF, 9'h1FF, 1);
    for (int p = 0; p < NUM_PORTS; p++) fdb_add(station_mac(p), 1, 0, p);
    for (int p = 0; p < NUM_NET_PORTS; p++) ct_port(p, ct_fast_speeds[p], 1);
    begin
      int earlier;
      earlier = ct.seen_cut;
      for (int n = 0; n < 4; n++)
        for (int i = 0; i < 6; i++)
          ct_send(src[i], ct_frame(rnd_range(64, 1518), dst[i], src[i]));
      wait_quiet();
      check(ct.seen_cut > earlier, "no frame cut through after the reset");
    end
  end
  ct_finish();
endtask

task run_ct_test(string name);
  case (name)
    "ct_latency": test_ct_latency();
    "ct_cond_preempt": test_ct_cond_preempt();
    "ct_cond_faster": test_ct_cond_faster();
    "ct_cond_busy": test_ct_cond_busy();
    "ct_cond_queued": test_ct_cond_queued();
    "ct_cond_gate": test_ct_cond_gate();
    "ct_cond_pending": test_ct_cond_pending();
    "ct_cond_disabled": test_ct_cond_disabled();
    "ct_fcs_stomp": test_ct_fcs_stomp();
    "ct_cond_psfp": test_ct_cond_psfp();
    "ct_guard_preempt": test_ct_guard_preempt();
    "ct_ring_free": test_ct_ring_free();
    "ct_runt": test_ct_runt();
    "ct_two_claims": test_ct_two_claims();
    "ct_order": test_ct_order();
    "ct_order_linker": test_ct_order_linker();
    "ct_slow": test_ct_slow();
    "ct_mcast": test_ct_mcast();
    "ct_edit": test_ct_edit();
    "ct_reset": test_ct_reset();
    default: run_ct_stream_test(name);
  endcase
endtask
