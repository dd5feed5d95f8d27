// Unit test of the transmit port and the management gearbox against a frame model

`timescale 1ns / 1ps

module tb_tx_port
  import bj_pkg::*;
#(
    parameter int DutPort = MGMT_PORT,
    parameter string TbName = "tb_tx_port"
);

  localparam int WatchdogCycles = 3_000_000;
  localparam int MaxExpressDelay = 8;
  // Staging to first beat on an idle wire, and a cleared block to the first
  // beat waiting behind it, which takes the side's three-stage length lane
  localparam int TurnDelay = 8;
  // Cycles a first beat is kept back in the turn cases
  localparam int TurnBlockCycles = 400;
  localparam int FirstBeatDelay = 4;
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
    int first_cycle;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  bj_port_cfg_t cfg;
  logic hold;
  logic hold_req;
  bj_port_gate_t gate;
  logic preempt_active;
  bj_time_t tb_time = {48'h0000_1234_5678, 32'd999_990_000, 16'd0};
  bj_tx_stat_t [NUM_SIDES-1:0] tx_stat;
  bj_ts_evt_t ts_evt;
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
  int free_cells[NUM_BANKS][$];
  frame_c frames[int];
  int queue[NUM_CLASSES][$];
  int popped[NUM_CLASSES][$];
  int head_gap[NUM_CLASSES];
  int preempt_change[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] preempt_prev;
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
  int spare_pct = 70;
  int sink_ready_pct = 75;
  int mgmt_ready_pct = 75;
  bit [NUM_SIDES-1:0] stall_side = '0;
  bit rate_check = 1'b0;
  bit late_refill = 1'b0;
  bit bounded_grant = 1'b0;
  bit worst_grant = 1'b0;
  bit line_sink = 1'b0;
  // A wire sink at the port speed takes a beat only once the wire has sent
  // every octet before it, preamble and gap included
  int start_delay = 0;
  bit wire_sink = 1'b0;
  real wire_bits_per_cycle = BitsPerCycle;
  real wire_debt[NUM_SIDES];
  int wheel = 0;
  logic [NUM_BANKS-1:0] spare_q;
  logic spare_pre_q;
  int visit_bank;
  logic [NUM_SIDES-1:0] owner_grant;
  logic [NUM_SIDES-1:0] owner_prev;
  real sink_credit[NUM_SIDES];
  int dry_beats = 0;
  int displaced = 0;

  bit sched_hold_random = 1'b0;
  bit one_tx_check = 1'b0;

  // One transmitter while the registered preemption status is low, followed
  // from the handshakes: a frame is open from its first beat's handshake to
  // its last, and a beat not taken stays shown
  typedef enum int {
    TurnNone,
    TurnSchedHold,
    TurnSoftHold,
    TurnGate,
    TurnInactive
  } turn_block_e;
  bit turn_active_q = 1'b1;
  logic [NUM_SIDES-1:0] turn_open = '0;
  logic [NUM_SIDES-1:0] turn_shown = '0;
  int turn_checks = 0;
  // Deferred failures, for a run that lists every failing case
  bit turn_keep_going = 1'b0;
  int turn_errors = 0;
  // Record of one turn case: per side the class watched, and the cycles of
  // its staging, selection, first beat and last beat
  int turn_class[NUM_SIDES];
  int turn_staged[NUM_SIDES];
  int turn_select[NUM_SIDES];
  int turn_first[NUM_SIDES];
  int turn_last[NUM_SIDES];
  // Block applied in the cycle after the armed side's selection
  int turn_arm_side = -1;
  turn_block_e turn_block = TurnNone;
  // First cycle with no hold and the watched preemptable class's gate open
  // with no close ahead
  bit turn_watch_clear = 1'b0;
  int turn_clear = -1;
  int ts_req_pct = 0;
  int bcast_pct = 10;
  int yellow_pct = 0;
  int yellow_marked = 0;

  // Gate windows of one class, in cycles, for length-aware gating at the wire
  bit window_run = 1'b0;
  int window_class = 0;
  int window_open_min = 0;
  int window_open_max = 0;
  int window_closed_min = 0;
  int window_closed_max = 0;
  int window_close = 0;
  int window_reopen = 0;
  int window_starts = 0;
  int window_worst_slack = 1 << 30;
  int gb_class_log[$];

  // Starts per class, for rates and gaps
  int class_start_cycle[NUM_CLASSES][$];
  int class_start_bits[NUM_CLASSES][$];
  int last_end[NUM_SIDES];

  // Expected transmit records and timestamps
  typedef struct {
    int due;
    bj_tx_stat_t stat;
  } stat_expect_t;
  typedef struct {
    int cycle;
    logic [TAG_W-1:0] tag;
    bj_ts_t ts;
  } ts_expect_t;
  stat_expect_t stat_expect[NUM_SIDES][$];
  ts_expect_t ts_expect[$];
  int stats_checked = 0;
  int ts_checked = 0;

  // Throughput measurement
  bit tp_active = 1'b0;
  int tp_side = 0;
  int tp_start[$];
  int tp_len[$];

  // Results
  int checks = 0;
  int burst_reads = 0;
  int cycle = 0;
  int next_id = 0;
  int frames_done = 0;
  int gb_frames = 0;
  int worst_delay = 0;
  int delays = 0;
  int delays_excused = 0;
  int delay_hist[MaxExpressDelay+1];
  int pre_beats_in_hold = 0;
  int edits_done[4];
  int rate_frames = 0;
  real worst_rate = 1.0;
  int first_cycle[NUM_SIDES];
  int beat_count[NUM_SIDES];
  int select_cycle[NUM_SIDES][$];
  bit select_joint[NUM_SIDES][$];
  int select_checks = 0;
  int first_select[NUM_SIDES];
  int kept_turns = 0;
  int joint_starts = 0;
  // Cycles since the side's selection in which its sink or a hold kept a beat back
  int select_stalls[NUM_SIDES];

  // Monitor state
  logic elig_prev = 1'b0;
  bit delay_wait = 1'b0;
  // An express wait with its gate closed, or with preemption inactive and a
  // preemptable frame on the wire, is not held to the delay bound
  logic [NUM_CLASSES-1:0] delay_shut = '0;
  bit delay_behind = 1'b0;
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

  // No cut-through here, see tb_tx_ct
  bj_ct_claim_t ct_claim;
  bj_ct_prog_t [NUM_NET_PORTS-1:0] ct_prog;
  bj_ct_stream_t [NUM_NET_PORTS-1:0] ct_stream;
  logic ct_idle;

  always_comb begin
    ct_claim = '0;
    for (int i = 0; i < NUM_NET_PORTS; i++) ct_prog[i] = '0;
    ct_stream = '0;
  end

  bj_tx_port #(
      .PORT(DutPort)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
      .cfg_i           (cfg),
      .port_gate_i     (gate),
      .hold_i          (hold),
      .hold_req_o      (hold_req),
      .preempt_active_i(preempt_active),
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

  // The port marks the first cycle a first beat is offered; the monitor below
  // checks it against the interface
  assign tx_frame = dut.tx_first;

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
  // Read grants by the bank wheel. The port's read lane visits the banks in
  // order and gives the bank to the express side first. A bank left to others
  // at this cycle may still serve a waiting side as a spare visit.
  always_comb begin
    visit_bank = -1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (32'(wheel_lane(WHEEL_W'(wheel), b)) == LANE_READ0 + DutPort) visit_bank = b;
    end
    owner_grant = '0;
    rd_ready = '0;
    if (visit_bank >= 0) begin
      if (rd_valid[SIDE_EXP] && 32'(rd_req[SIDE_EXP].addr[BANK_W-1:0]) == visit_bank)
        owner_grant[SIDE_EXP] = 1'b1;
      else if (rd_valid[SIDE_PRE] && 32'(rd_req[SIDE_PRE].addr[BANK_W-1:0]) == visit_bank)
        owner_grant[SIDE_PRE] = 1'b1;
    end
    rd_ready = owner_grant;
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [NUM_SIDES-1:0] want;
      for (int s = 0; s < NUM_SIDES; s++)
        want[s] = rd_valid[s] && 32'(rd_req[s].addr[BANK_W-1:0]) == b;
      if (b != visit_bank && spare_q[b] && want != '0) begin
        if (want == '1) rd_ready[spare_pre_q] = 1'b1;
        else rd_ready |= want;
      end
    end
  end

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
    tci = {f.desc.pcp, f.desc.yellow, f.desc.vid};
    f.sent = {};
    case (f.desc.edit)
      EDIT_KEEP: begin
        f.sent = f.desc.yellow ? body : f.received;
        if (f.desc.yellow && body[12] == 8'h81 && body[13] == 8'h00) f.sent[14][4] = 1'b1;
      end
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
        f.sent[14] = {f.sent[14][7:5], f.sent[14][4] | f.desc.yellow, f.desc.vid[11:8]};
        f.sent[15] = f.desc.vid[7:0];
      end
    endcase
    if (f.desc.edit != EDIT_KEEP || f.desc.yellow) append_fcs(f.sent);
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
    int bank;
    bj_ts_t ts;
    f.id  = next_id++;
    f.cls = cls;
    f.err = err;
    for (int i = 0; i < len - 4; i++) f.received.push_back(8'($urandom));
    if ($urandom_range(99, 0) < bcast_pct) for (int i = 0; i < 6; i++) f.received[i] = 8'hFF;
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
    // Cells in bank order from a random head bank
    bank = $urandom_range(NUM_BANKS - 1, 0);
    for (int k = 0; k < ncells; k++) begin
      int pick;
      if (free_cells[bank].size() == 0) $fatal(1, "bank %0d has no free cell", bank);
      pick = $urandom_range(free_cells[bank].size() - 1, 0);
      f.cells.push_back(bj_cell_t'(free_cells[bank][pick]));
      free_cells[bank].delete(pick);
      bank = (bank + 1) % NUM_BANKS;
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
    f.desc.ts_req = $urandom_range(99, 0) < ts_req_pct;
    f.desc.ts_tag = TAG_W'($urandom);
    // Drawn from the tag to leave the random sequence of the other fields alone
    f.desc.yellow = int'(f.desc.tag) % 100 < yellow_pct;
    f.sb.ts = ts;
    f.sb.port = PORT_W'(f.desc.stream >> 1);
    f.sb.tclass = CLASS_W'(cls);
    f.sb.reason = f.desc.reason;
    model_edit(f);
    frames[f.id] = f;
    return f.id;
  endfunction

  // A zero length in the descriptor stands for a frame of unknown length
  task automatic enqueue(int cls, int kind, int len, bj_edit_e edit, bit err = 1'b0,
                         bit unknown_len = 1'b0);
    int id = make_frame(cls, kind, len, edit, err);
    if (unknown_len) frames[id].desc.len = '0;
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
    if (f.desc.yellow && f.desc.edit != EDIT_POP && f.sent[12] == 8'h81 && f.sent[13] == 8'h00)
      yellow_marked++;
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
          free_cells[f.cells[k][BANK_W-1:0]].push_back(int'(f.cells[k]));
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
      if (hold_req !== (hold_prev || gate.hold))
        $fatal(1, "hold_req_o is not hold_i registered or the schedule's hold");
      hold_prev = hold;

      // Transmit records, one cycle after the last beat
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (stat_expect[s].size() != 0 && stat_expect[s][0].due < cycle)
          $fatal(1, "side %0d transmit record missing", s);
        if (tx_stat[s].frame) begin
          if (stat_expect[s].size() == 0 || stat_expect[s][0].due != cycle)
            $fatal(1, "side %0d transmit record without a frame", s);
          if (tx_stat[s] != stat_expect[s][0].stat)
            $fatal(1, "side %0d transmit record %p, want %p", s, tx_stat[s], stat_expect[s][0].stat);
          void'(stat_expect[s].pop_front());
          stats_checked++;
          checks++;
        end
      end

      // Egress timestamps, one or two cycles after the first beat
      if (ts_expect.size() != 0 && ts_expect[0].cycle + 2 < cycle)
        $fatal(1, "egress timestamp of tag %0h missing", ts_expect[0].tag);
      if (ts_evt.valid) begin
        if (DutPort == MGMT_PORT) $fatal(1, "egress timestamp on the management port");
        if (ts_expect.size() == 0) $fatal(1, "egress timestamp without a frame");
        if (ts_evt.tag != ts_expect[0].tag || ts_evt.ts != ts_expect[0].ts)
          $fatal(1, "egress timestamp tag %0h time %0h, want tag %0h time %0h", ts_evt.tag,
                 ts_evt.ts, ts_expect[0].tag, ts_expect[0].ts);
        void'(ts_expect.pop_front());
        ts_checked++;
        checks++;
      end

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

      // Both sides selected together
      // Timed on the management port only, with preemption active and no hold. On a network
      // port the preemptable first beat can wait much longer after a joint selection.
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (dut.start[s]) select_cycle[s].push_back(cycle);
        if (dut.start[s])
          select_joint[s].push_back(DutPort == MGMT_PORT && &dut.start && preempt_active
                                    && !hold_req);
      end
      if (&dut.start) joint_starts++;

      // The first beat is only due 4 cycles after selection with the sink
      // ready and no hold, so a side whose previous frame's last beat was held
      // back by its sink, or a preemptable side held after its selection, is
      // not timed
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (dut.start[s]) select_stalls[s] = 0;
        else if (tx_valid[s] && !tx_ready[s] || s == SIDE_PRE && hold_req) select_stalls[s]++;
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (tx_frame[s]) begin
          automatic int d;
          if (select_cycle[s].size() == 0) $fatal(1, "side %0d first beat without a selection", s);
          first_select[s] = select_cycle[s].pop_front();
          d = cycle - first_select[s];
          if (select_joint[s].pop_front() && select_stalls[s] == 0) begin
            if (d != FirstBeatDelay)
              $fatal(1, "side %0d first beat %0d cycles after a joint selection, want %0d", s, d,
                     FirstBeatDelay);
            select_checks++;
          end
        end
      end

      // Frame starts: the first beat tells which class front went
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (tx_frame[s] != (tx_valid[s] && !started[s]))
          $fatal(1, "side %0d first-beat mark differs from the interface", s);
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
          f.first_cycle = cycle;
          class_start_cycle[cls].push_back(cycle);
          class_start_bits[cls].push_back((f.sent.size() + 20) * 8);
          if (DutPort != MGMT_PORT && f.desc.ts_req)
            ts_expect.push_back('{cycle, f.desc.ts_tag, {tb_time.sec, tb_time.ns}});
          if (window_run && cls == window_class) begin
            automatic int w = wire_ns(f.sent.size(), cfg.speed);
            automatic int slack = (window_close_shown - window_shown) * 3125 - w * 1000;
            if (!gate.open[cls]) $fatal(1, "class %0d started with its gate closed", cls);
            if (slack < 0)
              $fatal(1, "class %0d frame of %0d octets (%0d ns) offered %0d ps too late for its close",
                     cls, f.sent.size(), w, -slack);
            if (slack < window_worst_slack) window_worst_slack = slack;
            window_starts++;
            checks++;
          end
          if (one_tx_check && !preempt_active) begin
            if (started[1-s]) $fatal(1, "side %0d started beside the other side's frame", s);
            // A frame selected after the other side's last beat follows its
            // selection by 4 cycles, while one kept back from before that
            // frame may go in the next cycle
            if (first_select[s] >= last_end[1-s] && cycle - last_end[1-s] < 5)
              $fatal(1, "side %0d started %0d cycles after the other side's frame ended", s,
                     cycle - last_end[1-s]);
            if (cycle - last_end[1-s] < 5) kept_turns++;
            checks++;
          end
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

      // One transmitter: no first beat beside the other side's open or
      // shown frame, or beside the other side's first beat
      begin
        automatic logic [NUM_SIDES-1:0] first_new;
        for (int s = 0; s < NUM_SIDES; s++)
          first_new[s] = tx_valid[s] && !turn_open[s] && !turn_shown[s];
        for (int s = 0; s < NUM_SIDES; s++) begin
          if (first_new[s] && !turn_active_q) begin
            if (turn_open[1-s] || turn_shown[1-s] || first_new[1-s])
              turn_fail($sformatf("cycle %0d: side %0d first beat with preemption inactive beside side %0d's %s",
                                  cycle, s, 1 - s, first_new[1-s] ? "first beat"
                                  : turn_open[1-s] ? "open frame" : "shown beat"));
            turn_checks++;
          end
        end

        // Turn case record
        for (int s = 0; s < NUM_SIDES; s++) begin
          if (turn_class[s] >= 0 && turn_staged[s] < 0 && dut.staged[turn_class[s]])
            turn_staged[s] = cycle;
          if (dut.start[s] && turn_select[s] < 0) turn_select[s] = cycle;
          if (first_new[s] && turn_first[s] < 0) turn_first[s] = cycle;
          if (tx_valid[s] && tx_ready[s] && tx_beat[s].last && turn_first[s] >= 0
              && turn_last[s] < 0)
            turn_last[s] = cycle;
        end
        if (turn_arm_side >= 0 && dut.start[turn_arm_side]) begin
          automatic int c = int'(dut.start_class[turn_arm_side]);
          case (turn_block)
            TurnSchedHold: gate.hold <= 1'b1;
            TurnSoftHold: hold <= 1'b1;
            TurnGate: begin
              gate.open[c] <= 1'b0;
              gate.ttc[c] <= '0;
            end
            TurnInactive: preempt_active <= 1'b0;
            default: ;
          endcase
          turn_arm_side = -1;
        end
        if (turn_watch_clear && turn_clear < 0 && !hold_req && gate.open[turn_class[SIDE_PRE]]
            && gate.ttc[turn_class[SIDE_PRE]] == TTC_NEVER)
          turn_clear = cycle;

        if (delay_wait) begin
          delay_shut |= ~gate.open;
          if (!turn_active_q && (turn_open[SIDE_PRE] || turn_shown[SIDE_PRE])) delay_behind = 1'b1;
        end
      end

      // Express delay
      if (exp_eligible && !elig_prev) begin
        delay_wait  = 1'b1;
        delay_start = cycle;
        delay_shut = ~gate.open;
        delay_behind = !turn_active_q && (turn_open[SIDE_PRE] || turn_shown[SIDE_PRE]);
      end
      if (tx_frame[SIDE_EXP]) begin
        automatic int d = cycle - delay_start;
        automatic bit excused = delay_shut[frames[side_q[SIDE_EXP][$]].cls] || delay_behind;
        if (!delay_wait) $fatal(1, "express frame started without eligibility");
        if (d > MaxExpressDelay && !excused) $fatal(1, "express delay %0d cycles", d);
        if (d <= MaxExpressDelay) begin
          if (d > worst_delay) worst_delay = d;
          delay_hist[d]++;
          delays++;
          checks++;
        end else begin
          delays_excused++;
        end
        delay_wait = 1'b0;
      end
      elig_prev = exp_eligible;
      for (int s = 0; s < NUM_SIDES; s++) begin
        turn_shown[s] = tx_valid[s] && !tx_ready[s];
        if (tx_valid[s] && tx_ready[s]) turn_open[s] = !tx_beat[s].last;
      end
      turn_active_q = preempt_active;

      // Transmit beats
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (wait_prev[s] && (!tx_valid[s] || tx_beat[s] != beat_prev[s]))
          $fatal(1, "side %0d beat changed while waiting", s);
        if (line_sink && tx_ready[s] && !tx_valid[s] && pos[s] > 0) begin
          $display("%s: cycle %0d: side %0d ran dry after %0d octets", TbName, cycle, s, pos[s]);
          dry_beats++;
        end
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
          if (tx_host[s] != (DutPort == MGMT_PORT ? f.sb : '0))
            $fatal(1, "frame %0d host sideband wrong", f.id);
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
          if (want_last) begin
            stat_expect_t e;
            automatic bit all_ones = 1'b1;
            e.due = cycle + 1;
            e.stat.frame = 1'b1;
            e.stat.len = LEN_W'(f.sent.size());
            for (int i = 0; i < 6; i++) if (f.sent[i] != 8'hFF) all_ones = 1'b0;
            if (all_ones) e.stat.cast = CAST_BROADCAST;
            else if (f.sent[0][0]) e.stat.cast = CAST_MULTICAST;
            else e.stat.cast = CAST_UNICAST;
            e.stat.tclass = CLASS_W'(f.cls);
            e.stat.err = f.err;
            stat_expect[s].push_back(e);
            last_end[s] = cycle;
            finish_frame(s);
          end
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
          gb_class_log.push_back(frames[gb_list[side][0]].cls);
          void'(gb_list[side].pop_front());
          gb_in_frame = 1'b0;
          gb_frames++;
          checks++;
        end
      end
      gb_wait_prev = mgmt_tvalid && !mgmt_tready;
      retire_frames();
      if (sched_hold_random && $urandom_range(15, 0) == 0) gate.hold <= !gate.hold;
      gb_prev = gb_now;
    end

    // Queue heads, refilled after a random gap
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (head_gap[c] > 0) head_gap[c]--;
      head_valid[c] <= queue[c].size() != 0 && head_gap[c] == 0;
      head_desc[c]  <= queue[c].size() != 0 ? frames[queue[c][0]].desc : bj_desc_t'('x);
    end

    // Wheel position, spare visits and bursts at the port's own visits
    wheel <= (wheel + 1) % WHEEL_LEN;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (worst_grant) spare_q[b] <= 1'b0;
      else if (bounded_grant) spare_q[b] <= 1'b1;
      else spare_q[b] <= $urandom_range(99, 0) < spare_pct;
    end
    spare_pre_q <= 1'($urandom);
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (visit_bank >= 0) begin
        if (owner_grant[s] && owner_prev[s]) burst_reads++;
        owner_prev[s] = owner_grant[s];
      end

      // A line-rate MAC takes a beat whenever it has earned one
      if (wire_sink) begin
        if (tx_valid[s] && tx_ready[s]) begin
          automatic int n = 0;
          for (int i = 0; i < KEEP_W; i++) n += int'(tx_beat[s].keep[i]);
          wire_debt[s] += real'(n * 8);
          if (tx_beat[s].last) wire_debt[s] += 20.0 * 8.0;
        end
        wire_debt[s] -= wire_bits_per_cycle;
        if (wire_debt[s] < 0.0) wire_debt[s] = 0.0;
        sink_ready[s] <= wire_debt[s] <= 0.0;
      end else if (line_sink) begin
        if (tx_valid[s] && tx_ready[s]) sink_credit[s] -= 1.0;
        sink_credit[s] += BitsPerCycle / 128.0;
        if (pos[s] == 0 && sink_credit[s] > 1.0) sink_credit[s] = 1.0;
        sink_ready[s] <= sink_credit[s] >= 1.0;
      end else begin
        sink_ready[s] <= $urandom_range(99, 0) < sink_ready_pct;
      end
    end
    displaced += int'(dut.u_adapter.g_side[SIDE_EXP].u_reader.displace)
        + int'(dut.u_adapter.g_side[SIDE_PRE].u_reader.displace);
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

  // Gate windows of the window class: open, then closed. A gate value set
  // at an edge holds for window cycle window_now, and ttc is the time to the
  // close in whole ns at 3.125 ns a cycle.
  int window_now = 0;
  int window_shown = 0;
  int window_close_shown = 0;
  always @(posedge clk) begin
    window_now++;
    if (window_run) begin
      if (window_now >= window_reopen) begin
        window_close = window_now + $urandom_range(window_open_max, window_open_min);
        window_reopen = window_close + $urandom_range(window_closed_max, window_closed_min);
      end
      if (window_now < window_close) begin
        gate.open[window_class] <= 1'b1;
        gate.ttc[window_class] <= TTC_W'((window_close - window_now) * 3125 / 1000);
      end else begin
        gate.open[window_class] <= 1'b0;
        gate.ttc[window_class] <= '0;
      end
    end
    window_shown <= window_now;
    window_close_shown <= window_close;
  end

  // Record of one class's gate and the hold request in every cycle, for a
  // preemptable frame kept back past its selection. The hold rises in the
  // cycle after the selection, so the first beat cannot leave on the
  // selection's own check.
  bit late_run = 1'b0;
  bit late_arm = 1'b0;
  bit late_sched = 1'b1;
  int late_class = 0;
  int late_select = -1;
  int late_offer = -1;
  longint late_ttc[$];
  bit late_open[$];
  bit late_hold[$];

  always @(posedge clk) begin
    if (late_run) begin
      late_ttc.push_back(longint'(gate.ttc[late_class]));
      late_open.push_back(gate.open[late_class]);
      late_hold.push_back(hold_req);
      if (late_arm && dut.start[SIDE_PRE]) begin
        if (int'(dut.start_class[SIDE_PRE]) != late_class)
          $fatal(1, "class %0d selected in place of class %0d", dut.start_class[SIDE_PRE],
                 late_class);
        late_select = late_ttc.size() - 1;
        late_arm = 1'b0;
        if (late_sched) gate.hold <= 1'b1;
        else hold <= 1'b1;
      end
      if (tx_frame[SIDE_PRE] && late_offer < 0) late_offer = late_ttc.size() - 1;
    end
  end

  // Time counter model, 3 ns a cycle
  always @(posedge clk) begin
    if (tb_time.ns >= NS_PER_SEC - 3) begin
      tb_time.ns  <= tb_time.ns + 3 - NS_PER_SEC;
      tb_time.sec <= tb_time.sec + 1'b1;
    end else begin
      tb_time.ns <= tb_time.ns + 3;
    end
    tb_time.frac <= FRAC_W'($urandom);
  end

  initial begin
    for (int i = 0; i < NUM_CELLS; i++) begin
      owner[i] = -1;
      read_count[i] = 0;
      free_cells[i%NUM_BANKS].push_back(i);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_gap[c] = 0;
      preempt_change[c] = 0;
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      pos[s] = 0;
      started[s] = 1'b0;
    end
    foreach (edits_done[i]) edits_done[i] = 0;
    foreach (delay_hist[i]) delay_hist[i] = 0;
    pipe_valid = '0;
    cfg = '0;
    cfg.preempt = 8'hF0;
    cfg.speed = SPEED_25G;
    preempt_prev = cfg.preempt;
    hold = 1'b0;
    gate_default();
    preempt_active = 1'b1;
    foreach (last_end[s]) last_end[s] = 0;
    gb_mode = 1'b0;
    head_valid = '0;
    head_desc = '0;
    rd_rsp_valid = '0;
    rd_rsp_row = '0;
    spare_q = '0;
    spare_pre_q = 1'b0;
    owner_prev = '0;
    sink_ready = '0;
    mgmt_tready = 1'b0;

    wait_cycles(5);
    rst_n <= 1'b1;

    turn_keep_going = $test$plusargs("turn_keep_going");
    turn_reset();

    // A later start moves every random exchange below by that many cycles
    if ($value$plusargs("start_delay=%d", start_delay)) wait_cycles(start_delay);

    // Nothing moves before init_done
    enqueue(1, 0, 64, EDIT_KEEP);
    wait_cycles(40);
    init_done <= 1'b1;
    wait_idle();

    if (DutPort == MGMT_PORT) base_tests();
    else schedule_tests();

    // An empty entry keeps an unreset descriptor. Give every idle entry one
    // whose sent length wraps L' + 20 to zero, then close every gate with
    // time to close 0: no check may fire, because no entry is held.
    wait_idle();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int e = 0; e < 2; e++) begin
        if (!dut.u_adapter.u_stage.valid_q[c][e]) begin
          dut.u_adapter.u_stage.desc_q[c][e] = '0;
          dut.u_adapter.u_stage.desc_q[c][e].len = LEN_W'((1 << LEN_W) - 20);
          dut.u_adapter.u_stage.desc_q[c][e].edit = EDIT_KEEP;
        end
      end
    end
    gate.ttc <= '0;
    wait_cycles(10);
    gate_default();
    // Frames longer than their staged cells are read at consecutive visits
    if (burst_reads == 0) $fatal(1, "no read was granted at the visit after its last");
    $display("%s: %0d reads at the visit after the last", TbName, burst_reads);
    if (DutPort == MGMT_PORT && select_checks == 0) $fatal(1, "no joint selection was timed");
    if (turn_checks == 0) $fatal(1, "no first beat checked with preemption inactive");
    $display("%s: %0d first beats checked with preemption inactive, %0d express waits left out of the delay bound",
             TbName, turn_checks, delays_excused);
    $display("%s: %0d kept-back frames went within 5 cycles of the other side's last beat", TbName,
             kept_turns);
    checks += turn_checks;
    $display("%s: %0d first beats timed after %0d joint selections", TbName, select_checks,
             joint_starts);
    if (start_delay != 0) $display("PASS %s_delay%0d: %0d checks", TbName, start_delay, checks);
    else $display("PASS %s: %0d checks", TbName, checks);
    $finish;
  end

  // Frame handling, edits, priority, hold and throughput on the management
  // port, which also feeds the gearbox
  task automatic base_tests();
    int mark;
    int tp_lens[4] = '{64, 65, 128, 0};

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
    spare_pct   = 8;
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
    spare_pct = 70;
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
    spare_pct   = 30;
    sink_ready_pct = 95;
    random_traffic(RandomFrames / 3, 1'b1);
    spare_pct   = 95;
    sink_ready_pct = 40;
    random_traffic(RandomFrames / 3, 1'b0);

    // Sinks always ready and fewer spare visits: no side runs dry
    spare_pct = 60;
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
    spare_pct  = 70;
    gb_mode <= 1'b1;
    random_traffic(GearboxFrames, 1'b1);
    mgmt_ready_pct = 100;
    random_traffic(GearboxFrames / 4, 1'b0);

    gearbox_both();
    gearbox_both();
    mgmt_order_case();

    // Yellow frames of every kind and edit, one at a time, across beat ends
    yellow_pct = 100;
    for (int len = 64; len <= 100; len++) begin
      for (int kind = 0; kind < 3; kind++) begin
        enqueue($urandom_range(7, 0), kind, len, EDIT_KEEP);
        wait_idle();
        enqueue($urandom_range(7, 0), kind, len, kind == 2 ? EDIT_POP : kind == 1 ? EDIT_REWRITE
                                                                            : EDIT_PUSH);
        wait_idle();
      end
    end
    yellow_pct = 0;

    if (gb_frames == 0 || frames.num() != 0 || gb_list[0].size() != 0 || gb_list[1].size() != 0)
      $fatal(1, "gearbox frames left unmatched");
    if (delays == 0) $fatal(1, "no express delay measured");
    foreach (edits_done[i]) if (edits_done[i] == 0) $fatal(1, "edit %0d never sent", i);
    if (yellow_marked == 0) $fatal(1, "no yellow frame left tagged");
    $display("tb_tx_port: %0d frames (keep %0d, push %0d, pop %0d, rewrite %0d), %0d via gearbox",
             frames_done, edits_done[0], edits_done[1], edits_done[2], edits_done[3], gb_frames);
    if (rate_frames == 0) $fatal(1, "no frame long enough for the rate check");
    $display("tb_tx_port: worst rate %0.2f beats per cycle over %0d frames", worst_rate,
             rate_frames);
    $display("tb_tx_port: worst express delay %0d cycles over %0d express frames", worst_delay,
             delays);
    foreach (delay_hist[d]) if (delay_hist[d] != 0) $display("  delay %0d: %0d", d, delay_hist[d]);
    if (stats_checked != frames_done) $fatal(1, "%0d transmit records for %0d frames", stats_checked,
                                             frames_done);
  endtask

  // Port 8 as one transmitter with the host stalled: after the frame on
  // offer, the express classes 3 to 0 go before the rest of the preemptable
  // backlog
  task automatic mgmt_order_case();
    int mark = gb_class_log.size();
    int first;
    int want[$];
    preempt_active <= 1'b0;
    cfg.preempt <= 8'hF0;
    mgmt_ready_pct = 0;
    wait_cycles(4);
    for (int c = 7; c >= 4; c--) enqueue(c, 0, $urandom_range(300, 64), EDIT_KEEP);
    wait_cycles(200);
    for (int c = 3; c >= 0; c--) enqueue(c, 0, $urandom_range(300, 64), EDIT_KEEP);
    wait_cycles(2800);
    mgmt_ready_pct = 100;
    wait_idle();
    if (gb_class_log.size() != mark + NUM_CLASSES) $fatal(1, "host order run lost frames");
    first = gb_class_log[mark];
    if (first < 4) $fatal(1, "host order run began with express class %0d", first);
    want = '{first, 3, 2, 1, 0};
    for (int c = 7; c >= 4; c--) if (c != first) want.push_back(c);
    foreach (want[i]) begin
      if (gb_class_log[mark+i] != want[i])
        $fatal(1, "host frame %0d is class %0d, want %0d", i, gb_class_log[mark+i], want[i]);
      checks++;
    end
    preempt_active <= 1'b1;
    mgmt_ready_pct = 75;
    wait_cycles(4);
  endtask

  task automatic gate_default();
    gate.open <= '1;
    gate.ttc <= {NUM_CLASSES{TTC_NEVER}};
    gate.hold <= 1'b0;
  endtask

  function automatic int wire_ns(int sent, bj_speed_e speed);
    int bits = (sent + 20) * 8;
    case (speed)
      SPEED_1G:  return bits;
      SPEED_2G5: return (bits * 2 + 4) / 5;
      SPEED_10G: return (bits + 9) / 10;
      default:   return (bits + 24) / 25;
    endcase
  endfunction

  function automatic int starts_of(int cls);
    return class_start_cycle[cls].size();
  endfunction

  // One frame against a fixed time to close. It must start, or stay back for
  // 300 cycles and then go once no close is ahead.
  task automatic lag_case(int cls, int kind, int len, bj_edit_e edit, bit unknown_len, int ttc,
                          bit fits);
    int start_count = starts_of(cls);
    gate.ttc[cls] <= TTC_W'(ttc);
    wait_cycles(4);
    enqueue(cls, kind, len, edit, 1'b0, unknown_len);
    wait_cycles(300);
    if (fits && starts_of(cls) != start_count + 1)
      $fatal(1, "class %0d, %0d octets, edit %0d, ttc %0d: frame did not start", cls, len, edit,
             ttc);
    if (!fits && starts_of(cls) != start_count)
      $fatal(1, "class %0d, %0d octets, edit %0d, ttc %0d: frame started", cls, len, edit, ttc);
    gate.ttc[cls] <= TTC_NEVER;
    wait_idle();
    if (starts_of(cls) != start_count + 1) $fatal(1, "class %0d frame lost after gating", cls);
    checks++;
  endtask

  // Exact fit and one octet over at every speed, for the express class 1 or
  // the preemptable class 5 while preemption is inactive
  task automatic lag_tests(int cls);
    bj_speed_e speeds[4] = '{SPEED_1G, SPEED_2G5, SPEED_10G, SPEED_25G};
    // Lengths whose wire time is a whole number of ns, so one octet more does not fit
    int exact[4] = '{100, 100, 100, 105};
    foreach (speeds[i]) begin
      automatic int len = exact[i];
      automatic int w = wire_ns(len, speeds[i]);
      cfg.speed <= speeds[i];
      if (wire_ns(len + 1, speeds[i]) <= w) $fatal(1, "bad length choice for the speed");
      lag_case(cls, 0, len, EDIT_KEEP, 1'b0, w + 32, 1'b1);
      lag_case(cls, 0, len + 1, EDIT_KEEP, 1'b0, w + 32, 1'b0);
      lag_case(cls, 0, len, EDIT_KEEP, 1'b0, w + 31, 1'b0);
      // Edits change the sent length
      lag_case(cls, 0, len - 4, EDIT_PUSH, 1'b0, w + 32, 1'b1);
      lag_case(cls, 0, len - 3, EDIT_PUSH, 1'b0, w + 32, 1'b0);
      lag_case(cls, 2, len + 4, EDIT_POP, 1'b0, w + 32, 1'b1);
      lag_case(cls, 2, len + 5, EDIT_POP, 1'b0, w + 32, 1'b0);
    end
    cfg.speed <= SPEED_25G;
    // A popped 66-octet frame is padded to 64
    lag_case(cls, 2, 66, EDIT_POP, 1'b0, wire_ns(64, SPEED_25G) + 32, 1'b1);
    lag_case(cls, 2, 66, EDIT_POP, 1'b0, wire_ns(64, SPEED_25G) + 31, 1'b0);
    // Unknown length counts as 9,216 octets
    lag_case(cls, 0, 200, EDIT_KEEP, 1'b1, wire_ns(MAX_FRAME_OCTETS, SPEED_25G) + 32, 1'b1);
    lag_case(cls, 0, 200, EDIT_KEEP, 1'b1, wire_ns(MAX_FRAME_OCTETS, SPEED_25G) + 31, 1'b0);
    // A long time to close passes whatever the frame
    lag_case(cls, 0, MAX_FRAME_OCTETS, EDIT_KEEP, 1'b0, 100_000, 1'b1);
  endtask

  // A preemptable frame with preemption inactive is selected while no close
  // is ahead and then kept back by a hold. Meanwhile the close moves in to
  // 9 ns short of its wire time plus 10 ns, and the hold is released. The
  // first beat must wait, and must be offered in the first cycle in which the
  // gate is open, the hold is low and the time to close of 3 cycles before is
  // at least the wire time plus 10 ns.
  task automatic late_release_case(int cls, bj_speed_e speed, int kind, int len, bj_edit_e edit,
                                   bit unknown_len, bit from_schedule);
    int sent;
    int w;
    int want = -1;
    int start_count = starts_of(cls);
    if (unknown_len) sent = MAX_FRAME_OCTETS;
    else if (edit == EDIT_PUSH) sent = len + 4;
    else if (edit == EDIT_POP) sent = len - 4 < MIN_FRAME_OCTETS ? MIN_FRAME_OCTETS : len - 4;
    else sent = len;
    w = wire_ns(sent, speed);
    cfg.speed <= speed;
    gate_default();
    wait_cycles(4);

    late_class = cls;
    late_sched = from_schedule;
    late_select = -1;
    late_offer = -1;
    late_ttc = {};
    late_open = {};
    late_hold = {};
    late_arm = 1'b1;
    late_run = 1'b1;
    enqueue(cls, kind, len, edit, 1'b0, unknown_len);
    while (late_select < 0) @(posedge clk);

    // Close moves in under the hold, then the hold ends
    wait_cycles(20);
    gate.ttc[cls] <= TTC_W'(w + 9);
    wait_cycles(10);
    gate.hold <= 1'b0;
    hold <= 1'b0;
    wait_cycles(300);
    if (late_offer >= 0)
      $fatal(1, "class %0d, %0d octets (%0d ns), offered %0d cycles after selection, ttc %0d",
             cls, sent, w, late_offer - late_select, w + 9);

    // Just long enough
    gate.ttc[cls] <= TTC_W'(w + 10);
    wait_cycles(20);
    late_run = 1'b0;
    for (int t = late_select + 5; t < late_ttc.size() && want < 0; t++) begin
      if (!late_hold[t] && late_open[t] && late_ttc[t-3] >= longint'(w + 10)) want = t;
    end
    if (want < 0) $fatal(1, "late release case: no cycle in the record lets the frame go");
    if (late_offer != want)
      $fatal(1, "class %0d, %0d octets (%0d ns), offered %0d cycles after selection, want %0d",
             cls, sent, w, late_offer - late_select, want - late_select);
    gate_default();
    wait_idle();
    if (starts_of(cls) != start_count + 1) $fatal(1, "class %0d frame lost after its release", cls);
    $display("%s: late release, class %0d, %0d ns on the wire, offered %0d cycles after selection",
             TbName, cls, w, late_offer - late_select);
    checks++;
  endtask

  // A closed gate holds its class back while another class goes on
  task automatic gate_closed_case(int cls, int other);
    int start_count = starts_of(cls);
    int other_count = starts_of(other);
    gate.open[cls] <= 1'b0;
    gate.ttc[cls] <= '0;
    wait_cycles(2);
    for (int i = 0; i < 3; i++) begin
      enqueue(cls, 0, $urandom_range(300, 64), EDIT_KEEP);
      enqueue(other, 0, $urandom_range(300, 64), EDIT_KEEP);
    end
    wait_cycles(500);
    if (starts_of(cls) != start_count) $fatal(1, "class %0d started with its gate closed", cls);
    if (starts_of(other) != other_count + 3)
      $fatal(1, "class %0d held back by another class's gate", other);
    gate.open[cls] <= 1'b1;
    gate.ttc[cls] <= TTC_NEVER;
    wait_idle();
    if (starts_of(cls) != start_count + 3) $fatal(1, "class %0d did not start after its gate opened", cls);
    checks += 3;
  endtask

  // Hold from the schedule or from software keeps preemptable starts back only
  task automatic hold_case(bit from_schedule);
    int pre_count = starts_of(6);
    int exp_count = starts_of(2);
    if (from_schedule) gate.hold <= 1'b1;
    else hold <= 1'b1;
    wait_cycles(2);
    for (int i = 0; i < 3; i++) begin
      enqueue(6, 0, $urandom_range(300, 64), EDIT_KEEP);
      enqueue(2, 0, $urandom_range(300, 64), EDIT_KEEP);
    end
    wait_cycles(400);
    if (starts_of(6) != pre_count) $fatal(1, "preemptable start under hold");
    if (starts_of(2) != exp_count + 3) $fatal(1, "express frames held back by the hold");
    gate.hold <= 1'b0;
    hold <= 1'b0;
    wait_idle();
    if (starts_of(6) != pre_count + 3) $fatal(1, "preemptable frames lost under hold");
    checks += 3;
  endtask

  // Shaped class against a backlogged lower class on the same side: the
  // shaped class's wire bits over 64,000 cycles follow its idle slope
  task automatic cbs_rate(int shaped, int lower, bj_speed_e speed, int idle_kbps);
    localparam int Window = 64_000;
    int w0;
    int len = 300;
    longint bits = 0;
    longint lower_bits = 0;
    real expected;
    real tolerance;
    cfg.speed <= speed;
    cfg.cbs_enable[shaped] <= 1'b1;
    cfg.idle_slope[shaped] <= idle_kbps;
    w0 = cycle + 3000;
    while (cycle < w0 + Window + 10) begin
      if (queue[shaped].size() < 3) enqueue(shaped, 0, len, EDIT_KEEP);
      if (queue[lower].size() < 3) enqueue(lower, 0, 200, EDIT_KEEP);
      @(posedge clk);
    end
    wait_idle();
    foreach (class_start_cycle[shaped][i]) begin
      if (class_start_cycle[shaped][i] >= w0 && class_start_cycle[shaped][i] < w0 + Window)
        bits += class_start_bits[shaped][i];
    end
    foreach (class_start_cycle[lower][i]) begin
      if (class_start_cycle[lower][i] >= w0 && class_start_cycle[lower][i] < w0 + Window)
        lower_bits += class_start_bits[lower][i];
    end
    // One cycle at 1 kb/s earns 1/320,000 bit
    expected  = real'(idle_kbps) * real'(Window) / 320_000.0;
    tolerance = real'((len + 20) * 8) + real'(idle_kbps) / 320_000.0;
    $display("tb_tx_port: class %0d shaped at %0d kb/s: %0d bits in %0d cycles, want %0.1f;",
             shaped, idle_kbps, bits, Window, expected, " class %0d sent %0d bits", lower,
             lower_bits);
    if (real'(bits) > expected + tolerance || real'(bits) < expected - tolerance)
      $fatal(1, "shaped rate off by %0.1f bits, allowed %0.1f", real'(bits) - expected, tolerance);
    // The lower class takes what the shaped class leaves, at least a third of the window
    if (lower_bits < longint'(Window) * 128 / 3) $fatal(1, "lower class starved by the shaper");
    checks += 2;
  endtask

  // Strict priority above the shaper and lower classes while its credit is negative
  task automatic cbs_order();
    int mark = start_log[SIDE_EXP].size();
    cfg.cbs_enable[2] <= 1'b1;
    cfg.idle_slope[2] <= 250_000;
    stall_side[SIDE_EXP] <= 1'b1;
    enqueue(0, 0, 1000, EDIT_KEEP);
    wait_cycles(30);
    enqueue(2, 0, 300, EDIT_KEEP);
    enqueue(2, 0, 300, EDIT_KEEP);
    enqueue(1, 0, 100, EDIT_KEEP);
    enqueue(1, 0, 100, EDIT_KEEP);
    enqueue(3, 0, 100, EDIT_KEEP);
    wait_cycles(300);
    stall_side[SIDE_EXP] <= 1'b0;
    wait_idle();
    expect_order(SIDE_EXP, mark, '{0, 3, 2, 1, 1, 2});
    cfg.cbs_enable[2] <= 1'b0;
  endtask

  // Two 300-octet frames of a class shaped at 1,250,000 kb/s are 655 cycles
  // apart (2,560 bits x 320,000 / 1,250,000) when they start at zero credit.
  // Credit earned while the queue was empty or the gate was closed would let
  // the second one follow at once.
  task automatic cbs_gap(int closed_cycles, bit close_before);
    int n = starts_of(2);
    int gap;
    cfg.cbs_enable[2] <= 1'b1;
    cfg.idle_slope[2] <= 1_250_000;
    if (close_before) begin
      gate.open[2] <= 1'b0;
      gate.ttc[2] <= '0;
    end
    wait_cycles(5000);
    enqueue(2, 0, 300, EDIT_KEEP);
    enqueue(2, 0, 300, EDIT_KEEP);
    if (close_before) begin
      wait_cycles(5000);
      if (starts_of(2) != n) $fatal(1, "shaped class started with its gate closed");
      gate.open[2] <= 1'b1;
      gate.ttc[2] <= TTC_NEVER;
    end
    while (starts_of(2) == n) @(posedge clk);
    if (closed_cycles != 0) begin
      gate.open[2] <= 1'b0;
      gate.ttc[2] <= '0;
      wait_cycles(closed_cycles);
      gate.open[2] <= 1'b1;
      gate.ttc[2] <= TTC_NEVER;
    end
    wait_idle();
    gap = class_start_cycle[2][n+1] - class_start_cycle[2][n];
    $display("tb_tx_port: shaped frames %0d cycles apart, gate closed %0d cycles", gap,
             closed_cycles);
    if (gap < 630 + closed_cycles || gap > 670 + closed_cycles)
      $fatal(1, "shaped frames %0d cycles apart, want 630 to 670 plus %0d", gap, closed_cycles);
    cfg.cbs_enable[2] <= 1'b0;
    checks++;
  endtask

  // Credit built up behind a stalled frame is cleared once the shaped queue
  // is empty, so two later frames are again 630 to 670 cycles apart
  task automatic cbs_clear();
    int n;
    int gap;
    cfg.cbs_enable[2] <= 1'b1;
    cfg.idle_slope[2] <= 1_250_000;
    stall_side[SIDE_EXP] <= 1'b1;
    enqueue(0, 0, 1000, EDIT_KEEP);
    wait_cycles(30);
    enqueue(2, 0, 64, EDIT_KEEP);
    wait_cycles(3000);
    stall_side[SIDE_EXP] <= 1'b0;
    wait_idle();
    n = starts_of(2);
    enqueue(2, 0, 300, EDIT_KEEP);
    enqueue(2, 0, 300, EDIT_KEEP);
    wait_idle();
    gap = class_start_cycle[2][n+1] - class_start_cycle[2][n];
    $display("tb_tx_port: shaped frames %0d cycles apart after a cleared credit", gap);
    if (gap < 630 || gap > 670) $fatal(1, "positive credit kept with an empty queue (gap %0d)", gap);
    cfg.cbs_enable[2] <= 1'b0;
    checks++;
  endtask

  // Gates, hold, length-aware gating, the shaper, transmit records and
  // timestamps on a network port
  // Long frames on both sides with reads served only at the port's own
  // visits of the wheel, and a MAC that takes beats at exactly 25 Gb/s. No
  // side may run dry inside a frame.
  task automatic read_bounds();
    int lens[4] = '{9216, 1518, 9216, 200};
    cfg.speed <= SPEED_25G;
    cfg.preempt <= 8'hF0;
    preempt_active <= 1'b0;
    wait_cycles(4);
    for (int s = 0; s < NUM_SIDES; s++) sink_credit[s] = 0.0;
    worst_grant = 1'b1;
    line_sink = 1'b1;
    dry_beats = 0;
    displaced = 0;
    for (int i = 0; i < 24; i++) enqueue(i % 3 == 2 ? 5 : 1 + i % 2, 0, lens[i%4], EDIT_KEEP);
    wait_idle();
    worst_grant = 1'b0;
    line_sink = 1'b0;
    preempt_active <= 1'b1;
    wait_cycles(4);
    $display("%s: read bounds: %0d dry cycles, %0d staging reads displaced", TbName, dry_beats,
             displaced);
    if (dry_beats != 0) $fatal(1, "a side ran dry inside a frame with reads at its own visits");
    if (displaced == 0) $fatal(1, "no staging read was displaced at a frame start");
    checks++;
  endtask

  function automatic real wire_rate(bj_speed_e speed);
    case (speed)
      SPEED_1G:  return 3.125;
      SPEED_2G5: return 7.8125;
      SPEED_10G: return 31.25;
      default:   return BitsPerCycle;
    endcase
  endfunction

  task automatic start_wire_sink(bj_speed_e speed);
    cfg.speed <= speed;
    wire_bits_per_cycle = wire_rate(speed);
    foreach (wire_debt[s]) wire_debt[s] = 0.0;
    wire_sink = 1'b1;
    wait_cycles(4);
  endtask

  task automatic stop_wire_sink();
    wire_sink = 1'b0;
    cfg.speed <= SPEED_25G;
    wait_cycles(4);
  endtask

  // Back-to-back frames of 64 to 120 octets into gate windows of 1,500 to
  // 2,500 ns, closed for 500 to 1,000 ns, behind a MAC at the wire rate.
  // Every first beat must leave its frame's wire time before the close.
  task automatic window_case(int cls, bj_speed_e speed, int count);
    start_wire_sink(speed);
    window_class = cls;
    window_open_min = 480;
    window_open_max = 800;
    window_closed_min = 160;
    window_closed_max = 320;
    window_starts = 0;
    window_worst_slack = 1 << 30;
    window_run = 1'b1;
    while (window_starts < count) begin
      if (queue[cls].size() < 2) enqueue(cls, 0, $urandom_range(120, 64), EDIT_KEEP);
      @(posedge clk);
    end
    window_run = 1'b0;
    gate_default();
    wait_idle();
    stop_wire_sink();
    $display("%s: class %0d at speed %0d, %0d starts in gate windows, least slack %0d ps", TbName,
             cls, speed, count, window_worst_slack);
  endtask

  function automatic void turn_fail(string msg);
    if (!turn_keep_going) $fatal(1, "%s", msg);
    $display("%s: FAIL %s", TbName, msg);
    turn_errors++;
  endfunction

  task automatic turn_reset();
    for (int s = 0; s < NUM_SIDES; s++) begin
      turn_class[s] = -1;
      turn_staged[s] = -1;
      turn_select[s] = -1;
      turn_first[s] = -1;
      turn_last[s] = -1;
    end
    turn_arm_side = -1;
    turn_block = TurnNone;
    turn_watch_clear = 1'b0;
    turn_clear = -1;
  endtask

  task automatic turn_wait_select(int s);
    int deadline = cycle + TurnBlockCycles;
    while (turn_select[s] < 0 && cycle < deadline) @(posedge clk);
    if (turn_select[s] < 0) $fatal(1, "turn case: side %0d never selected its frame", s);
  endtask

  // Preemption inactive. A preemptable frame of class 5 is selected and kept
  // back from its first beat by the schedule's hold, the software hold, its
  // closed gate, or a close 20 ns ahead that it never fits. An express frame
  // of class 2 queued meanwhile must go out on the idle wire within 8 cycles
  // of its staging, and the preemptable frame once its block clears and the
  // express frame's last beat is taken.
  task automatic turn_pre_kept(turn_block_e block, bit by_fit);
    string name = by_fit ? "fit" : block == TurnSchedHold ? "schedule hold"
        : block == TurnSoftHold ? "software hold" : "gate";
    int clear_at;
    turn_reset();
    turn_class[SIDE_PRE] = 5;
    turn_block = block;
    turn_arm_side = SIDE_PRE;
    enqueue(5, 0, 600, EDIT_KEEP);
    turn_wait_select(SIDE_PRE);
    if (by_fit) begin
      wait_cycles(10);
      gate.open[5] <= 1'b1;
      gate.ttc[5] <= TTC_W'(20);
    end
    wait_cycles(20);
    turn_class[SIDE_EXP] = 2;
    enqueue(2, 0, 200, EDIT_KEEP);
    wait_cycles(TurnBlockCycles);

    if (turn_first[SIDE_PRE] >= 0)
      turn_fail($sformatf("turn %s: preemptable first beat in cycle %0d under its block", name,
                          turn_first[SIDE_PRE]));
    if (turn_first[SIDE_EXP] < 0 || turn_staged[SIDE_EXP] < 0)
      turn_fail($sformatf("turn %s: express frame staged in cycle %0d not out after %0d cycles",
                          name, turn_staged[SIDE_EXP], TurnBlockCycles));
    else if (turn_first[SIDE_EXP] - turn_staged[SIDE_EXP] > MaxExpressDelay)
      turn_fail($sformatf("turn %s: express first beat %0d cycles after staging, want at most %0d",
                          name, turn_first[SIDE_EXP] - turn_staged[SIDE_EXP], MaxExpressDelay));
    if (turn_first[SIDE_EXP] >= 0 && turn_last[SIDE_EXP] < 0)
      turn_fail($sformatf("turn %s: express last beat not taken", name));
    checks += 3;

    turn_watch_clear = 1'b1;
    gate_default();
    hold <= 1'b0;
    wait_idle();
    if (turn_first[SIDE_PRE] < 0 || turn_clear < 0 || turn_first[SIDE_EXP] < 0)
      $fatal(1, "turn %s: frames lost", name);
    clear_at = turn_clear > turn_last[SIDE_EXP] ? turn_clear : turn_last[SIDE_EXP];
    if (turn_first[SIDE_PRE] <= turn_last[SIDE_EXP])
      turn_fail($sformatf("turn %s: preemptable first beat in cycle %0d, express last beat in cycle %0d",
                          name, turn_first[SIDE_PRE], turn_last[SIDE_EXP]));
    else if (turn_first[SIDE_PRE] > clear_at + TurnDelay)
      turn_fail($sformatf("turn %s: preemptable first beat %0d cycles after its block cleared",
                          name, turn_first[SIDE_PRE] - clear_at));
    checks += 2;
    $display("%s: turn %s: express out %0d cycles after staging, preemptable %0d after its release",
             TbName, name, turn_first[SIDE_EXP] - turn_staged[SIDE_EXP],
             turn_first[SIDE_PRE] - clear_at);
  endtask

  // Preemption inactive. An express frame of class 2 is selected and kept
  // back by its gate closing, or by a close 20 ns ahead that it never fits.
  // A 1,500-octet preemptable frame of class 5 queued meanwhile must go out
  // on the idle wire within 8 cycles of its staging. The express gate then
  // clears while that frame is on the wire, and the express first beat must
  // wait for its last beat.
  task automatic turn_exp_kept(bit by_fit);
    string name = by_fit ? "express fit" : "express gate";
    int deadline;
    turn_reset();
    turn_class[SIDE_EXP] = 2;
    turn_block = TurnGate;
    turn_arm_side = SIDE_EXP;
    enqueue(2, 0, 200, EDIT_KEEP);
    turn_wait_select(SIDE_EXP);
    if (by_fit) begin
      wait_cycles(10);
      gate.open[2] <= 1'b1;
      gate.ttc[2] <= TTC_W'(20);
    end
    wait_cycles(20);
    turn_class[SIDE_PRE] = 5;
    enqueue(5, 0, 1500, EDIT_KEEP);
    deadline = cycle + TurnBlockCycles;
    while (turn_first[SIDE_PRE] < 0 && cycle < deadline) @(posedge clk);

    if (turn_first[SIDE_EXP] >= 0)
      turn_fail($sformatf("turn %s: express first beat in cycle %0d under its block", name,
                          turn_first[SIDE_EXP]));
    if (turn_first[SIDE_PRE] < 0 || turn_staged[SIDE_PRE] < 0)
      turn_fail($sformatf("turn %s: preemptable frame staged in cycle %0d not out after %0d cycles",
                          name, turn_staged[SIDE_PRE], TurnBlockCycles));
    else if (turn_first[SIDE_PRE] - turn_staged[SIDE_PRE] > TurnDelay)
      turn_fail($sformatf("turn %s: preemptable first beat %0d cycles after staging, want at most %0d",
                          name, turn_first[SIDE_PRE] - turn_staged[SIDE_PRE], TurnDelay));
    checks += 2;

    // Clear the express block while the preemptable frame is on the wire
    wait_cycles(10);
    if (turn_last[SIDE_PRE] >= 0)
      $fatal(1, "turn %s: preemptable frame ended before the express block cleared", name);
    gate_default();
    wait_idle();
    if (turn_first[SIDE_PRE] < 0 || turn_first[SIDE_EXP] < 0)
      $fatal(1, "turn %s: frames lost", name);
    if (turn_first[SIDE_EXP] <= turn_last[SIDE_PRE])
      turn_fail($sformatf("turn %s: express first beat in cycle %0d, preemptable last beat in cycle %0d",
                          name, turn_first[SIDE_EXP], turn_last[SIDE_PRE]));
    else if (turn_first[SIDE_EXP] > turn_last[SIDE_PRE] + TurnDelay)
      turn_fail($sformatf("turn %s: express first beat %0d cycles after the preemptable last beat",
                          name, turn_first[SIDE_EXP] - turn_last[SIDE_PRE]));
    checks += 2;
    $display("%s: turn %s: preemptable out %0d cycles after staging, express %0d after its last beat",
             TbName, name, turn_first[SIDE_PRE] - turn_staged[SIDE_PRE],
             turn_first[SIDE_EXP] - turn_last[SIDE_PRE]);
  endtask

  // Preemption active with a 1,500-octet preemptable frame on the wire. An
  // express frame is selected, and preemption goes inactive in the next
  // cycle, before its first beat. That first beat must wait for the
  // preemptable frame's last beat.
  task automatic turn_inactive_mid_frame();
    int deadline;
    preempt_active <= 1'b1;
    wait_cycles(4);
    turn_reset();
    enqueue(5, 0, 1500, EDIT_KEEP);
    deadline = cycle + TurnBlockCycles;
    while (turn_first[SIDE_PRE] < 0 && cycle < deadline) @(posedge clk);
    if (turn_first[SIDE_PRE] < 0) $fatal(1, "turn mid-frame: preemptable frame never started");
    turn_block = TurnInactive;
    turn_arm_side = SIDE_EXP;
    enqueue(2, 0, 200, EDIT_KEEP);
    wait_idle();
    if (turn_select[SIDE_EXP] < 0 || turn_first[SIDE_EXP] < 0 || turn_last[SIDE_PRE] < 0)
      $fatal(1, "turn mid-frame: frames lost");
    if (turn_select[SIDE_EXP] + 4 > turn_last[SIDE_PRE])
      $fatal(1, "turn mid-frame: express selected in cycle %0d, too late beside the last beat in %0d",
             turn_select[SIDE_EXP], turn_last[SIDE_PRE]);
    if (turn_first[SIDE_EXP] <= turn_last[SIDE_PRE])
      turn_fail($sformatf("turn mid-frame: express first beat in cycle %0d, preemptable last beat in cycle %0d",
                          turn_first[SIDE_EXP], turn_last[SIDE_PRE]));
    else if (turn_first[SIDE_EXP] > turn_last[SIDE_PRE] + TurnDelay)
      turn_fail($sformatf("turn mid-frame: express first beat %0d cycles after the preemptable last beat",
                          turn_first[SIDE_EXP] - turn_last[SIDE_PRE]));
    checks += 2;
    $display("%s: turn mid-frame: express selected %0d cycles before the preemptable last beat, out %0d after it",
             TbName, turn_last[SIDE_PRE] - turn_select[SIDE_EXP],
             turn_first[SIDE_EXP] - turn_last[SIDE_PRE]);
  endtask

  // The two sides as one transmitter, each kept back in turn
  task automatic turn_tests();
    sink_ready_pct = 100;
    cfg.preempt <= 8'hF0;
    preempt_active <= 1'b0;
    wait_cycles(4);
    turn_pre_kept(TurnSchedHold, 1'b0);
    turn_pre_kept(TurnSoftHold, 1'b0);
    turn_pre_kept(TurnGate, 1'b0);
    turn_pre_kept(TurnGate, 1'b1);
    turn_exp_kept(1'b0);
    turn_exp_kept(1'b1);
    turn_inactive_mid_frame();
    sink_ready_pct = 75;
  endtask

  // Preemption inactive at 10 Gb/s: an express frame that arrives behind a
  // backlog of long preemptable frames goes next, after the frame in flight
  task automatic inactive_backlog_case();
    int pre_mark;
    int exp_mark;
    int pre_at;
    start_wire_sink(SPEED_10G);
    pre_mark = start_log[SIDE_PRE].size();
    exp_mark = start_log[SIDE_EXP].size();
    for (int i = 0; i < 12; i++) enqueue(4 + i % 4, 0, $urandom_range(1500, 1300), EDIT_KEEP);
    while (start_log[SIDE_PRE].size() < pre_mark + 2) @(posedge clk);
    enqueue($urandom_range(3, 1), 0, $urandom_range(300, 64), EDIT_KEEP);
    pre_at = start_log[SIDE_PRE].size();
    while (start_log[SIDE_EXP].size() == exp_mark) @(posedge clk);
    if (start_log[SIDE_PRE].size() != pre_at)
      $fatal(1, "express frame started behind %0d more preemptable frames",
             start_log[SIDE_PRE].size() - pre_at);
    wait_idle();
    stop_wire_sink();
    checks++;
  endtask

  task automatic schedule_tests();
    int exp_mark;
    int pre_mark;
    bj_speed_e window_speeds[3] = '{SPEED_1G, SPEED_2G5, SPEED_10G};
    ts_req_pct = 30;
    spare_pct = 70;
    sink_ready_pct = 75;

    // Random traffic with schedule holds toggling under it
    sched_hold_random = 1'b1;
    random_traffic(400, 1'b1);
    sched_hold_random = 1'b0;
    gate_default();
    cfg.preempt <= 8'hF0;
    wait_cycles(5);

    gate_closed_case(2, 1);
    gate_closed_case(6, 5);
    hold_case(1'b1);
    hold_case(1'b0);

    // Length-aware gating on the express side, none on the preemptable side
    // while preemption is active
    sink_ready_pct = 100;
    lag_tests(1);
    lag_case(5, 0, 1500, EDIT_KEEP, 1'b0, 40, 1'b1);

    // Preemption inactive: both sides as one transmitter, the preemptable
    // side under length-aware gating
    preempt_active <= 1'b0;
    one_tx_check = 1'b1;
    wait_cycles(4);
    lag_tests(5);
    late_release_case(5, SPEED_25G, 0, 1500, EDIT_KEEP, 1'b0, 1'b1);
    late_release_case(6, SPEED_10G, 0, 1497, EDIT_PUSH, 1'b0, 1'b1);
    late_release_case(4, SPEED_1G, 2, 66, EDIT_POP, 1'b0, 1'b0);
    late_release_case(7, SPEED_2G5, 0, 200, EDIT_KEEP, 1'b1, 1'b1);
    cfg.speed <= SPEED_25G;
    sink_ready_pct = 75;
    exp_mark = start_log[SIDE_EXP].size();
    pre_mark = start_log[SIDE_PRE].size();
    random_traffic(400, 1'b1);
    if (start_log[SIDE_EXP].size() == exp_mark || start_log[SIDE_PRE].size() == pre_mark)
      $fatal(1, "one side idle through the inactive run");
    one_tx_check = 1'b0;
    preempt_active <= 1'b1;
    cfg.preempt <= 8'hF0;
    wait_cycles(4);

    // Credit-based shaper
    sink_ready_pct = 100;
    bounded_grant = 1'b1;
    cbs_order();
    cbs_gap(0, 1'b0);
    cbs_gap(0, 1'b1);
    cbs_gap(2000, 1'b0);
    cbs_clear();
    cbs_rate(2, 1, SPEED_25G, 6_250_000);
    cbs_rate(2, 1, SPEED_10G, 2_500_000);
    cbs_rate(6, 4, SPEED_25G, 3_000_000);
    cfg.cbs_enable <= '0;
    bounded_grant = 1'b0;
    cfg.speed <= SPEED_25G;

    // Length-aware gating at the MAC's pace: express frames with preemption
    // active, preemptable ones with it inactive
    foreach (window_speeds[i]) window_case(1, window_speeds[i], 80);
    preempt_active <= 1'b0;
    wait_cycles(4);
    foreach (window_speeds[i]) window_case(5, window_speeds[i], 80);
    inactive_backlog_case();
    turn_tests();
    preempt_active <= 1'b1;
    wait_cycles(4);

    read_bounds();

    if (turn_errors != 0) $fatal(1, "%0d turn checks failed", turn_errors);
    if (ts_checked == 0) $fatal(1, "no egress timestamp checked");
    if (stats_checked != frames_done)
      $fatal(1, "%0d transmit records for %0d frames", stats_checked, frames_done);
    $display("tb_tx_port: port %0d, %0d frames, %0d records, %0d timestamps", DutPort, frames_done,
             stats_checked, ts_checked);
  endtask

endmodule
