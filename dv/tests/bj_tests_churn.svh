// Class status rewritten under multicast load

localparam int CHURN_SOURCES[4] = '{0, 1, 4, 7};
localparam int CHURN_EGRESS[4] = '{2, 3, 5, 6};
localparam int CHURN_FRAMES = 160;
localparam int CHURN_SPACING = 900;

// Groups over the egress ports, with fanout 2 to 5
localparam int CHURN_GROUP_FIRST = 20;
localparam logic [8:0] CHURN_GROUPS[5] = '{9'h00C, 9'h024, 9'h048, 9'h06C, 9'h16C};

// Status changes that must land while the port is sending
localparam int CHURN_BUSY_WRITES_MIN = 150;
localparam int CHURN_EXPRESS_TURNS_MIN = 20;

function bj_frame churn_frame(int p);
  logic [47:0] da;
  int pick;
  pick = rnd_range(0, 99);
  if (pick < 35) da = station_mac(CHURN_EGRESS[rnd() % 4]);
  else if (pick < 90) da = GROUP_MAC | 48'(CHURN_GROUP_FIRST + rnd() % 5);
  else da = BROADCAST;
  return sized_frame(rnd_range(64, 1518), da, p, rnd_range(0, 7));
endfunction

task test_preempt_churn();
  int busy_writes;
  int express_turns;
  int writes;
  logic [7:0] mask[NUM_NET_PORTS];
  reset_and_init();
  setup_switch();
  record_idle_cells();
  for (int g = 0; g < 5; g++) begin
    mcast_set(CHURN_GROUP_FIRST + g, CHURN_GROUPS[g]);
    fdb_add(GROUP_MAC | 48'(CHURN_GROUP_FIRST + g), 1, 1, CHURN_GROUP_FIRST + g);
  end

  // Ports 3 and 6 run with preemption inactive, 2 and 5 with it active
  preempt_active[3] = 0;
  preempt_active[6] = 0;
  foreach (CHURN_EGRESS[i]) begin
    mask[CHURN_EGRESS[i]] = 8'h0F;
    reg_write(port_addr(CHURN_EGRESS[i], PREG_PREEMPT), 32'h0F);
  end

  // A frame may leave on either side around a change, so sides are not predicted
  model.check_side = 0;
  begin
    longint start;
    start = cycle + 100;
    foreach (CHURN_SOURCES[i])
      for (int k = 0; k < CHURN_FRAMES; k++)
        send(CHURN_SOURCES[i], k % 2, churn_frame(CHURN_SOURCES[i]),
             start + CHURN_SPACING * k + rnd_range(0, 300));
  end

  // Random masks every few hundred cycles while traffic flows
  busy_writes = 0;
  express_turns = 0;
  writes = 0;
  begin
    longint last_change;
    int last_delivered;
    last_change = cycle;
    last_delivered = sb.delivered;
    while (sources_busy() || sb.outstanding != 0) begin
      int p;
      logic [7:0] next;
      bit busy;
      wait_cycles(rnd_range(100, 400));
      p = CHURN_EGRESS[rnd() % 4];
      next = 8'(rnd());
      busy = tx_in_frame[p][SIDE_EXP] || tx_in_frame[p][SIDE_PRE];
      if (busy) busy_writes++;
      // A preemptable class turning express while the preemptable side is sending
      if (tx_in_frame[p][SIDE_PRE] && (mask[p] & ~next) != 0) express_turns++;
      reg_write(port_addr(p, PREG_PREEMPT), 32'(next));
      mask[p] = next;
      writes++;

      // Stop when nothing leaves any more, so the checks below report what is missing
      if (sb.delivered != last_delivered || sources_busy()) begin
        last_delivered = sb.delivered;
        last_change = cycle;
      end
      if (cycle - last_change > 30000) break;
    end
  end
  $display("FIGURE churn_writes %0d writes, %0d while sending, %0d turning a class express",
           writes, busy_writes, express_turns);
  check(busy_writes >= CHURN_BUSY_WRITES_MIN, $sformatf(
        "only %0d status changes while the port was sending, %0d needed", busy_writes,
        CHURN_BUSY_WRITES_MIN));
  check(express_turns >= CHURN_EXPRESS_TURNS_MIN, $sformatf(
        "only %0d classes turned express while the preemptable side sent, %0d needed",
        express_turns, CHURN_EXPRESS_TURNS_MIN));

  finish_traffic();
  check(sb.delivered == sb.predicted_copies.sum() && sb.outstanding == 0, $sformatf(
        "%0d copies delivered, %0d predicted, %0d outstanding", sb.delivered,
        sb.predicted_copies.sum(), sb.outstanding));
  $display("FIGURE churn_copies %0d copies of %0d frames", sb.delivered, sb.predicted_copies.num());
endtask

task run_churn_test(string name);
  case (name)
    "preempt_churn": test_preempt_churn();
    default: run_inactive_test(name);
  endcase
endtask
