// Unit test of the cut-through transmit side of a network port, with a model of
// one express receive context (its counters modelled, its ring and stream the
// real bj_rx_ct_ring), the claim, the queue and the banks

`timescale 1ns / 1ps

module tb_tx_ct
  import bj_pkg::*;
#(
    parameter string TbName = "tb_tx_ct"
);

  localparam int DutPort = 2;
  localparam int InPort = 5;
  localparam int WatchdogCycles = 2_000_000;
  localparam int FrameTimeout = 100_000;
  // Latency target from the first beat in to the first beat out
  localparam int LatencyTarget = 64;

  class frame_c;
    int id;
    bit ct;
    int len;
    byte unsigned received[$];
    byte unsigned sent[$];
    bit err;
    bit stomp;
    int cls;
    bj_edit_e edit;
    logic [VID_W-1:0] vid;
    logic [PCP_W-1:0] pcp;
    logic [LEN_W-1:0] max_sdu;
    logic [TAG_W-1:0] tag;
    int claim_delay;
    int ncells;
    bj_cell_t cells[$];
    int written;
    int beats;
    int first_in;
    int lead_cycle;
    int first_out;
    int claim_cycle;
    int claim_due;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  bj_port_cfg_t cfg;
  bj_port_gate_t gate;
  logic hold_req;
  logic [NUM_CLASSES-1:0] head_valid;
  bj_desc_t [NUM_CLASSES-1:0] head_desc;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_SIDES-1:0] rd_valid;
  logic [NUM_SIDES-1:0] rd_ready;
  bj_rd_req_t [NUM_SIDES-1:0] rd_req;
  logic [NUM_SIDES-1:0] rd_rsp_valid;
  bj_cell_row_t [NUM_SIDES-1:0] rd_rsp_row;
  logic [NUM_SIDES-1:0] tx_valid;
  logic [NUM_SIDES-1:0] tx_ready;
  bj_beat_t [NUM_SIDES-1:0] tx_beat;
  bj_host_tx_sb_t [NUM_SIDES-1:0] tx_host;
  logic exp_eligible;
  bj_tx_stat_t [NUM_SIDES-1:0] tx_stat;
  bj_ts_evt_t ts_evt;
  bj_ct_claim_t ct_claim;
  bj_ct_prog_t [NUM_NET_PORTS-1:0] ct_prog;
  bj_ct_stream_t [NUM_NET_PORTS-1:0] ct_stream;
  bj_ct_stream_t in_stream;
  logic ct_idle;

  bj_time_t tb_time = '0;

  // Buffer model
  bj_cell_row_t mem[NUM_CELLS];
  int written_at[NUM_CELLS];
  int read_count[NUM_CELLS];
  int owner[NUM_CELLS];
  int free_cells[NUM_BANKS][$];
  int next_bank = 0;
  int wheel = 0;
  bj_cell_t pipe_addr[RD_LAT];
  logic [RD_LAT-1:0] pipe_valid;

  // Receive context model
  frame_c frames[int];
  int in_list[$];
  int in_gap[$];
  int shown = -1;
  int cur = -1;
  int gap_left = 0;
  real in_acc = 0.0;
  real in_rate = 78.125;
  int stall_left = 0;
  int stall_pct = 0;
  int stall_len = 0;
  int stall_quiet = 0;
  int done_delay = 0;
  int done_at = -1;
  logic ring_start;
  logic [TAG_W-1:0] ring_tag;
  logic ring_valid;
  bj_ct_beat_t ring_beat;
  bj_ct_replay_t ring_replay;
  int wr_cell[$];
  int wr_frame[$];
  int wr_due[$];
  int wr_last_due = 0;
  int wr_wait_max = 10;
  bj_cell_row_t wr_row[$];

  // Claims and queue
  int claim_due[$];
  int claim_id[$];
  int queue[$];
  int queue_visible[$];
  int claims_waited = 0;

  // Sink
  real out_acc = 0.0;
  real out_rate = 78.125;
  int spare_pct = 100;
  bit in_frame_out = 1'b0;
  byte unsigned out_bytes[$];
  int out_frames[$];
  int underruns = 0;
  int check_underrun = 1;
  int row_beats = 0;
  int stream_beats = 0;
  int tag_frame[int];
  int win_beats = 0;
  int win_stops = 0;
  int win_meets = 0;

  // Results
  int cycle = 0;
  int checks = 0;
  int next_id = 0;
  int next_tag = 0;
  int done_frames = 0;
  int worst_latency = 0;
  int worst_extra = 0;
  int latency_bound = 0;

  // The progress record below is a model of the receive context, not of the
  // transmit side under test
  bj_tx_port #(
      .PORT(DutPort)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .cfg_i           (cfg),
      .port_gate_i     (gate),
      .hold_i          (1'b0),
      .hold_req_o      (hold_req),
      .preempt_active_i(1'b1),
      .time_i          (tb_time),
      .head_valid_i    (head_valid),
      .head_desc_i     (head_desc),
      .pop_o           (pop),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready),
      .rd_req_o        (rd_req),
      .rd_rsp_valid_i  (rd_rsp_valid),
      .rd_rsp_row_i    (rd_rsp_row),
      .tx_valid_o      (tx_valid),
      .tx_ready_i      (tx_ready),
      .tx_beat_o       (tx_beat),
      .tx_host_o       (tx_host),
      .exp_eligible_o  (exp_eligible),
      .tx_stat_o       (tx_stat),
      .ts_evt_o        (ts_evt),
      .ct_claim_i      (ct_claim),
      .ct_prog_i       (ct_prog),
      .ct_stream_i     (ct_stream),
      .ct_idle_o       (ct_idle)
  );

  bj_rx_ct_ring u_ring (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .start_i    (ring_start),
      .start_tag_i(ring_tag),
      .beat_i     (ring_valid),
      .beat_data_i(ring_beat),
      .replay_i   (ring_replay),
      .stream_o   (in_stream)
  );

  always_comb begin
    ct_stream = '0;
    ct_stream[InPort] = in_stream;
  end

  always #1.5625 clk = !clk;

  // Frame model
  function automatic logic [31:0] crc_of(const ref byte unsigned octets[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (octets[i]) begin
      crc = crc ^ {24'd0, octets[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Sent octets: the edited body, then its FCS, complemented when stomped
  function automatic void model_sent(frame_c f);
    byte unsigned body[$];
    logic [15:0] tci;
    logic [31:0] fcs;
    body = f.received[0:f.received.size()-5];
    tci = {f.pcp, 1'b0, f.vid};
    f.sent = {};
    case (f.edit)
      EDIT_KEEP: f.sent = body;
      EDIT_PUSH: begin
        f.sent = body[0:11];
        f.sent.push_back(8'h81);
        f.sent.push_back(8'h00);
        f.sent.push_back(tci[15:8]);
        f.sent.push_back(tci[7:0]);
        for (int i = 12; i < body.size(); i++) f.sent.push_back(body[i]);
      end
      EDIT_POP: begin
        f.sent = body[0:11];
        for (int i = 16; i < body.size(); i++) f.sent.push_back(body[i]);
        // A popped runt keeps L - 8 octets, even below 20 octets
        while (f.sent.size() > f.len - 8) void'(f.sent.pop_back());
        while (f.len >= MIN_FRAME_OCTETS && f.sent.size() < PAD_OCTETS) f.sent.push_back(8'h00);
      end
      default: begin
        f.sent = body;
        f.sent[14] = {f.sent[14][7:4], f.vid[11:8]};
        f.sent[15] = f.vid[7:0];
      end
    endcase
    f.stomp = f.err || (f.max_sdu != '0 && f.len > int'(f.max_sdu));
    fcs = crc_of(f.sent);
    if (f.stomp) fcs = ~fcs;
    for (int i = 0; i < 4; i++) f.sent.push_back(fcs[i*8+:8]);
  endfunction

  // Cells in bank order, each after the bank of the one before
  function automatic bj_cell_t take_cell();
    int k;
    int c;
    k = $urandom_range(0, free_cells[next_bank].size() - 1);
    c = free_cells[next_bank][k];
    free_cells[next_bank].delete(k);
    next_bank = (next_bank + 1) % NUM_BANKS;
    return bj_cell_t'(c);
  endfunction

  // A frame of len octets. A tagged frame carries a C-tag for the pop and
  // rewrite edits. bad_fcs corrupts the FCS, err marks the frame in error.
  function automatic int make_frame(int len, bit ct, bj_edit_e edit, bit err, bit bad_fcs,
                                    int claim_delay = 12, int max_sdu = 0);
    frame_c f = new();
    byte unsigned body[$];
    logic [31:0] fcs;
    f.id = next_id++;
    f.ct = ct;
    f.len = len;
    f.cls = $urandom_range(0, NUM_CLASSES - 1);
    f.edit = edit;
    f.vid = VID_W'($urandom);
    f.pcp = PCP_W'($urandom);
    f.max_sdu = LEN_W'(max_sdu);
    f.claim_delay = claim_delay;
    for (int i = 0; i < len - 4; i++) body.push_back(8'($urandom));
    for (int i = 0; i < 6; i++) body[i] = 8'h02 + 8'(i);
    if (edit == EDIT_POP || edit == EDIT_REWRITE) begin
      body[12] = 8'h81;
      body[13] = 8'h00;
    end
    f.received = body;
    fcs = crc_of(body);
    if (bad_fcs) fcs = fcs ^ 32'h0000_0100;
    for (int i = 0; i < 4; i++) f.received.push_back(fcs[i*8+:8]);
    f.err = err || bad_fcs || len < MIN_FRAME_OCTETS;
    f.ncells = (len + CELL_OCTETS - 1) / CELL_OCTETS;
    next_bank = $urandom_range(0, NUM_BANKS - 1);
    for (int k = 0; k < f.ncells; k++) begin
      f.cells.push_back(take_cell());
      owner[f.cells[k]] = f.id;
    end
    f.first_in = -1;
    f.lead_cycle = -1;
    f.first_out = -1;
    model_sent(f);
    frames[f.id] = f;
    return f.id;
  endfunction

  function automatic bj_cell_row_t row_of(frame_c f, int k);
    bj_cell_row_t row = '0;
    int base = k * CELL_OCTETS;
    for (int i = 0; i < CELL_OCTETS; i++) begin
      if (base + i < f.len) row.data[i*8+:8] = f.received[base+i];
    end
    row.count = CELL_COUNT_W'((f.len - base) > CELL_OCTETS ? CELL_OCTETS : f.len - base);
    row.next1 = k + 1 < f.ncells ? f.cells[k+1] : bj_cell_t'($urandom);
    row.next2 = k + 2 < f.ncells ? f.cells[k+2] : bj_cell_t'($urandom);
    row.first = k == 0;
    row.last = k == f.ncells - 1;
    row.err = row.last && f.err;
    return row;
  endfunction

  function automatic int lead_beats();
    case (cfg.speed)
      SPEED_25G: return 27;
      SPEED_10G: return 11;
      SPEED_2G5: return 3;
      default:   return 1;
    endcase
  endfunction

  function automatic real rate_of(bj_speed_e speed);
    case (speed)
      SPEED_25G: return 78.125;
      SPEED_10G: return 31.25;
      SPEED_2G5: return 7.8125;
      default:   return 3.125;
    endcase
  endfunction

  // Receive context: beats at the ingress rate, cells written in order after
  // a random wait, and the progress record
  task automatic ingress_step();
    frame_c f;
    ring_start = 1'b0;
    ring_valid = 1'b0;
    if (cur < 0 && in_list.size() > 0) begin
      if (gap_left > 0) begin
        gap_left--;
      end else begin
        cur = in_list.pop_front();
        gap_left = in_gap.pop_front();
        shown = cur;
        frames[cur].tag = TAG_W'(next_tag++);
        tag_frame[int'(frames[cur].tag)] = cur;
        frames[cur].beats = 0;
        in_acc = 128.0;
        done_at = -1;
      end
    end

    if (cur >= 0) begin
      f = frames[cur];
      in_acc += in_rate;
      if (stall_left > 0) begin
        stall_left--;
        stall_quiet = 0;
      end else begin
        stall_quiet++;
        if (in_acc >= 128.0) begin
          int n = f.beats;
          bj_beat_t b;
          in_acc -= 128.0;
          b.data = '0;
          b.keep = '0;
          for (int i = 0; i < KEEP_W; i++) begin
            if (n * KEEP_W + i < f.len) begin
              b.data[i*8+:8] = f.received[n*KEEP_W+i];
              b.keep[i] = 1'b1;
            end
          end
          b.last = (n + 1) * KEEP_W >= f.len;
          b.err = 1'b0;
          ring_valid = 1'b1;
          ring_start = n == 0;
          ring_tag = f.tag;
          ring_beat.beat = b;
          ring_beat.addr = f.cells[n/BEATS_PER_CELL];
          f.beats++;
          if (n == 0) f.first_in = cycle;
          if (f.beats == lead_beats() || b.last) begin
            if (f.lead_cycle < 0) f.lead_cycle = cycle;
          end
          if (n == 1 && f.ct) begin
            claim_due.push_back(cycle + f.claim_delay);
            f.claim_due = cycle + f.claim_delay;
            claim_id.push_back(f.id);
          end
          if (n % BEATS_PER_CELL == BEATS_PER_CELL - 1 || b.last) begin
            int due = cycle + $urandom_range(2, wr_wait_max);
            if (due <= wr_last_due) due = wr_last_due + 1;
            wr_last_due = due;
            wr_cell.push_back(int'(f.cells[n/BEATS_PER_CELL]));
            wr_frame.push_back(f.id);
            wr_due.push_back(due);
            wr_row.push_back(row_of(f, n / BEATS_PER_CELL));
          end
          if (b.last) begin
            done_at = cycle + done_delay;
            cur = -1;
          end
          if (stall_pct > 0 && stall_quiet > 150 && $urandom_range(0, 99) < stall_pct)
            stall_left = stall_len;
        end
      end
    end

    while (wr_due.size() > 0 && wr_due[0] <= cycle) begin
      int c;
      int w;
      c = wr_cell.pop_front();
      w = wr_frame.pop_front();
      mem[c] = wr_row.pop_front();
      written_at[c] = cycle;
      read_count[c] = 0;
      frames[w].written++;
      void'(wr_due.pop_front());
    end

    ct_prog[InPort] = '0;
    if (shown >= 0) begin
      bit settled = 1'b1;
      f = frames[shown];
      foreach (frames[i]) if (i < shown && frames[i].written < frames[i].ncells) settled = 1'b0;
      ct_prog[InPort].count.active = 1'b1;
      ct_prog[InPort].count.tag = f.tag;
      ct_prog[InPort].count.beats = BEAT_IDX_W'(f.beats);
      ct_prog[InPort].count.cells = FRAME_CELLS_W'(f.written);
      ct_prog[InPort].count.done = cur != shown && done_at >= 0 && cycle >= done_at;
      ct_prog[InPort].count.err = ct_prog[InPort].count.done && f.err;
      ct_prog[InPort].count.settled = settled;
    end
  endtask

  // Claims, when the side is idle, and the queue of class f.cls
  task automatic claim_step();
    ct_claim = '0;
    ring_replay = '0;
    if (claim_due.size() > 0 && claim_due[0] <= cycle) begin
      if (!ct_idle || queue.size() > 0) begin
        claims_waited++;
      end else begin
        frame_c f;
        f = frames[claim_id.pop_front()];
        void'(claim_due.pop_front());
        ct_claim.valid = 1'b1;
        ct_claim.ingress = PORT_W'(InPort);
        ct_claim.tag = f.tag;
        ct_claim.max_sdu = f.max_sdu;
        ring_replay.valid = 1'b1;
        ring_replay.tag = f.tag;
        f.claim_cycle = cycle;
        queue.push_back(f.id);
        queue_visible.push_back(cycle + 3);
        out_frames.push_back(f.id);
      end
    end

    head_valid = '0;
    head_desc = '0;
    if (queue.size() > 0 && queue_visible[0] <= cycle) begin
      frame_c f = frames[queue[0]];
      bj_desc_t d = '0;
      d.head = f.cells[0];
      d.second = bj_cell_t'($urandom);
      d.len = '0;
      d.cells = '0;
      d.fanout = FANOUT_W'(1);
      d.stream = stream_of(InPort, SIDE_EXP);
      d.tag = f.tag;
      d.qclass = CLASS_W'(f.cls);
      d.aclass = CLASS_W'(f.cls);
      d.edit = f.edit;
      d.vid = f.vid;
      d.pcp = f.pcp;
      d.cut = 1'b1;
      head_valid[f.cls] = 1'b1;
      head_desc[f.cls] = d;
    end
  endtask

  // Banks and sink, driven between clock edges
  always @(negedge clk) begin
    if (rst_n) begin
      ingress_step();
      claim_step();
    end

    rd_rsp_valid = '0;
    rd_rsp_row = '0;
    if (pipe_valid[RD_LAT-1]) begin
      rd_rsp_valid[SIDE_EXP] = 1'b1;
      rd_rsp_row[SIDE_EXP] = mem[pipe_addr[RD_LAT-1]];
    end
    // The port's read lane visits the banks in wheel order, and a bank its
    // owner leaves idle may serve the read as a spare visit
    rd_ready = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (rd_valid[SIDE_EXP] && 32'(rd_req[SIDE_EXP].addr[BANK_W-1:0]) == b
          && (32'(wheel_lane(WHEEL_W'(wheel), b)) == LANE_READ0 + DutPort
              || $urandom_range(0, 99) < spare_pct))
        rd_ready[SIDE_EXP] = 1'b1;
    end

    out_acc += out_rate;
    if (!in_frame_out && out_acc > 128.0) out_acc = 128.0;
    tx_ready = '0;
    tx_ready[SIDE_EXP] = out_acc >= 128.0;
  end

  // Every stream beat is the beat of its frame that its index names, and a
  // frame's stream starts at beat 0 and has no gap
  int stream_next[int];

  always @(posedge clk) begin
    if (rst_n && in_stream.valid) begin
      frame_c f;
      int n;
      int id;
      if (!tag_frame.exists(int'(in_stream.tag)))
        $fatal(1, "stream beat with unknown tag %0d", in_stream.tag);
      id = tag_frame[int'(in_stream.tag)];
      f = frames[id];
      n = int'(in_stream.index);
      if (!stream_next.exists(id)) stream_next[id] = 0;
      if (n != stream_next[id] || n >= f.beats)
        $fatal(1, "frame %0d: stream beat %0d, want %0d (%0d received)", id, n, stream_next[id],
               f.beats);
      stream_next[id] = n + 1;
      for (int i = 0; i < KEEP_W; i++) begin
        if (n * KEEP_W + i < f.len && (!in_stream.beat.beat.keep[i] ||
            in_stream.beat.beat.data[i*8+:8] != f.received[n*KEEP_W+i]))
          $fatal(1, "frame %0d: stream beat %0d octet %0d wrong", id, n, i);
      end
      if (in_stream.beat.beat.last != ((n + 1) * KEEP_W >= f.len) ||
          in_stream.beat.addr != f.cells[n/BEATS_PER_CELL])
        $fatal(1, "frame %0d: stream beat %0d has last %0b, cell %0d", id, n,
               in_stream.beat.beat.last, in_stream.beat.addr);
      stream_beats++;
      checks++;
    end
  end

  // Handshakes, sampled at the clock edge
  always @(posedge clk) begin
    cycle++;
    wheel <= (wheel + 1) % WHEEL_LEN;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog at cycle %0d", cycle);

    for (int i = RD_LAT - 1; i > 0; i--) begin
      pipe_valid[i] <= pipe_valid[i-1];
      pipe_addr[i]  <= pipe_addr[i-1];
    end
    pipe_valid[0] <= rd_valid[SIDE_EXP] && rd_ready[SIDE_EXP];
    pipe_addr[0]  <= rd_req[SIDE_EXP].addr;

    if (rst_n && init_done) begin
      if (rd_valid[SIDE_PRE] || tx_valid[SIDE_PRE]) $fatal(1, "preemptable side active");

      if (rd_valid[SIDE_EXP] && rd_ready[SIDE_EXP]) begin
        int c;
        c = int'(rd_req[SIDE_EXP].addr);
        if (owner[c] < 0 || !frames[owner[c]].ct) begin
          $fatal(1, "read of cell %0d outside every cut-through frame (cycle %0d)", c, cycle);
        end
        if (written_at[c] < 0 || written_at[c] >= cycle)
          $fatal(1, "read of cell %0d before its write completed", c);
        if (rd_req[SIDE_EXP].fanout != FANOUT_W'(1) ||
            rd_req[SIDE_EXP].stream != stream_of(InPort, SIDE_EXP))
          $fatal(1, "read of cell %0d with wrong release fields", c);
        read_count[c]++;
        checks++;
      end

      if (tx_valid[SIDE_EXP] && !in_frame_out) begin
        frame_c f;
        f = frames[out_frames[0]];
        if (f.first_out < 0) f.first_out = cycle;
      end

      if (dut.u_adapter.g_ct.u_ct_reader.push) begin
        if (dut.u_adapter.g_ct.u_ct_reader.from_row) row_beats++;
        else win_beats++;
      end
      // A stream beat that finds the window empty while the last window beat
      // is still being read out
      if (dut.u_adapter.g_ct.u_ct_reader.take && dut.u_adapter.g_ct.u_ct_reader.win_pend_q
          && dut.u_adapter.g_ct.u_ct_reader.win_rd_q == dut.u_adapter.g_ct.u_ct_reader.win_in_q)
        win_meets++;
      if (dut.u_adapter.g_ct.u_ct_reader.ours && !dut.u_adapter.g_ct.u_ct_reader.take
          && !dut.u_adapter.g_ct.u_ct_reader.win_stop_q)
        win_stops++;

      if (in_frame_out && tx_ready[SIDE_EXP] && !tx_valid[SIDE_EXP]) begin
        underruns++;
        $display("%s: tvalid low in a frame in cycle %0d", TbName, cycle);
      end

      if (tx_valid[SIDE_EXP] && tx_ready[SIDE_EXP]) begin
        out_acc -= 128.0;
        in_frame_out = !tx_beat[SIDE_EXP].last;
        for (int i = 0; i < KEEP_W; i++) begin
          if (tx_beat[SIDE_EXP].keep[i]) out_bytes.push_back(tx_beat[SIDE_EXP].data[i*8+:8]);
        end
        if (tx_beat[SIDE_EXP].last) check_frame(tx_beat[SIDE_EXP].err);
      end

      if (pop != '0) begin
        if (queue.size() == 0 || pop != NUM_CLASSES'(1) << frames[queue[0]].cls)
          $fatal(1, "pop 0x%0h with no such head", pop);
        void'(queue.pop_front());
        void'(queue_visible.pop_front());
      end
    end
  end

  task automatic check_frame(logic tuser);
    frame_c f;
    int latency;
    if (out_frames.size() == 0) $fatal(1, "frame out with none claimed");
    f = frames[out_frames.pop_front()];
    if (out_bytes.size() != f.sent.size())
      $fatal(1, "frame %0d: %0d octets out, want %0d", f.id, out_bytes.size(), f.sent.size());
    foreach (f.sent[i]) begin
      if (out_bytes[i] != f.sent[i])
        $fatal(1, "frame %0d: octet %0d is %02h, want %02h", f.id, i, out_bytes[i], f.sent[i]);
    end
    if (tuser != f.stomp) $fatal(1, "frame %0d: tuser %0b, want %0b", f.id, tuser, f.stomp);
    if (f.first_out <= f.lead_cycle)
      $fatal(1, "frame %0d offered in cycle %0d, before the lead in %0d", f.id, f.first_out,
             f.lead_cycle);
    latency = f.first_out - f.first_in;
    if (f.claim_cycle == f.claim_due && latency > worst_latency) worst_latency = latency;
    if (f.claim_delay < 20 && f.claim_cycle == f.claim_due) begin
      int from = f.lead_cycle > f.claim_cycle ? f.lead_cycle : f.claim_cycle;
      if (f.first_out - from > worst_extra) worst_extra = f.first_out - from;
      if (latency_bound > 0 && latency > latency_bound)
        $fatal(1, "frame %0d: %0d cycles from the first beat in to the first beat out", f.id,
               latency);
    end
    out_bytes = {};
    checks++;
  endtask

  // Every cell of a finished cut-through frame read exactly once, so freed
  task automatic retire(frame_c f);
    foreach (f.cells[k]) begin
      if (f.ct && read_count[f.cells[k]] != 1)
        $fatal(1, "frame %0d cell %0d read %0d times", f.id, k, read_count[f.cells[k]]);
      owner[f.cells[k]] = -1;
      written_at[f.cells[k]] = -1;
      free_cells[f.cells[k][BANK_W-1:0]].push_back(int'(f.cells[k]));
      checks++;
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Sends the frames given, then waits for the port to finish them
  task automatic run(int ids[$], int gap, string name);
    int start = cycle;
    int lats = 0;
    underruns = 0;
    worst_latency = 0;
    worst_extra = 0;
    foreach (ids[i]) begin
      in_list.push_back(ids[i]);
      in_gap.push_back(gap);
    end
    while (in_list.size() > 0 || cur >= 0 || claim_due.size() > 0 || out_frames.size() > 0
           || queue.size() > 0 || wr_due.size() > 0 || dut.ct_claimed || !ct_idle) begin
      @(posedge clk);
      if (cycle - start > FrameTimeout * ids.size()) $fatal(1, "%s: timeout", name);
    end
    @(negedge clk);
    foreach (ids[i]) begin
      retire(frames[ids[i]]);
      if (frames[ids[i]].ct) done_frames++;
    end
    if (check_underrun && underruns != 0)
      $fatal(1, "%s: tvalid low %0d times in a frame with the sink at line rate", name, underruns);
    $display("%s: %s, %0d frames, worst latency %0d cycles (%0d after the later of claim and lead), claims held back %0d",
             TbName, name, ids.size(), worst_latency, worst_extra, claims_waited);
    claims_waited = 0;
  endtask

  task automatic set_speeds(bj_speed_e in_speed, bj_speed_e out_speed);
    in_rate = rate_of(in_speed);
    cfg.speed = out_speed;
    out_rate = rate_of(out_speed);
  endtask

  // One frame per allowed speed pair and several lengths
  task automatic speed_pairs();
    bj_speed_e pairs_in[$] = '{SPEED_25G, SPEED_25G, SPEED_10G, SPEED_2G5, SPEED_1G, SPEED_25G,
                               SPEED_10G, SPEED_25G, SPEED_2G5};
    bj_speed_e pairs_out[$] = '{SPEED_25G, SPEED_10G, SPEED_10G, SPEED_2G5, SPEED_1G, SPEED_1G,
                                SPEED_2G5, SPEED_2G5, SPEED_1G};
    int lens[$] = '{64, 65, 300, 1518};
    foreach (pairs_in[p]) begin
      int ids[$];
      set_speeds(pairs_in[p], pairs_out[p]);
      latency_bound = pairs_out[p] >= SPEED_10G ? LatencyTarget : 0;
      foreach (lens[i]) ids.push_back(make_frame(lens[i], 1'b1, EDIT_KEEP, 1'b0, 1'b0));
      run(ids, 40, $sformatf("pair %0d to %0d", pairs_in[p], pairs_out[p]));
    end
    latency_bound = 0;
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.speed = SPEED_25G;
    cfg.ct_enable = 1'b1;
    gate.open = '1;
    gate.hold = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) gate.ttc[c] = TTC_NEVER;
    ct_claim = '0;
    ct_prog = '0;
    ring_start = 1'b0;
    ring_tag = '0;
    ring_valid = 1'b0;
    ring_beat = '0;
    ring_replay = '0;
    head_valid = '0;
    head_desc = '0;
    rd_ready = '0;
    rd_rsp_valid = '0;
    rd_rsp_row = '0;
    tx_ready = '0;
    pipe_valid = '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owner[c] = -1;
      written_at[c] = -1;
      read_count[c] = 0;
      free_cells[c%NUM_BANKS].push_back(c);
    end

    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);
    init_done = 1'b1;
    wait_cycles(5);

    // Every speed pair, quiet banks
    speed_pairs();

    // Every speed pair with reads at the lane's own visits only
    spare_pct = 0;
    speed_pairs();
    spare_pct = 100;

    // Every speed pair with spare visits at 50 % and writes waiting up to 20 cycles
    spare_pct = 50;
    wr_wait_max = 20;
    speed_pairs();
    spare_pct = 100;
    wr_wait_max = 10;

    // Frames at equal speeds pass wholly through the window, and their cells
    // are still read once each, so freed
    begin
      bj_speed_e speeds[$] = '{SPEED_1G, SPEED_25G};
      foreach (speeds[s]) begin
        int ids[$];
        ids = {};
        set_speeds(speeds[s], speeds[s]);
        for (int i = 0; i < 6; i++) ids.push_back(make_frame(64 + 37 * i, 1'b1, EDIT_KEEP, 0, 0));
        ids.push_back(make_frame(1518, 1'b1, EDIT_KEEP, 0, 0));
        ids.push_back(make_frame(9216, 1'b1, EDIT_KEEP, 0, 0));
        row_beats = 0;
        win_beats = 0;
        win_stops = 0;
        run(ids, 300, $sformatf("window only at speed %0d", speeds[s]));
        if (row_beats != 0 || win_beats == 0 || win_stops != 0)
          $fatal(1, "equal speeds: %0d beats from rows, %0d from the window, %0d stops",
                 row_beats, win_beats, win_stops);
      end
    end

    // A slower egress fills the window, and the rest of a long frame comes
    // from the banks
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_1G);
      ids.push_back(make_frame(1518, 1'b1, EDIT_KEEP, 0, 0));
      ids.push_back(make_frame(3000, 1'b1, EDIT_PUSH, 0, 1));
      row_beats = 0;
      win_beats = 0;
      win_stops = 0;
      run(ids, 5000, "window full at 25 to 1 Gb/s");
      if (row_beats == 0 || win_beats < CT_WINDOW_BEATS || win_stops != 2)
        $fatal(1, "25 to 1 Gb/s: %0d beats from rows, %0d from the window, %0d stops",
               row_beats, win_beats, win_stops);
    end

    // Late claims at 25 Gb/s, up to 48 beats after the first: the replay starts
    // far behind the ingress and catches up
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      for (int i = 0; i < 4; i++)
        ids.push_back(make_frame(2000, 1'b1, EDIT_KEEP, 0, 0, 20 + 18 * i));
      row_beats = 0;
      win_beats = 0;
      run(ids, 40, "late claims at 25 Gb/s");
      if (row_beats != 0)
        $fatal(1, "late claims: %0d beats from rows, want all from the window", row_beats);
    end

    // A sink that takes a beat in every cycle drains the window faster than
    // the stream fills it, so stream beats arrive while the last window beat
    // is still on its way to the output. tvalid may drop in such frames.
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      out_rate = 128.0;
      for (int i = 0; i < 6; i++) ids.push_back(make_frame(300 + 211 * i, 1'b1, EDIT_KEEP, 0, 0));
      win_meets = 0;
      check_underrun = 0;
      run(ids, 40, "fast sink at 25 Gb/s");
      check_underrun = 1;
      $display("%s: %0d stream beats met a window read in flight", TbName, win_meets);
      if (win_meets == 0) $fatal(1, "fast sink: no stream beat met a window read in flight");
    end

    // A long run at 25 Gb/s, the reader on the banks
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      for (int i = 0; i < 12; i++)
        ids.push_back(make_frame($urandom_range(64, 9216), 1'b1, EDIT_KEEP, 0, 0));
      row_beats = 0;
      win_beats = 0;
      run(ids, 30, "long frames at 25 Gb/s");
      $display("%s: 25 Gb/s beats from rows %0d, from the window %0d", TbName, row_beats,
               win_beats);
    end

    // Runts, FCS errors after the start, receive errors and an oversize SDU
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      ids.push_back(make_frame(40, 1'b1, EDIT_KEEP, 1'b1, 1'b0, 4));
      ids.push_back(make_frame(1000, 1'b1, EDIT_KEEP, 1'b0, 1'b1));
      ids.push_back(make_frame(33, 1'b1, EDIT_KEEP, 1'b1, 1'b0, 4));
      ids.push_back(make_frame(700, 1'b1, EDIT_KEEP, 1'b1, 1'b0));
      ids.push_back(make_frame(1518, 1'b1, EDIT_KEEP, 1'b0, 1'b0, 12, 1500));
      ids.push_back(make_frame(1500, 1'b1, EDIT_KEEP, 1'b0, 1'b0, 12, 1500));
      run(ids, 40, "stomped frames at 25 Gb/s");
      set_speeds(SPEED_1G, SPEED_1G);
      ids = {};
      ids.push_back(make_frame(50, 1'b1, EDIT_KEEP, 1'b1, 1'b0, 4));
      ids.push_back(make_frame(200, 1'b1, EDIT_KEEP, 1'b0, 1'b1));
      run(ids, 40, "stomped frames at 1 Gb/s");
    end

    // Egress edits, good and bad, at two speeds
    begin
      bj_edit_e edits[$] = '{EDIT_PUSH, EDIT_POP, EDIT_REWRITE};
      bj_speed_e speeds[$] = '{SPEED_25G, SPEED_10G, SPEED_1G};
      foreach (speeds[s]) begin
        int ids[$];
        ids = {};
        set_speeds(speeds[s], speeds[s]);
        foreach (edits[e]) begin
          ids.push_back(make_frame(64, 1'b1, edits[e], 0, 0));
          ids.push_back(make_frame(67, 1'b1, edits[e], 0, 0));
          ids.push_back(make_frame(77, 1'b1, edits[e], 0, 0));
          ids.push_back(make_frame(1517, 1'b1, edits[e], 0, 0));
          ids.push_back(make_frame(300, 1'b1, edits[e], 0, 1));
          ids.push_back(make_frame(45, 1'b1, edits[e], 1, 0, 4));
        end
        run(ids, 40, $sformatf("edits at speed %0d", speeds[s]));
      end
    end

    // Tagged runts of 17 to 20 octets whose tag is popped leave in one beat
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      for (int len = 17; len <= 20; len++) begin
        ids.push_back(make_frame(len, 1'b1, EDIT_POP, 1'b0, 1'b0, 4));
      end
      run(ids, 40, "one-beat runts at 25 Gb/s");
    end

    // The frame has left the record before the claim: read from the banks
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      ids.push_back(make_frame(200, 1'b1, EDIT_KEEP, 0, 0, 120));
      ids.push_back(make_frame(130, 1'b0, EDIT_KEEP, 0, 0));
      ids.push_back(make_frame(600, 1'b1, EDIT_KEEP, 0, 1, 300));
      ids.push_back(make_frame(64, 1'b0, EDIT_KEEP, 0, 0));
      ids.push_back(make_frame(64, 1'b1, EDIT_PUSH, 0, 0, 200));
      ids.push_back(make_frame(90, 1'b0, EDIT_KEEP, 0, 0));
      check_underrun = 0;
      run(ids, 4, "claims after the frame left the record");
      check_underrun = 1;
    end

    // The record shows done a few cycles after the last beat
    begin
      int ids[$];
      done_delay = 3;
      set_speeds(SPEED_10G, SPEED_10G);
      ids.push_back(make_frame(64, 1'b1, EDIT_KEEP, 0, 1));
      ids.push_back(make_frame(500, 1'b1, EDIT_KEEP, 0, 0));
      run(ids, 40, "late done");
      done_delay = 0;
    end

    // Random frames and pauses of the ingress, bounded as the receive side is
    begin
      int ids[$];
      set_speeds(SPEED_25G, SPEED_25G);
      stall_pct = 2;
      stall_len = 30;
      for (int i = 0; i < 20; i++)
        ids.push_back(make_frame($urandom_range(64, 2000), 1'b1, bj_edit_e'($urandom_range(0, 3)),
                                 $urandom_range(0, 9) == 0, $urandom_range(0, 9) == 0));
      run(ids, 40, "random frames with ingress pauses");
      stall_pct = 0;
    end

    if (done_frames == 0) $fatal(1, "no cut-through frame checked");
    $display("PASS %s (%0d frames, %0d checks)", TbName, done_frames, checks);
    $finish;
  end

endmodule
