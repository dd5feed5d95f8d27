// Bank wheel of the buffer manager against a scoreboard of lanes, grants and cells

module tb_bm_wheel;
  import bj_pkg::*;

  localparam int OwnerFree = -1;
  localparam int OwnerFrame = 100;
  localparam int PoolCap = 12;
  localparam int ErrorLimit = 10;
  localparam int DrainLimit = 200_000;
  localparam longint CycleLimit = 1_000_000;
  localparam int SettleLimit = 5_000;
  localparam int ReadAhead = 8;
  localparam int RefillLevel = 4;
  localparam int StageCells = 2;
  localparam int FillMargin = 64;
  localparam int NumIds = 2 * NUM_STREAMS;
  // Spare visits go round-robin over the waiting accesses, so while one
  // requester waits at a bank every other one gets at most one spare visit
  // there, and the waiting one loses at most one to each other requester
  // and discard lane
  localparam int SpareRepeatMax = 1;
  localparam int SpareLostMax = NumIds - 1 + NUM_DISC_LANES;
  localparam real FastCellTime = 64.0 * 8.0 / 25.0e9 * 320.0e6;

  // A testbench class inside the testbench module needs no file of its own
  /* verilator lint_off DECLFILENAME */
  class wframe;
    int   cells  [$];
    int   len;
    int   head;
    int   stream;
    int   aclass;
    int   fanout;
    bit   unused;
    bit   discard;
    int   readers[$];
    int   delays [$];
    real  pace;
  endclass

  class rjob;
    wframe   f;
    int      delay;
    real     pace;
    int      next_k;
    longint  back_at[$];
    int      backs;
    real     t0;
    bit      started;
    bit      refilling;
  endclass
  /* verilator lint_on DECLFILENAME */

  typedef struct {
    longint due;
    int addr;
    int k;
  } rexp_t;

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

  // Cell model
  int owner[NUM_CELLS];
  int reads_left[NUM_CELLS];
  bj_cell_row_t rows[NUM_CELLS];
  int offered_count[NUM_CELLS];
  int used[NUM_STREAMS];
  int class_used[NUM_PORTS][NUM_CLASSES];
  int held_cells;

  // Stream engines
  int pool[NUM_STREAMS][NUM_BANKS][$];
  int pool_cap;
  logic [NUM_STREAMS-1:0] hoard;
  wframe wjobs[NUM_STREAMS][$];
  int widx[NUM_STREAMS];
  int wdelay[NUM_STREAMS];
  rjob rjobs[NUM_STREAMS][$];
  rexp_t rexp[NUM_STREAMS][$];
  wframe disc_q[$];
  int wk[NUM_STREAMS];
  int rk[NUM_STREAMS];

  // Wheel model and per-requester state; id s is write stream s, NUM_STREAMS + s read stream s
  longint cycle;
  int wait_cycles[NumIds];
  int spare_seen[NumIds][NumIds];
  int spare_lost[NumIds];
  bit sole_owner[NumIds];
  logic [NUM_STREAMS-1:0] paced;
  bit log_on;
  longint grant_log[NumIds][$];
  bit spare_strict;
  bit sched_all;
  longint last_disc_cycle;

  // Results
  longint n_errors;
  longint n_checks;
  longint n_bank_checks;
  longint n_owner_checks;
  longint n_spare_checks;
  longint n_fair_checks;
  longint n_sched_checks;
  longint n_row_checks;
  longint n_cell_checks;
  longint n_idle_checks;
  longint n_wait_checks;
  longint n_unused;
  longint n_riders;
  longint n_back_to_back;
  longint n_spare_grants;
  longint n_late;
  longint n_reoffered;
  longint last_read_cycle[NUM_CELLS];
  int worst_exp_wait[2];
  int worst_pre_wait[2];
  int worst_spare_repeat;
  int worst_spare_lost;
  int worst_paced_wait;
  real worst_paced_slack;
  real lone_rate_min[2];
  real lone_rate_max[2];

  task automatic fail(string msg);
    n_errors++;
    $display("ERROR tb_bm_wheel: cycle %0d: %s", cycle, msg);
    if (n_errors >= ErrorLimit) begin
      $display("FAIL tb_bm_wheel: %0d errors", n_errors);
      $fatal(1, "tb_bm_wheel: too many errors");
    end
  endtask

  function automatic int bank_of(int c);
    return c % NUM_BANKS;
  endfunction

  function automatic int lane_at(longint t, int b);
    return int'((t % WHEEL_LEN - longint'(WHEEL_OFFSET[b]) + WHEEL_LEN) % WHEEL_LEN);
  endfunction

  // First cycle at or after t in which the lane visits the bank
  function automatic longint next_visit(int lane, int b, longint t);
    longint want = longint'((lane + int'(WHEEL_OFFSET[b])) % WHEEL_LEN);
    return t + (want - t % WHEEL_LEN + WHEEL_LEN) % WHEEL_LEN;
  endfunction

  function automatic int lane_of_id(int id);
    return id < NUM_STREAMS ? LANE_WRITE0 + id / NUM_SIDES :
        LANE_READ0 + (id - NUM_STREAMS) / NUM_SIDES;
  endfunction

  function automatic int charged_total();
    int n = 0;
    for (int s = 0; s < NUM_STREAMS; s++) n += used[s];
    return n;
  endfunction

  function automatic int model_free();
    return NUM_CELLS - held_cells - charged_total();
  endfunction

  task automatic charge(int s, int c);
    used[s]++;
    class_used[s/NUM_SIDES][c]++;
  endtask

  task automatic credit(int s, int c);
    used[s]--;
    class_used[s/NUM_SIDES][c]--;
    if (used[s] < 0 || class_used[s/NUM_SIDES][c] < 0) fail("model counter negative");
  endtask

  task automatic free_cell(int c);
    owner[c] = OwnerFree;
  endtask

  // A stream takes the offered cell while that bank's pool is short, and any
  // cell while some bank's pool is empty, so a writer waiting for one bank
  // never stalls behind a cell of a full one
  function automatic bit pool_wants(int s, int b);
    if (pool_cap == 0) return 1'b0;
    if (pool[s][b].size() < pool_cap) return 1'b1;
    for (int i = 0; i < NUM_BANKS; i++) if (pool[s][i].size() == 0) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------
  // Bank checks of one cycle, from the requests and grants alone
  // ---------------------------------------------------------------------

  function automatic bit wr_at(int s, int b);
    return wr_valid[s] && bank_of(int'(wr_req[s].addr)) == b;
  endfunction

  function automatic bit rd_at(int s, int b);
    return rd_valid[s] && bank_of(int'(rd_req[s].addr)) == b;
  endfunction

  function automatic bit id_at(int id, int b);
    return id < NUM_STREAMS ? wr_at(id, b) : rd_at(id - NUM_STREAMS, b);
  endfunction

  function automatic bit id_granted(int id);
    return id < NUM_STREAMS ? wr_valid[id] && wr_ready_o[id] :
        rd_valid[id-NUM_STREAMS] && rd_ready_o[id-NUM_STREAMS];
  endfunction

  task automatic bank_checks();
    for (int b = 0; b < NUM_BANKS; b++) begin
      int lane = lane_at(cycle, b);
      int owner_id = -1;
      int accesses = 0;
      int read_cells[$];
      int winners[$];
      bit others_wait = 1'b0;

      // Accesses granted at the bank
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wr_at(s, b) && wr_ready_o[s]) accesses++;
        if (rd_at(s, b) && rd_ready_o[s]) begin
          int c = int'(rd_req[s].addr);
          int same[$] = read_cells.find_first_index(x) with (x == c);
          if (same.size() == 0) read_cells.push_back(c);
        end
      end
      accesses += read_cells.size();
      if (accesses > 1) fail($sformatf("bank %0d gives %0d accesses", b, accesses));
      n_bank_checks++;

      // Riders: every read of a granted cell goes with it
      foreach (read_cells[i]) begin
        int n = 0;
        for (int s = 0; s < NUM_STREAMS; s++) begin
          if (rd_valid[s] && int'(rd_req[s].addr) == read_cells[i]) begin
            n++;
            if (!rd_ready_o[s]) fail($sformatf("stream %0d does not ride on the read of cell %0d", s, read_cells[i]));
          end
        end
        if (n > 1) n_riders += n - 1;
      end

      // Owner of the visit: express stream first
      if (lane < LANE_READ0) begin
        int p = lane - LANE_WRITE0;
        if (wr_at(NUM_SIDES * p + SIDE_EXP, b)) owner_id = NUM_SIDES * p + SIDE_EXP;
        else if (wr_at(NUM_SIDES * p + SIDE_PRE, b)) owner_id = NUM_SIDES * p + SIDE_PRE;
      end else if (lane < LANE_DISC0) begin
        int p = lane - LANE_READ0;
        if (rd_at(NUM_SIDES * p + SIDE_EXP, b)) owner_id = NUM_STREAMS + NUM_SIDES * p + SIDE_EXP;
        else if (rd_at(NUM_SIDES * p + SIDE_PRE, b)) owner_id = NUM_STREAMS + NUM_SIDES * p + SIDE_PRE;
      end
      if (owner_id >= 0) begin
        if (!id_granted(owner_id)) begin
          fail($sformatf("bank %0d: lane %0d at position %0d owns the visit, but its %s stream %0d waits",
                         b, lane, cycle % WHEEL_LEN, owner_id < NUM_STREAMS ? "write" : "read",
                         owner_id % NUM_STREAMS));
        end
        n_owner_checks++;
        continue;
      end

      // Spare visit: the owner has nothing here
      for (int id = 0; id < NumIds; id++) begin
        if (id_at(id, b)) begin
          others_wait = 1'b1;
          if (id_granted(id)) winners.push_back(id);
        end
      end
      if (!others_wait) continue;
      if (winners.size() != 0) n_spare_grants++;
      if (spare_strict && lane < LANE_DISC0) begin
        if (accesses == 0) fail($sformatf("bank %0d: spare visit of lane %0d unused while others wait", b, lane));
        n_spare_checks++;
      end

      // Round-robin: no requester is passed over while one other gets the bank again and again
      if (winners.size() == 1) begin
        int y = winners[0];
        for (int x = 0; x < NumIds; x++) begin
          if (x != y && id_at(x, b) && !id_granted(x)) begin
            spare_seen[x][y]++;
            spare_lost[x]++;
            if (spare_seen[x][y] > worst_spare_repeat) worst_spare_repeat = spare_seen[x][y];
            if (spare_lost[x] > worst_spare_lost) worst_spare_lost = spare_lost[x];
            if (spare_seen[x][y] > SpareRepeatMax) begin
              fail($sformatf("bank %0d: requester %0d passed over by %0d %0d times", b, x, y, spare_seen[x][y]));
            end
            if (spare_lost[x] > SpareLostMax) begin
              fail($sformatf("bank %0d: requester %0d passed over in %0d spare visits", b, x, spare_lost[x]));
            end
            n_fair_checks++;
          end
        end
      end
    end

    // Waits; an express stream owns its lane's visits and waits less than a turn
    for (int id = 0; id < NumIds; id++) begin
      bit valid = id < NUM_STREAMS ? wr_valid[id] : rd_valid[id-NUM_STREAMS];
      int kind = id < NUM_STREAMS ? 0 : 1;
      if (!valid || id_granted(id)) begin
        if (valid) begin
          int b = id < NUM_STREAMS ? bank_of(int'(wr_req[id].addr)) :
              bank_of(int'(rd_req[id-NUM_STREAMS].addr));
          if (sched_applies(id)) sched_check(id, b);
          if (log_on) grant_log[id].push_back(cycle);
          if (id >= NUM_STREAMS && paced[id-NUM_STREAMS]) begin
            if (wait_cycles[id] > worst_paced_wait) worst_paced_wait = wait_cycles[id];
            if (wait_cycles[id] > WHEEL_LEN - 1) begin
              fail($sformatf("paced reader %0d waited %0d cycles", id - NUM_STREAMS, wait_cycles[id]));
            end
          end
        end
        if (valid && id % NUM_SIDES == SIDE_EXP) begin
          if (wait_cycles[id] > WHEEL_LEN - 1) begin
            fail($sformatf("express requester %0d waited %0d cycles", id, wait_cycles[id]));
          end
          if (wait_cycles[id] > worst_exp_wait[kind]) worst_exp_wait[kind] = wait_cycles[id];
          n_wait_checks++;
        end else if (valid && wait_cycles[id] > worst_pre_wait[kind]) begin
          worst_pre_wait[kind] = wait_cycles[id];
        end
        wait_cycles[id] = 0;
        spare_lost[id] = 0;
        for (int y = 0; y < NumIds; y++) spare_seen[id][y] = 0;
      end else begin
        wait_cycles[id]++;
      end
    end
  endtask

  // An owner's request is granted no later than its lane's first visit to
  // the bank after the request was loaded
  function automatic bit sched_applies(int id);
    return sched_all || id % NUM_SIDES == SIDE_EXP || sole_owner[id];
  endfunction

  task automatic sched_check(int id, int b);
    longint since = cycle - longint'(wait_cycles[id]);
    longint visit = next_visit(lane_of_id(id), b, since);
    if (cycle > visit) begin
      fail($sformatf("requester %0d: loaded at %0d for bank %0d, granted at %0d after its lane's visit at %0d",
                     id, since, b, cycle, visit));
    end
    n_sched_checks++;
  endtask

  // ---------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------

  task automatic dispose(wframe f);
    if (f.unused) return;
    if (f.discard) begin
      disc_q.push_back(f);
      return;
    end
    foreach (f.cells[i]) reads_left[f.cells[i]] = f.fanout;
    foreach (f.readers[i]) begin
      rjob j = new();
      j.f = f;
      j.delay = f.delays[i];
      j.pace = f.pace;
      j.next_k = 0;
      j.backs = 0;
      j.started = 1'b0;
      j.refilling = 1'b1;
      j.t0 = 0.0;
      for (int k = 0; k < f.len; k++) j.back_at.push_back(-1);
      rjobs[f.readers[i]].push_back(j);
    end
  endtask

  task automatic observe(ref logic [NUM_STREAMS-1:0] wr_valid_n,
                         ref logic [NUM_STREAMS-1:0] rd_valid_n, ref logic disc_valid_n);
    // Read responses
    for (int r = 0; r < NUM_STREAMS; r++) begin
      if (rexp[r].size() != 0 && rexp[r][0].due == cycle) begin
        rexp_t e = rexp[r].pop_front();
        rjob j = rjobs[r][0];
        if (!rd_rsp_valid_o[r]) fail($sformatf("stream %0d: row of cell %0d missing", r, e.addr));
        else if (rd_rsp_row_o[r] !== rows[e.addr]) fail($sformatf("stream %0d: cell %0d read back wrong", r, e.addr));
        n_row_checks++;
        j.back_at[e.k] = cycle;
        j.backs++;
        if (j.pace > 0.0) begin
          int stage = j.f.len < StageCells ? j.f.len : StageCells;
          bit staged = 1'b1;
          for (int k = 0; k < stage; k++) if (j.back_at[k] < 0) staged = 1'b0;
          if (!j.started && staged) begin
            j.started = 1'b1;
            j.t0 = real'(cycle);
          end
          if (j.started && e.k >= stage) begin
            real slack = j.t0 + real'(e.k) * j.pace - real'(cycle);
            if (slack < worst_paced_slack) worst_paced_slack = slack;
            if (slack < 0.0) begin
              n_late++;
              fail($sformatf("stream %0d: paced reader gets cell %0d %0.1f cycles late", r, e.k, -slack));
            end
          end
        end
        if (j.backs == j.f.len) void'(rjobs[r].pop_front());
      end else if (rd_rsp_valid_o[r]) begin
        fail($sformatf("stream %0d: row without a read", r));
      end
    end

    // Pre-allocation pops
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (alloc_ready[s] && alloc_valid_o[s]) begin
        int c = int'(alloc_cell_o[s]);
        if (owner[c] != OwnerFree) fail($sformatf("stream %0d offered cell %0d, owner %0d", s, c, owner[c]));
        n_cell_checks++;
        owner[c] = s;
        offered_count[c]++;
        held_cells++;
        pool[s][bank_of(c)].push_back(c);
      end
    end

    // Writes
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wr_valid[s] && wr_ready_o[s]) begin
        wframe f = wjobs[s][0];
        int c = int'(wr_req[s].addr);
        if (owner[c] != s) fail($sformatf("stream %0d writes cell %0d it does not hold", s, c));
        n_cell_checks++;
        held_cells--;
        if (f.unused) begin
          free_cell(c);
          n_unused++;
        end else begin
          owner[c] = OwnerFrame;
          rows[c]  = wr_req[s].row;
          charge(s, int'(wr_req[s].aclass));
        end
        wr_valid_n[s] = 1'b0;
        widx[s]++;
        if (widx[s] == f.len) begin
          void'(wjobs[s].pop_front());
          widx[s] = 0;
          dispose(f);
        end
      end
    end

    // Reads
    for (int r = 0; r < NUM_STREAMS; r++) begin
      if (rd_valid[r] && rd_ready_o[r]) begin
        rjob j = rjobs[r][0];
        int c = int'(rd_req[r].addr);
        int k = rk[r];
        if (owner[c] != OwnerFrame || reads_left[c] <= 0) fail($sformatf("stream %0d reads cell %0d not in a frame", r, c));
        n_cell_checks++;
        if (last_read_cycle[c] == cycle - 1) n_back_to_back++;
        last_read_cycle[c] = cycle;
        rexp[r].push_back('{due: cycle + longint'(RD_LAT), addr: c, k: k});
        reads_left[c]--;
        if (reads_left[c] == 0) begin
          free_cell(c);
          credit(j.f.stream, j.f.aclass);
        end
        rd_valid_n[r] = 1'b0;
      end
    end

    // Frame discards
    if (disc_valid && disc_ready_o) begin
      wframe f = disc_q.pop_front();
      foreach (f.cells[i]) begin
        int c = f.cells[i];
        if (owner[c] != OwnerFrame) fail($sformatf("discard of cell %0d not in a frame", c));
        free_cell(c);
        credit(f.stream, f.aclass);
      end
      last_disc_cycle = cycle;
      disc_valid_n = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------
  // Requesters
  // ---------------------------------------------------------------------

  // A frame takes its cells from the stream's pool in bank order, two ahead
  // of the write, so a write waits when the next bank's pool is empty
  function automatic bit take_cells(int s, wframe f, int upto);
    while (f.cells.size() < upto && f.cells.size() < f.len) begin
      int b = (f.head + f.cells.size()) % NUM_BANKS;
      if (pool[s][b].size() == 0) return 1'b0;
      f.cells.push_back(pool[s][b].pop_front());
    end
    return 1'b1;
  endfunction

  function automatic bj_cell_row_t make_row(wframe f, int k);
    bj_cell_row_t row;
    for (int w = 0; w < CELL_BITS / 32; w++) row.data[w*32+:32] = $urandom;
    row.next1 = k + 1 < f.len ? bj_cell_t'(f.cells[k+1]) : bj_cell_t'($urandom);
    row.next2 = k + 2 < f.len ? bj_cell_t'(f.cells[k+2]) : bj_cell_t'($urandom);
    row.count = k == f.len - 1 ? CELL_COUNT_W'($urandom_range(1, CELL_OCTETS)) : CELL_COUNT_W'(CELL_OCTETS);
    row.first = k == 0;
    row.last = k == f.len - 1;
    row.err = 1'b0;
    row.ts = TS_W'({$urandom, $urandom, $urandom});
    return row;
  endfunction

  task automatic drive(ref logic [NUM_STREAMS-1:0] wr_valid_n,
                       ref bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n,
                       ref logic [NUM_STREAMS-1:0] rd_valid_n,
                       ref bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n, ref logic disc_valid_n,
                       ref bj_disc_req_t disc_req_n, ref logic [NUM_STREAMS-1:0] alloc_ready_n);
    // Writers load the next cell into the request flop in the cycle after a grant
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wdelay[s] > 0) begin
        wdelay[s]--;
      end else if (!wr_valid_n[s] && wjobs[s].size() != 0) begin
        wframe f = wjobs[s][0];
        int k = widx[s];
        if (take_cells(s, f, k + 3)) begin
          wr_valid_n[s] = 1'b1;
          wr_req_n[s].unused = f.unused;
          wr_req_n[s].addr = bj_cell_t'(f.cells[k]);
          wr_req_n[s].aclass = bj_class_t'(f.aclass);
          wr_req_n[s].row = make_row(f, k);
        end
      end
      alloc_ready_n[s] = hoard[s] || pool_wants(s, bank_of(int'(alloc_cell_o[s])));
    end

    // Readers: cells 0 and 1 come with the frame, cell k + 2 with the row of cell k
    for (int r = 0; r < NUM_STREAMS; r++) begin
      if (!rd_valid_n[r] && rjobs[r].size() != 0) begin
        rjob j = rjobs[r][0];
        int k = j.next_k;
        bit go = k < j.f.len && (k < 2 || j.back_at[k-2] >= 0);
        if (j.delay > 0) begin
          j.delay--;
          go = 1'b0;
        end
        if (go && j.pace > 0.0) begin
          // Before the start the reader stages and reads ahead; after it, a
          // refill pass starts once the cells ahead of the wire are down to
          // RefillLevel and runs until ReadAhead are in hand or in flight
          int ahead = k;
          if (j.started) begin
            real now = real'(cycle) - j.t0;
            ahead = k - (now < 0.0 ? 0 : $rtoi(now / j.pace) + 1);
          end
          if (ahead <= RefillLevel) j.refilling = 1'b1;
          if (ahead >= ReadAhead) j.refilling = 1'b0;
          if (!j.refilling && j.started) go = 1'b0;
          if (ahead >= ReadAhead) go = 1'b0;
        end
        if (go) begin
          rd_valid_n[r] = 1'b1;
          rd_req_n[r].addr = bj_cell_t'(j.f.cells[k]);
          rd_req_n[r].fanout = FANOUT_W'(j.f.fanout);
          rd_req_n[r].stream = bj_stream_t'(j.f.stream);
          rd_req_n[r].aclass = bj_class_t'(j.f.aclass);
          rk[r] = k;
          j.next_k++;
        end
      end
    end

    // Discards; unused cell fields carry junk on purpose
    if (!disc_valid_n && disc_q.size() != 0) begin
      wframe f = disc_q[0];
      disc_valid_n = 1'b1;
      disc_req_n.cell0 = bj_cell_t'(f.cells[0]);
      disc_req_n.cell1 = f.len > 1 ? bj_cell_t'(f.cells[1]) : bj_cell_t'($urandom);
      disc_req_n.cell2 = f.len > 2 ? bj_cell_t'(f.cells[2]) : bj_cell_t'($urandom);
      disc_req_n.cells = FRAME_CELLS_W'(f.len);
      disc_req_n.stream = bj_stream_t'(f.stream);
      disc_req_n.aclass = bj_class_t'(f.aclass);
    end
  endtask

  task automatic step();
    logic [NUM_STREAMS-1:0] wr_valid_n = wr_valid;
    logic [NUM_STREAMS-1:0] rd_valid_n = rd_valid;
    logic [NUM_STREAMS-1:0] alloc_ready_n;
    bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n = wr_req;
    bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n = rd_req;
    logic disc_valid_n = disc_valid;
    bj_disc_req_t disc_req_n = disc_req;

    if (cycle > CycleLimit) begin
      $display("FAIL tb_bm_wheel: watchdog at cycle %0d", cycle);
      $fatal(1, "tb_bm_wheel: watchdog");
    end
    bank_checks();
    observe(wr_valid_n, rd_valid_n, disc_valid_n);
    drive(wr_valid_n, wr_req_n, rd_valid_n, rd_req_n, disc_valid_n, disc_req_n, alloc_ready_n);
    cycle++;

    wr_valid <= wr_valid_n;
    wr_req <= wr_req_n;
    rd_valid <= rd_valid_n;
    rd_req <= rd_req_n;
    disc_valid <= disc_valid_n;
    disc_req <= disc_req_n;
    alloc_ready <= alloc_ready_n;
  endtask

  always @(posedge clk_i) if (rst_ni) step();

  // ---------------------------------------------------------------------
  // Phase helpers
  // ---------------------------------------------------------------------

  task automatic run(int n);
    repeat (n) @(negedge clk_i);
  endtask

  task automatic reset_model();
    for (int c = 0; c < NUM_CELLS; c++) begin
      owner[c] = OwnerFree;
      reads_left[c] = 0;
      last_read_cycle[c] = -10;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      used[s] = 0;
      for (int b = 0; b < NUM_BANKS; b++) pool[s][b].delete();
      wjobs[s].delete();
      rjobs[s].delete();
      rexp[s].delete();
      widx[s] = 0;
      wdelay[s] = 0;
      rk[s] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) for (int c = 0; c < NUM_CLASSES; c++) class_used[p][c] = 0;
    for (int id = 0; id < NumIds; id++) begin
      wait_cycles[id] = 0;
      spare_lost[id] = 0;
      sole_owner[id] = 1'b0;
      grant_log[id].delete();
      for (int y = 0; y < NumIds; y++) spare_seen[id][y] = 0;
    end
    disc_q.delete();
    held_cells = 0;
    last_disc_cycle = -100_000;
    wr_valid = '0;
    rd_valid = '0;
    disc_valid = 1'b0;
    alloc_ready = '0;
    wr_req = '0;
    rd_req = '0;
    disc_req = '0;
  endtask

  task automatic set_cfg(int reserve_exp, int reserve_pre);
    cfg = '0;
    cfg.reserve_exp = CELL_CNT_W'(reserve_exp);
    cfg.reserve_pre = CELL_CNT_W'(reserve_pre);
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].adm_threshold = CELL_CNT_W'(NUM_CELLS);
    for (int c = 0; c < NUM_CLASSES; c++) cfg.class_threshold[c] = CELL_CNT_W'(NUM_CELLS);
  endtask

  task automatic do_reset();
    rst_ni = 1'b0;
    reset_model();
    run(4);
    cycle = 0;
    rst_ni = 1'b1;
    for (int n = 0; !init_done_o; n++) begin
      if (n > INIT_CYCLES_MAX) fail("init_done never rises");
      @(negedge clk_i);
    end
  endtask

  function automatic bit traffic_idle();
    if (wr_valid != '0 || rd_valid != '0 || disc_valid || disc_q.size() != 0) return 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wjobs[s].size() != 0 || rjobs[s].size() != 0 || rexp[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drain(string where);
    int n = 0;
    while (!traffic_idle()) begin
      @(negedge clk_i);
      if (++n > DrainLimit) begin
        fail($sformatf("%s: traffic does not drain", where));
        return;
      end
    end
  endtask

  // Counters at idle against the model; frees of a discard lane may still be on their way
  task automatic check_idle(string where);
    for (int n = 0; n < SettleLimit && int'(free_cells_o) != model_free(); n++) @(negedge clk_i);
    run(8);
    if (int'(free_cells_o) != model_free()) begin
      fail($sformatf("%s: free_cells %0d, model %0d", where, free_cells_o, model_free()));
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (int'(ctx_used_o[s]) != used[s]) begin
        fail($sformatf("%s: ctx_used[%0d] %0d, model %0d", where, s, ctx_used_o[s], used[s]));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (int'(class_used_o[p][c]) != class_used[p][c]) begin
          fail($sformatf("%s: class_used[%0d][%0d] %0d, model %0d", where, p, c, class_used_o[p][c],
                         class_used[p][c]));
        end
      end
    end
    n_idle_checks += 1 + NUM_STREAMS + NUM_PORTS * NUM_CLASSES;
  endtask

  task automatic fill_pools(int per_bank);
    int n = 0;
    bit full = 1'b0;
    while (!full) begin
      full = 1'b1;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        hoard[s] = 1'b0;
        for (int b = 0; b < NUM_BANKS; b++) if (pool[s][b].size() < per_bank) hoard[s] = 1'b1;
        if (hoard[s]) full = 1'b0;
      end
      @(negedge clk_i);
      if (++n > DrainLimit) begin
        fail("pools do not fill");
        break;
      end
    end
    hoard = '0;
  endtask

  function automatic wframe new_frame(int s, int len, int head);
    wframe f = new();
    f.len = len;
    f.head = head;
    f.stream = s;
    f.aclass = $urandom_range(0, NUM_CLASSES - 1);
    f.fanout = 0;
    f.unused = 1'b0;
    f.discard = 1'b0;
    f.pace = 0.0;
    return f;
  endfunction

  task automatic add_reader(wframe f, int r, int delay);
    f.readers.push_back(r);
    f.delays.push_back(delay);
    f.fanout++;
  endtask

  // ---------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------

  // Cycles the lane takes from bank b over the next n banks
  function automatic int lane_span(int b, int n);
    int span = 0;
    for (int j = 0; j < n; j++) begin
      int from = (b + j) % NUM_BANKS;
      int to = (from + 1) % NUM_BANKS;
      span += (int'(WHEEL_OFFSET[to]) - int'(WHEEL_OFFSET[from]) + WHEEL_LEN) % WHEEL_LEN;
    end
    return span;
  endfunction

  // One stream alone writes a long frame in bank order and reads it back; it
  // must keep at least the pace of its lane, 8 cells a turn
  task automatic lone_bursts();
    localparam int Len = 64;
    sched_all = 1'b1;
    spare_strict = 1'b1;
    lone_rate_min = '{1.0e9, 1.0e9};
    lone_rate_max = '{0.0, 0.0};
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wframe f;
      fill_pools(Len / NUM_BANKS + 1);
      for (int id = 0; id < NumIds; id++) grant_log[id].delete();
      log_on = 1'b1;
      f = new_frame(s, Len, $urandom_range(0, NUM_BANKS - 1));
      add_reader(f, s, 0);
      wjobs[s].push_back(f);
      drain("lone bursts");
      log_on = 1'b0;
      for (int kind = 0; kind < 2; kind++) begin
        int id = kind * NUM_STREAMS + s;
        longint span;
        real rate;
        if (grant_log[id].size() != Len) begin
          fail($sformatf("lone stream %0d: %0d grants for %0d cells", s, grant_log[id].size(), Len));
          continue;
        end
        span = grant_log[id][Len-1] - grant_log[id][0];
        rate = real'(Len - 1) * real'(WHEEL_LEN) / real'(span);
        if (span > longint'(lane_span(f.head, Len - 1))) begin
          fail($sformatf("lone %s stream %0d: %0d cells took %0d cycles, its lane %0d",
                         kind == 0 ? "write" : "read", s, Len, span, lane_span(f.head, Len - 1)));
        end
        n_checks++;
        if (rate < lone_rate_min[kind]) lone_rate_min[kind] = rate;
        if (rate > lone_rate_max[kind]) lone_rate_max[kind] = rate;
      end
    end
    sched_all = 1'b0;
    check_idle("lone bursts");
  endtask

  // Every writer and reader starts its bursts in the same bank at once
  task automatic aligned(int rounds, int len);
    spare_strict = 1'b1;
    fill_pools(6);
    for (int i = 0; i < rounds; i++) begin
      int head = $urandom_range(0, NUM_BANKS - 1);
      int shift = $urandom_range(1, NUM_PORTS - 1);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        wframe f = new_frame(s, len, head);
        add_reader(f, (s + NUM_SIDES * shift) % NUM_STREAMS, 0);
        wjobs[s].push_back(f);
      end
    end
    drain("aligned bursts");
    check_idle("aligned bursts");
  endtask

  // Frames read by up to eight streams, together, one cycle apart or at random
  task automatic multicast(int frames, int streams);
    spare_strict = 1'b1;
    for (int n = 0; n < frames; n++) begin
      int s = $urandom_range(0, streams - 1);
      int mode = $urandom_range(0, 2);
      int fan = $urandom_range(1, 8);
      int pick[$];
      wframe f = new_frame(s, $urandom_range(1, 20), $urandom_range(0, NUM_BANKS - 1));
      for (int r = 0; r < streams; r++) pick.push_back(r);
      pick.shuffle();
      for (int i = 0; i < fan; i++) begin
        add_reader(f, pick[i], mode == 0 ? 0 : mode == 1 ? i : $urandom_range(0, 30));
      end
      while (wjobs[s].size() >= 3) @(negedge clk_i);
      wjobs[s].push_back(f);
    end
    drain("multicast");
    check_idle("multicast");
  endtask

  // Two streams read long frames at 25 Gb/s while every other stream bursts;
  // the preemptable one has its port's express reader idle
  task automatic paced_readers(int rounds);
    int quiet[$] = '{2, 8, 9};
    int readers[$];
    spare_strict = 1'b1;
    paced[2] = 1'b1;
    paced[9] = 1'b1;
    sole_owner[NUM_STREAMS+9] = 1'b1;
    for (int r = 0; r < NUM_STREAMS; r++) begin
      int hit[$] = quiet.find_first_index(x) with (x == r);
      if (hit.size() == 0) readers.push_back(r);
    end
    fill_pools(8);
    for (int i = 0; i < rounds; i++) begin
      wframe f = new_frame(4, 64, $urandom_range(0, NUM_BANKS - 1));
      f.pace = FastCellTime;
      add_reader(f, 2, 0);
      wjobs[4].push_back(f);
      f = new_frame(6, 64, $urandom_range(0, NUM_BANKS - 1));
      f.pace = FastCellTime;
      add_reader(f, 9, 0);
      wjobs[6].push_back(f);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (s == 4 || s == 6) continue;
        for (int k = 0; k < 4; k++) begin
          f = new_frame(s, 16, $urandom_range(0, NUM_BANKS - 1));
          add_reader(f, readers[$urandom_range(0, readers.size() - 1)], 0);
          wjobs[s].push_back(f);
        end
      end
      drain("paced readers");
    end
    paced[2] = 1'b0;
    paced[9] = 1'b0;
    sole_owner[NUM_STREAMS+9] = 1'b0;
    check_idle("paced readers");
  endtask

  // Long chains and short frames go to the discard engine among other traffic
  task automatic discards(int frames);
    spare_strict = 1'b0;
    for (int n = 0; n < frames; n++) begin
      int s = $urandom_range(0, NUM_STREAMS - 1);
      bit long_frame = $urandom_range(0, 1);
      wframe f = new_frame(s, long_frame ? $urandom_range(100, MAX_FRAME_CELLS) : $urandom_range(1, 3),
                           $urandom_range(0, NUM_BANKS - 1));
      if (long_frame || $urandom_range(0, 1) == 0) begin
        f.discard = 1'b1;
      end else begin
        int fan = $urandom_range(1, 3);
        for (int i = 0; i < fan; i++) add_reader(f, $urandom_range(0, NUM_STREAMS - 1), 0);
      end
      while (wjobs[s].size() >= 2) @(negedge clk_i);
      wjobs[s].push_back(f);
    end
    drain("discards");
    check_idle("discards");
  endtask

  // Random frames, multicast, discards, and unused cells handed back after frames
  task automatic random_mix(int cycles);
    spare_strict = 1'b0;
    repeat (cycles) begin
      @(negedge clk_i);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wjobs[s].size() < 2 && $urandom_range(0, 99) < 3) begin
          int len = $urandom_range(0, 9) == 0 ? $urandom_range(1, MAX_FRAME_CELLS) : $urandom_range(1, 40);
          wframe f = new_frame(s, len, $urandom_range(0, NUM_BANKS - 1));
          if ($urandom_range(0, 99) < 15) begin
            f.discard = 1'b1;
          end else begin
            int fan = $urandom_range(1, 8);
            int pick[$];
            for (int r = 0; r < NUM_STREAMS; r++) pick.push_back(r);
            pick.shuffle();
            for (int i = 0; i < fan; i++) add_reader(f, pick[i], $urandom_range(0, 3));
          end
          wjobs[s].push_back(f);
          if ($urandom_range(0, 99) < 40) begin
            wframe u = new_frame(s, $urandom_range(1, 3), (f.head + len) % NUM_BANKS);
            u.unused = 1'b1;
            wjobs[s].push_back(u);
          end
        end
      end
    end
    drain("random mix");
    check_idle("random mix");
  endtask

  // Hand back a stream's cells as unused writes in bank order, all but keep
  // per bank, or count per bank when count is not negative
  task automatic return_cells(int s, int keep, int count = -1);
    int extra[NUM_BANKS];
    bit more = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      extra[b] = pool[s][b].size() - keep;
      if (count >= 0 && count < extra[b]) extra[b] = count;
    end
    while (more) begin
      more = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (extra[b] > 0) begin
          wframe u = new_frame(s, 1, b);
          u.unused = 1'b1;
          wjobs[s].push_back(u);
          extra[b]--;
          more = 1'b1;
        end
      end
    end
  endtask

  // Two streams hoard every cell, so each one must be offered exactly once;
  // then multicast runs on a few cells, so a cell freed early comes back
  // while it is still read, and at the end every cell goes back unused
  task automatic sweep();
    int n = 0;
    set_cfg(NUM_CELLS, NUM_CELLS);
    pool_cap = 2;
    hoard[NUM_STREAMS-2] = 1'b1;
    hoard[NUM_STREAMS-1] = 1'b1;
    while (int'(free_cells_o) > NUM_STREAMS * PREALLOC_DEPTH || alloc_valid_o[NUM_STREAMS-1] ||
           alloc_valid_o[NUM_STREAMS-2]) begin
      @(negedge clk_i);
      if (++n > DrainLimit) begin
        fail("hoarding streams never get every cell");
        break;
      end
    end
    hoard = '1;
    run(200);
    if (held_cells != NUM_CELLS || int'(free_cells_o) != 0) begin
      fail($sformatf("sweep: %0d cells offered, free_cells %0d", held_cells, free_cells_o));
    end
    n_checks++;
    hoard = '0;
    for (int s = 0; s < NUM_STREAMS - 2; s++) return_cells(s, 2);
    return_cells(NUM_STREAMS - 2, 0, 40);
    drain("sweep return");
    multicast(200, NUM_STREAMS - 2);
    pool_cap = 0;
    run(10);
    for (int s = 0; s < NUM_STREAMS; s++) return_cells(s, 0);
    drain("sweep return");
    check_idle("sweep end");
    for (int c = 0; c < NUM_CELLS; c++) if (offered_count[c] > 1) n_reoffered++;
    if (int'(free_cells_o) != NUM_CELLS) fail($sformatf("sweep end: free_cells %0d", free_cells_o));
    pool_cap = PoolCap;
    set_cfg(0, 0);
  endtask

  task automatic phase(string name);
    $display("tb_bm_wheel: cycle %0d: %s", cycle, name);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    n_errors = 0;
    n_checks = 0;
    rst_ni = 1'b0;
    cycle = 0;
    pool_cap = PoolCap;
    hoard = '0;
    log_on = 1'b0;
    paced = '0;
    spare_strict = 1'b0;
    sched_all = 1'b0;
    worst_exp_wait = '{0, 0};
    worst_pre_wait = '{0, 0};
    worst_spare_repeat = 0;
    worst_spare_lost = 0;
    worst_paced_wait = 0;
    worst_paced_slack = 1.0e9;
    for (int c = 0; c < NUM_CELLS; c++) offered_count[c] = 0;
    set_cfg(0, 0);
    do_reset();
    run(40);
    check_idle("after reset");

    phase("lone bursts");
    lone_bursts();
    phase("aligned bursts");
    aligned(6, 24);
    phase("multicast");
    multicast(400, NUM_STREAMS);
    phase("paced readers");
    paced_readers(3);
    phase("discards");
    discards(200);
    phase("random mix");
    random_mix(20_000);
    phase("sweep");
    sweep();

    n_checks += n_bank_checks + n_owner_checks + n_spare_checks + n_fair_checks + n_sched_checks +
        n_row_checks + n_cell_checks + n_idle_checks + n_wait_checks;
    $display("FIGURE tb_bm_wheel lone writer cells per turn: %0.2f to %0.2f", lone_rate_min[0], lone_rate_max[0]);
    $display("FIGURE tb_bm_wheel lone reader cells per turn: %0.2f to %0.2f", lone_rate_min[1], lone_rate_max[1]);
    $display("FIGURE tb_bm_wheel express wait write %0d read %0d cycles (bound %0d)", worst_exp_wait[0],
             worst_exp_wait[1], WHEEL_LEN - 1);
    $display("FIGURE tb_bm_wheel preemptable wait write %0d read %0d cycles", worst_pre_wait[0], worst_pre_wait[1]);
    $display("FIGURE tb_bm_wheel spare visits: %0d granted, most to one requester while another waited %0d (bound %0d), most lost by one waiting requester %0d (bound %0d)",
             n_spare_grants, worst_spare_repeat, SpareRepeatMax, worst_spare_lost, SpareLostMax);
    $display("FIGURE tb_bm_wheel 25G reader wait %0d cycles (bound %0d), least slack %0.1f cycles, %0d late",
             worst_paced_wait, WHEEL_LEN - 1, worst_paced_slack, n_late);
    $display("FIGURE tb_bm_wheel %0d riders, %0d back-to-back reads of one cell, %0d unused writes, %0d cells offered more than once",
             n_riders, n_back_to_back, n_unused, n_reoffered);
    $display("tb_bm_wheel: checks bank %0d owner %0d spare %0d fair %0d pace %0d row %0d cell %0d idle %0d wait %0d",
             n_bank_checks, n_owner_checks, n_spare_checks, n_fair_checks, n_sched_checks, n_row_checks,
             n_cell_checks, n_idle_checks, n_wait_checks);
    if (n_errors != 0) begin
      $display("FAIL tb_bm_wheel: %0d errors", n_errors);
    end else if (n_owner_checks < 10_000 || n_spare_checks < 1_000 || n_row_checks < 10_000 ||
                 n_fair_checks < 100 || n_unused < 1_000) begin
      $display("FAIL tb_bm_wheel: too few checks ran");
    end else begin
      $display("PASS tb_bm_wheel: %0d checks", n_checks);
    end
    $finish;
  end

endmodule
