// MAC transmit FIFOs, MAC merge and wire of one network port

module bj_tb_tx_mac
  import bj_pkg::*;
  import bj_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [NUM_SIDES-1:0]             tvalid_i,
    output logic [NUM_SIDES-1:0]             tready_o,
    input  logic [NUM_SIDES-1:0][DATA_W-1:0] tdata_i,
    input  logic [NUM_SIDES-1:0][KEEP_W-1:0] tkeep_i,
    input  logic [NUM_SIDES-1:0]             tlast_i,
    input  logic [NUM_SIDES-1:0]             tuser_i,
    input  logic                             hold_req_i,
    input  logic                             preempt_active_i
);

  bj_tx_item                             items         [NUM_SIDES] [$];
  bit                                    in_frame      [NUM_SIDES];
  bit                                    valid_seen    [NUM_SIDES];
  longint                                valid_since   [NUM_SIDES];
  int                                    fifo_level    [NUM_SIDES];
  bit                                    held_low      [NUM_SIDES];
  int                                    beats         [NUM_SIDES];

  // Stability of an offered beat
  logic      [NUM_SIDES-1:0]             held_q;
  logic      [NUM_SIDES-1:0][DATA_W-1:0] held_data_q;
  logic      [NUM_SIDES-1:0][KEEP_W-1:0] held_keep_q;
  logic      [NUM_SIDES-1:0]             held_last_q;

  // Wire state
  int                                    credit;
  int                                    gap;
  int                                    active_side;
  bj_tx_item                             active;
  int                                    fragment_sent;
  bit                                    pre_suspended;

  // One transmitter while preemption is inactive
  bit                                    on_wire       [NUM_SIDES];
  logic                                  dut_active_q;

  initial begin
    tready_o = '0;
    held_q   = '0;
  end

  function automatic bit express_ready();
    return items[SIDE_EXP].size() != 0 && items[SIDE_EXP][0].data.size() > 0;
  endfunction

  function automatic bit holding();
    return hold_req_i && preempt_active[PORT];
  endfunction

  // A paced side takes its next beat when the octets left would run out within two cycles,
  // because a beat taken in the next cycle reaches the wire one cycle after that
  function automatic int paced_level();
    return (2 * rate_of(wire_speed[PORT]) + RATE_ONE - 1) / RATE_ONE;
  endfunction

  // Idle octets ahead of each frame that starts in a throughput window
  longint idle_run;

  function automatic void note_start();
    if (!measure || active.sent != 0) return;
    active.t_wire = cycle;
    active.idle_before = idle_run;
    idle_run = 0;
    wire_starts[PORT].push_back(active);
  endfunction

  task automatic wire_step();
    int budget;
    credit += rate_of(wire_speed[PORT]);
    budget = credit / RATE_ONE;
    credit -= budget * RATE_ONE;
    while (budget > 0) begin
      int count;
      int avail;
      if (gap > 0) begin
        count = (gap < budget) ? gap : budget;
        gap -= count;
        budget -= count;
        if (measure) wire_busy[PORT] += count;
        continue;
      end
      if (active == null) begin
        if (express_ready()) begin
          longint blocking;
          active = items[SIDE_EXP][0];
          active_side = SIDE_EXP;
          fragment_sent = 0;
          note_start();
          blocking = cycle - active.t_valid;
          express_frames_on_wire++;
          if (blocking > express_blocking_max) express_blocking_max = blocking;
        end else if (items[SIDE_PRE].size() != 0 && items[SIDE_PRE][0].data.size() > 0 &&
                     !holding()) begin
          active = items[SIDE_PRE][0];
          active_side = SIDE_PRE;
          fragment_sent = 0;
          pre_suspended = 0;
          note_start();
        end else begin
          if (measure) begin
            wire_idle[PORT] += budget;
            idle_run += budget;
          end
          credit = 0;
          break;
        end
      end
      avail = active.data.size() - active.sent;
      if (avail == 0) begin
        // Starving the wire mid-frame is an error unless the testbench itself held tready low
        if (!active.done && !active.throttled) begin
          string what;
          what = $sformatf(
              "port %0d side %0d underrun: the wire needs octet %0d of a frame whose first beat came at cycle %0d, and no beat is there",
              PORT, active_side, active.sent, active.t_valid);
          tx_underruns++;
          if (tx_underrun_fatal) check(0, what);
          else if (tx_underruns <= 5) $display("cycle %0d: %s", cycle, what);
        end
        if (measure) begin
          wire_idle[PORT] += budget;
          wire_underrun[PORT]++;
        end
        credit = 0;
        break;
      end
      count = (budget < avail) ? budget : avail;
      if (active_side == SIDE_PRE && preempt_active[PORT] && (express_ready() || hold_req_i) &&
          avail >= MIN_TAIL) begin
        if (fragment_sent >= MIN_FRAGMENT) begin
          active = null;
          pre_suspended = 1;
          gap = WIRE_OVERHEAD + MCRC_OCTETS;
          cuts[PORT]++;
          continue;
        end
        if (count > MIN_FRAGMENT - fragment_sent) count = MIN_FRAGMENT - fragment_sent;
        if (count > avail - MIN_TAIL && avail - MIN_TAIL > 0) count = avail - MIN_TAIL;
      end
      active.sent += count;
      if (measure && active_side == SIDE_PRE) wire_pre_octets[PORT] += count;
      fragment_sent += count;
      fifo_level[active_side] -= count;
      budget -= count;
      if (measure) wire_busy[PORT] += count;
      if (active.done && active.sent == active.data.size()) begin
        void'(items[active_side].pop_front());
        if (measure) wire_frames[PORT]++;
        active = null;
        gap = WIRE_OVERHEAD;
      end
    end
  endtask

  always @(posedge clk_i) begin
    // Frames cut off by a reset never reach the scoreboard
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        items[s].delete();
        in_frame[s]   = 0;
        valid_seen[s] = 0;
        fifo_level[s] = 0;
      end
      active = null;
      pre_suspended = 0;
      gap = 0;
    end else begin
      wire_step();
    end

    for (int s = 0; s < NUM_SIDES; s++) begin
      // Protocol of the transmit stream
      if (held_q[s] && rst_ni)
        check(
            tvalid_i[s] && tdata_i[s] == held_data_q[s] && tkeep_i[s] == held_keep_q[s] &&
              tlast_i[s] == held_last_q[s],
            $sformatf("port %0d side %0d beat changed or withdrawn before its handshake", PORT, s));
      held_q[s] <= rst_ni && tvalid_i[s] && !tready_o[s];
      held_data_q[s] <= tdata_i[s];
      held_keep_q[s] <= tkeep_i[s];
      held_last_q[s] <= tlast_i[s];
      if (tvalid_i[s] && !valid_seen[s]) begin
        valid_seen[s]  = 1;
        valid_since[s] = cycle;
      end

      if (rst_ni && tvalid_i[s] && tready_o[s]) begin
        bj_tx_item item;
        int n;
        n = 0;
        while (n < KEEP_W && tkeep_i[s][n]) n++;
        for (int i = n; i < KEEP_W; i++)
        check(!tkeep_i[s][i], $sformatf("port %0d side %0d tkeep not contiguous", PORT, s));
        check(n > 0, $sformatf("port %0d side %0d empty beat", PORT, s));
        if (!tlast_i[s])
          check(n == KEEP_W, $sformatf("port %0d side %0d partial beat before tlast", PORT, s));
        if (!in_frame[s]) begin
          item = new();
          item.t_valid = valid_since[s];
          items[s].push_back(item);
          in_frame[s] = 1;
          beats[s] = 0;
        end
        beats[s]++;
        item = items[s][items[s].size()-1];
        for (int i = 0; i < n; i++) item.data.push_back(tdata_i[s][8*i+:8]);
        fifo_level[s] += n;
        valid_seen[s] = 0;
        if (tlast_i[s]) begin
          item.done   = 1;
          in_frame[s] = 0;
          if (record_starts) begin
            bj_tx_start start;
            start = new();
            start.port = PORT;
            start.side = s;
            start.t_start = item.t_valid;
            start.t_end = cycle;
            start.octets = item.data.size();
            start.id = read_id(item.data);
            tx_starts[PORT].push_back(start);
          end
          if (tx_capture[PORT]) begin
            bj_tx_capture taken;
            taken = new();
            taken.data = item.data;
            taken.tuser = tuser_i[s];
            taken.side = s;
            taken.beats = beats[s];
            taken.t_last = cycle;
            tx_captured[PORT].push_back(taken);
          end else begin
            tx_start_cycle[longint'(read_id(item.data))*16+PORT] = item.t_valid;
            sb.on_frame(PORT, s, item.data, tuser_i[s], 0, '0);
          end
        end
      end

      if (in_frame[s] && held_low[s] && items[s].size() != 0)
        items[s][items[s].size()-1].throttled = 1;
      held_low[s] = tx_stall[PORT][s] ||
          (tx_backpressure_pct[PORT] != 0 && rnd() % 100 < tx_backpressure_pct[PORT]);
      tready_o[s] <= rst_ni && !held_low[s] &&
          (tx_paced[PORT] ? fifo_level[s] <= paced_level() : fifo_level[s] + KEEP_W <= tx_fifo_octets);
    end
  end

  // The harness registers preempt_active[] once into preempt_active_i, and the switch samples
  // that one cycle late, so a first beat seen at this edge was decided on the value of
  // preempt_active_i at the edge before. The wire model above keeps using preempt_active[].
  always @(posedge clk_i) begin
    bit starts[NUM_SIDES];
    for (int s = 0; s < NUM_SIDES; s++) starts[s] = rst_ni && tvalid_i[s] && !on_wire[s];

    if (rst_ni && !dut_active_q) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (!starts[s]) continue;
        one_tx_starts_checked++;
        check(!on_wire[1-s] && !starts[1-s], $sformatf(
              "port %0d side %0d first beat offered with preemption inactive while side %0d %s",
              PORT, s, 1 - s, on_wire[1-s] ? "has a frame on the wire" : "offers a first beat too"));
      end
    end

    for (int s = 0; s < NUM_SIDES; s++) begin
      if (starts[s]) on_wire[s] = 1;
      if (!rst_ni || (tvalid_i[s] && tready_o[s] && tlast_i[s])) on_wire[s] = 0;
    end
    dut_active_q <= preempt_active_i;
  end

endmodule
