// Unit test of the receive adapter (port 0) and the management gearbox

`timescale 1ns / 1ps

module tb_rx_adapter;
  import bj_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int CellsPerSide = 4096;
  localparam int ExcuseWindow = 8;
  localparam logic [31:0] Poly = 32'hEDB8_8320;

  // Frame on the stimulus side, with what the model expects of it
  class Frame;
    byte unsigned bytes[$];
    bit tuser;
    int pause_beat = -1;
    int pause_len;
    // model results
    bit dropped;
    bit done;
    bj_class_t aclass;
    bj_ts_t ts;
    logic [TAG_W-1:0] tag;
    int head_idx;
    int cells;
    int stored;
    bit cut;
    bj_rxerr_e cut_cause;
    bj_rxerr_e err;
  endclass

  class GbFrame;
    byte unsigned bytes[$];
    bit tuser;
    bj_host_rx_sb_t sb;
    int side;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #1.5625 clk = ~clk;

  bj_port_cfg_t cfg;
  bj_time_t now;
  logic [NUM_SIDES-1:0] rx_valid;
  logic [NUM_SIDES-1:0] rx_ready;
  bj_beat_t [NUM_SIDES-1:0] rx_beat;
  bj_host_rx_sb_t [NUM_SIDES-1:0] rx_host;
  bj_ts_t [NUM_SIDES-1:0] rx_ts;
  logic [NUM_SIDES-1:0] alloc_valid;
  bj_cell_t [NUM_SIDES-1:0] alloc_cell;
  logic [NUM_SIDES-1:0] alloc_ready;
  logic [NUM_SIDES-1:0] alloc_dry;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] adm_ok;
  logic [NUM_SIDES-1:0] wr_valid;
  logic [NUM_SIDES-1:0] wr_ready;
  bj_wr_req_t [NUM_SIDES-1:0] wr_req;
  logic [NUM_SIDES-1:0] hdr_valid;
  logic [NUM_SIDES-1:0] hdr_ready;
  bj_hdr_t [NUM_SIDES-1:0] hdr;
  logic [NUM_SIDES-1:0] end_valid;
  bj_end_t [NUM_SIDES-1:0] end_rec;
  logic [NUM_SIDES-1:0] retire;
  bj_rx_stat_t [NUM_SIDES-1:0] stat;
  bj_ct_prog_t ct_prog;
  bj_ct_replay_t ct_replay = '0;
  bj_ct_stream_t ct_stream;

  bj_rx_adapter #(
      .PORT(0)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .cfg_i        (cfg),
      .time_i       (now),
      .rx_valid_i   (rx_valid),
      .rx_ready_o   (rx_ready),
      .rx_beat_i    (rx_beat),
      .rx_host_i    (rx_host),
      .rx_ts_i      (rx_ts),
      .alloc_valid_i(alloc_valid),
      .alloc_cell_i (alloc_cell),
      .alloc_ready_o(alloc_ready),
      .alloc_dry_i  (alloc_dry),
      .adm_ok_i     (adm_ok),
      .wr_valid_o   (wr_valid),
      .wr_ready_i   (wr_ready),
      .wr_req_o     (wr_req),
      .hdr_valid_o  (hdr_valid),
      .hdr_ready_i  (hdr_ready),
      .hdr_o        (hdr),
      .end_valid_o  (end_valid),
      .end_o        (end_rec),
      .retire_i     (retire),
      .stat_o       (stat),
      .ct_replay_i  (ct_replay),
      .ct_prog_o    (ct_prog),
      .ct_stream_o  (ct_stream)
  );

  // Test state
  int checks = 0;
  int cycle = 0;
  bit running = 1'b0;

  // Knobs per phase
  bit strict_ready = 1'b0;
  int gap_pct = 0;
  int stir = 0;
  int wr_stall_pct = 0;
  int wr_stall_max = 1;
  int hdr_stall_pct = 0;
  int alloc_idle_pct = 0;
  int retire_max_delay = 4;
  bit [NUM_SIDES-1:0] retire_hold = '0;
  bit [NUM_SIDES-1:0] dry_mode = '0;

  // Stimulus
  Frame tx_q[NUM_SIDES][$];
  Frame cur[NUM_SIDES];
  int beat_idx[NUM_SIDES];
  int pause_left[NUM_SIDES];
  bit beat_taken[NUM_SIDES];
  bit paused_mid[NUM_SIDES];

  // Model
  int pending[NUM_SIDES];
  logic [TAG_W-1:0] tag_next[NUM_SIDES];
  int consumed[NUM_SIDES];
  bj_cell_t issued[NUM_SIDES][$];
  bj_cell_t pool[NUM_SIDES][$];
  bj_wr_req_t written[bj_cell_t];
  int owner[bj_cell_t];
  Frame exp_hdr_q[NUM_SIDES][$];
  Frame exp_end_q[NUM_SIDES][$];
  Frame model_cur[NUM_SIDES];
  bit model_store[NUM_SIDES];
  int model_cells[NUM_SIDES];
  int model_octets[NUM_SIDES];
  int retire_due[NUM_SIDES][$];
  int wr_stall_left[NUM_SIDES];

  // Statistics: model and observed, indexed by bit of bj_rx_stat_t
  localparam int NumStats = $bits(bj_rx_stat_t);
  localparam bj_rx_stat_t StatValueMask = '{len: '1, cast: bj_cast_e'('1), default: '0};
  logic [NumStats-1:0] stat_value_mask = StatValueMask;
  int n_cast[3];
  int stat_model[NUM_SIDES][NumStats];
  int stat_seen[NUM_SIDES][NumStats];
  Frame last_end[NUM_SIDES];

  // Coverage of the cases the test has to reach
  int ends_during_pause = 0;
  int stall_cycles[NUM_SIDES];
  int last_wait[NUM_SIDES];
  int short_end[NUM_SIDES];
  int wr_wait_run[NUM_SIDES];
  int wr_wait_max[NUM_SIDES];
  int stall_run[NUM_SIDES];
  int stall_max[NUM_SIDES];
  bit bank_bound = 1'b0;

  // Cut-through progress of side 0: the last frame stored, its beats, the
  // cells of it whose write was granted and the cells of earlier frames not
  // yet written
  Frame ct_frame;
  bj_beat_t ct_beats[$];
  int ct_written;
  int ct_older_open;
  int ct_stream_beats = 0;
  int ct_claims = 0;
  int ct_claims_queued = 0;
  int ct_claims_gone = 0;
  int ct_replay_tails = 0;
  int ct_done_err = 0;
  int ct_unsettled = 0;
  int ct_settle_lag = 0;

  // Frames claimed for a replay, in order, with the beats stored so far
  class CtRec;
    Frame f;
    bj_beat_t beats[$];
    int taken[$];
    int next;
    int claim_at;
    int claim_cycle;
    bit claimed;
  endclass

  CtRec ct_rec;
  int ct_claim_at_force = 0;
  CtRec ct_claimed[$];
  int ct_last_stream = -100;

  function automatic void fail(input string msg);
    $fatal(1, "tb_rx_adapter cycle %0d: %s", cycle, msg);
  endfunction

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  // Reference CRC
  function automatic logic [31:0] crc_run(input logic [31:0] crc, input byte unsigned b);
    crc ^= {24'd0, b};
    for (int i = 0; i < 8; i++) crc = crc[0] ? (crc >> 1) ^ Poly : crc >> 1;
    return crc;
  endfunction

  function automatic bit fcs_good(input byte unsigned bytes[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) crc = crc_run(crc, bytes[i]);
    return crc == CRC_RESIDUE;
  endfunction

  // Frame builder: n octets with FCS, optionally C-tagged
  function automatic Frame make_frame(input int n, input bit ctag, input int pcp, input bit bad_fcs,
                                      input bit tuser);
    Frame f = new();
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < n - 4; i++) f.bytes.push_back(8'($urandom));
    if (n - 4 >= 6 && $urandom_range(3, 0) == 0) begin
      for (int i = 0; i < 6; i++) f.bytes[i] = 8'hff;
    end
    if (ctag && n - 4 > 15) begin
      f.bytes[12] = 8'h81;
      f.bytes[13] = 8'h00;
      f.bytes[14] = {3'(pcp), 5'($urandom)};
    end else if (n - 4 > 13 && f.bytes[12] == 8'h81 && f.bytes[13] == 8'h00) begin
      f.bytes[13] = 8'h01;
    end
    foreach (f.bytes[i]) crc = crc_run(crc, f.bytes[i]);
    crc = ~crc;
    for (int i = 0; i < 4; i++) f.bytes.push_back(crc[8*i+:8]);
    if (bad_fcs) begin
      int pos = $urandom_range(n - 1, 0);
      f.bytes[pos] ^= 8'h10;
    end
    f.tuser = tuser;
    return f;
  endfunction

  function automatic bj_beat_t make_beat(Frame f, int index);
    bj_beat_t beat;
    int n = f.bytes.size();
    beat = '0;
    for (int j = 0; j < KEEP_W; j++) begin
      int pos = KEEP_W * index + j;
      if (pos < n) begin
        beat.data[8*j+:8] = f.bytes[pos];
        beat.keep[j] = 1'b1;
      end else begin
        beat.data[8*j+:8] = 8'($urandom);
      end
    end
    beat.last = KEEP_W * (index + 1) >= n;
    beat.err  = beat.last ? f.tuser : ($urandom_range(19, 0) == 0);
    return beat;
  endfunction

  function automatic int beats_of(Frame f);
    return (f.bytes.size() + KEEP_W - 1) / KEEP_W;
  endfunction

  function automatic int held(input int s);
    return issued[s].size() - consumed[s];
  endfunction

  function automatic bj_cast_e cast_of(Frame f);
    bit all_ones = 1'b1;
    for (int i = 0; i < 6; i++) if (f.bytes[i] != 8'hff) all_ones = 1'b0;
    if (all_ones) return CAST_BROADCAST;
    return f.bytes[0][0] ? CAST_MULTICAST : CAST_UNICAST;
  endfunction

  function automatic int stat_bit(input string name);
    bj_rx_stat_t probe;
    probe = '0;
    case (name)
      "frame": probe.frame = 1'b1;
      "drop_admission": probe.drop_admission = 1'b1;
      "drop_commit_full": probe.drop_commit_full = 1'b1;
      "drop_port_down": probe.drop_port_down = 1'b1;
      "drop_short": probe.drop_short = 1'b1;
      "err_tuser": probe.err_tuser = 1'b1;
      "err_fcs": probe.err_fcs = 1'b1;
      "err_runt": probe.err_runt = 1'b1;
      "err_oversize": probe.err_oversize = 1'b1;
      "err_trunc": probe.err_trunc = 1'b1;
      default: probe = '0;
    endcase
    for (int i = 0; i < NumStats; i++) if (probe[i]) return i;
    return 0;
  endfunction

  function automatic string err_stat(input bj_rxerr_e err);
    case (err)
      RXERR_TUSER: return "err_tuser";
      RXERR_FCS: return "err_fcs";
      RXERR_RUNT: return "err_runt";
      RXERR_OVERSIZE: return "err_oversize";
      RXERR_TRUNC: return "err_trunc";
      default: return "";
    endcase
  endfunction

  // Contract model of one accepted beat
  task automatic model_beat(input int s, Frame f, input int index, input bj_beat_t beat);
    int k = 0;
    for (int j = 0; j < KEEP_W; j++) k += int'(beat.keep[j]);

    if (index == 0) begin
      logic [PCP_W-1:0] pcp;
      bit ctag = beat.data[8*12+:8] == 8'h81 && beat.data[8*13+:8] == 8'h00;
      pcp = ctag ? beat.data[8*14+5+:3] : cfg.default_pcp;
      f.aclass = cfg.prio_map[pcp];
      f.ts = {now.sec, now.ns};
      f.dropped = 1'b1;
      if (!cfg.enable) stat_model[s][stat_bit("drop_port_down")]++;
      else if (beat.last) stat_model[s][stat_bit("drop_short")]++;
      else if (pending[s] == COMMIT_DEPTH) stat_model[s][stat_bit("drop_commit_full")]++;
      else if (!adm_ok[s][f.aclass] || held(s) == 0) stat_model[s][stat_bit("drop_admission")]++;
      else f.dropped = 1'b0;
      model_cur[s] = f;
      model_store[s] = !f.dropped;
      model_cells[s] = 0;
      model_octets[s] = 0;
      if (!f.dropped) begin
        f.tag = tag_next[s];
        tag_next[s]++;
        f.head_idx = consumed[s];
        pending[s]++;
        exp_hdr_q[s].push_back(f);
        exp_end_q[s].push_back(f);
      end
    end

    if (model_store[s]) begin
      model_octets[s] += k;
      if (index % BEATS_PER_CELL == BEATS_PER_CELL - 1 || beat.last) begin
        if (!beat.last && model_cells[s] == MAX_FRAME_CELLS - 1) begin
          f.cut = 1'b1;
          f.cut_cause = RXERR_OVERSIZE;
        end else if (!beat.last && held(s) < 3) begin
          check(alloc_dry[s] == 1'b1, "frame cut short while the pool was not dry");
          f.cut = 1'b1;
          f.cut_cause = RXERR_TRUNC;
        end
        model_cells[s]++;
        consumed[s]++;
        if (beat.last || f.cut) begin
          f.cells = model_cells[s];
          f.stored = model_octets[s];
          model_store[s] = 1'b0;
        end
      end
    end

    if (beat.last && !f.dropped) begin
      if (f.tuser) f.err = RXERR_TUSER;
      else if (f.cut) f.err = f.cut_cause;
      else if (f.stored < MIN_FRAME_OCTETS) f.err = RXERR_RUNT;
      else if (!fcs_good(f.bytes)) f.err = RXERR_FCS;
      else f.err = RXERR_NONE;
      f.done = 1'b1;
    end
  endtask

  // Header record against the model
  task automatic check_header(input int s, input bj_hdr_t h);
    Frame f;
    int   len;
    if (exp_hdr_q[s].size() == 0) fail($sformatf("side %0d: header with no frame", s));
    f   = exp_hdr_q[s].pop_front();
    len = f.bytes.size() < HDR_OCTETS ? f.bytes.size() : HDR_OCTETS;
    check(h.len == HDR_LEN_W'(len), $sformatf("side %0d: header len %0d, want %0d", s, h.len, len));
    for (int i = 0; i < HDR_OCTETS; i++) begin
      byte unsigned want = i < len ? f.bytes[i] : 8'h00;
      check(h.data[8*i+:8] == want, $sformatf(
            "side %0d: header octet %0d is %02x, want %02x", s, i, h.data[8*i+:8], want));
    end
    check(h.stream == stream_of(0, s), "header stream");
    check(h.tag == f.tag, $sformatf("side %0d: header tag %0d, want %0d", s, h.tag, f.tag));
    check(h.head == issued[s][f.head_idx], $sformatf(
          "side %0d: header head %0d, want %0d (index %0d)",
          s,
          h.head,
          issued[s][f.head_idx],
          f.head_idx
          ));
    check(h.aclass == f.aclass, $sformatf(
          "side %0d: header class %0d, want %0d", s, h.aclass, f.aclass));
    check(h.host == '0, "header host sideband on a network port");
  endtask

  // End record and the frame's rows against the model
  task automatic check_end(input int s, input bj_end_t e);
    Frame f;
    if (exp_end_q[s].size() == 0) fail($sformatf("side %0d: end record with no frame", s));
    f = exp_end_q[s].pop_front();
    last_end[s] = f;
    stat_model[s][stat_bit("frame")]++;
    check(f.done, $sformatf("side %0d: end record before the frame ended", s));
    check(e.tag == f.tag, $sformatf("side %0d: end tag %0d, want %0d", s, e.tag, f.tag));
    check(e.len == LEN_W'(f.stored), $sformatf(
          "side %0d tag %0d: end len %0d, want %0d", s, f.tag, e.len, f.stored));
    check(e.cells == FRAME_CELLS_W'(f.cells), $sformatf(
          "side %0d tag %0d: cells %0d, want %0d", s, f.tag, e.cells, f.cells));
    check(e.err == f.err, $sformatf(
          "side %0d tag %0d: err %s, want %s", s, f.tag, e.err.name(), f.err.name()));
    check(e.cell0 == issued[s][f.head_idx], "end cell0");
    if (f.cells > 1) check(e.cell1 == issued[s][f.head_idx+1], "end cell1");
    if (f.cells > 2) check(e.cell2 == issued[s][f.head_idx+2], "end cell2");

    for (int c = 0; c < f.cells; c++) begin
      bj_cell_t addr = issued[s][f.head_idx+c];
      bj_wr_req_t w;
      int count = f.stored - CELL_OCTETS * c;
      bit last = c == f.cells - 1;
      if (count > CELL_OCTETS) count = CELL_OCTETS;
      if (!written.exists(addr))
        fail($sformatf("side %0d tag %0d: end before cell %0d written", s, f.tag, c));
      w = written[addr];
      check(w.aclass == f.aclass, "row class");
      check(w.row.count == CELL_COUNT_W'(count), $sformatf(
            "side %0d tag %0d cell %0d: count %0d, want %0d", s, f.tag, c, w.row.count, count));
      check(w.row.first == (c == 0), "row first");
      check(w.row.last == last, $sformatf("side %0d tag %0d cell %0d: last flag", s, f.tag, c));
      check(w.row.err == (last && f.err != RXERR_NONE), $sformatf(
            "side %0d tag %0d cell %0d: err flag", s, f.tag, c));
      check(w.row.ts == (c == 0 ? f.ts : '0), $sformatf(
            "side %0d tag %0d cell %0d: timestamp", s, f.tag, c));
      if (!last) begin
        check(w.row.next1 == issued[s][f.head_idx+c+1], "row next1");
        check(w.row.next2 == issued[s][f.head_idx+c+2], "row next2");
      end
      for (int i = 0; i < count; i++) begin
        check(w.row.data[8*i+:8] == f.bytes[CELL_OCTETS*c+i], $sformatf(
              "side %0d tag %0d cell %0d octet %0d", s, f.tag, c, i));
      end
      written.delete(addr);
      owner.delete(addr);
      pool[s].push_back(addr);
    end
    stat_model[s][stat_bit(err_stat(f.err))] += f.err != RXERR_NONE;
    if (!retire_hold[s]) retire_due[s].push_back(cycle + $urandom_range(retire_max_delay, 1));
    else retire_due[s].push_back(-1);
  endtask

  // Progress record of side 0 against the model
  task automatic check_ct_prog();
    int beats;
    if (ct_frame == null) begin
      check(!ct_prog.count.active, "progress record active before any frame");
      check(ct_prog.count.settled == (ct_older_open == 0), "settled before any frame");
      return;
    end
    beats = ct_beats.size();
    check(ct_prog.count.tag == ct_frame.tag, $sformatf(
          "progress tag %0d, want %0d", ct_prog.count.tag, ct_frame.tag));
    check(ct_prog.count.active, $sformatf("tag %0d: progress record not active", ct_frame.tag));
    if (ct_prog.count.settled) begin
      check(ct_older_open == 0, $sformatf(
            "tag %0d: settled with %0d cells of earlier frames unwritten", ct_frame.tag,
            ct_older_open));
    end else begin
      ct_unsettled++;
      check(ct_older_open != 0 || ct_settle_lag < 1, $sformatf(
            "tag %0d: not settled although every earlier cell is written", ct_frame.tag));
    end
    ct_settle_lag = !ct_prog.count.settled && ct_older_open == 0 ? ct_settle_lag + 1 : 0;
    check(int'(ct_prog.count.beats) == beats, $sformatf(
          "tag %0d: progress beats %0d, want %0d", ct_frame.tag, ct_prog.count.beats, beats));
    check(int'(ct_prog.count.cells) == ct_written, $sformatf(
          "tag %0d: progress cells %0d, want %0d", ct_frame.tag, ct_prog.count.cells, ct_written));
    if (ct_prog.count.done) begin
      check(!model_store[0] || model_cur[0] != ct_frame, $sformatf(
            "tag %0d: progress done while beats are still stored", ct_frame.tag));
      check(ct_frame.cut || ct_frame.done, $sformatf(
            "tag %0d: progress done before the frame ended", ct_frame.tag));
      check(ct_prog.count.err == (ct_frame.cut || ct_frame.err != RXERR_NONE), $sformatf(
            "tag %0d: progress err %0d", ct_frame.tag, ct_prog.count.err));
      if (ct_prog.count.err) ct_done_err++;
    end
  endtask

  // Stream of side 0 against the claimed frames: each from beat 0, in order,
  // once, with the frame's final stored beat flagged last
  task automatic check_ct_stream();
    CtRec r;
    bj_beat_t want;
    int n;
    int due;
    bit final_beat;
    if (!ct_stream.valid) return;
    check(ct_claimed.size() != 0, "stream beat with no frame claimed");
    if (ct_claimed.size() == 0) return;
    r = ct_claimed[0];
    n = int'(ct_stream.index);
    check(ct_stream.tag == r.f.tag && n == r.next && n < r.beats.size(), $sformatf(
          "stream tag %0d beat %0d, want tag %0d beat %0d of %0d stored", ct_stream.tag, n,
          r.f.tag, r.next, r.beats.size()));
    if (n >= r.beats.size()) return;

    // Beat 0 two cycles after the claim reaches the context, every beat one
    // cycle after the one before or after its own handshake
    due = r.taken[n] + 1 > ct_last_stream + 1 ? r.taken[n] + 1 : ct_last_stream + 1;
    if (n == 0 && r.claim_cycle + 3 > due) due = r.claim_cycle + 3;
    check(cycle == due, $sformatf("tag %0d: stream beat %0d in cycle %0d, want %0d", r.f.tag, n,
                                  cycle, due));
    ct_last_stream = cycle;
    final_beat = n == r.beats.size() - 1 && r.f.cut;
    want = r.beats[n];
    want.last = want.last || final_beat;
    want.err = want.err || final_beat;
    check(ct_stream.beat.beat == want, $sformatf("tag %0d: stream beat %0d", r.f.tag, n));
    check(ct_stream.beat.addr == issued[0][r.f.head_idx+n/BEATS_PER_CELL], $sformatf(
          "tag %0d: stream cell of beat %0d", r.f.tag, n));
    r.next++;
    ct_stream_beats++;
    if (ct_stream.beat.beat.last) void'(ct_claimed.pop_front());
  endtask

  // Claims of side 0's frame on show, once it has stored claim_at beats. At
  // most three replays are outstanding, as the context queues two behind
  // the running one. A claim at 63 beats or more finds the first beat gone.
  always @(posedge clk) begin
    ct_replay <= '0;
    if (running && ct_rec != null && !ct_rec.claimed && ct_rec.beats.size() >= ct_rec.claim_at
        && ct_claimed.size() < 3) begin
      ct_rec.claimed = 1'b1;
      ct_rec.claim_cycle = cycle;
      ct_replay <= '{valid: 1'b1, tag: ct_rec.f.tag};
      ct_claims++;
      if (ct_claimed.size() != 0) ct_claims_queued++;
      if (ct_rec.beats.size() < CT_RING_BEATS - 1) ct_claimed.push_back(ct_rec);
      else ct_claims_gone++;
    end
  end

  // Clock-edge model: everything is sampled before the edge's updates
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (now.ns >= 32'd999_999_997) begin
      now.ns  <= now.ns + 32'd3 - NS_PER_SEC;
      now.sec <= now.sec + 1'b1;
    end else begin
      now.ns <= now.ns + 32'd3;
    end
    now.frac <= 16'($urandom);

    if (running) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        bit excused;

        // Ready check
        if ((wr_valid[s] && !wr_ready[s]) || (alloc_ready[s] && !alloc_valid[s]) ||
            (hdr_valid[s] && !hdr_ready[s]))
          last_wait[s] = cycle;
        if (wr_valid[s] && !wr_ready[s]) begin
          wr_wait_run[s]++;
          if (wr_wait_run[s] > wr_wait_max[s]) wr_wait_max[s] = wr_wait_run[s];
        end else begin
          wr_wait_run[s] = 0;
        end
        if (rx_valid[s] && !rx_ready[s]) begin
          stall_cycles[s]++;
          stall_run[s]++;
          excused = !strict_ready &&
              (cycle - last_wait[s] <= ExcuseWindow || cycle - short_end[s] <= 3);

          check(excused, $sformatf("side %0d: tready low without a bank, cell or header wait", s));
          if (bank_bound) begin
            check(stall_run[s] <= wr_wait_max[s] + 1, $sformatf(
                  "side %0d: tready low %0d cycles with bank waits of at most %0d",
                  s,
                  stall_run[s],
                  wr_wait_max[s]
                  ));
          end
          if (stall_run[s] > stall_max[s]) stall_max[s] = stall_run[s];
        end else begin
          stall_run[s] = 0;
        end

        // Progress record as left by the earlier cycles
        if (s == 0) begin
          check_ct_prog();
          check_ct_stream();
        end

        // Beats
        beat_taken[s] = rx_valid[s] && rx_ready[s];
        if (rx_valid[s] && rx_ready[s]) begin
          automatic bit stored_before = model_store[s];
          model_beat(s, cur[s], beat_idx[s], rx_beat[s]);
          if (s == 0 && beat_idx[s] == 0 && !cur[s].dropped) begin
            if (ct_frame != null) ct_older_open += ct_frame.cells - ct_written;
            ct_frame = cur[s];
            ct_beats.delete();
            ct_written = 0;
            ct_rec = new();
            ct_rec.f = cur[s];
            case ($urandom_range(0, 19))
              0, 1, 2, 3, 4: ct_rec.claim_at = $urandom_range(49, 70);
              5, 6, 7, 8, 9, 10, 11, 12: ct_rec.claim_at = $urandom_range(5, 48);
              default: ct_rec.claim_at = $urandom_range(1, 4);
            endcase
            if (ct_claim_at_force != 0) ct_rec.claim_at = ct_claim_at_force;
            if (ct_rec.claim_at > (cur[s].bytes.size() + KEEP_W - 1) / KEEP_W)
              ct_rec.claim_at = (cur[s].bytes.size() + KEEP_W - 1) / KEEP_W;
          end
          if (s == 0 && (beat_idx[s] == 0 ? !cur[s].dropped : stored_before)) begin
            ct_beats.push_back(rx_beat[s]);
            ct_rec.beats.push_back(rx_beat[s]);
            ct_rec.taken.push_back(cycle);
          end
          if (rx_beat[s].last) begin
            if (beat_idx[s] == 1) short_end[s] = cycle;
            cur[s] = null;
          end else begin
            beat_idx[s]++;
          end
        end

        // End records first, so one in the cycle of its last grant fails
        if (s == 0 && end_valid[s] && ct_frame != null && end_rec[s].tag == ct_frame.tag) begin
          check(ct_prog.count.done && int'(ct_prog.count.cells) == ct_frame.cells,
                "progress record not done at its end record");
        end
        if (end_valid[s]) begin
          check_end(s, end_rec[s]);
          if (s == 0 && paused_mid[1]) ends_during_pause++;
        end

        // Writes
        if (wr_valid[s] && wr_ready[s]) begin
          automatic bj_cell_t addr = wr_req[s].addr;
          check(owner.exists(addr) && owner[addr] == s, "write to a cell the side does not own");
          check(!written.exists(addr), "cell written twice");
          written[addr] = wr_req[s];
          if (s == 0 && ct_frame != null && addr == issued[0][ct_frame.head_idx+ct_written]) begin
            ct_written++;
          end else if (s == 0) begin
            check(ct_older_open > 0, "write of an earlier frame that has no cell open");
            ct_older_open--;
          end
        end

        // Headers
        if (hdr_valid[s] && hdr_ready[s]) check_header(s, hdr[s]);

        // Statistics; the length and kind ride on the frame pulse
        for (int i = 0; i < NumStats; i++) begin
          if (!stat_value_mask[i]) stat_seen[s][i] += int'(stat[s][i]);
        end
        if (stat[s].frame) begin
          check(end_valid[s], $sformatf("side %0d: frame statistic without end record", s));
          check(stat[s].len == end_rec[s].len, $sformatf(
                "side %0d: statistic len %0d, want %0d", s, stat[s].len, end_rec[s].len));
          check(stat[s].cast == cast_of(last_end[s]), $sformatf(
                "side %0d: statistic cast %s, want %s", s, stat[s].cast.name(),
                cast_of(last_end[s]).name()));
          n_cast[cast_of(last_end[s])]++;
        end

        // Retires, then allocation, both after the beat decisions
        if (retire[s]) pending[s]--;
        if (alloc_valid[s] && alloc_ready[s]) begin
          automatic bj_cell_t popped = pool[s].pop_front();
          issued[s].push_back(popped);
          owner[popped] = s;
        end
      end
    end
  end

  // Drivers, from the sampled state above
  always @(posedge clk) begin
    #0.1;
    if (running) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        // Beats
        if (!rx_valid[s] || beat_taken[s]) begin
          rx_valid[s] = 1'b0;
          if (cur[s] == null && tx_q[s].size() != 0) begin
            cur[s] = tx_q[s].pop_front();
            beat_idx[s] = 0;
          end
          if (cur[s] != null) begin
            // Extra draws shift the random sequence (+stir=N)
            repeat (stir) void'($urandom);
            if (pause_left[s] > 0) begin
              pause_left[s]--;
              paused_mid[s] = pause_left[s] != 0;
            end else if (beat_idx[s] == cur[s].pause_beat && cur[s].pause_len > 0) begin
              pause_left[s] = cur[s].pause_len;
              cur[s].pause_len = 0;
              paused_mid[s] = 1'b1;
            end else if ($urandom_range(99, 0) >= gap_pct) begin
              rx_valid[s] = 1'b1;
              rx_beat[s]  = make_beat(cur[s], beat_idx[s]);
              rx_host[s]  = bj_host_rx_sb_t'($urandom);
              rx_ts[s]    = ~{now.sec, now.ns};
            end
          end
        end

        // Allocator, offering a cell only when it is taken in this cycle
        alloc_valid[s] = alloc_ready[s] && !dry_mode[s] && pool[s].size() != 0 &&
            $urandom_range(99, 0) >= alloc_idle_pct;
        alloc_cell[s] = pool[s].size() != 0 ? pool[s][0] : '0;
        alloc_dry[s] = dry_mode[s];

        // Write sink
        if (wr_stall_left[s] > 0) begin
          wr_stall_left[s]--;
          wr_ready[s] = 1'b0;
        end else if ($urandom_range(99, 0) < wr_stall_pct) begin
          wr_stall_left[s] = $urandom_range(wr_stall_max, 1) - 1;
          wr_ready[s] = 1'b0;
        end else begin
          wr_ready[s] = 1'b1;
        end

        hdr_ready[s] = $urandom_range(99, 0) >= hdr_stall_pct;

        // Retire source
        retire[s] = 1'b0;
        if (retire_due[s].size() != 0) begin
          if (retire_due[s][0] < 0 && !retire_hold[s]) retire_due[s][0] = cycle;
          if (retire_due[s][0] >= 0 && retire_due[s][0] <= cycle) begin
            void'(retire_due[s].pop_front());
            retire[s] = 1'b1;
          end
        end
      end
    end
  end

  // Frame mixes
  function automatic Frame random_frame(input int min_len, input int max_len, input bit errors);
    int n = $urandom_range(max_len, min_len);
    bit bad = errors && $urandom_range(9, 0) == 0;
    bit tuser = errors && $urandom_range(14, 0) == 0;
    return make_frame(n, $urandom_range(1, 0), $urandom_range(7, 0), bad, tuser);
  endfunction

  // A replay claimed far behind the ingress trails the frame's last beat by
  // up to 62 cycles, so it can outlast the phase's end records and retires.
  // We give the claimed frames one cycle per beat still to carry, plus the
  // claim's two cycles to beat 0, and count the replays that needed it.
  task automatic replay_wait();
    int left = 3;
    int waited = 0;
    foreach (ct_claimed[i]) left += beats_of(ct_claimed[i].f) - ct_claimed[i].next;
    if (ct_claimed.size() != 0) ct_replay_tails++;
    while (ct_claimed.size() != 0 && waited < left) begin
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic idle_wait();
    int guard = 0;
    while (tx_q[0].size() != 0 || tx_q[1].size() != 0 || cur[0] != null || cur[1] != null ||
           exp_end_q[0].size() != 0 || exp_end_q[1].size() != 0 ||
           exp_hdr_q[0].size() != 0 || exp_hdr_q[1].size() != 0 ||
           retire_due[0].size() != 0 || retire_due[1].size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 400_000) fail("phase did not drain");
    end
    repeat (20) @(posedge clk);
    check(written.num() == 0, "cells written outside any frame");
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int i = 0; i < NumStats; i++) begin
        check(stat_seen[s][i] == stat_model[s][i], $sformatf(
              "side %0d statistic bit %0d: %0d pulses, want %0d",
              s,
              i,
              stat_seen[s][i],
              stat_model[s][i]
              ));
      end
    end
  endtask

  // Reset with frames in flight; the model forgets every frame and held cell
  task automatic reset_mid_frame();
    @(posedge clk);
    #0.2;
    running = 1'b0;
    rst_n = 1'b0;
    init_done = 1'b0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (cur[s] != null && beat_idx[s] > 0) begin
        Frame tail = new();
        tail.bytes = cur[s].bytes[KEEP_W*beat_idx[s]:$];
        tail.tuser = cur[s].tuser;
        cur[s] = tail;
        beat_idx[s] = 0;
      end
      rx_valid[s] = 1'b0;
      beat_taken[s] = 1'b0;
      alloc_valid[s] = 1'b0;
      retire[s] = 1'b0;
      exp_hdr_q[s].delete();
      exp_end_q[s].delete();
      retire_due[s].delete();
      pending[s] = 0;
      tag_next[s] = '0;
      consumed[s] = issued[s].size();
      model_store[s] = 1'b0;
      for (int i = 0; i < NumStats; i++) begin
        stat_model[s][i] = 0;
        stat_seen[s][i]  = 0;
      end
    end
    written.delete();
    ct_frame = null;
    ct_beats.delete();
    ct_older_open = 0;
    ct_rec = null;
    ct_claimed.delete();
    ct_last_stream = -100;
    repeat (5) @(posedge clk);
    check(!ct_stream.valid, "stream beat in reset");
    #0.2;
    rst_n = 1'b1;
    repeat (10) begin
      @(posedge clk);
      check(rx_ready == '0 && alloc_ready == '0, "ready before init_done after a reset");
    end
    #0.2;
    init_done = 1'b1;
    running   = 1'b1;
  endtask

  task automatic wait_cells_held();
    int guard = 0;
    while (held(
        0
    ) < 3 || held(
        1
    ) < 3) begin
      @(posedge clk);
      guard++;
      if (guard > 1000) fail("cells not pre-allocated");
    end
    @(posedge clk);
  endtask

  // Gearbox
  bj_port_cfg_t gb_cfg;
  logic gb_tvalid;
  logic gb_tready;
  logic [MGMT_DATA_W-1:0] gb_tdata;
  logic [MGMT_KEEP_W-1:0] gb_tkeep;
  logic gb_tlast;
  logic gb_tuser;
  bj_host_rx_sb_t gb_sb;
  logic [NUM_SIDES-1:0] gb_valid;
  logic [NUM_SIDES-1:0] gb_ready;
  bj_beat_t [NUM_SIDES-1:0] gb_beat;
  bj_host_rx_sb_t [NUM_SIDES-1:0] gb_host;
  bj_ts_t [NUM_SIDES-1:0] gb_ts;

  bj_rx_gearbox u_gearbox (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .time_i       (now),
      .cfg_i        (gb_cfg),
      .mgmt_tvalid_i(gb_tvalid),
      .mgmt_tready_o(gb_tready),
      .mgmt_tdata_i (gb_tdata),
      .mgmt_tkeep_i (gb_tkeep),
      .mgmt_tlast_i (gb_tlast),
      .mgmt_tuser_i (gb_tuser),
      .mgmt_sb_i    (gb_sb),
      .rx_valid_o   (gb_valid),
      .rx_ready_i   (gb_ready),
      .rx_beat_o    (gb_beat),
      .rx_host_o    (gb_host),
      .rx_ts_o      (gb_ts)
  );

  GbFrame gb_sent[$];
  GbFrame gb_rx_cur;
  int gb_rx_pos;
  int gb_frames_done = 0;
  bit gb_in_frame = 1'b0;
  bj_ts_t gb_ts_q[$];
  bj_ts_t gb_rx_ts;

  // Time of each frame's first host handshake
  always @(posedge clk) begin
    if (gb_tvalid && gb_tready) begin
      if (!gb_in_frame) gb_ts_q.push_back({now.sec, now.ns});
      gb_in_frame <= !gb_tlast;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !init_done) check(!gb_tready, "gearbox ready before init");
    if (running) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (gb_valid[s] && gb_ready[s]) begin
          automatic int keep_n = 0;
          if (gb_rx_cur == null) begin
            if (gb_sent.size() == 0) fail("gearbox beat with no frame");
            gb_rx_cur = gb_sent.pop_front();
            gb_rx_pos = 0;
            if (gb_ts_q.size() == 0) fail("gearbox beat before its first handshake");
            gb_rx_ts = gb_ts_q.pop_front();
          end
          check(gb_ts[s] == gb_rx_ts, $sformatf(
                "gearbox stamp %0d.%09d, want %0d.%09d",
                gb_ts[s][NS_W+:SEC_W],
                gb_ts[s][NS_W-1:0],
                gb_rx_ts[NS_W+:SEC_W],
                gb_rx_ts[NS_W-1:0]
                ));
          check(s == gb_rx_cur.side, $sformatf(
                "gearbox side %0d, want %0d, class %0d, pos %0d",
                s,
                gb_rx_cur.side,
                gb_rx_cur.sb.tclass,
                gb_rx_pos
                ));
          check(gb_host[s] == gb_rx_cur.sb, "gearbox sideband");
          for (int j = 0; j < KEEP_W; j++) begin
            if (gb_beat[s].keep[j]) begin
              check(j == keep_n, "gearbox keep not contiguous");
              keep_n++;
              check(gb_beat[s].data[8*j+:8] == gb_rx_cur.bytes[gb_rx_pos], $sformatf(
                    "gearbox octet %0d", gb_rx_pos));
              gb_rx_pos++;
            end
          end
          check(gb_beat[s].last == (gb_rx_pos == gb_rx_cur.bytes.size()), "gearbox last");
          check(gb_beat[s].last || keep_n == KEEP_W, "gearbox partial beat before the last");
          if (gb_beat[s].last) begin
            check(gb_beat[s].err == gb_rx_cur.tuser, "gearbox tuser");
            gb_rx_cur = null;
            gb_frames_done++;
          end
        end
      end
    end
  end

  task automatic gearbox_test(input int frames);
    bit taken;
    @(posedge clk);
    #0.1;
    for (int k = 0; k < frames; k++) begin
      GbFrame f = new();
      int n = $urandom_range(80, 1);
      int beats;
      for (int i = 0; i < n; i++) f.bytes.push_back(8'($urandom));
      f.tuser = $urandom_range(3, 0) == 0;
      f.sb = bj_host_rx_sb_t'($urandom);
      f.side = int'(gb_cfg.preempt[f.sb.tclass]);
      gb_sent.push_back(f);
      beats = (n + MGMT_KEEP_W - 1) / MGMT_KEEP_W;
      for (int b = 0; b < beats; b++) begin
        while ($urandom_range(
            3, 0
        ) == 0) begin
          gb_tvalid = 1'b0;
          gb_tdata  = MGMT_DATA_W'({$urandom, $urandom});
          @(posedge clk);
          #0.1;
        end
        gb_tvalid = 1'b1;
        gb_tlast  = b == beats - 1;
        gb_tuser  = b == beats - 1 ? f.tuser : 1'b0;
        gb_sb     = b == 0 ? f.sb : bj_host_rx_sb_t'($urandom);
        for (int j = 0; j < MGMT_KEEP_W; j++) begin
          int pos = MGMT_KEEP_W * b + j;
          gb_tdata[8*j+:8] = pos < n ? f.bytes[pos] : 8'($urandom);
          gb_tkeep[j] = pos < n;
        end
        do begin
          @(posedge clk);
          taken = gb_tready;
          #0.1;
        end while (!taken);
      end
      gb_tvalid = 1'b0;
    end
  endtask

  always @(posedge clk) gb_ready <= NUM_SIDES'($urandom);

  // Port 8: a second gearbox feeding an adapter with ideal sinks
  bj_port_cfg_t cfg8;
  logic m8_tvalid;
  logic m8_tready;
  logic [MGMT_DATA_W-1:0] m8_tdata;
  logic [MGMT_KEEP_W-1:0] m8_tkeep;
  logic m8_tlast;
  bj_host_rx_sb_t m8_sb;
  logic [NUM_SIDES-1:0] p8_valid;
  logic [NUM_SIDES-1:0] p8_ready;
  bj_beat_t [NUM_SIDES-1:0] p8_beat;
  bj_host_rx_sb_t [NUM_SIDES-1:0] p8_host;
  bj_ts_t [NUM_SIDES-1:0] p8_ts;
  logic [NUM_SIDES-1:0] p8_alloc_valid;
  logic [NUM_SIDES-1:0] p8_alloc_ready;
  bj_cell_t [NUM_SIDES-1:0] p8_alloc_cell;
  logic [NUM_SIDES-1:0] p8_wr_valid;
  bj_wr_req_t [NUM_SIDES-1:0] p8_wr_req;
  logic [NUM_SIDES-1:0] p8_hdr_valid;
  bj_hdr_t [NUM_SIDES-1:0] p8_hdr;
  logic [NUM_SIDES-1:0] p8_end_valid;
  bj_end_t [NUM_SIDES-1:0] p8_end;
  logic [NUM_SIDES-1:0] p8_retire;
  bj_rx_stat_t [NUM_SIDES-1:0] p8_stat;

  bj_rx_gearbox u_gearbox8 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .time_i       (now),
      .cfg_i        (cfg8),
      .mgmt_tvalid_i(m8_tvalid),
      .mgmt_tready_o(m8_tready),
      .mgmt_tdata_i (m8_tdata),
      .mgmt_tkeep_i (m8_tkeep),
      .mgmt_tlast_i (m8_tlast),
      .mgmt_tuser_i (1'b0),
      .mgmt_sb_i    (m8_sb),
      .rx_valid_o   (p8_valid),
      .rx_ready_i   (p8_ready),
      .rx_beat_o    (p8_beat),
      .rx_host_o    (p8_host),
      .rx_ts_o      (p8_ts)
  );

  bj_rx_adapter #(
      .PORT(MGMT_PORT)
  ) dut8 (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .cfg_i        (cfg8),
      .time_i       (now),
      .rx_valid_i   (p8_valid),
      .rx_ready_o   (p8_ready),
      .rx_beat_i    (p8_beat),
      .rx_host_i    (p8_host),
      .rx_ts_i      (p8_ts),
      .alloc_valid_i(p8_alloc_valid),
      .alloc_cell_i (p8_alloc_cell),
      .alloc_ready_o(p8_alloc_ready),
      .alloc_dry_i  ('0),
      .adm_ok_i     ('1),
      .wr_valid_o   (p8_wr_valid),
      .wr_ready_i   ('1),
      .wr_req_o     (p8_wr_req),
      .hdr_valid_o  (p8_hdr_valid),
      .hdr_ready_i  ('1),
      .hdr_o        (p8_hdr),
      .end_valid_o  (p8_end_valid),
      .end_o        (p8_end),
      .retire_i     (p8_retire),
      .stat_o       (p8_stat)
  );

  GbFrame p8_hdr_q[NUM_SIDES][$];
  GbFrame p8_end_q[NUM_SIDES][$];
  int p8_frames_done = 0;
  int p8_stamps_checked = 0;
  bit m8_in_frame = 1'b0;
  bj_ts_t p8_ts_q[NUM_SIDES][$];

  assign p8_alloc_valid = p8_alloc_ready;

  // A host frame is stamped with the time of its first handshake, whatever
  // the host's pauses, and its later rows carry zero
  always @(posedge clk) begin
    if (m8_tvalid && m8_tready) begin
      if (!m8_in_frame) p8_ts_q[cfg8.preempt[m8_sb.tclass]].push_back({now.sec, now.ns});
      m8_in_frame <= !m8_tlast;
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (running && p8_wr_valid[s]) begin
        bj_ts_t want;
        want = '0;
        if (p8_wr_req[s].row.first) begin
          if (p8_ts_q[s].size() == 0) fail($sformatf("port 8 side %0d: head row with no frame", s));
          want = p8_ts_q[s].pop_front();
          p8_stamps_checked++;
        end
        check(p8_wr_req[s].row.ts == want, $sformatf(
              "port 8 side %0d: row stamp %0d.%09d, want %0d.%09d",
              s,
              p8_wr_req[s].row.ts[NS_W+:SEC_W],
              p8_wr_req[s].row.ts[NS_W-1:0],
              want[NS_W+:SEC_W],
              want[NS_W-1:0]
              ));
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (!rst_n) p8_alloc_cell[s] <= bj_cell_t'(2 * CellsPerSide + 64 * s);
      else if (p8_alloc_valid[s]) p8_alloc_cell[s] <= p8_alloc_cell[s] + 1'b1;
      p8_retire[s] <= p8_end_valid[s];
      if (running && p8_hdr_valid[s]) begin
        GbFrame f;
        bit ctag;
        logic [PCP_W-1:0] pcp;
        bj_class_t want;
        if (p8_hdr_q[s].size() == 0) fail($sformatf("port 8 side %0d: header with no frame", s));
        f = p8_hdr_q[s].pop_front();
        ctag = f.bytes[12] == 8'h81 && f.bytes[13] == 8'h00;
        pcp = ctag ? f.bytes[14][7:5] : cfg8.default_pcp;
        want = f.sb.directed ? f.sb.tclass : cfg8.prio_map[pcp];
        check(p8_hdr[s].stream == stream_of(MGMT_PORT, s), "port 8 header stream");
        check(p8_hdr[s].host == f.sb, "port 8 header sideband");
        check(p8_hdr[s].aclass == want, $sformatf(
              "port 8 header class %0d, want %0d", p8_hdr[s].aclass, want));
        check(p8_hdr[s].len == HDR_LEN_W'(HDR_OCTETS), "port 8 header len");
        for (int i = 0; i < HDR_OCTETS; i++) begin
          check(p8_hdr[s].data[8*i+:8] == f.bytes[i], "port 8 header data");
        end
      end
      if (running && p8_end_valid[s]) begin
        GbFrame f;
        if (p8_end_q[s].size() == 0) fail($sformatf("port 8 side %0d: end with no frame", s));
        f = p8_end_q[s].pop_front();
        check(p8_end[s].err == RXERR_NONE, $sformatf("port 8 end err %s", p8_end[s].err.name()));
        check(p8_end[s].len == LEN_W'(f.bytes.size()), "port 8 end len");
        p8_frames_done++;
      end
    end
  end

  task automatic port8_test(input int frames);
    bit taken;
    @(posedge clk);
    #0.1;
    for (int k = 0; k < frames; k++) begin
      Frame body = make_frame(
          $urandom_range(300, 64), $urandom_range(1, 0), $urandom_range(7, 0), 1'b0, 1'b0
      );
      GbFrame f = new();
      int beats;
      f.bytes = body.bytes;
      f.sb = bj_host_rx_sb_t'($urandom);
      f.side = int'(cfg8.preempt[f.sb.tclass]);
      p8_hdr_q[f.side].push_back(f);
      p8_end_q[f.side].push_back(f);
      beats = (f.bytes.size() + MGMT_KEEP_W - 1) / MGMT_KEEP_W;
      for (int b = 0; b < beats; b++) begin
        // Pauses of up to 40 cycles, the longest after the first beat
        if ($urandom_range(3, 0) == 0) begin
          m8_tvalid = 1'b0;
          repeat ($urandom_range(b == 1 ? 40 : 5, 1)) @(posedge clk);
          #0.1;
        end
        m8_tvalid = 1'b1;
        m8_tlast  = b == beats - 1;
        m8_sb     = b == 0 ? f.sb : bj_host_rx_sb_t'($urandom);
        for (int j = 0; j < MGMT_KEEP_W; j++) begin
          int pos = MGMT_KEEP_W * b + j;
          m8_tdata[8*j+:8] = pos < f.bytes.size() ? f.bytes[pos] : 8'($urandom);
          m8_tkeep[j] = pos < f.bytes.size();
        end
        do begin
          @(posedge clk);
          taken = m8_tready;
          #0.1;
        end while (!taken);
      end
      m8_tvalid = 1'b0;
    end
  endtask

  // Watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_rx_adapter: watchdog after %0d cycles", WatchdogCycles);
  end

  initial begin
    int   err_oversize_bit;
    int   err_trunc_bit;
    Frame f;

    if (!$value$plusargs("stir=%d", stir)) stir = 0;
    rx_valid = '0;
    rx_beat = '0;
    rx_host = '0;
    rx_ts = '0;
    alloc_valid = '0;
    alloc_cell = '0;
    alloc_dry = '0;
    wr_ready = '0;
    hdr_ready = '0;
    retire = '0;
    adm_ok = '1;
    gb_tvalid = 1'b0;
    gb_tdata = '0;
    gb_tkeep = '0;
    gb_tlast = 1'b0;
    gb_tuser = 1'b0;
    gb_sb = '0;
    now.sec = 48'h0000_1234_5678;
    now.ns = 32'd999_990_000;
    now.frac = '0;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.default_pcp = 3'd5;
    for (int i = 0; i < NUM_CLASSES; i++) cfg.prio_map[i] = 3'($urandom);
    gb_cfg = '0;
    gb_cfg.preempt = 8'b1010_0110;
    cfg8 = '0;
    cfg8.enable = 1'b1;
    cfg8.preempt = 8'b0110_1001;
    cfg8.default_pcp = 3'd2;
    for (int i = 0; i < NUM_CLASSES; i++) cfg8.prio_map[i] = 3'($urandom);
    m8_tvalid = 1'b0;
    m8_tdata = '0;
    m8_tkeep = '0;
    m8_tlast = 1'b0;
    m8_sb = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int c = 0; c < CellsPerSide; c++) pool[s].push_back(bj_cell_t'(s * CellsPerSide + c));
      tag_next[s] = '0;
    end

    // Reset and initialization
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) begin
      @(posedge clk);
      check(rx_ready == '0 && alloc_ready == '0, "ready before init_done");
    end
    init_done <= 1'b1;
    running   <= 1'b1;
    repeat (10) @(posedge clk);

    // Gearbox alongside the adapter
    fork
      gearbox_test(300);
      port8_test(100);
    join_none

    // Back to back with ideal sinks: tready never low
    strict_ready = 1'b1;
    for (int k = 0; k < 150; k++) begin
      for (int s = 0; s < NUM_SIDES; s++) tx_q[s].push_back(random_frame(33, 300, 1'b0));
    end
    tx_q[0].push_back(make_frame(1518, 1'b1, 6, 1'b0, 1'b0));
    tx_q[1].push_back(make_frame(1518, 1'b0, 0, 1'b0, 1'b0));
    idle_wait();
    $display("phase ideal: %0d checks", checks);
    strict_ready = 1'b0;

    // Random waits everywhere, errors and runts
    gap_pct = 20;
    wr_stall_pct = 10;
    wr_stall_max = 12;
    hdr_stall_pct = 40;
    alloc_idle_pct = 20;
    retire_max_delay = 40;
    for (int k = 0; k < 400; k++) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if ($urandom_range(9, 0) == 0) tx_q[s].push_back(random_frame(5, 16, 1'b1));
        tx_q[s].push_back(random_frame(17, 300, 1'b1));
      end
    end
    idle_wait();
    $display("phase random: %0d checks", checks);

    // Bank waits only: every tready wait must stay within the longest bank wait plus one
    gap_pct = 0;
    hdr_stall_pct = 0;
    alloc_idle_pct = 0;
    wr_stall_pct = 15;
    wr_stall_max = 12;
    bank_bound = 1'b1;
    for (int s = 0; s < NUM_SIDES; s++) begin
      wr_wait_max[s] = 0;
      stall_max[s]   = 0;
    end
    for (int k = 0; k < 300; k++) begin
      for (int s = 0; s < NUM_SIDES; s++) tx_q[s].push_back(random_frame(17, 300, 1'b1));
    end
    idle_wait();
    bank_bound = 1'b0;
    check(stall_max[0] > 0 && stall_max[1] > 0, "no bank wait reached tready");
    $display(
        "phase bank: longest tready wait %0d and %0d, longest bank wait %0d and %0d, %0d checks",
        stall_max[0], stall_max[1], wr_wait_max[0], wr_wait_max[1], checks);
    gap_pct = 20;
    hdr_stall_pct = 40;
    alloc_idle_pct = 20;
    wr_stall_pct = 10;

    // Long frames: 1518, 9216 exactly, oversize, and errors on long frames
    tx_q[0].push_back(make_frame(9216, 1'b1, 2, 1'b0, 1'b0));
    tx_q[1].push_back(make_frame(9300, 1'b0, 0, 1'b0, 1'b0));
    tx_q[0].push_back(make_frame(9217, 1'b0, 0, 1'b0, 1'b0));
    tx_q[0].push_back(make_frame(9400, 1'b0, 0, 1'b0, 1'b1));
    tx_q[1].push_back(make_frame(1518, 1'b1, 7, 1'b1, 1'b0));
    tx_q[0].push_back(make_frame(9216, 1'b0, 0, 1'b1, 1'b0));
    tx_q[1].push_back(make_frame(9216, 1'b0, 0, 1'b0, 1'b0));
    idle_wait();
    $display("phase long: %0d checks", checks);

    // Short frames and bank waits, so frames start with earlier cells unwritten
    wr_stall_pct = 15;
    for (int k = 0; k < 300; k++) begin
      if ($urandom_range(9, 0) == 0) tx_q[0].push_back(random_frame(17, 63, 1'b1));
      tx_q[0].push_back(random_frame(17, 400, 1'b1));
      tx_q[1].push_back(random_frame(17, 300, 1'b1));
    end
    tx_q[0].push_back(make_frame(9300, 1'b0, 0, 1'b0, 1'b0));
    tx_q[0].push_back(make_frame(1518, 1'b0, 0, 1'b0, 1'b0));
    idle_wait();
    wr_stall_pct = 10;
    check(ct_unsettled > 100, "frames seldom started with earlier cells unwritten");
    $display("phase cut-through: %0d cycles unsettled, %0d checks", ct_unsettled, checks);

    // Preemptable frame suspended while express frames pass
    f = make_frame(1518, 1'b1, 1, 1'b0, 1'b0);
    f.pause_beat = 20;
    f.pause_len = 600;
    tx_q[1].push_back(f);
    repeat (40) @(posedge clk);
    for (int k = 0; k < 12; k++) tx_q[0].push_back(random_frame(64, 300, 1'b0));
    idle_wait();
    check(ends_during_pause >= 8, $sformatf(
          "only %0d express frames passed a suspended one", ends_during_pause));
    $display("phase suspend: %0d express frames during the pause, %0d checks", ends_during_pause,
             checks);

    // Port down
    cfg.enable = 1'b0;
    for (int k = 0; k < 6; k++)
    for (int s = 0; s < NUM_SIDES; s++) tx_q[s].push_back(random_frame(17, 200, 1'b0));
    idle_wait();
    cfg.enable = 1'b1;

    // Admission refused for two classes on side 0 and one on side 1
    adm_ok[0][cfg.prio_map[3]] = 1'b0;
    adm_ok[0][cfg.prio_map[cfg.default_pcp]] = 1'b0;
    adm_ok[1][cfg.prio_map[6]] = 1'b0;
    for (int k = 0; k < 60; k++)
    for (int s = 0; s < NUM_SIDES; s++) tx_q[s].push_back(random_frame(17, 200, 1'b0));
    idle_wait();
    adm_ok = '1;

    // Commit credit: no retires on side 0 until twelve frames were offered
    retire_hold[0] = 1'b1;
    for (int k = 0; k < 12; k++) tx_q[0].push_back(random_frame(64, 128, 1'b0));
    while (tx_q[0].size() != 0 || cur[0] != null) @(posedge clk);
    repeat (30) @(posedge clk);
    retire_hold[0] = 1'b0;
    for (int k = 0; k < 6; k++) tx_q[0].push_back(random_frame(64, 128, 1'b0));
    idle_wait();
    $display("phase drops: %0d checks", checks);

    // Pool dry on side 1: truncation mid-frame, at the head cell, then no cell at all
    gap_pct = 0;
    alloc_idle_pct = 0;
    wait_cells_held();
    dry_mode[1] = 1'b1;
    tx_q[1].push_back(make_frame(300, 1'b0, 0, 1'b0, 1'b0));
    tx_q[1].push_back(make_frame(200, 1'b0, 0, 1'b0, 1'b0));
    tx_q[1].push_back(make_frame(100, 1'b0, 0, 1'b0, 1'b0));
    tx_q[1].push_back(make_frame(40, 1'b0, 0, 1'b0, 1'b0));
    while (tx_q[1].size() != 0 || cur[1] != null) @(posedge clk);
    repeat (30) @(posedge clk);
    dry_mode[1] = 1'b0;
    wait_cells_held();
    dry_mode[1] = 1'b1;
    tx_q[1].push_back(make_frame(400, 1'b0, 0, 1'b0, 1'b1));
    while (tx_q[1].size() != 0 || cur[1] != null) @(posedge clk);
    repeat (30) @(posedge clk);
    dry_mode[1] = 1'b0;
    for (int k = 0; k < 20; k++) tx_q[1].push_back(random_frame(17, 400, 1'b1));
    idle_wait();
    $display("phase dry: %0d checks", checks);

    // Long express frames claimed early and late, some after their first
    // beat has left the ring
    ct_claim_at_force = CT_RING_BEATS + 2;
    for (int k = 0; k < 10; k++) tx_q[0].push_back(make_frame(1500, 1'b0, 0, 1'b0, 1'b0));
    idle_wait();
    ct_claim_at_force = 0;
    for (int k = 0; k < 40; k++) tx_q[0].push_back(make_frame($urandom_range(1100, 3000), 1'b0, 0,
                                                                1'b0, 1'b0));
    idle_wait();
    replay_wait();
    check(ct_claimed.size() == 0, "replay not finished at idle");
    $display("phase replay: %0d claims, %0d too late, %0d still running at idle, %0d checks",
             ct_claims, ct_claims_gone, ct_replay_tails, checks);

    // Every case was reached
    err_oversize_bit = stat_bit("err_oversize");
    err_trunc_bit = stat_bit("err_trunc");
    check(stat_model[0][err_oversize_bit] + stat_model[1][err_oversize_bit] >= 2,
          "no oversize frame");
    check(stat_model[1][err_trunc_bit] >= 2, "no truncated frame");
    foreach (stat_model[0][i]) begin
      check(stat_value_mask[i] || stat_model[0][i] + stat_model[1][i] > 0, $sformatf(
            "statistic bit %0d never hit", i));
    end
    check(stall_cycles[0] + stall_cycles[1] > 0, "no ready wait seen at all");

    wait (gb_frames_done == 300);
    wait (p8_frames_done == 100);
    check(p8_stamps_checked == 100, "port 8 head rows not all checked");
    check(gb_sent.size() == 0 && gb_rx_cur == null, "gearbox frames left over");

    // Reset in the middle of a frame on both sides, with a replay running on
    // side 0: each tail is taken as a new frame and must end in error
    ct_claim_at_force = 10;
    for (int s = 0; s < NUM_SIDES; s++) tx_q[s].push_back(make_frame(1518, 1'b0, 0, 1'b0, 1'b0));
    while (cur[0] == null || cur[1] == null || beat_idx[0] < 30 || beat_idx[1] < 30) begin
      @(posedge clk);
    end
    check(ct_claimed.size() != 0, "no replay running at the reset");
    ct_claim_at_force = 0;
    reset_mid_frame();
    tx_q[0].push_back(make_frame(200, 1'b1, 4, 1'b0, 1'b0));
    idle_wait();
    check(stat_model[0][stat_bit("err_fcs")] == 1 && stat_model[1][stat_bit("err_fcs")] == 1,
          "frame tails after a reset not taken as FCS errors");
    check(stat_model[0][stat_bit("frame")] == 2, "no good frame after the reset");
    $display("phase reset: %0d checks", checks);

    $display("FIGURE tb_rx_adapter: ready-low cycles side 0 %0d, side 1 %0d", stall_cycles[0],
             stall_cycles[1]);
    check(ct_stream_beats > 5000 && ct_done_err > 20 && ct_claims_queued > 20
          && ct_claims_gone > 5, $sformatf(
          "cut-through barely exercised: %0d stream beats, %0d stomped ends, %0d claims queued, %0d claims too late",
          ct_stream_beats, ct_done_err, ct_claims_queued, ct_claims_gone));
    $display("FIGURE tb_rx_adapter: %0d claims, %0d stream beats checked", ct_claims,
             ct_stream_beats);
    check(n_cast[CAST_UNICAST] != 0 && n_cast[CAST_MULTICAST] != 0 && n_cast[CAST_BROADCAST] != 0,
          "not every destination kind seen");
    if (stir != 0) $display("PASS tb_rx_adapter_stir%0d: %0d checks", stir, checks);
    else $display("PASS tb_rx_adapter: %0d checks", checks);
    $finish;
  end

endmodule
