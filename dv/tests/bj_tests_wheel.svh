// Bank balance under admission and discard at line rate

// Port 0 alternates 64-octet frames to a congested port 4 with 7-cell frames to an idle port
// 1, as in bank_balance, and then we bracket the pool that admission sees. With no reserves
// the fill pool is FREE_CELLS, and a frame from the shared pool is admitted only while it
// holds more than ADM_HEADROOM + 64 cells. Measured by the emptiest bank, it is eight times
// that bank's free cells, so a headroom just under FREE_CELLS refuses frames unless the banks
// are within a few cells of each other. A headroom of exactly FREE_CELLS - 64 must refuse
// every frame, which shows that the bracket is tight.
localparam int SPREAD_PAIRS = 2200;
localparam int SPREAD_CONGESTED = 4;
localparam int SPREAD_IDLE = 1;
localparam int SPREAD_LONG_OCTETS = 7 * CELL_OCTETS;
localparam int SPREAD_STAGED = 8;
localparam int SPREAD_TIGHT_PAIRS = 32;
localparam int SPREAD_IN_FLIGHT = 32;
localparam int SPREAD_REFUSED = 16;
localparam int POOL_MARGIN_CELLS = 64;

task spread_pairs(int pairs);
  int sent;
  sent = 0;
  while (sent < pairs) begin
    while (rx_pending[0][SIDE_EXP].size() < 8 && sent < pairs) begin
      send(0, SIDE_EXP, sized_frame(MIN_FRAME_OCTETS, station_mac(SPREAD_CONGESTED), 0));
      send(0, SIDE_EXP, sized_frame(SPREAD_LONG_OCTETS, station_mac(SPREAD_IDLE), 0));
      sent++;
    end
    wait_cycles(16);
  end
  settle();

  // Only the copies held at the congested port stay
  for (int n = 0; n < 200 && sb.outstanding > held_at_congested(); n++) wait_cycles(50);
endtask

function int held_at_congested();
  int n;
  n = 0;
  foreach (sb.lists[k]) foreach (sb.lists[k].items[i]) if (sb.lists[k].items[i].egress == SPREAD_CONGESTED) n++;
  return n;
endfunction

task port_counts(int p, output int admission, output int trunc);
  read_port_reg(p, PREG_RX_DROP + 4 * DROP_IDX_ADMISSION, admission);
  read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_TRUNC, trunc);
endtask

