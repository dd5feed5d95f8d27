// Line-rate storms from the worst bank alignment against the bank wheel,
// failing on any late transmit cell or overfull MAC receive FIFO

module tb_bm_storm;
  import bj_pkg::*;

  localparam longint CycleLimit = 3_000_000;
  localparam int DrainLimit = 200_000;
  localparam int OwnerFree = -1;
  localparam int OwnerFrame = 100;
  localparam int OwnerPool = 101;
  localparam int FillMargin = 64;

  // A testbench class inside the testbench module needs no file of its own
  /* verilator lint_off DECLFILENAME */
  class bm_frame;
    int cells  [$];
    int stream;
    int aclass;
    int fanout;
    int len;
    bit trunc;
  endclass
  /* verilator lint_on DECLFILENAME */

  // DUT ports
  logic clk_i;
  logic rst_ni;
  logic init_done_o;
  bj_cfg_t cfg;
  logic [NUM_STREAMS-1:0] alloc_valid_o;
  bj_cell_t [NUM_STREAMS-1:0] alloc_cell_o;
  logic [NUM_STREAMS-1:0] alloc_ready;
  logic [NUM_STREAMS-1:0] alloc_dry_o;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] adm_ok_o;
  logic [NUM_STREAMS-1:0] wr_valid;
  logic [NUM_STREAMS-1:0] wr_ready_o;
  bj_wr_req_t [NUM_STREAMS-1:0] wr_req;
  logic [NUM_STREAMS-1:0] rd_valid;
  logic [NUM_STREAMS-1:0] rd_ready_o;
  bj_rd_req_t [NUM_STREAMS-1:0] rd_req;
  logic [NUM_STREAMS-1:0] rd_rsp_valid_o;
  bj_cell_row_t [NUM_STREAMS-1:0] rd_rsp_row_o;
  logic disc_valid;
  logic disc_ready_o;
  bj_disc_req_t disc_req;
  logic [CELL_CNT_W-1:0] free_cells_o;
  logic [NUM_STREAMS-1:0][CELL_CNT_W-1:0] ctx_used_o;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used_o;

  bj_buffer_manager u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_o   (init_done_o),
      .cfg_i         (cfg),
      .alloc_valid_o (alloc_valid_o),
      .alloc_cell_o  (alloc_cell_o),
      .alloc_ready_i (alloc_ready),
      .alloc_dry_o   (alloc_dry_o),
      .adm_ok_o      (adm_ok_o),
      .wr_valid_i    (wr_valid),
      .wr_ready_o    (wr_ready_o),
      .wr_req_i      (wr_req),
      .rd_valid_i    (rd_valid),
      .rd_ready_o    (rd_ready_o),
      .rd_req_i      (rd_req),
      .rd_rsp_valid_o(rd_rsp_valid_o),
      .rd_rsp_row_o  (rd_rsp_row_o),
      .disc_valid_i  (disc_valid),
      .disc_ready_o  (disc_ready_o),
      .disc_req_i    (disc_req),
      .free_cells_o  (free_cells_o),
      .ctx_used_o    (ctx_used_o),
      .class_used_o  (class_used_o)
  );

  initial begin
    clk_i = 1'b0;
    forever #1 clk_i = ~clk_i;
  end

  // Cell ownership model
  int owner[NUM_CELLS];
  int reads_left[NUM_CELLS];
  bj_cell_row_t rows[NUM_CELLS];
  int used[NUM_STREAMS];
  int class_used[NUM_PORTS][NUM_CLASSES];
  bm_frame disc_q[$];
  longint cycle;
  longint n_checks;
  longint n_reads;
  longint n_discards;
  int wwait[NUM_STREAMS];
  int rwait[NUM_STREAMS];

  task automatic fail(string msg);
    $fatal(1, "tb_bm_storm: cycle %0d: %s", cycle, msg);
  endtask

  task automatic charge(int s, int c);
    used[s]++;
    class_used[s/NUM_SIDES][c]++;
  endtask

  task automatic credit(int s, int c);
    used[s]--;
    class_used[s/NUM_SIDES][c]--;
    if (used[s] < 0 || class_used[s/NUM_SIDES][c] < 0) fail("model counter negative");
  endtask

  function automatic int charged_total();
    int n = 0;
    for (int s = 0; s < NUM_STREAMS; s++) n += used[s];
    return n;
  endfunction

  task automatic set_cfg(int reserve_exp, int reserve_pre, int port_thr, int class_thr);
    cfg = '0;
    cfg.reserve_exp = CELL_CNT_W'(reserve_exp);
    cfg.reserve_pre = CELL_CNT_W'(reserve_pre);
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].adm_threshold = CELL_CNT_W'(port_thr);
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_threshold[c] = CELL_CNT_W'(class_thr);
  endtask

  task automatic run(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic do_reset(int cycles);
    rst_ni = 1'b0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owner[c] = OwnerFree;
      reads_left[c] = 0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      used[s]  = 0;
      wwait[s] = 0;
      rwait[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) for (int c = 0; c < NUM_CLASSES; c++) class_used[p][c] = 0;
    disc_q.delete();
    wr_valid = '0;
    rd_valid = '0;
    disc_valid = 1'b0;
    alloc_ready = '0;
    wr_req = '0;
    rd_req = '0;
    disc_req = '0;
    run(cycles);
    rst_ni = 1'b1;
    for (int n = 0; !init_done_o; n++) begin
      if (n > INIT_CYCLES_MAX) fail("init_done never rises");
      @(negedge clk_i);
    end
    n_checks++;
  endtask


  // ---------------------------------------------------------------------
  // Worst alignment: every stream's cells start in bank 0 and rotate over
  // the banks in step, every port receives the same frame sizes at the same
  // time, and the readers take the frames at line rate as a transmit side
  // would, both ends in bursts that follow their lanes
  // ---------------------------------------------------------------------

  localparam int ReadAhead = 8;
  localparam int PendMax = 2;
  localparam int StageAhead = 2;
  localparam int RxCells = 4;
  localparam int JobsMax = 3;
  localparam int OfferLead = 4;
  localparam int WireGap = 20;
  localparam int PoolCap = 4;

  typedef enum int {
    BUF_IDLE,
    BUF_CHECK,
    BUF_WRITE
  } abuf_e;

  typedef struct {
    longint due;
    int addr;
    bit stage;
    int job;
    int idx;
  } aflight_t;

  bit align_on;
  int rx_cells;
  int debug_stream = -1;
  bit wire_on;
  int bcast_pct;
  int size_mode;
  int force_mode;
  int port_skew;
  int unicast_shift;
  int burst_len;
  int seq_len[$];
  int seq_side[$];
  int seq_pos[NUM_PORTS];
  real oct_rate[NUM_PORTS];
  real beat_time[NUM_PORTS];
  real gap_time[NUM_PORTS];
  int rx_fifo_max[NUM_PORTS];

  // Popped cells of each stream by bank
  int pool[NUM_STREAMS][NUM_BANKS][$];

  // Receive wire and MAC FIFOs
  int wire_len[NUM_PORTS];
  int wire_side[NUM_PORTS];
  real wire_left[NUM_PORTS];
  real wire_gap[NUM_PORTS];
  int mac_len[NUM_STREAMS][$];
  real mac_in[NUM_STREAMS][$];
  int mac_taken[NUM_STREAMS];
  int mac_peak[NUM_STREAMS];

  // Receive contexts
  int cq[NUM_STREAMS][$];
  int next_bank[NUM_STREAMS];
  abuf_e abuf[NUM_STREAMS][RxCells];
  int abuf_delay[NUM_STREAMS][RxCells];
  bj_wr_req_t abuf_req[NUM_STREAMS][RxCells];
  bit abuf_last[NUM_STREAMS][RxCells];
  bm_frame abuf_frame[NUM_STREAMS][RxCells];
  int afill[NUM_STREAMS];
  int awrite[NUM_STREAMS];
  int abeats[NUM_STREAMS];
  int aoctets[NUM_STREAMS];
  bm_frame afrm[NUM_STREAMS];

  // Transmit sides
  bm_frame ajobs[NUM_STREAMS][$];
  int stg_issued[NUM_STREAMS][$];
  int stg_done[NUM_STREAMS][$];
  bm_frame cur[NUM_STREAMS];
  real cur_start[NUM_STREAMS];
  real next_start[NUM_STREAMS];
  int addr_idx[NUM_STREAMS][$];
  longint addr_avail[NUM_STREAMS][$];
  int rpend[NUM_STREAMS];
  int rstage_pend[NUM_STREAMS];
  int fifo_rows[NUM_STREAMS];
  int popped[NUM_STREAMS];
  int arrived[NUM_STREAMS][$];
  aflight_t aflight[NUM_STREAMS][$];
  aflight_t areq[NUM_STREAMS];
  int job_base[NUM_STREAMS];

  // Results of the worst-alignment runs
  int worst_read_wait[NUM_SIDES];
  int worst_write_wait[NUM_SIDES];
  int worst_all[4];
  int stage_depth[NUM_PORTS];
  real worst_slack;
  int worst_fifo[2];
  longint a_frames;
  longint a_sent;
  longint a_late;
  longint late_total;

  function automatic bit fast_port(int p);
    return oct_rate[p] > 5.0;
  endfunction

  task automatic set_speeds(bj_speed_e fast, bj_speed_e slow);
    for (int p = 0; p < NUM_PORTS; p++) begin
      bj_speed_e sp = p < NUM_FAST_PORTS ? fast : slow;
      real gbps;
      case (sp)
        SPEED_25G: gbps = 25.0;
        SPEED_10G: gbps = 10.0;
        SPEED_2G5: gbps = 2.5;
        default:   gbps = 1.0;
      endcase
      cfg.port[p].speed = sp;
      oct_rate[p] = gbps * 1.0e9 / 8.0 / 320.0e6;
      gap_time[p] = real'(WireGap) / oct_rate[p];
      rx_fifo_max[p] = sp == SPEED_25G ? 512 : 256;
      if (p == MGMT_PORT) begin
        // The host side moves one 64-bit beat per cycle with no gap
        oct_rate[p] = 8.0;
        gap_time[p] = 0.0;
        rx_fifo_max[p] = 0;
      end
      beat_time[p] = 16.0 / oct_rate[p];
      stage_depth[p] = oct_rate[p] > 5.0 ? 5 : oct_rate[p] > 2.0 ? 2 : 1;
    end
  endtask

  task automatic align_reset();
    for (int s = 0; s < NUM_STREAMS; s++) for (int b = 0; b < NUM_BANKS; b++) pool[s][b].delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      wire_len[p] = 0;
      wire_left[p] = 0.0;
      wire_gap[p] = real'(port_skew * p);
      wire_side[p] = 0;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      mac_len[s].delete();
      mac_in[s].delete();
      mac_taken[s] = 0;
      mac_peak[s] = 0;
      cq[s].delete();
      next_bank[s] = 0;
      for (int b = 0; b < RxCells; b++) begin
        abuf[s][b] = BUF_IDLE;
        abuf_delay[s][b] = 0;
        abuf_last[s][b] = 1'b0;
      end
      afill[s] = 0;
      awrite[s] = 0;
      abeats[s] = 0;
      aoctets[s] = 0;
      afrm[s] = null;
      ajobs[s].delete();
      stg_issued[s].delete();
      stg_done[s].delete();
      cur[s] = null;
      cur_start[s] = 0.0;
      next_start[s] = 0.0;
      addr_idx[s].delete();
      addr_avail[s].delete();
      rpend[s] = 0;
      rstage_pend[s] = 0;
      fifo_rows[s] = 0;
      popped[s] = 0;
      arrived[s].delete();
      aflight[s].delete();
      areq[s] = '{due: 0, addr: 0, stage: 1'b0, job: 0, idx: 0};
      job_base[s] = 0;
    end
    seq_len.delete();
    seq_side.delete();
    for (int p = 0; p < NUM_PORTS; p++) seq_pos[p] = 0;
  endtask

  function automatic int pick_size();
    case (size_mode)
      0: return 64;
      1: return 65;
      2: return 129;
      3: return 193;
      4: return $urandom_range(0, 1) == 0 ? 64 : 1518;
      5: return $urandom_range(64, 600);
      7: return MAX_FRAME_OCTETS;
      8: return 1518;
      default: return $urandom_range(64, 1518);
    endcase
  endfunction

  // A new frame on every wire at once, same size and side on every port
  task automatic wire_next(int p, int len, int side);
    int s = NUM_SIDES * p + side;
    wire_len[p] = len;
    wire_side[p] = side;
    wire_left[p] = real'(len);
    mac_len[s].push_back(len);
    mac_in[s].push_back(0.0);
  endtask

  // Every port sends the same sequence of sizes and sides back to back, so
  // ports of one speed stay aligned
  task automatic wire_step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wire_left[p] <= 0.0 && wire_gap[p] <= 0.0 && wire_on) begin
        if (seq_pos[p] == seq_len.size()) begin
          int side = $urandom_range(0, 1);
          size_mode = force_mode >= 0 ? force_mode : $urandom_range(0, 6);
          for (int i = 0; i < burst_len; i++) begin
            seq_len.push_back(pick_size());
            seq_side.push_back(side);
          end
        end
        wire_next(p, seq_len[seq_pos[p]], seq_side[seq_pos[p]]);
        seq_pos[p]++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      real budget = 1.0;
      if (wire_gap[p] > 0.0) begin
        real g = wire_gap[p] < budget ? wire_gap[p] : budget;
        wire_gap[p] -= g;
        budget -= g;
      end
      if (wire_left[p] > 0.0 && budget > 0.0) begin
        int s = NUM_SIDES * p + wire_side[p];
        real octs = budget * oct_rate[p];
        if (octs > wire_left[p]) octs = wire_left[p];
        wire_left[p] -= octs;
        mac_in[s][mac_in[s].size()-1] += octs;
        budget -= octs / oct_rate[p];
        if (wire_left[p] <= 1.0e-9) begin
          wire_left[p] = 0.0;
          mac_in[s][mac_in[s].size()-1] = real'(wire_len[p]);
          wire_gap[p] = gap_time[p] - budget;
          if (wire_gap[p] < 0.0) wire_gap[p] = 0.0;
        end
      end
    end
  endtask

  function automatic int mac_level(int s);
    real level = 0.0;
    foreach (mac_in[s][i]) level += mac_in[s][i];
    return $rtoi(level) - mac_taken[s];
  endfunction

  // Pops into the bank pools
  task automatic pool_step(ref logic [NUM_STREAMS-1:0] alloc_ready_n);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (alloc_ready[s] && alloc_valid_o[s]) begin
        int c = int'(alloc_cell_o[s]);
        if (owner[c] != OwnerFree) fail($sformatf("stream %0d got cell %0d, not free", s, c));
        owner[c] = OwnerPool;
        pool[s][c%NUM_BANKS].push_back(c);
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      int b = int'(alloc_cell_o[s]) % NUM_BANKS;
      // A cell of a full bank is still taken while another bank's pool is
      // empty, so a context never waits behind it for its next bank
      alloc_ready_n[s] = pool[s][b].size() < PoolCap;
      for (int i = 0; i < NUM_BANKS; i++) if (pool[s][i].size() == 0) alloc_ready_n[s] = 1'b1;
    end
  endtask

  // Contexts take cells in bank order, so all of them move over the banks in step
  task automatic refill_cells(int s);
    while (cq[s].size() < 3) begin
      int b = next_bank[s];
      if (pool[s][b].size() == 0) return;
      cq[s].push_back(pool[s][b].pop_front());
      next_bank[s] = (next_bank[s] + 1) % NUM_BANKS;
    end
  endtask

  task automatic dispose_align(bm_frame f);
    int cand[$];
    int side = f.stream % NUM_SIDES;
    a_frames++;
    for (int r = side; r < NUM_STREAMS; r += NUM_SIDES) begin
      if (ajobs[r].size() < JobsMax) cand.push_back(r);
    end
    cand.shuffle();
    if (unicast_shift >= 0) begin
      // One side each, the port a fixed distance on
      int r = NUM_SIDES * ((f.stream / NUM_SIDES + unicast_shift) % NUM_PORTS) + side;
      cand.delete();
      if (ajobs[r].size() < JobsMax) cand.push_back(r);
    end else if ($urandom_range(0, 99) >= bcast_pct) begin
      int keep = $urandom_range(1, 3);
      while (cand.size() > keep) void'(cand.pop_back());
    end
    if (cand.size() == 0) begin
      disc_q.push_back(f);
      return;
    end
    f.fanout = cand.size();
    foreach (f.cells[i]) reads_left[f.cells[i]] = f.fanout;
    foreach (cand[i]) begin
      ajobs[cand[i]].push_back(f);
      stg_issued[cand[i]].push_back(0);
      stg_done[cand[i]].push_back(0);
    end
  endtask

  function automatic bj_cell_row_t align_row(int s, int idx, int octets, bit last);
    bj_cell_row_t row;
    for (int w = 0; w < CELL_BITS / 32; w++) row.data[w*32+:32] = $urandom;
    row.next1 = last ? bj_cell_t'($urandom) : bj_cell_t'(cq[s][0]);
    row.next2 = last ? bj_cell_t'($urandom) : bj_cell_t'(cq[s][1]);
    row.count = CELL_COUNT_W'(octets);
    row.first = idx == 0;
    row.last = last;
    row.err = 1'b0;
    row.ts = TS_W'({$urandom, $urandom, $urandom});
    return row;
  endfunction

  // One receive context: beats from the MAC FIFO into a ring of cell
  // buffers. The context holds several complete cells and writes them in one
  // pass of its lane, each next write loaded in the cycle after a grant.
  task automatic context_step(int s, ref logic [NUM_STREAMS-1:0] wr_valid_n,
                              ref bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n);
    int p = s / NUM_SIDES;
    for (int b = 0; b < RxCells; b++) begin
      if (abuf[s][b] == BUF_CHECK) begin
        if (abuf_delay[s][b] == 0) abuf[s][b] = BUF_WRITE;
        else abuf_delay[s][b]--;
      end
    end
    refill_cells(s);

    // Take one beat when the buffer to fill is free and a cell is in hand
    if (abuf[s][afill[s]] == BUF_IDLE && cq[s].size() >= 3) begin
      bit have_beat = 1'b0;
      int octs = 0;
      if (mac_len[s].size() != 0) begin
        int left = mac_len[s][0] - mac_taken[s];
        int avail = $rtoi(mac_in[s][0]) - mac_taken[s];
        octs = left < KEEP_W ? left : KEEP_W;
        have_beat = avail >= octs;
      end
      if (have_beat) begin
        bit frame_end;
        if (afrm[s] == null) begin
          afrm[s] = new();
          afrm[s].stream = s;
          afrm[s].aclass = $urandom_range(0, NUM_CLASSES - 1);
          afrm[s].len = mac_len[s][0];
          abeats[s] = 0;
          aoctets[s] = 0;
        end
        mac_taken[s] += octs;
        aoctets[s] += octs;
        abeats[s]++;
        frame_end = aoctets[s] == afrm[s].len;
        if (frame_end) begin
          void'(mac_len[s].pop_front());
          void'(mac_in[s].pop_front());
          mac_taken[s] = 0;
        end
        if (frame_end || abeats[s] == BEATS_PER_CELL) begin
          int b = afill[s];
          int idx = afrm[s].cells.size();
          int c = cq[s].pop_front();
          int cell_oct = frame_end ? aoctets[s] - idx * CELL_OCTETS : CELL_OCTETS;
          afrm[s].cells.push_back(c);
          abuf_req[s][b].unused = 1'b0;
          abuf_req[s][b].addr = bj_cell_t'(c);
          abuf_req[s][b].aclass = bj_class_t'(afrm[s].aclass);
          abuf_req[s][b].row = align_row(s, idx, cell_oct, frame_end);
          abuf_last[s][b] = frame_end;
          abuf_frame[s][b] = afrm[s];
          abuf[s][b] = frame_end ? BUF_CHECK : BUF_WRITE;
          abuf_delay[s][b] = frame_end ? 1 : 0;
          afill[s] = (b + 1) % rx_cells;
          abeats[s] = 0;
          if (frame_end) afrm[s] = null;
        end
      end
    end
    if (p != MGMT_PORT) begin
      int level = mac_level(s);
      if (level > mac_peak[s]) mac_peak[s] = level;
      if (level > worst_fifo[fast_port(p)]) worst_fifo[fast_port(p)] = level;
      if (level > rx_fifo_max[p]) begin
        fail($sformatf("stream %0d: MAC receive FIFO holds %0d octets", s, level));
      end
    end

    // Writes leave in the order the cells closed
    if (!wr_valid_n[s] && abuf[s][awrite[s]] == BUF_WRITE) begin
      wr_valid_n[s] = 1'b1;
      wr_req_n[s] = abuf_req[s][awrite[s]];
    end
  endtask

  function automatic int cells_of(bm_frame f);
    return f.cells.size();
  endfunction

  // One transmit side: staging reads of its next frames, then frame reads
  // two ahead at line rate. Frame reads go first in the request flop, and
  // each next one is loaded in the cycle after a grant when its address is
  // known, so a side reads in bursts that follow its lane.
  task automatic side_step(int r, ref logic [NUM_STREAMS-1:0] rd_valid_n,
                           ref bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n);
    int p = r / NUM_SIDES;
    int depth = stage_depth[p];
    real now = real'(cycle);
    bit starting;

    // Rows leave the FIFO when the fetcher starts the cell before them
    if (cur[r] != null) begin
      while (popped[r] < arrived[r].size() &&
             now >= cur_start[r] + real'(BEATS_PER_CELL * (popped[r] + depth - 1)) * beat_time[p] -
             real'(OfferLead - 1)) begin
        popped[r]++;
        fifo_rows[r]--;
      end

      // Frame done once its last beat is due and its rows are used
      if (popped[r] == cells_of(cur[r]) - depth || cells_of(cur[r]) <= depth) begin
        int beats = (cur[r].len + KEEP_W - 1) / KEEP_W;
        real end_time = cur_start[r] + real'(beats) * beat_time[p];
        if (now >= end_time) begin
          next_start[r] = end_time + gap_time[p];
          cur[r] = null;
          a_sent++;
        end
      end
    end

    // Next frame once its first cells are staged and the other side of the
    // port is idle, so one side per port is on the wire
    starting = 1'b0;
    if (cur[r] == null && cur[r^1] == null && ajobs[r].size() != 0 && now >= next_start[r] &&
        now >= next_start[r^1] &&
        stg_done[r][0] == (cells_of(ajobs[r][0]) < depth ? cells_of(ajobs[r][0]) : depth)) begin
      cur[r] = ajobs[r].pop_front();
      void'(stg_issued[r].pop_front());
      void'(stg_done[r].pop_front());
      job_base[r]++;
      cur_start[r] = now;
      starting = 1'b1;
      arrived[r].delete();
      popped[r] = 0;
      fifo_rows[r] = 0;
      addr_idx[r].delete();
      addr_avail[r].delete();
      for (int k = depth; k < depth + 2 && k < cells_of(cur[r]); k++) begin
        addr_idx[r].push_back(k);
        addr_avail[r].push_back(cycle);
      end

      // A staging read still waiting in the flop gives way to the first
      // frame read and is issued again later
      if (rd_valid_n[r] && areq[r].stage && addr_idx[r].size() != 0) begin
        stg_issued[r][areq[r].job-job_base[r]]--;
        rstage_pend[r]--;
        rd_valid_n[r] = 1'b0;
      end
    end

    // Request register
    if (!rd_valid_n[r]) begin
      bit frame_ok = cur[r] != null && addr_idx[r].size() != 0 && addr_avail[r][0] <= cycle &&
          rpend[r] < PendMax && fifo_rows[r] + rpend[r] < ReadAhead;
      if (frame_ok) begin
        int k = addr_idx[r].pop_front();
        void'(addr_avail[r].pop_front());
        areq[r] = '{due: 0, addr: cur[r].cells[k], stage: 1'b0, job: 0, idx: k};
        rd_valid_n[r] = 1'b1;
        rpend[r]++;
      end else if (rstage_pend[r] < PendMax) begin
        for (int j = 0; j < StageAhead && j < ajobs[r].size() && !rd_valid_n[r]; j++) begin
          int want = cells_of(ajobs[r][j]) < depth ? cells_of(ajobs[r][j]) : depth;
          if (stg_issued[r][j] < want) begin
            areq[r] = '{due: 0, addr: ajobs[r][j].cells[stg_issued[r][j]], stage: 1'b1,
                        job: job_base[r] + j, idx: stg_issued[r][j]};
            stg_issued[r][j]++;
            rstage_pend[r]++;
            rd_valid_n[r] = 1'b1;
          end
        end
      end
      if (rd_valid_n[r]) begin
        bm_frame f = areq[r].stage ? ajobs[r][areq[r].job-job_base[r]] : cur[r];
        rd_req_n[r].addr = bj_cell_t'(areq[r].addr);
        rd_req_n[r].fanout = FANOUT_W'(f.fanout);
        rd_req_n[r].stream = bj_stream_t'(f.stream);
        rd_req_n[r].aclass = bj_class_t'(f.aclass);
      end
    end
  endtask

  // Handshakes of one cycle in the aligned runs
  task automatic align_observe(ref logic [NUM_STREAMS-1:0] wr_valid_n,
                               ref logic [NUM_STREAMS-1:0] rd_valid_n, ref logic disc_valid_n);
    // Read responses
    for (int r = 0; r < NUM_STREAMS; r++) begin
      if (aflight[r].size() != 0 && aflight[r][0].due == cycle) begin
        aflight_t fl = aflight[r].pop_front();
        if (!rd_rsp_valid_o[r]) fail($sformatf("stream %0d: read response missing", r));
        if (rd_rsp_row_o[r] !== rows[fl.addr]) fail($sformatf("stream %0d: cell %0d read back wrong", r, fl.addr));
        n_checks++;
        if (fl.stage) begin
          int j = fl.job - job_base[r];
          if (j < 0 || j >= stg_done[r].size()) fail("staging row of an unknown frame");
          stg_done[r][j]++;
          rstage_pend[r]--;
        end else begin
          int p = r / NUM_SIDES;
          real need = cur_start[r] + real'(BEATS_PER_CELL * fl.idx) * beat_time[p];
          real slack = need - real'(cycle);
          if (slack < worst_slack) worst_slack = slack;
          if (slack < 0.0) begin
            a_late++;
            late_total++;
            $display("tb_bm_storm: cycle %0d: stream %0d: cell %0d of a %0d-octet frame %0.1f cycles late",
                     cycle, r, fl.idx, cur[r].len, -slack);
          end
          rpend[r]--;
          arrived[r].push_back(fl.idx);
          fifo_rows[r]++;
          if (fl.idx + 2 < cells_of(cur[r])) begin
            addr_idx[r].push_back(fl.idx + 2);
            addr_avail[r].push_back(cycle);
          end
        end
      end else if (rd_rsp_valid_o[r]) begin
        fail($sformatf("stream %0d: read response without a read", r));
      end
    end

    // Writes
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wr_valid[s] && wr_ready_o[s]) begin
        int c = int'(wr_req[s].addr);
        int b = awrite[s];
        wait_check(s, wwait[s], 1'b0);
        wwait[s] = 0;
        if (owner[c] != OwnerPool) fail("write of a cell not popped");
        owner[c] = OwnerFrame;
        rows[c] = wr_req[s].row;
        charge(s, int'(wr_req[s].aclass));
        abuf[s][b] = BUF_IDLE;
        awrite[s] = (b + 1) % rx_cells;
        wr_valid_n[s] = 1'b0;
        if (abuf_last[s][b]) dispose_align(abuf_frame[s][b]);
      end else if (wr_valid[s]) begin
        wwait[s]++;
      end
    end

    // Reads
    for (int r = 0; r < NUM_STREAMS; r++) begin
      if (rd_valid[r] && rd_ready_o[r]) begin
        int c = int'(rd_req[r].addr);
        bm_frame f = areq[r].stage ? ajobs[r][areq[r].job-job_base[r]] : cur[r];
        aflight_t fl = areq[r];
        if (r == debug_stream) $display("%0d: side %0d granted cell %0d idx %0d stage %0d after %0d, start %0.1f", cycle, r, c, fl.idx, fl.stage, rwait[r], cur_start[r]);
        wait_check(r, rwait[r], 1'b1);
        rwait[r] = 0;
        if (owner[c] != OwnerFrame || reads_left[c] <= 0) fail("read of a cell not in a frame");
        fl.due = cycle + longint'(RD_LAT);
        aflight[r].push_back(fl);
        reads_left[c]--;
        n_reads++;
        if (reads_left[c] == 0) begin
          owner[c] = OwnerFree;
          credit(f.stream, f.aclass);
        end
        rd_valid_n[r] = 1'b0;
      end else if (rd_valid[r]) begin
        rwait[r]++;
        if (r == debug_stream) begin
          int nw = 0, nr = 0;
          for (int q = 0; q < NUM_STREAMS; q++) begin
            if (wr_valid[q] && wr_req[q].addr[2:0] == rd_req[r].addr[2:0]) nw++;
            if (rd_valid[q] && rd_req[q].addr[2:0] == rd_req[r].addr[2:0] && rd_req[q].addr != rd_req[r].addr) nr++;
          end
          $display("%0d: side %0d waits in bank %0d with %0d writes and %0d other reads", cycle, r, rd_req[r].addr[2:0], nw, nr);
        end
      end
    end

    // Discards
    if (disc_valid && disc_ready_o) begin
      bm_frame f = disc_q.pop_front();
      foreach (f.cells[i]) begin
        int c = f.cells[i];
        if (owner[c] != OwnerFrame) fail("discard of a cell not in a frame");
        owner[c] = OwnerFree;
        credit(f.stream, f.aclass);
      end
      n_discards++;
      disc_valid_n = 1'b0;
    end
  endtask

  // An express stream owns its lane's visits, so it waits less than a turn
  task automatic wait_check(int s, int wait_cycles, bit read);
    int side = s % NUM_SIDES;
    if (read && wait_cycles > worst_read_wait[side]) worst_read_wait[side] = wait_cycles;
    if (!read && wait_cycles > worst_write_wait[side]) worst_write_wait[side] = wait_cycles;
    if (wait_cycles > worst_all[2*side+int'(read)]) worst_all[2*side+int'(read)] = wait_cycles;
    if (side == SIDE_EXP && wait_cycles > WHEEL_LEN - 1) begin
      fail($sformatf("express %s stream %0d waited %0d cycles", read ? "read" : "write", s, wait_cycles));
    end
    n_checks++;
  endtask

  task automatic align_step();
    logic [NUM_STREAMS-1:0] wr_valid_n = wr_valid;
    logic [NUM_STREAMS-1:0] rd_valid_n = rd_valid;
    logic [NUM_STREAMS-1:0] alloc_ready_n;
    bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n = wr_req;
    bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n = rd_req;
    logic disc_valid_n = disc_valid;
    bj_disc_req_t disc_req_n = disc_req;

    cycle++;
    if (cycle > CycleLimit) fail("watchdog");
    align_observe(wr_valid_n, rd_valid_n, disc_valid_n);
    pool_step(alloc_ready_n);
    wire_step();
    for (int s = 0; s < NUM_STREAMS; s++) begin
      context_step(s, wr_valid_n, wr_req_n);
    end
    for (int r = 0; r < NUM_STREAMS; r++) side_step(r, rd_valid_n, rd_req_n);

    if (!disc_valid_n && disc_q.size() != 0) begin
      bm_frame f = disc_q[0];
      disc_valid_n = 1'b1;
      disc_req_n.cell0 = bj_cell_t'(f.cells[0]);
      disc_req_n.cell1 = f.cells.size() > 1 ? bj_cell_t'(f.cells[1]) : bj_cell_t'($urandom);
      disc_req_n.cell2 = f.cells.size() > 2 ? bj_cell_t'(f.cells[2]) : bj_cell_t'($urandom);
      disc_req_n.cells = FRAME_CELLS_W'(f.cells.size());
      disc_req_n.stream = bj_stream_t'(f.stream);
      disc_req_n.aclass = bj_class_t'(f.aclass);
    end

    wr_valid <= wr_valid_n;
    wr_req <= wr_req_n;
    rd_valid <= rd_valid_n;
    rd_req <= rd_req_n;
    disc_valid <= disc_valid_n;
    disc_req <= disc_req_n;
    alloc_ready <= alloc_ready_n;
  endtask

  function automatic bit align_idle();
    if (wr_valid != '0 || rd_valid != '0 || disc_valid || disc_q.size() != 0) return 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (afrm[s] != null || mac_len[s].size() != 0 || ajobs[s].size() != 0 || cur[s] != null ||
          aflight[s].size() != 0)
        return 1'b0;
      for (int b = 0; b < RxCells; b++) if (abuf[s][b] != BUF_IDLE) return 1'b0;
    end
    for (int p = 0; p < NUM_PORTS; p++) if (wire_left[p] > 0.0) return 1'b0;
    return 1'b1;
  endfunction

  // One aligned run, then a drain and a leak check
  task automatic align_run(string name, int cycles);
    int n = 0;
    int held_cells = 0;
    do_reset(3);
    align_reset();
    worst_slack = 1.0e9;
    worst_write_wait = '{0, 0};
    worst_fifo = '{0, 0};
    worst_read_wait = '{0, 0};
    a_frames = 0;
    a_sent = 0;
    a_late = 0;
    align_on = 1'b1;
    run(40);
    wire_on = 1'b1;
    run(cycles);
    wire_on = 1'b0;
    while (!align_idle()) begin
      @(negedge clk_i);
      n++;
      if (n > DrainLimit) fail($sformatf("%s: drain does not finish", name));
    end
    for (int w = 0; w < 5000; w++) begin
      held_cells = 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        held_cells += cq[s].size();
        for (int b = 0; b < NUM_BANKS; b++) held_cells += pool[s][b].size();
      end
      if (int'(free_cells_o) == NUM_CELLS - held_cells) break;
      @(negedge clk_i);
    end
    if (charged_total() != 0) fail($sformatf("%s: cells still charged", name));
    check_counters(name);
    if (int'(free_cells_o) != NUM_CELLS - held_cells) begin
      fail($sformatf("%s: free_cells %0d with %0d cells held", name, free_cells_o, held_cells));
    end
    align_on = 1'b0;
    $display("tb_bm_storm: %s: %0d frames, %0d sent, %0d late cells, waits read %0d/%0d write %0d/%0d, rx FIFO %0d/%0d octets, tx slack %0.1f",
             name, a_frames, a_sent, a_late, worst_read_wait[0], worst_read_wait[1], worst_write_wait[0],
             worst_write_wait[1], worst_fifo[1], worst_fifo[0], worst_slack);
  endtask

  // Every port sends long frames to another port, so the sides start together
  // with their first frame reads in one bank, from many skews between the ports
  task automatic aligned_starts();
    int skews[$] = '{0, 1, 2, 3, 5, 8, 13};
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    set_speeds(SPEED_25G, SPEED_25G);
    burst_len = 24;
    foreach (skews[k]) begin
      port_skew = skews[k];
      unicast_shift = 1 + k % (NUM_PORTS - 1);
      force_mode = k % 2 == 0 ? 7 : 8;
      align_run($sformatf("aligned starts, skew %0d", port_skew), 6_000);
    end
    port_skew = 0;
    unicast_shift = -1;
    force_mode = -1;
  endtask

  // Storms at line rate from the worst alignment, at each speed mix
  task automatic storms();
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    bcast_pct = 70;
    burst_len = 24;
    set_speeds(SPEED_25G, SPEED_10G);
    align_run("25G and 10G", 30_000);
    set_speeds(SPEED_10G, SPEED_10G);
    align_run("all 10G", 20_000);
    set_speeds(SPEED_25G, SPEED_1G);
    align_run("25G and 1G", 20_000);
    bcast_pct = 100;
    burst_len = 200;
    set_speeds(SPEED_25G, SPEED_10G);
    align_run("broadcast", 30_000);
  endtask

  always @(posedge clk_i) if (rst_ni && align_on) align_step();

  // Counters and admission at idle: with the storms' thresholds and an empty
  // buffer every context is entitled in every class
  task automatic check_counters(string where);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (int'(ctx_used_o[s]) != used[s]) fail($sformatf("%s: ctx_used[%0d] %0d, model %0d", where, s, ctx_used_o[s], used[s]));
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!adm_ok_o[s][c]) fail($sformatf("%s: adm_ok[%0d][%0d] low at idle", where, s, c));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (int'(class_used_o[p][c]) != class_used[p][c]) fail($sformatf("%s: class_used[%0d][%0d] wrong", where, p, c));
      end
    end
    n_checks += longint'(NUM_STREAMS * (1 + NUM_CLASSES) + NUM_PORTS * NUM_CLASSES);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("debug=%d", debug_stream));
    void'($urandom(seed));
    rst_ni = 1'b0;
    cycle = 0;
    n_checks = 0;
    align_on = 1'b0;
    wire_on = 1'b0;
    force_mode = -1;
    port_skew = 0;
    unicast_shift = -1;
    late_total = 0;
    worst_all = '{0, 0, 0, 0};
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    do_reset(5);
    run(40);
    if (int'(free_cells_o) != NUM_CELLS) fail($sformatf("after reset: free_cells %0d", free_cells_o));
    check_counters("after reset");

    // Four storm sets, each with new size and side sequences, the first two
    // with contexts that hold only two cells, the hardest case for the MAC FIFO
    for (int k = 0; k < 4; k++) begin
      rx_cells = k < 2 ? 2 : RxCells;
      storms();
    end
    rx_cells = RxCells;
    aligned_starts();
    $display("FIGURE tb_bm_storm waits express write %0d read %0d, preemptable write %0d read %0d cycles",
             worst_all[0], worst_all[1], worst_all[2], worst_all[3]);
    if (late_total != 0) fail($sformatf("transmit side ran dry %0d times", late_total));
    $display("PASS tb_bm_storm: %0d checks, %0d reads, %0d discards", n_checks, n_reads, n_discards);
    $finish;
  end

endmodule
