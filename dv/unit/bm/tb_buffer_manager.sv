// Unit testbench of the buffer manager with its own cell ownership model

module tb_buffer_manager;
  import bj_pkg::*;

  localparam int HighWaitMax = 11;
  localparam int LowWaitMax = 119;
  localparam longint CycleLimit = 3_000_000;
  localparam int DrainLimit = 200_000;
  localparam int OwnerFree = -1;
  localparam int OwnerFrame = 100;

  // A testbench class inside the testbench module needs no file of its own
  /* verilator lint_off DECLFILENAME */
  class bm_frame;
    int cells  [$];
    int stream;
    int aclass;
    int fanout;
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
  longint last_read_cycle[NUM_CELLS];
  int used[NUM_STREAMS];
  int class_used[NUM_PORTS][NUM_CLASSES];
  int port_used[NUM_PORTS];
  int held[NUM_STREAMS][$];
  longint over_reserve_cycle[NUM_STREAMS];
  longint discard_cycle[NUM_STREAMS];

  // Writers
  bit wbusy[NUM_STREAMS];
  bm_frame wframe[NUM_STREAMS];
  int wlen[NUM_STREAMS];
  int wgap[NUM_STREAMS];
  int wwait[NUM_STREAMS];
  bit suspend[NUM_STREAMS];

  // Readers
  typedef struct {
    longint due;
    int addr;
    bj_cell_row_t row;
  } expect_t;
  bm_frame rjobs[NUM_STREAMS][$];
  int ridx[NUM_STREAMS];
  int rgap[NUM_STREAMS];
  int rwait[NUM_STREAMS];
  expect_t rexp[NUM_STREAMS][$];

  // Discards
  bm_frame disc_q[$];

  // Knobs
  bit writers_on;
  bit readers_on;
  bit discards_on;
  bit hoard;
  bit within_reserve;
  bit pops_off;
  int start_pct;
  int gap_max;
  int rgap_max;
  int discard_pct;
  int fanout_min;
  int fanout_max;
  int len_max;
  int short_pct;
  int stream_mask_exp;
  int stream_mask_pre;

  // Results
  longint cycle;
  longint n_checks;
  longint n_frames;
  longint n_reads;
  longint n_discards;
  longint n_trunc;
  longint n_trunc_exp;
  longint n_adm_drops;
  longint n_back_to_back;
  longint n_pops;
  int max_high_wait;
  int max_low_wait;

  function automatic int reserve_of(int s);
    return s % 2 == SIDE_EXP ? int'(cfg.reserve_exp) : int'(cfg.reserve_pre);
  endfunction

  function automatic int held_total();
    int n = 0;
    for (int s = 0; s < NUM_STREAMS; s++) n += held[s].size();
    return n;
  endfunction

  function automatic int charged_total();
    int n = 0;
    for (int s = 0; s < NUM_STREAMS; s++) n += used[s];
    return n;
  endfunction

  function automatic int model_free();
    return NUM_CELLS - held_total() - charged_total();
  endfunction

  function automatic bit model_adm(int s, int c);
    int p = s / NUM_SIDES;
    int pool = model_free();
    for (int i = 0; i < NUM_STREAMS; i++) begin
      if (used[i] < reserve_of(i)) pool -= reserve_of(i) - used[i];
    end
    return used[s] < reserve_of(
        s
    ) || (port_used[p] < int'(cfg.port[p].adm_threshold) &&
          class_used[p][c] < int'(cfg.class_threshold[c]) && pool > 0);
  endfunction

  task automatic fail(string msg);
    $fatal(1, "tb_buffer_manager: cycle %0d: %s", cycle, msg);
  endtask

  task automatic charge(int s, int c);
    used[s]++;
    class_used[s/NUM_SIDES][c]++;
    port_used[s/NUM_SIDES]++;
  endtask

  task automatic credit(int s, int c);
    used[s]--;
    class_used[s/NUM_SIDES][c]--;
    port_used[s/NUM_SIDES]--;
    if (used[s] < 0 || class_used[s/NUM_SIDES][c] < 0) fail("model counter negative");
  endtask

  task automatic reset_model();
    for (int i = 0; i < NUM_CELLS; i++) begin
      owner[i] = OwnerFree;
      reads_left[i] = 0;
      last_read_cycle[i] = -10;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      used[s] = 0;
      held[s].delete();
      wbusy[s] = 1'b0;
      wgap[s]  = 0;
      wwait[s] = 0;
      rjobs[s].delete();
      ridx[s]  = 0;
      rgap[s]  = 0;
      rwait[s] = 0;
      rexp[s].delete();
      suspend[s] = 1'b0;
      over_reserve_cycle[s] = -1000;
      discard_cycle[s] = -10000;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_used[p] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) class_used[p][c] = 0;
    end
    disc_q.delete();
    wr_valid = '0;
    rd_valid = '0;
    disc_valid = 1'b0;
    alloc_ready = '0;
    wr_req = '0;
    rd_req = '0;
    disc_req = '0;
  endtask

  function automatic bj_cell_row_t random_row(int idx, int len, bm_frame f, int s);
    bj_cell_row_t row;
    for (int w = 0; w < CELL_BITS / 32; w++) row.data[w*32+:32] = $urandom;
    row.next1 = held[s].size() > 1 ? bj_cell_t'(held[s][1]) : bj_cell_t'($urandom);
    row.next2 = held[s].size() > 2 ? bj_cell_t'(held[s][2]) : bj_cell_t'($urandom);
    row.count = idx == len - 1 ? CELL_COUNT_W'($urandom_range(1, CELL_OCTETS)) :
        CELL_COUNT_W'(CELL_OCTETS);
    row.first = idx == 0;
    row.last = idx == len - 1;
    row.err = f.trunc;
    row.ts = TS_W'({$urandom, $urandom, $urandom});
    return row;
  endfunction

  // Hand a written frame to the readers or the discard queue
  task automatic dispose(bm_frame f);
    int pick[$];
    n_frames++;
    if (f.trunc || $urandom_range(0, 99) < discard_pct) begin
      disc_q.push_back(f);
      return;
    end
    f.fanout = $urandom_range(fanout_min, fanout_max);
    for (int s = 0; s < NUM_STREAMS; s++) pick.push_back(s);
    pick.shuffle();
    foreach (f.cells[i]) reads_left[f.cells[i]] = f.fanout;
    for (int i = 0; i < f.fanout; i++) rjobs[pick[i]].push_back(f);
  endtask

  // One cycle of the model: observe the handshakes, then drive the next cycle
  task automatic step();
    logic [NUM_STREAMS-1:0] wr_valid_n = wr_valid;
    logic [NUM_STREAMS-1:0] rd_valid_n = rd_valid;
    logic [NUM_STREAMS-1:0] alloc_ready_n;
    bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n = wr_req;
    bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n = rd_req;
    logic disc_valid_n = disc_valid;
    bj_disc_req_t disc_req_n = disc_req;

    cycle++;
    if (cycle > CycleLimit) fail("watchdog");

    // Read responses
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rexp[s].size() != 0 && rexp[s][0].due == cycle) begin
        if (!rd_rsp_valid_o[s]) fail($sformatf("stream %0d: read response missing", s));
        if (rd_rsp_row_o[s] !== rexp[s][0].row) begin
          fail($sformatf("stream %0d: cell %0d read back wrong", s, rexp[s][0].addr));
        end
        void'(rexp[s].pop_front());
        n_checks++;
      end else if (rd_rsp_valid_o[s]) begin
        fail($sformatf("stream %0d: read response without a read", s));
      end
    end

    // Pre-allocation pops
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (alloc_ready[s] && alloc_valid_o[s]) begin
        int c = int'(alloc_cell_o[s]);
        if (owner[c] != OwnerFree) fail($sformatf("stream %0d got cell %0d, not free", s, c));
        owner[c] = s;
        held[s].push_back(c);
        n_pops++;
        n_checks++;
      end
    end

    // Writes
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wr_valid[s] && wr_ready_o[s]) begin
        int c = int'(wr_req[s].addr);
        bm_frame f = wframe[s];
        if (wwait[s] > LowWaitMax) fail($sformatf("stream %0d: write waited %0d", s, wwait[s]));
        if (wwait[s] > max_low_wait) max_low_wait = wwait[s];
        wwait[s] = 0;
        if (held[s].size() == 0 || held[s][0] != c || owner[c] != s)
          fail("write of a cell not held");
        void'(held[s].pop_front());
        owner[c] = OwnerFrame;
        rows[c]  = wr_req[s].row;
        charge(s, int'(wr_req[s].aclass));
        f.cells.push_back(c);
        wr_valid_n[s] = 1'b0;
        wgap[s] = $urandom_range(0, gap_max);
        if (wr_req[s].row.last) begin
          wbusy[s] = 1'b0;
          dispose(f);
        end
      end else if (wr_valid[s]) begin
        wwait[s]++;
      end
    end

    // Reads
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_valid[s] && rd_ready_o[s]) begin
        bm_frame f = rjobs[s][0];
        int c = int'(rd_req[s].addr);
        int bound = s % 2 == SIDE_EXP ? HighWaitMax : LowWaitMax;
        if (rwait[s] > bound) fail($sformatf("stream %0d: read waited %0d", s, rwait[s]));
        if (s % 2 == SIDE_EXP && rwait[s] > max_high_wait) max_high_wait = rwait[s];
        if (s % 2 != SIDE_EXP && rwait[s] > max_low_wait) max_low_wait = rwait[s];
        rwait[s] = 0;
        if (owner[c] != OwnerFrame || reads_left[c] <= 0) fail("read of a cell not in a frame");
        if (last_read_cycle[c] == cycle - 1) n_back_to_back++;
        last_read_cycle[c] = cycle;
        rexp[s].push_back('{due: cycle + longint'(RD_LAT), addr: c, row: rows[c]});
        reads_left[c]--;
        n_reads++;
        if (reads_left[c] == 0) begin
          owner[c] = OwnerFree;
          credit(f.stream, f.aclass);
        end
        rd_valid_n[s] = 1'b0;
        ridx[s]++;
        if (ridx[s] == f.cells.size()) begin
          void'(rjobs[s].pop_front());
          ridx[s] = 0;
        end
        rgap[s] = $urandom_range(0, rgap_max);
      end else if (rd_valid[s]) begin
        rwait[s]++;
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
      discard_cycle[f.stream] = cycle;
      disc_valid_n = 1'b0;
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (used[s] + held[s].size() >= reserve_of(s)) over_reserve_cycle[s] = cycle;
    end

    // Writers
    for (int s = 0; s < NUM_STREAMS; s++) begin
      bit allowed = s % 2 == SIDE_EXP ? stream_mask_exp[s/2] : stream_mask_pre[s/2];
      if (!wbusy[s] && !wr_valid_n[s] && writers_on && allowed && held[s].size() != 0 &&
          $urandom_range(
              0, 99
          ) < start_pct) begin
        int c = $urandom_range(0, NUM_CLASSES - 1);
        if (!adm_ok_o[s][c]) begin
          n_adm_drops++;
        end else begin
          wbusy[s] = 1'b1;
          wframe[s] = new();
          wframe[s].stream = s;
          wframe[s].aclass = c;
          wlen[s] = $urandom_range(0, 99) < short_pct ? $urandom_range(1, 3) :
              $urandom_range(1, len_max);
          wgap[s] = $urandom_range(0, gap_max);
          if (within_reserve && used[s] + wlen[s] + 3 > reserve_of(s)) wbusy[s] = 1'b0;
        end
      end
      if (wbusy[s] && !wr_valid_n[s] && !suspend[s]) begin
        if (wgap[s] != 0) begin
          wgap[s]--;
        end else if (held[s].size() >= 3 || (!alloc_valid_o[s] && alloc_dry_o[s])) begin
          int idx = wframe[s].cells.size();
          if (held[s].size() < 3) begin
            // Pool dry: the current cell ends the frame in error
            // The unit credits a discarded frame cell by cell as its lane frees
            // it, later than the model, so a recent discard excuses the check
            if (over_reserve_cycle[s] < cycle - 24 && discard_cycle[s] < cycle - 3000) begin
              fail($sformatf("stream %0d dry while under its reserve", s));
            end
            wframe[s].trunc = 1'b1;
            wlen[s] = idx + 1;
            n_trunc++;
            if (s % 2 == SIDE_EXP) n_trunc_exp++;
            n_checks++;
          end
          wr_valid_n[s] = 1'b1;
          wr_req_n[s].addr = bj_cell_t'(held[s][0]);
          wr_req_n[s].aclass = bj_class_t'(wframe[s].aclass);
          wr_req_n[s].row = random_row(idx, wlen[s], wframe[s], s);
        end
      end
      alloc_ready_n[s] = !pops_off && (hoard || held[s].size() < 3);
    end

    // Readers
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (!rd_valid_n[s] && rjobs[s].size() != 0 && readers_on) begin
        if (rgap[s] != 0) begin
          rgap[s]--;
        end else begin
          bm_frame f = rjobs[s][0];
          rd_valid_n[s] = 1'b1;
          rd_req_n[s].addr = bj_cell_t'(f.cells[ridx[s]]);
          rd_req_n[s].fanout = FANOUT_W'(f.fanout);
          rd_req_n[s].stream = bj_stream_t'(f.stream);
          rd_req_n[s].aclass = bj_class_t'(f.aclass);
        end
      end
    end

    // Discard requests; unused cell fields carry junk on purpose
    if (!disc_valid_n && disc_q.size() != 0 && discards_on) begin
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

  always @(posedge clk_i) begin
    if (rst_ni) step();
  end

  function automatic bit any_writer_busy();
    for (int s = 0; s < NUM_STREAMS; s++) if (wbusy[s]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit traffic_idle();
    if (wr_valid != '0 || rd_valid != '0 || disc_valid || disc_q.size() != 0) return 1'b0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wbusy[s] || rjobs[s].size() != 0 || rexp[s].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic set_traffic(int start, int gaps, int rgaps, int disc, int fmin, int fmax, int lmax,
                             int short_frames);
    start_pct = start;
    gap_max = gaps;
    rgap_max = rgaps;
    discard_pct = disc;
    fanout_min = fmin;
    fanout_max = fmax;
    len_max = lmax;
    short_pct = short_frames;
  endtask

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

  // Stop new frames, finish the ones in progress and let every read and discard drain
  task automatic drain();
    int n = 0;
    writers_on  = 1'b0;
    readers_on  = 1'b1;
    discards_on = 1'b1;
    for (int s = 0; s < NUM_STREAMS; s++) suspend[s] = 1'b0;
    while (!traffic_idle()) begin
      @(negedge clk_i);
      n++;
      if (n > DrainLimit) fail("drain does not finish");
    end

    // A lane may still be freeing a long discarded frame; give it time, and
    // leave a real leak to the checks that follow
    for (int wait_cycles = 0; wait_cycles < 5000; wait_cycles++) begin
      if (int'(free_cells_o) == model_free()) break;
      @(negedge clk_i);
    end
    run(40);
  endtask

  // Counters, status and admission against the model at idle
  task automatic check_idle(string where);
    if (int'(free_cells_o) != model_free()) begin
      for (int i = 0; i < NUM_STREAMS; i++) begin
        $display("stream %0d: used %0d/%0d held %0d pre %0d wbusy %0d", i, used[i], ctx_used_o[i],
                 held[i].size(), u_dut.pre_count[i], wbusy[i]);
      end
      for (int b = 0; b < NUM_BANKS; b++)
      $display("bank %0d free %0d", b, u_dut.bank_free_count[b]);
      fail($sformatf("%s: free_cells %0d, model %0d", where, free_cells_o, model_free()));
    end
    if (held_total() + charged_total() + model_free() != NUM_CELLS) fail("model lost cells");
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (int'(ctx_used_o[s]) != used[s]) begin
        fail($sformatf("%s: ctx_used[%0d] %0d, model %0d", where, s, ctx_used_o[s], used[s]));
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (adm_ok_o[s][c] != model_adm(s, c)) begin
          fail($sformatf("%s: adm_ok[%0d][%0d] is %0b", where, s, c, adm_ok_o[s][c]));
        end
        n_checks++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (int'(class_used_o[p][c]) != class_used[p][c]) begin
          fail($sformatf("%s: class_used[%0d][%0d] wrong", where, p, c));
        end
      end
    end
    n_checks += longint'(2 + NUM_STREAMS + NUM_PORTS * NUM_CLASSES);
  endtask

  task automatic check_empty(string where);
    check_idle(where);
    if (charged_total() != 0) fail($sformatf("%s: cells still charged", where));
  endtask

  task automatic do_reset(int cycles);
    rst_ni = 1'b0;
    reset_model();
    run(cycles);
    rst_ni = 1'b1;
    for (int n = 0; !init_done_o; n++) begin
      if (n > INIT_CYCLES_MAX) fail("init_done never rises");
      @(negedge clk_i);
    end
    n_checks++;
  endtask

  // Admission sweep: every threshold at and one past the counter it guards
  task automatic sweep_thresholds();
    for (int trial = 0; trial < 24; trial++) begin
      int s = $urandom_range(0, NUM_STREAMS - 1);
      int c = $urandom_range(0, NUM_CLASSES - 1);
      int p = s / NUM_SIDES;
      for (int combo = 0; combo < 8; combo++) begin
        int rsv = used[s] + combo[0];
        set_cfg(s % 2 == SIDE_EXP ? rsv : 1, s % 2 == SIDE_EXP ? 1 : rsv, NUM_CELLS, NUM_CELLS);
        cfg.port[p].adm_threshold = CELL_CNT_W'(port_used[p] + combo[1]);
        cfg.class_threshold[c] = CELL_CNT_W'(class_used[p][c] + combo[2]);
        run(30);
        check_idle("threshold sweep");
      end
    end

    // Shared pool at its boundary: raise the express reserve until the pool empties
    begin
      int edge_rsv = -1;
      for (int r = 0; r <= NUM_CELLS && edge_rsv < 0; r++) begin
        set_cfg(r, 0, NUM_CELLS, NUM_CELLS);
        if (!model_adm(1, 0)) edge_rsv = r;
      end
      if (edge_rsv <= 0) fail("pool boundary not found");
      for (int r = edge_rsv - 1; r <= edge_rsv; r++) begin
        set_cfg(r, 0, NUM_CELLS, NUM_CELLS);
        run(30);
        check_idle("pool boundary");
        if (adm_ok_o[1][0] != (r != edge_rsv)) fail("pool boundary not seen");
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_ni = 1'b0;
    cycle = 0;
    n_checks = 0;
    writers_on = 1'b0;
    readers_on = 1'b1;
    discards_on = 1'b1;
    hoard = 1'b0;
    pops_off = 1'b0;
    within_reserve = 1'b0;
    stream_mask_exp = '1;
    stream_mask_pre = '1;
    set_traffic(20, 3, 3, 30, 1, 9, MAX_FRAME_CELLS, 50);
    set_cfg(16, 8, NUM_CELLS, NUM_CELLS);
    do_reset(5);
    run(40);
    check_empty("after reset");

    // Random traffic: every stream writes, reads and discards
    set_traffic(5, 12, 1, 30, 1, 4, MAX_FRAME_CELLS, 50);
    writers_on = 1'b1;
    run(20_000);
    drain();
    check_empty("random traffic");

    // Broadcast: nine readers take every cell back to back
    set_traffic(10, 0, 0, 10, 9, 9, 16, 30);
    writers_on = 1'b1;
    run(10_000);
    drain();
    check_empty("broadcast");
    if (n_back_to_back == 0) fail("no back-to-back reads of one cell");

    // Admission at every threshold, with frames parked in the buffer
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    set_traffic(30, 1, 0, 0, 1, 3, 40, 20);
    readers_on  = 1'b0;
    discards_on = 1'b0;
    writers_on  = 1'b1;
    run(600);
    writers_on = 1'b0;
    while (wr_valid != '0 || any_writer_busy()) run(1);
    run(40);
    if (charged_total() == 0) fail("sweep has no cells charged");
    sweep_thresholds();
    set_cfg(16, 8, NUM_CELLS, NUM_CELLS);
    drain();
    check_empty("threshold sweep drained");

    // Pool dry with reserves: preemptable contexts fill the buffer and one
    // stays suspended mid-frame, then every express context writes its reserve
    set_cfg(48, 2, NUM_CELLS, NUM_CELLS);
    set_traffic(50, 0, 0, 0, 1, 1, MAX_FRAME_CELLS, 0);
    readers_on = 1'b0;
    discards_on = 1'b0;
    stream_mask_exp = 0;
    writers_on = 1'b1;
    run(200);
    suspend[3] = 1'b1;
    begin
      longint trunc_start;
      int dry_count;
      trunc_start = n_trunc;
      dry_count   = 0;
      for (int n = 0; n_trunc < trunc_start + 4; n++) begin
        if (n > DrainLimit) fail("pool never runs dry");
        run(1);
      end
      run(200);
      for (int s = 1; s < NUM_STREAMS; s += 2) dry_count += int'(alloc_dry_o[s]);
      if (dry_count == 0) fail("no dry preemptable context");
      n_checks++;
    end
    stream_mask_pre = 0;
    stream_mask_exp = '1;
    set_traffic(100, 0, 0, 0, 1, 1, 20, 0);
    within_reserve = 1'b1;
    begin
      longint trunc_before;
      trunc_before = n_trunc_exp;
      run(400);
      if (n_trunc_exp != trunc_before) fail("express context truncated under its reserve");
      writers_on = 1'b0;
      run(200);
      for (int s = 0; s < NUM_STREAMS; s += 2) begin
        if (used[s] == 0 || wbusy[s]) fail($sformatf("express stream %0d starved", s));
      end
    end
    stream_mask_pre = '1;
    within_reserve  = 1'b0;
    set_traffic(20, 3, 3, 30, 1, 9, MAX_FRAME_CELLS, 50);
    drain();
    check_empty("pool dry");

    // Reset in the middle of traffic, with port and class thresholds in play
    set_cfg(16, 8, NUM_CELLS / 32, NUM_CELLS / 128);
    set_traffic(10, 6, 1, 30, 1, 4, MAX_FRAME_CELLS, 50);
    writers_on = 1'b1;
    run(5_000);
    writers_on = 1'b0;
    do_reset(3);
    run(40);
    check_empty("reset in traffic");
    writers_on = 1'b1;
    run(10_000);
    drain();
    check_empty("after traffic reset");
    if (n_adm_drops == 0) fail("admission never refused a frame");

    // Every cell free exactly once: the contexts take every free cell
    set_cfg(NUM_CELLS, 0, NUM_CELLS, NUM_CELLS);
    hoard = 1'b1;
    begin
      longint pops_before;
      int expect_pops;
      int quiet;
      pops_before = n_pops;
      expect_pops = model_free();
      quiet = 0;
      while (quiet < 100) begin
        longint p0;
        p0 = n_pops;
        run(1);
        quiet = n_pops == p0 ? quiet + 1 : 0;
      end
      if (n_pops - pops_before != longint'(expect_pops)) begin
        fail($sformatf("took %0d free cells, model has %0d", n_pops - pops_before, expect_pops));
      end
      if (held_total() != NUM_CELLS || free_cells_o != '0) fail("cells left over");
    end
    hoard = 1'b0;
    pops_off = 1'b1;
    do_reset(3);
    run(40);
    check_empty("final reset");
    if (free_cells_o != CELL_CNT_W'(NUM_CELLS)) fail("free cells after reset");

    $display("tb_buffer_manager: %0d frames, %0d reads, %0d discards, %0d truncated", n_frames,
             n_reads, n_discards, n_trunc);
    $display("tb_buffer_manager: %0d admission drops, %0d back-to-back reads, waits %0d/%0d",
             n_adm_drops, n_back_to_back, max_high_wait, max_low_wait);
    $display("PASS tb_buffer_manager: %0d checks", n_checks);
    $finish;
  end

endmodule
