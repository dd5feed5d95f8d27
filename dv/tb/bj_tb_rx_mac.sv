// Receive wire, MAC merge and MAC receive FIFOs of one network port

module bj_tb_rx_mac
  import bj_pkg::*;
  import bj_tb_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic [NUM_SIDES-1:0]             tvalid_o,
    input  logic [NUM_SIDES-1:0]             tready_i,
    output logic [NUM_SIDES-1:0][DATA_W-1:0] tdata_o,
    output logic [NUM_SIDES-1:0][KEEP_W-1:0] tkeep_o,
    output logic [NUM_SIDES-1:0]             tlast_o,
    output logic [NUM_SIDES-1:0]             tuser_o
);

  // Frames on their way through the FIFOs, oldest first
  bj_frame delivery         [NUM_SIDES] [$];
  int      delivered        [NUM_SIDES] [$];
  int      consumed         [NUM_SIDES];
  int      beat_octets      [NUM_SIDES];
  int      fifo_level       [NUM_SIDES];
  int      tready_low       [NUM_SIDES];

  // Wire state
  int      credit;
  int      gap;
  int      active_side;
  bj_frame active;
  int      active_offset;
  int      fragment_offset;
  bj_frame suspended;
  int      suspended_offset;

  initial begin
    tvalid_o = '0;
    tdata_o = '0;
    tkeep_o = '0;
    tlast_o = '0;
    tuser_o = '0;
    active_side = -1;
  end

  function automatic bit express_waiting();
    return rx_pending[PORT][SIDE_EXP].size() != 0 &&
        rx_pending[PORT][SIDE_EXP][0].not_before <= cycle;
  endfunction

  function automatic void start_frame(int side);
    active = rx_pending[PORT][side].pop_front();
    active.port = PORT;
    active.side = side;
    active_side = side;
    active_offset = 0;
    fragment_offset = 0;
    delivery[side].push_back(active);
    delivered[side].push_back(0);
  endfunction

  function automatic void deliver(int count);
    active_offset += count;
    fragment_offset += count;
    delivered[active_side][delivered[active_side].size()-1] += count;
    fifo_level[active_side] += count;
    if (fifo_level[active_side] > rx_fifo_peak) rx_fifo_peak = fifo_level[active_side];
    if (!rx_burst[PORT] && fifo_level[active_side] > rx_fifo_peak_speed[wire_speed[PORT]])
      rx_fifo_peak_speed[wire_speed[PORT]] = fifo_level[active_side];

    // A 25 Gb/s wire must never fill its FIFO. The level counts the beat the switch may take
    // in this cycle, which the 512 octets cover on top of a 50-cycle tready wait.
    if (wire_speed[PORT] == 3 && !rx_burst[PORT]) begin
      if (fifo_level[active_side] > rx_fifo_peak_fast) rx_fifo_peak_fast = fifo_level[active_side];
      if (rx_fifo_check && fifo_level[active_side] >= rx_fifo_octets_fast)
        $fatal(1, "FAIL %s: port %0d side %0d receive FIFO at %0d octets at cycle %0d, 25 Gb/s allows under %0d",
               test_name, PORT, active_side, fifo_level[active_side], cycle, rx_fifo_octets_fast);
    end
    if (rx_fifo_check && fifo_level[active_side] > fifo_size())
      $fatal(
          1,
          "FAIL %s: port %0d side %0d receive FIFO overflow at cycle %0d (%0d octets)",
          test_name,
          PORT,
          active_side,
          cycle,
          fifo_level[active_side]
      );
  endfunction

  function automatic int fifo_size();
    return (wire_speed[PORT] == 3) ? rx_fifo_octets_fast : rx_fifo_octets;
  endfunction

  // Wire: octets at line rate into the side FIFOs, preemptable frames cut for express
  task automatic wire_step();
    int budget;
    credit += rate_of(wire_speed[PORT]);
    budget = credit / RATE_ONE;
    credit -= budget * RATE_ONE;
    // A burst fills the FIFO by one beat per cycle, without gaps, as far as it has room
    if (rx_burst[PORT]) begin
      budget = fifo_size() - fifo_level[SIDE_EXP] - fifo_level[SIDE_PRE];
      if (budget > KEEP_W) budget = KEEP_W;
      gap = 0;
      credit = 0;
    end
    while (budget > 0) begin
      int count;
      int remaining;
      if (gap > 0) begin
        count = (gap < budget) ? gap : budget;
        gap -= count;
        budget -= count;
        continue;
      end
      if (active == null) begin
        if (express_waiting()) start_frame(SIDE_EXP);
        else if (suspended != null) begin
          active = suspended;
          active_side = SIDE_PRE;
          active_offset = suspended_offset;
          fragment_offset = 0;
          suspended = null;
        end else if (rx_pending[PORT][SIDE_PRE].size() != 0 &&
                     rx_pending[PORT][SIDE_PRE][0].not_before <= cycle)
          start_frame(SIDE_PRE);
        else begin
          if (measure) rx_wire_idle[PORT] += budget;
          credit = 0;
          break;
        end
      end
      remaining = active.data.size() - active_offset;
      count = (budget < remaining) ? budget : remaining;
      if (active_side == SIDE_PRE && rx_preempt_en[PORT] && express_waiting() &&
          remaining >= MIN_TAIL) begin
        if (fragment_offset >= MIN_FRAGMENT) begin
          suspended = active;
          suspended_offset = active_offset;
          active = null;
          gap = WIRE_OVERHEAD + MCRC_OCTETS;
          rx_cuts[PORT]++;
          continue;
        end
        if (count > MIN_FRAGMENT - fragment_offset) count = MIN_FRAGMENT - fragment_offset;
        if (count > remaining - MIN_TAIL && remaining - MIN_TAIL > 0) count = remaining - MIN_TAIL;
      end
      deliver(count);
      budget -= count;
      if (active_offset == active.data.size()) begin
        active = null;
        gap = WIRE_OVERHEAD;
      end
    end
  endtask

  // A frame that lost its head in a reset continues as a tail frame
  function automatic void make_tails();
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (delivery[s].size() != 0 && consumed[s] > 0) begin
        bj_frame old;
        bj_frame tail;
        old  = delivery[s][0];
        tail = new();
        for (int i = consumed[s]; i < old.data.size(); i++) tail.data.push_back(old.data[i]);
        tail.id = old.id;
        tail.port = PORT;
        tail.side = s;
        tail.tuser = old.tuser;
        tail.is_tail = 1;
        delivery[s][0] = tail;
        delivered[s][0] -= consumed[s];
        if (active == old) begin
          active = tail;
          active_offset -= consumed[s];
        end
        if (suspended == old) begin
          suspended = tail;
          suspended_offset -= consumed[s];
        end
        consumed[s] = 0;
      end
    end
  endfunction

  bit reset_q;

  always @(posedge clk_i) begin
    if (!rst_ni && !reset_q) make_tails();
    reset_q <= !rst_ni;
    wire_step();

    for (int s = 0; s < NUM_SIDES; s++) begin
      // Bound on a tready wait
      if (rst_ni && init_done && !tready_i[s]) begin
        tready_low[s]++;
        if (tready_low[s] > rx_tready_low_peak) rx_tready_low_peak = tready_low[s];
        if (rx_fifo_check)
          check(tready_low[s] <= RX_WAIT_MAX, $sformatf(
                "port %0d side %0d tready low for more than %0d cycles", PORT, s, RX_WAIT_MAX));
      end else begin
        tready_low[s] = 0;
      end

      // Handshake
      if (tvalid_o[s] && tready_i[s] && rst_ni) begin
        bj_frame f;
        f = delivery[s][0];
        if (consumed[s] == 0) begin
          f.t_first = cycle;
          model.rx_accept(f);
        end
        consumed[s] += beat_octets[s];
        rx_beats[PORT][s]++;
        fifo_level[s] -= beat_octets[s];
        if (consumed[s] == f.data.size()) begin
          if (measure && f.id >= 0) rx_last_beat[f.id] = cycle;
          if (record_rx_end && f.id >= 0) rx_end_cycle[f.id] = cycle;
          void'(delivery[s].pop_front());
          void'(delivered[s].pop_front());
          consumed[s] = 0;
        end
        tvalid_o[s] <= 1'b0;
      end

      // Next beat
      if (!rst_ni) begin
        tvalid_o[s] <= 1'b0;
      end else if (!(tvalid_o[s] && !tready_i[s]) && delivery[s].size() != 0) begin
        bj_frame f;
        int avail;
        int size;
        f = delivery[s][0];
        size = f.data.size();
        avail = delivered[s][0] - consumed[s];
        if (avail >= KEEP_W || (delivered[s][0] == size && avail > 0)) begin
          logic [DATA_W-1:0] data;
          logic [KEEP_W-1:0] keep;
          int n;
          n = (avail < KEEP_W) ? avail : KEEP_W;
          data = '0;
          keep = '0;
          for (int i = 0; i < n; i++) begin
            data[8*i+:8] = f.data[consumed[s]+i];
            keep[i] = 1'b1;
          end
          beat_octets[s] = n;
          tvalid_o[s] <= 1'b1;
          tdata_o[s]  <= data;
          tkeep_o[s]  <= keep;
          tlast_o[s]  <= (consumed[s] + n == size);
          tuser_o[s]  <= (consumed[s] + n == size) && f.tuser;
        end
      end
    end

    rx_busy[PORT] = (active != null) || (suspended != null) || (delivery[0].size() != 0) ||
        (delivery[1].size() != 0) || (rx_pending[PORT][0].size() != 0) ||
        (rx_pending[PORT][1].size() != 0);
  end


endmodule
