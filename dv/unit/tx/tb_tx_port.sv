// Unit test of the transmit port and the management gearbox against a frame model

`timescale 1ns / 1ps

module tb_tx_port;
  import bj_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int MaxExpressDelay = 8;
  localparam int RandomFrames = 1500;
  localparam int GearboxFrames = 400;
  localparam int MaxOutstanding = 14;
  localparam int ThroughputFrames = 241;
  // Two prefetched heads per class, and one started whose first beat is not out yet
  localparam int MaxPopped = 3;
  localparam real BitsPerCycle = 78.125;

  class frame_c;
    int id;
    int cls;
    int side;
    int pop_cycle;
    byte unsigned received[$];
    byte unsigned sent[$];
    bj_cell_t cells[$];
    bj_desc_t desc;
    bj_host_tx_sb_t sb;
    bit err;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  bj_port_cfg_t cfg;
  logic hold;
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
  logic [NUM_SIDES-1:0] sink_ready;
  logic [NUM_SIDES-1:0] gb_ready;
  logic [NUM_SIDES-1:0] gb_valid;
  bj_beat_t [NUM_SIDES-1:0] tx_beat;
  bj_host_tx_sb_t [NUM_SIDES-1:0] tx_host;
  logic exp_eligible;
  logic [NUM_SIDES-1:0] tx_frame;
  logic gb_mode;
  logic mgmt_tvalid;
  logic mgmt_tready;
  logic [MGMT_DATA_W-1:0] mgmt_tdata;
  logic [MGMT_KEEP_W-1:0] mgmt_tkeep;
  logic mgmt_tlast;
  logic mgmt_tuser;
  bj_host_tx_sb_t mgmt_sb;

  // Buffer and queue models
  bj_cell_row_t mem[NUM_CELLS];
  int read_count[NUM_CELLS];
  int owner[NUM_CELLS];
  int free_cells[$];
  frame_c frames[int];
  int queue[NUM_CLASSES][$];
  int popped[NUM_CLASSES][$];
  int head_gap[NUM_CLASSES];
  int preempt_change[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] preempt_prev;
  int grant_wait[NUM_SIDES];
  int side_q[NUM_SIDES][$];
  int retire_id[$];
  int retire_due[$];
  int retire_side[$];
  int gb_list[NUM_SIDES][$];
  int start_log[NUM_SIDES][$];
  int pos[NUM_SIDES];
  bit started[NUM_SIDES];
  logic [NUM_SIDES-1:0][RD_LAT-1:0] pipe_valid;
  bj_cell_t pipe_addr[NUM_SIDES][RD_LAT];

  // Test knobs
  int rd_ready_pct = 70;
  int sink_ready_pct = 75;
  int mgmt_ready_pct = 75;
  bit [NUM_SIDES-1:0] stall_side = '0;
  bit rate_check = 1'b0;
  bit late_refill = 1'b0;
  bit bounded_grant = 1'b0;

  // Throughput measurement
  bit tp_active = 1'b0;
  int tp_side = 0;
  int tp_start[$];
  int tp_len[$];

  // Results
  int checks = 0;
  int cycle = 0;
  int next_id = 0;
  int frames_done = 0;
  int gb_frames = 0;
  int worst_delay = 0;
  int delays = 0;
  int delay_hist[MaxExpressDelay+1];
  int pre_beats_in_hold = 0;
  int edits_done[4];
  int rate_frames = 0;
  real worst_rate = 1.0;
  int first_cycle[NUM_SIDES];
  int beat_count[NUM_SIDES];

  // Monitor state
  logic elig_prev = 1'b0;
  bit delay_wait = 1'b0;
  int delay_start = 0;
  logic hold_prev = 1'b0;
  logic [NUM_SIDES-1:0] wait_prev = '0;
  bj_beat_t [NUM_SIDES-1:0] beat_prev;
  logic [NUM_SIDES-1:0] valid_prev = '0;
  bit gb_in_frame = 1'b0;
  bit gb_both = 1'b0;
  bj_host_tx_sb_t gb_sb;
  byte unsigned gb_bytes[$];
  logic gb_wait_prev = 1'b0;
  logic [MGMT_DATA_W+MGMT_KEEP_W+1:0] gb_prev;
  logic [MGMT_DATA_W+MGMT_KEEP_W+1:0] gb_now;

  // Gearbox driven directly, for two frames offered together
  logic [NUM_SIDES-1:0] gd_valid = '0;
  logic [NUM_SIDES-1:0] gd_ready;
  bj_beat_t [NUM_SIDES-1:0] gd_beat;
  bj_host_tx_sb_t [NUM_SIDES-1:0] gd_host;
  logic gd_tvalid;
  logic [MGMT_DATA_W-1:0] gd_tdata;
  logic [MGMT_KEEP_W-1:0] gd_tkeep;
  logic gd_tlast;
  logic gd_tuser;
  bj_host_tx_sb_t gd_sb;
  logic [MGMT_DATA_W+MGMT_KEEP_W+1:0] gd_seen[$];
  bj_host_tx_sb_t gd_sb_seen[$];

  always #1 clk = ~clk;

  bj_tx_port #(
      .PORT(MGMT_PORT)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .cfg_i           (cfg),
      .hold_i          (hold),
      .hold_req_o      (hold_req),
      .preempt_active_i(1'b1),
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
      .tx_frame_o      (tx_frame)
  );

  assign gb_valid = gb_mode ? tx_valid : '0;
  assign tx_ready = gb_mode ? gb_ready : sink_ready & ~stall_side;

  bj_tx_gearbox u_gearbox (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .tx_valid_i   (gb_valid),
      .tx_ready_o   (gb_ready),
      .tx_beat_i    (tx_beat),
      .tx_host_i    (tx_host),
      .mgmt_tvalid_o(mgmt_tvalid),
      .mgmt_tready_i(mgmt_tready),
      .mgmt_tdata_o (mgmt_tdata),
      .mgmt_tkeep_o (mgmt_tkeep),
      .mgmt_tlast_o (mgmt_tlast),
      .mgmt_tuser_o (mgmt_tuser),
      .mgmt_sb_o    (mgmt_sb)
  );

  bj_tx_gearbox u_gearbox_direct (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .tx_valid_i   (gd_valid),
      .tx_ready_o   (gd_ready),
      .tx_beat_i    (gd_beat),
      .tx_host_i    (gd_host),
      .mgmt_tvalid_o(gd_tvalid),
      .mgmt_tready_i(1'b1),
      .mgmt_tdata_o (gd_tdata),
      .mgmt_tkeep_o (gd_tkeep),
      .mgmt_tlast_o (gd_tlast),
      .mgmt_tuser_o (gd_tuser),
      .mgmt_sb_o    (gd_sb)
  );

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SIDES; s++) if (gd_valid[s] && gd_ready[s]) gd_valid[s] <= 1'b0;
    if (gd_tvalid) begin
      gd_seen.push_back({gd_tdata, gd_tkeep, gd_tlast, gd_tuser});
      gd_sb_seen.push_back(gd_sb);
    end
  end

  // Both sides offer a one-beat frame in the same cycle, express goes first
  task automatic gearbox_both();
    logic [MGMT_DATA_W+MGMT_KEEP_W+1:0] want[3];
    bj_host_tx_sb_t want_sb[3];
    for (int s = 0; s < NUM_SIDES; s++) begin
      gd_beat[s].data = {4{32'($urandom)}};
      gd_host[s] = {16'($urandom), 32'($urandom), 32'($urandom), 9'($urandom)};
    end
    gd_beat[SIDE_EXP].keep = 16'hFFFF;
    gd_beat[SIDE_EXP].last = 1'b1;
    gd_beat[SIDE_EXP].err = 1'b0;
    gd_beat[SIDE_PRE].keep = 16'h003F;
    gd_beat[SIDE_PRE].last = 1'b1;
    gd_beat[SIDE_PRE].err = 1'b1;
    want[0] = {gd_beat[SIDE_EXP].data[63:0], 8'hFF, 1'b0, 1'b0};
    want[1] = {gd_beat[SIDE_EXP].data[127:64], 8'hFF, 1'b1, 1'b0};
    want[2] = {gd_beat[SIDE_PRE].data[63:0], 8'h3F, 1'b1, 1'b1};
    want_sb = '{gd_host[SIDE_EXP], gd_host[SIDE_EXP], gd_host[SIDE_PRE]};
    gd_seen = {};
    gd_sb_seen = {};
    gd_valid <= '1;
    wait_cycles(10);
    if (gd_seen.size() != 3) $fatal(1, "gearbox sent %0d beats, want 3", gd_seen.size());
    for (int i = 0; i < 3; i++) begin
      if (gd_seen[i] != want[i] || gd_sb_seen[i] != want_sb[i])
        $fatal(1, "gearbox beat %0d wrong with both sides waiting", i);
      checks++;
    end
  endtask

  // Frame model
  function automatic logic [31:0] crc_of(const ref byte unsigned octets[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (octets[i]) begin
      crc = crc ^ {24'd0, octets[i]};
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic void append_fcs(ref byte unsigned octets[$]);
    logic [31:0] fcs = crc_of(octets);
    for (int i = 0; i < 4; i++) octets.push_back(fcs[i*8+:8]);
  endfunction

  function automatic void model_edit(frame_c f);
    byte unsigned body[$];
    logic [15:0] tci;
    body = f.received[0:f.received.size()-5];
    tci = {f.desc.pcp, 1'b0, f.desc.vid};
    f.sent = {};
    case (f.desc.edit)
      EDIT_KEEP: f.sent = f.received;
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
        while (f.sent.size() < PAD_OCTETS) f.sent.push_back(8'h00);
      end
      default: begin
        f.sent = body;
        f.sent[14] = {f.sent[14][7:4], f.desc.vid[11:8]};
        f.sent[15] = f.desc.vid[7:0];
      end
    endcase
    if (f.desc.edit != EDIT_KEEP) append_fcs(f.sent);
  endfunction

  function automatic bj_cell_t junk_cell();
    return bj_cell_t'($urandom_range(NUM_CELLS - 1, 0));
  endfunction

  function automatic bit first_beat_of(frame_c f, bj_beat_t b);
    for (int i = 0; i < KEEP_W; i++) begin
      if (!b.keep[i] || b.data[i*8+:8] != f.sent[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Build a frame: kind 0 untagged, 1 priority-tagged, 2 VID-tagged
  function automatic int make_frame(int cls, int kind, int len, bj_edit_e edit, bit err);
    frame_c f = new;
    int ncells;
    bj_ts_t ts;
    f.id  = next_id++;
    f.cls = cls;
    f.err = err;
    for (int i = 0; i < len - 4; i++) f.received.push_back(8'($urandom));
    if (kind != 0) begin
      f.received[12] = 8'h81;
      f.received[13] = 8'h00;
      if (kind == 1) begin
        f.received[14][3:0] = 4'h0;
        f.received[15] = 8'h00;
      end else if ({f.received[14][3:0], f.received[15]} == 12'h000) begin
        f.received[15] = 8'h01;
      end
    end else if (f.received[12] == 8'h81 && f.received[13] == 8'h00) begin
      f.received[13] = 8'h01;
    end
    append_fcs(f.received);
    ncells = (len + CELL_OCTETS - 1) / CELL_OCTETS;
    for (int k = 0; k < ncells; k++) begin
      int pick = $urandom_range(free_cells.size() - 1, 0);
      f.cells.push_back(bj_cell_t'(free_cells[pick]));
      free_cells.delete(pick);
      owner[f.cells[k]] = f.id;
      read_count[f.cells[k]] = 0;
    end
    ts = {16'($urandom), 32'($urandom), 32'($urandom)};
    for (int k = 0; k < ncells; k++) begin
      bj_cell_row_t row;
      row.data = {16{32'($urandom)}};
      for (int i = 0; i < CELL_OCTETS && k * CELL_OCTETS + i < len; i++) begin
        row.data[i*8+:8] = f.received[k*CELL_OCTETS+i];
      end
      row.count = CELL_COUNT_W'(len - k * CELL_OCTETS > CELL_OCTETS ? CELL_OCTETS
                                                                     : len - k * CELL_OCTETS);
      row.first = k == 0;
      row.last = k == ncells - 1;
      row.err = k == 0 ? err : 1'($urandom);
      row.ts = k == 0 ? ts : {16'($urandom), 32'($urandom), 32'($urandom)};
      row.next1 = k + 1 < ncells ? f.cells[k+1] : junk_cell();
      row.next2 = k + 2 < ncells ? f.cells[k+2] : junk_cell();
      mem[f.cells[k]] = row;
    end
    f.desc = '0;
    f.desc.head = f.cells[0];
    f.desc.second = ncells > 1 ? f.cells[1] : junk_cell();
    f.desc.len = LEN_W'(len);
    f.desc.cells = FRAME_CELLS_W'(ncells);
    f.desc.fanout = FANOUT_W'($urandom_range(3, 1));
    f.desc.stream = STREAM_W'($urandom_range(NUM_STREAMS - 1, 0));
    f.desc.tag = TAG_W'($urandom);
    f.desc.qclass = CLASS_W'(cls);
    f.desc.aclass = CLASS_W'($urandom);
    f.desc.edit = edit;
    f.desc.vid = VID_W'($urandom_range(4095, 1));
    f.desc.pcp = PCP_W'($urandom);
    f.desc.reason = bj_reason_e'($urandom_range(2, 0));
    f.sb.ts = ts;
    f.sb.port = PORT_W'(f.desc.stream >> 1);
    f.sb.tclass = CLASS_W'(cls);
    f.sb.reason = f.desc.reason;
    model_edit(f);
    frames[f.id] = f;
    return f.id;
  endfunction

  task automatic enqueue(int cls, int kind, int len, bj_edit_e edit, bit err = 1'b0);
    int id = make_frame(cls, kind, len, edit, err);
    queue[cls].push_back(id);
  endtask

  function automatic int random_len();
    int r = $urandom_range(99, 0);
    if (r < 2) return $urandom_range(MAX_FRAME_OCTETS, 9000);
    if (r < 30) return $urandom_range(80, 64);
    if (r < 50) return $urandom_range(140, 100);
    return $urandom_range(1518, 64);
  endfunction

  task automatic enqueue_random(int cls);
    int kind = $urandom_range(2, 0);
    bj_edit_e edit;
    case (kind)
      0: edit = $urandom_range(1, 0) ? EDIT_PUSH : EDIT_KEEP;
      1: edit = bj_edit_e'($urandom_range(3, 0));
      default: edit = $urandom_range(1, 0) ? EDIT_POP : EDIT_KEEP;
    endcase
    if (kind == 1 && edit == EDIT_PUSH) edit = EDIT_REWRITE;
    enqueue(cls, kind, random_len(), edit, $urandom_range(29, 0) == 0);
  endtask

  function automatic int outstanding();
    int n = side_q[0].size() + side_q[1].size() + retire_id.size();
    for (int c = 0; c < NUM_CLASSES; c++) n += queue[c].size() + popped[c].size();
    return n;
  endfunction

  task automatic wait_idle();
    while (outstanding() != 0) @(posedge clk);
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // A trailing cell that holds only the old FCS may still be read after the
  // last beat, so the read counts are checked when the side starts its next
  // frame, or after a long wait
  task automatic finish_frame(int s);
    frame_c f = frames[side_q[s][0]];
    edits_done[f.desc.edit]++;
    void'(side_q[s].pop_front());
    pos[s] = 0;
    started[s] = 1'b0;
    frames_done++;
    retire_id.push_back(f.id);
    retire_due.push_back(cycle + 1000);
    retire_side.push_back(s);
  endtask

  task automatic retire_frames();
    int i = 0;
    while (i < retire_id.size()) begin
      if (retire_due[i] <= cycle) begin
        frame_c f = frames[retire_id[i]];
        foreach (f.cells[k]) begin
          if (read_count[f.cells[k]] != 1)
            $fatal(1, "frame %0d cell %0d read %0d times", f.id, k, read_count[f.cells[k]]);
          owner[f.cells[k]] = -1;
          free_cells.push_back(int'(f.cells[k]));
          checks++;
        end
        frames.delete(f.id);
        retire_id.delete(i);
        retire_due.delete(i);
        retire_side.delete(i);
      end else begin
        i++;
      end
    end
  endtask

  // Buffer, queue and sink models, and the checks
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog at cycle %0d", cycle);

    if (rst_n) begin
      if (!init_done && (rd_valid != '0 || tx_valid != '0 || pop != '0 || mgmt_tvalid))
        $fatal(1, "activity before init_done");

      // Hold request is hold registered
      if (hold_req !== hold_prev) $fatal(1, "hold_req_o is not hold_i registered");
      hold_prev = hold;

      // Reads
      for (int s = 0; s < NUM_SIDES; s++) begin
        for (int i = RD_LAT - 1; i > 0; i--) begin
          pipe_valid[s][i] = pipe_valid[s][i-1];
          pipe_addr[s][i]  = pipe_addr[s][i-1];
        end
        pipe_valid[s][0] = rd_valid[s] && rd_ready[s];
        pipe_addr[s][0]  = rd_req[s].addr;
        if (rd_valid[s] && rd_ready[s]) begin
          automatic int o = owner[rd_req[s].addr];
          if (o < 0) $fatal(1, "side %0d read cell %0h outside any frame", s, rd_req[s].addr);
          if (!frames.exists(o)) $fatal(1, "read of a retired frame's cell");
          read_count[rd_req[s].addr]++;
          if (read_count[rd_req[s].addr] > 1)
            $fatal(1, "cell %0h of frame %0d read twice", rd_req[s].addr, o);
          if (rd_req[s].fanout != frames[o].desc.fanout || rd_req[s].stream != frames[o].desc.stream
              || rd_req[s].aclass != frames[o].desc.aclass)
            $fatal(1, "read request fields differ from the descriptor of frame %0d", o);
          checks++;
        end
        rd_rsp_valid[s] <= pipe_valid[s][RD_LAT-1];
        rd_rsp_row[s]   <= pipe_valid[s][RD_LAT-1] ? mem[pipe_addr[s][RD_LAT-1]] : 'x;
      end

      // Pops
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (pop[c]) begin
          automatic int id;
          if (!head_valid[c] || queue[c].size() == 0) $fatal(1, "pop of class %0d without head", c);
          if (popped[c].size() >= MaxPopped) $fatal(1, "class %0d popped past its entries", c);
          id = queue[c].pop_front();
          frames[id].pop_cycle = cycle;
          popped[c].push_back(id);
          if (!late_refill) head_gap[c] = $urandom_range(2, 0);
          else if ($urandom_range(7, 0) != 0) head_gap[c] = 3;
          else head_gap[c] = $urandom_range(8, 4);
          checks++;
        end
      end

      // Class status changes, for the side check at the start
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (cfg.preempt[c] !== preempt_prev[c]) preempt_change[c] = cycle;
      end
      preempt_prev = cfg.preempt;

      // Frame starts: the first beat tells which class front went
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (tx_valid[s] && !valid_prev[s] && pos[s] == 0 && !tx_frame[s])
          $fatal(1, "side %0d first beat offered without tx_frame_o", s);
        if (tx_frame[s]) begin
          automatic frame_c f;
          automatic int cls = -1;
          automatic int hits = 0;
          if (!tx_valid[s] || side_q[s].size() != 0 || pos[s] != 0 || started[s])
            $fatal(1, "side %0d tx_frame_o without a new first beat", s);
          for (int c = 0; c < NUM_CLASSES; c++) begin
            if (popped[c].size() != 0 && first_beat_of(frames[popped[c][0]], tx_beat[s])) begin
              cls = c;
              hits++;
            end
          end
          if (hits != 1) $fatal(1, "side %0d first beat matches %0d class fronts", s, hits);
          f = frames[popped[cls].pop_front()];
          f.side = s;
          side_q[s].push_back(f.id);
          if (gb_mode) gb_list[s].push_back(f.id);
          if (preempt_change[cls] < f.pop_cycle && int'(cfg.preempt[cls]) != s)
            $fatal(1, "class %0d started on side %0d", cls, s);
          if (tp_active && s == tp_side) begin
            tp_start.push_back(cycle);
            tp_len.push_back(f.sent.size());
          end
          checks++;
          if (side_q[1-s].size() != 0 && started[1-s] && frames[side_q[1-s][0]].cls == f.cls)
            $fatal(1, "class %0d in progress on both sides", f.cls);
          if (s == SIDE_PRE && hold_req) $fatal(1, "preemptable frame started under hold");
          started[s] = 1'b1;
          start_log[s].push_back(f.cls);
          foreach (retire_side[i]) if (retire_side[i] == s) retire_due[i] = cycle;
          checks++;
        end
      end

      // Express delay
      if (exp_eligible && !elig_prev) begin
        delay_wait  = 1'b1;
        delay_start = cycle;
      end
      if (tx_frame[SIDE_EXP]) begin
        automatic int d = cycle - delay_start;
        if (!delay_wait) $fatal(1, "express frame started without eligibility");
        if (d > MaxExpressDelay) $fatal(1, "express delay %0d cycles", d);
        if (d > worst_delay) worst_delay = d;
        delay_hist[d]++;
        delays++;
        delay_wait = 1'b0;
        checks++;
      end
      elig_prev = exp_eligible;

      // Transmit beats
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (wait_prev[s] && (!tx_valid[s] || tx_beat[s] != beat_prev[s]))
          $fatal(1, "side %0d beat changed while waiting", s);
        if (s == SIDE_PRE && tx_valid[s] && hold_req && started[s]) pre_beats_in_hold++;
        if (tx_valid[s] && tx_ready[s]) begin
          automatic frame_c f;
          automatic int n = 0;
          automatic bit want_last;
          if (side_q[s].size() == 0 || !started[s]) $fatal(1, "side %0d beat without a frame", s);
          f = frames[side_q[s][0]];
          for (int i = 0; i < KEEP_W; i++) begin
            if (tx_beat[s].keep[i]) begin
              if (i != n) $fatal(1, "side %0d keep %04h not contiguous", s, tx_beat[s].keep);
              if (pos[s] + i >= f.sent.size())
                $fatal(1, "frame %0d longer than %0d octets", f.id, f.sent.size());
              if (tx_beat[s].data[i*8+:8] != f.sent[pos[s]+i])
                $fatal(
                    1,
                    "frame %0d (edit %0d, len %0d) octet %0d: got %02h, want %02h",
                    f.id,
                    f.desc.edit,
                    f.desc.len,
                    pos[s] + i,
                    tx_beat[s].data[i*8+:8],
                    f.sent[pos[s]+i]
                );
              n++;
            end
          end
          want_last = pos[s] + n == f.sent.size();
          if (n == 0) $fatal(1, "side %0d empty beat", s);
          if (tx_beat[s].last != want_last)
            $fatal(1, "frame %0d last at %0d of %0d", f.id, pos[s] + n, f.sent.size());
          if (!want_last && n != KEEP_W) $fatal(1, "partial beat before last");
          if (tx_beat[s].err != (want_last && f.err)) $fatal(1, "frame %0d tuser wrong", f.id);
          if (tx_host[s] != f.sb) $fatal(1, "frame %0d host sideband wrong", f.id);
          if (pos[s] == 0) begin
            first_cycle[s] = cycle;
            beat_count[s]  = 0;
          end
          beat_count[s]++;
          pos[s] += n;
          checks++;

          // A 25 Gb/s side needs a beat every 1.64 cycles
          if (want_last && rate_check && beat_count[s] >= 16) begin
            automatic real rate = real'(beat_count[s]) / real'(cycle - first_cycle[s] + 1);
            if (rate < 1.0 / 1.64) $fatal(1, "side %0d ran dry: %0.2f beats per cycle", s, rate);
            if (rate < worst_rate) worst_rate = rate;
            rate_frames++;
            checks++;
          end
          if (want_last) finish_frame(s);
        end
        wait_prev[s]  = tx_valid[s] && !tx_ready[s];
        beat_prev[s]  = tx_beat[s];
        valid_prev[s] = tx_valid[s];
      end

      // Gearbox
      gb_now = {mgmt_tdata, mgmt_tkeep, mgmt_tlast, mgmt_tuser};
      if (gb_wait_prev && (!mgmt_tvalid || gb_prev != gb_now))
        $fatal(1, "gearbox beat changed while waiting");
      if (!gb_mode && mgmt_tvalid) $fatal(1, "gearbox valid outside its phase");
      if (mgmt_tvalid) begin
        if (!gb_in_frame) begin
          gb_in_frame = 1'b1;
          gb_both = tx_valid[SIDE_EXP] && tx_valid[SIDE_PRE];
          gb_sb = mgmt_sb;
          gb_bytes = {};
        end else if (mgmt_sb != gb_sb) begin
          $fatal(1, "gearbox sideband changed within a frame");
        end
      end
      if (mgmt_tvalid && mgmt_tready) begin
        automatic int n = 0;
        for (int i = 0; i < MGMT_KEEP_W; i++) begin
          if (mgmt_tkeep[i]) begin
            if (i != n) $fatal(1, "gearbox keep not contiguous");
            gb_bytes.push_back(mgmt_tdata[i*8+:8]);
            n++;
          end
        end
        if (n == 0 || (!mgmt_tlast && n != MGMT_KEEP_W)) $fatal(1, "gearbox partial beat");
        if (mgmt_tlast) begin
          automatic int side = -1;
          for (int s = 0; s < NUM_SIDES && side < 0; s++) begin
            if (gb_list[s].size() != 0 && frames[gb_list[s][0]].sent == gb_bytes) side = s;
          end
          if (side < 0) $fatal(1, "gearbox frame matches neither side's next frame");
          if (side == SIDE_PRE && gb_both) $fatal(1, "gearbox took the preemptable side first");
          if (gb_sb != frames[gb_list[side][0]].sb) $fatal(1, "gearbox sideband wrong");
          if (mgmt_tuser != frames[gb_list[side][0]].err) $fatal(1, "gearbox tuser wrong");
          void'(gb_list[side].pop_front());
          gb_in_frame = 1'b0;
          gb_frames++;
          checks++;
        end
      end
      gb_wait_prev = mgmt_tvalid && !mgmt_tready;
      retire_frames();
      gb_prev = gb_now;
    end

    // Queue heads, refilled after a random gap
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (head_gap[c] > 0) head_gap[c]--;
      head_valid[c] <= queue[c].size() != 0 && head_gap[c] == 0;
      head_desc[c]  <= queue[c].size() != 0 ? frames[queue[c][0]].desc : bj_desc_t'('x);
    end

    // Grants: each cycle at random, or after 0-2 cycles per request
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (rd_valid[s] && rd_ready[s]) grant_wait[s] = $urandom_range(2, 0);
      else if (rd_valid[s] && grant_wait[s] > 0) grant_wait[s]--;
      if (bounded_grant) rd_ready[s] <= grant_wait[s] == 0;
      else rd_ready[s] <= $urandom_range(99, 0) < rd_ready_pct;
      sink_ready[s] <= $urandom_range(99, 0) < sink_ready_pct;
    end
    mgmt_tready <= $urandom_range(99, 0) < mgmt_ready_pct;
  end

  // Traffic with class status changes and short holds
  task automatic random_traffic(int count, bit changes);
    int sent = 0;
    int next_change = cycle + 300;
    while (sent < count) begin
      if (outstanding() < MaxOutstanding && $urandom_range(3, 0) == 0) begin
        enqueue_random($urandom_range(NUM_CLASSES - 1, 0));
        sent++;
      end
      if (changes && cycle >= next_change) begin
        cfg.preempt[$urandom_range(NUM_CLASSES-1, 0)] <= $urandom;
        hold <= $urandom_range(3, 0) == 0;
        next_change = cycle + $urandom_range(700, 100);
      end
      @(posedge clk);
    end
    hold <= 1'b0;
    wait_idle();
  endtask

  // Back-to-back frames of one class against the 25 Gb/s wire time, with 20
  // octets of preamble and gap per frame. Length 0 asks for IMIX.
  task automatic throughput(int cls, int len);
    int lens[$];
    int s = int'(cfg.preempt[cls]);
    real cycles;
    real wire_time = 0.0;
    string side_name;
    string mix_name;
    while (lens.size() < ThroughputFrames) begin
      if (len != 0) begin
        lens.push_back(len);
      end else begin
        int block[$];
        for (int i = 0; i < 7; i++) block.push_back(64);
        for (int i = 0; i < 4; i++) block.push_back(594);
        block.push_back(1518);
        block.shuffle();
        lens = {lens, block};
      end
    end
    tp_start = {};
    tp_len = {};
    tp_side = s;
    tp_active = 1'b1;
    for (int i = 0; i < ThroughputFrames; i++) enqueue(cls, 0, lens[i], EDIT_KEEP);
    wait_idle();
    tp_active = 1'b0;
    if (tp_start.size() != ThroughputFrames) $fatal(1, "throughput run lost frames");
    for (int i = 0; i + 1 < ThroughputFrames; i++) begin
      if (tp_len[i] != lens[i]) $fatal(1, "throughput frame %0d out of order", i);
      wire_time += real'(tp_len[i] + 20) * 8.0 / BitsPerCycle;
    end
    cycles = real'(tp_start[ThroughputFrames-1] - tp_start[0]);
    side_name = s == SIDE_EXP ? "express" : "preemptable";
    mix_name = len == 0 ? "IMIX" : $sformatf("%0d octets", len);
    $display("tb_tx_port: %s side, class %0d, %s: %0.2f cycles per frame, wire %0.2f", side_name,
             cls, mix_name, cycles / real'(ThroughputFrames - 1),
             wire_time / real'(ThroughputFrames - 1));
    if (cycles > wire_time)
      $fatal(
          1,
          "side %0d needs %0.2f cycles per frame, the wire %0.2f",
          s,
          cycles / real'(ThroughputFrames - 1),
          wire_time / real'(ThroughputFrames - 1)
      );
    checks++;
  endtask

  task automatic expect_order(int s, int first, int order[$]);
    if (start_log[s].size() < first + order.size()) $fatal(1, "side %0d started too few frames", s);
    foreach (order[i]) begin
      if (start_log[s][first+i] != order[i])
        $fatal(1, "side %0d frame %0d: class %0d, want %0d", s, i, start_log[s][first+i], order[i]);
      checks++;
    end
  endtask

  initial begin
    int mark;
    int tp_lens[4] = '{64, 65, 128, 0};
    for (int i = 0; i < NUM_CELLS; i++) begin
      owner[i] = -1;
      read_count[i] = 0;
      free_cells.push_back(i);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_gap[c] = 0;
      preempt_change[c] = 0;
    end
    foreach (grant_wait[s]) grant_wait[s] = 0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      pos[s] = 0;
      started[s] = 1'b0;
    end
    foreach (edits_done[i]) edits_done[i] = 0;
    foreach (delay_hist[i]) delay_hist[i] = 0;
    pipe_valid = '0;
    cfg = '0;
    cfg.preempt = 8'hF0;
    preempt_prev = cfg.preempt;
    hold = 1'b0;
    gb_mode = 1'b0;
    head_valid = '0;
    head_desc = '0;
    rd_rsp_valid = '0;
    rd_rsp_row = '0;
    rd_ready = '0;
    sink_ready = '0;
    mgmt_tready = 1'b0;

    wait_cycles(5);
    rst_n <= 1'b1;

    // Nothing moves before init_done
    enqueue(1, 0, 64, EDIT_KEEP);
    wait_cycles(40);
    init_done <= 1'b1;
    wait_idle();

    // DR10: short tagged frames popped, plus their neighbours
    for (int len = 64; len <= 72; len++) begin
      enqueue($urandom_range(3, 0), 2, len, EDIT_POP);
      enqueue($urandom_range(7, 4), 1, len, EDIT_POP);
      enqueue($urandom_range(7, 0), 0, len, EDIT_PUSH);
      enqueue($urandom_range(7, 0), 1, len, EDIT_REWRITE);
    end
    wait_idle();

    // Every edit at lengths across cell and beat boundaries
    for (int len = 120; len <= 200; len += 3) begin
      enqueue($urandom_range(7, 0), 0, len, EDIT_PUSH);
      enqueue($urandom_range(7, 0), 2, len, EDIT_POP);
      enqueue($urandom_range(7, 0), 1, len, EDIT_REWRITE);
      enqueue($urandom_range(7, 0), 2, len, EDIT_KEEP);
      wait_idle();
    end

    // Edited frames whose last cell holds only old FCS octets, back to back
    rd_ready_pct   = 8;
    sink_ready_pct = 100;
    for (int base = 64; base <= 256; base += 64) begin
      for (int len = base + 1; len <= base + 4; len++) begin
        enqueue(2, 0, len, EDIT_PUSH);
        enqueue(1, 1, len, EDIT_REWRITE);
        enqueue(2, 2, len, EDIT_POP);
        enqueue(6, 1, len, EDIT_REWRITE);
        enqueue(5, 1, len, EDIT_REWRITE);
        enqueue(6, 2, len, EDIT_POP);
      end
    end
    wait_idle();
    rd_ready_pct = 70;
    sink_ready_pct = 75;

    // Strict priority on the express side, behind a stalled frame
    mark = start_log[SIDE_EXP].size();
    stall_side[SIDE_EXP] <= 1'b1;
    enqueue(0, 0, 1000, EDIT_KEEP);
    wait_cycles(30);
    enqueue(1, 0, 200, EDIT_PUSH);
    enqueue(2, 2, 1200, EDIT_POP);
    enqueue(3, 1, 90, EDIT_REWRITE);
    enqueue(2, 0, 64, EDIT_KEEP);
    wait_cycles(300);
    stall_side[SIDE_EXP] <= 1'b0;
    wait_idle();
    expect_order(SIDE_EXP, mark, '{0, 3, 2, 2, 1});

    // Strict priority on the preemptable side, released from a hold
    mark = start_log[SIDE_PRE].size();
    hold <= 1'b1;
    enqueue(4, 0, 500, EDIT_KEEP);
    enqueue(5, 2, 1500, EDIT_POP);
    enqueue(6, 0, 1518, EDIT_PUSH);
    enqueue(7, 1, 66, EDIT_POP);
    enqueue(5, 0, 64, EDIT_KEEP);
    wait_cycles(300);
    if (start_log[SIDE_PRE].size() != mark) $fatal(1, "preemptable frame started under hold");
    checks++;
    hold <= 1'b0;
    wait_idle();
    expect_order(SIDE_PRE, mark, '{7, 6, 5, 5, 4});

    // Hold raised with a preemptable frame in progress, express traffic meanwhile
    mark = start_log[SIDE_PRE].size();
    enqueue(5, 2, 9000, EDIT_KEEP);
    while (start_log[SIDE_PRE].size() == mark) @(posedge clk);
    hold <= 1'b1;
    enqueue(6, 0, 300, EDIT_PUSH);
    enqueue(4, 2, 64, EDIT_POP);
    for (int i = 0; i < 12; i++) begin
      wait_cycles($urandom_range(60, 5));
      enqueue($urandom_range(3, 0), $urandom_range(2, 0), $urandom_range(300, 64), EDIT_KEEP);
    end
    while (side_q[SIDE_PRE].size() != 0 && started[SIDE_PRE]) @(posedge clk);
    wait_cycles(200);
    if (start_log[SIDE_PRE].size() != mark + 1) $fatal(1, "preemptable start under hold");
    if (pre_beats_in_hold == 0) $fatal(1, "frame in progress stopped under hold");
    checks += 2;
    hold <= 1'b0;
    wait_idle();

    // Random traffic, class status changes, holds and random readiness
    random_traffic(RandomFrames, 1'b1);
    rd_ready_pct   = 30;
    sink_ready_pct = 95;
    random_traffic(RandomFrames / 3, 1'b1);
    rd_ready_pct   = 95;
    sink_ready_pct = 40;
    random_traffic(RandomFrames / 3, 1'b0);

    // Sinks always ready and grants a few cycles late: no side runs dry
    rd_ready_pct = 60;
    sink_ready_pct = 100;
    rate_check = 1'b1;
    random_traffic(RandomFrames / 3, 1'b0);
    rate_check = 1'b0;

    // Back-to-back frames of one class at 25 Gb/s, refills 3 cycles after a pop
    cfg.preempt <= 8'hF0;
    @(posedge clk);
    late_refill = 1'b1;
    bounded_grant = 1'b1;
    sink_ready_pct = 100;
    foreach (tp_lens[i]) begin
      throughput(0, tp_lens[i]);
      throughput(5, tp_lens[i]);
    end
    late_refill   = 1'b0;
    bounded_grant = 1'b0;

    // Management port through the gearbox
    rd_ready_pct  = 70;
    gb_mode <= 1'b1;
    random_traffic(GearboxFrames, 1'b1);
    mgmt_ready_pct = 100;
    random_traffic(GearboxFrames / 4, 1'b0);

    gearbox_both();
    gearbox_both();

    if (gb_frames == 0 || frames.num() != 0 || gb_list[0].size() != 0 || gb_list[1].size() != 0)
      $fatal(1, "gearbox frames left unmatched");
    if (delays == 0) $fatal(1, "no express delay measured");
    foreach (edits_done[i]) if (edits_done[i] == 0) $fatal(1, "edit %0d never sent", i);
    $display("tb_tx_port: %0d frames (keep %0d, push %0d, pop %0d, rewrite %0d), %0d via gearbox",
             frames_done, edits_done[0], edits_done[1], edits_done[2], edits_done[3], gb_frames);
    if (rate_frames == 0) $fatal(1, "no frame long enough for the rate check");
    $display("tb_tx_port: worst rate %0.2f beats per cycle over %0d frames", worst_rate,
             rate_frames);
    $display("tb_tx_port: worst express delay %0d cycles over %0d express frames", worst_delay,
             delays);
    foreach (delay_hist[d]) if (delay_hist[d] != 0) $display("  delay %0d: %0d", d, delay_hist[d]);
    $display("PASS tb_tx_port: %0d checks", checks);
    $finish;
  end

endmodule