task test_bank_spread();
  logic [31:0] value;
  int held;
  int free_base;
  int free_tight;
  int headroom;
  int admission;
  int trunc;
  bj_frame probe[$];
  reset_and_init();
  setup_switch();
  reg_write(REG_ADM_RESERVE_EXP, 0);
  reg_write(REG_ADM_RESERVE_PRE, 0);
  record_idle_cells();
  tx_stall[SPREAD_CONGESTED][SIDE_EXP] = 1;
  tx_stall[SPREAD_CONGESTED][SIDE_PRE] = 1;

  // Bulk of the held cells, default headroom
  spread_pairs(SPREAD_PAIRS);
  held = held_at_congested();
  check(held == SPREAD_PAIRS, $sformatf(
        "%0d copies held at port %0d, %0d sent there", held, SPREAD_CONGESTED, SPREAD_PAIRS));
  reg_read(REG_FREE_CELLS, value);
  free_base = int'(value);
  $display("FIGURE bank_spread_free %0d cells with %0d one-cell frames held, %0d at idle",
           free_base, held, free_cells_idle);
  check(free_base >= free_cells_idle - held && free_base <= free_cells_idle - held + SPREAD_STAGED,
        $sformatf("FREE_CELLS %0d with %0d one-cell frames held, expected %0d to %0d", free_base,
                  held, free_cells_idle - held, free_cells_idle - held + SPREAD_STAGED));
  port_counts(0, admission, trunc);
  check(admission == 0 && trunc == 0, $sformatf(
        "port 0 refused %0d and truncated %0d frames with the default headroom", admission,
        trunc));

  // Headroom just under the pool: the same pattern goes on without a refusal. The allowance
  // covers the cells these pairs hold, the frames in flight and eight cells per bank.
  headroom = free_base - POOL_MARGIN_CELLS - SPREAD_TIGHT_PAIRS - SPREAD_IN_FLIGHT -
      NUM_BANKS * BANK_SLACK_CELLS;
  $display("FIGURE bank_spread_tight_headroom %0d cells, pool %0d", headroom, free_base);
  reg_write(REG_ADM_HEADROOM, 32'(headroom));
  spread_pairs(SPREAD_TIGHT_PAIRS);
  port_counts(0, admission, trunc);
  check(admission == 0 && trunc == 0, $sformatf(
        "port 0 refused %0d and truncated %0d frames with the pool %0d cells above its headroom",
        admission, trunc, free_base - headroom - POOL_MARGIN_CELLS));

  // Headroom at the pool: every frame from the shared pool is refused whole
  reg_read(REG_FREE_CELLS, value);
  free_tight = int'(value);
  reg_write(REG_ADM_HEADROOM, 32'(free_tight - POOL_MARGIN_CELLS));
  for (int k = 0; k < SPREAD_REFUSED; k++) begin
    bj_frame f;
    f = sized_frame(MIN_FRAME_OCTETS, station_mac(SPREAD_IDLE), 0);
    probe.push_back(f);
    send(0, SIDE_EXP, f, cycle + 4 * k * ct_beats(MIN_FRAME_OCTETS));
  end
  settle();
  port_counts(0, admission, trunc);
  $display("FIGURE bank_spread_refused %0d of %0d frames at a headroom of FREE_CELLS - 64",
           admission, SPREAD_REFUSED);
  check(admission == SPREAD_REFUSED && trunc == 0, $sformatf(
        "port 0 refused %0d and truncated %0d of %0d frames with the fill pool at its headroom",
        admission, trunc, SPREAD_REFUSED));
  foreach (probe[k]) expect_refused(probe[k]);

  // Release the congested port and drain
  reg_write(REG_ADM_HEADROOM, 32'(ADM_HEADROOM_DEFAULT));
  tx_stall[SPREAD_CONGESTED][SIDE_EXP] = 0;
  tx_stall[SPREAD_CONGESTED][SIDE_PRE] = 0;
  finish_traffic();
endtask

// Long frames with a bad FCS on both contexts of every port at its top speed, for as long as
// the discard engine needs to show its rate. The sides alternate, so preemptable frames are
// cut by express ones and both contexts of a port receive at once. Every frame is discarded
// and counted as an FCS error, none is refused or truncated, and the cells in use never pass
// what the frames in flight can hold. A discard engine behind the ingress rate by a tenth of
// a cell per cycle would pass that bound within the run.
localparam int DISCARD_RATE_CYCLES = 60_000;
localparam int DISCARD_RATE_POLL = 128;
localparam int DISCARD_RATE_LOW = 1519;
localparam int DISCARD_PENDING_FRAMES = 2;

task test_discard_rate();
  logic [31:0] value;
  int free_min;
  int bound;
  int sent[NUM_NET_PORTS];
  int side_next[NUM_NET_PORTS];
  longint stop;
  reset_and_init();
  setup_switch();
  record_idle_cells();
  ct_expect_idle_cells();

  // Each context holds a frame being received and one waiting for its discard, at most
  bound = free_cells_idle - NUM_NET_PORTS * NUM_SIDES * 2 * MAX_FRAME_CELLS;
  free_min = NUM_CELLS;
  foreach (sent[p]) begin
    sent[p] = 0;
    side_next[p] = SIDE_PRE;
  end
  stop = cycle + DISCARD_RATE_CYCLES;
  while (cycle < stop) begin
    for (int p = 0; p < NUM_NET_PORTS; p++)
      while (rx_pending[p][SIDE_EXP].size() + rx_pending[p][SIDE_PRE].size() <
             DISCARD_PENDING_FRAMES) begin
        bj_frame f;
        f = sized_frame(rnd_range(DISCARD_RATE_LOW, MAX_FRAME_OCTETS), station_mac(fast_peer(p)), p);
        f.data[f.data.size()-1] ^= 8'hA5;
        send(p, side_next[p], f);
        side_next[p] = 1 - side_next[p];
        sent[p]++;
      end
    reg_read(REG_FREE_CELLS, value);
    if (int'(value) < free_min) free_min = int'(value);
    check(int'(value) >= bound, $sformatf(
          "FREE_CELLS %0d under %0d, more cells in use than the frames in flight can hold",
          value, bound));
    wait_cycles(DISCARD_RATE_POLL);
  end
  settle();
  $display("FIGURE discard_rate_free_min %0d cells, bound %0d, %0d at idle", free_min, bound,
           free_cells_idle);

  // Every frame counted by its cause, at its own port
  for (int p = 0; p < NUM_NET_PORTS; p++) begin
    int fcs;
    int admission;
    int trunc;
    read_port_reg(p, PREG_RX_ERR + 4 * ERR_IDX_FCS, fcs);
    port_counts(p, admission, trunc);
    $display("FIGURE discard_rate_port%0d %0d frames with a bad FCS, %0d counted", p, sent[p], fcs);
    check(fcs == sent[p], $sformatf(
          "port %0d counts %0d FCS errors, %0d frames were sent with a bad FCS", p, fcs, sent[p]));
    check(admission == 0 && trunc == 0, $sformatf(
          "port %0d refused %0d and truncated %0d frames while discarding", p, admission, trunc));
  end
  reg_expect(REG_COMMIT_COUNT + 4 * DROP_RX_ERROR, 32'(sum_of(sent)),
             "COMMIT_COUNT[RX_ERROR] after the discard run");
  finish_traffic();
endtask

function int sum_of(int values[NUM_NET_PORTS]);
  int n;
  n = 0;
  foreach (values[i]) n += values[i];
  return n;
endfunction

task run_wheel_test(string name);
  case (name)
    "bank_spread": test_bank_spread();
    "discard_rate": test_discard_rate();
    default: run_lanes_test(name);
  endcase
endtask
