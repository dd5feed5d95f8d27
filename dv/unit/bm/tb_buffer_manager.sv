// Unit testbench of the buffer manager with its own cell ownership model

module tb_buffer_manager #(
    parameter bit STORM_ONLY = 1'b0,
    parameter bit CELL_WAIT_CHECK = 1'b0,
    parameter string NAME = "tb_buffer_manager"
);
  import bj_pkg::*;

  // An express access waits at most one turn of the wheel for its lane's
  // visit. A preemptable one has no such bound, because its express side
  // goes first, so the wheel check below covers it visit by visit.
  localparam int ExpWaitMax = WHEEL_LEN - 1;
  localparam int CellWaitMax = 27;
  localparam int FillMargin = 64;
  localparam longint CycleLimit = 3_000_000;
  localparam int DrainLimit = 200_000;
  localparam int OwnerFree = -1;
  localparam int OwnerFrame = 100;
  localparam int OwnerPool = 101;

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
  int unused_pct;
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
  longint n_unused;
  int max_read_wait[NUM_SIDES];
  int max_write_wait;

  function automatic int wait_max(int s);
    return s % 2 == SIDE_EXP ? ExpWaitMax : CycleLimit;
  endfunction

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

  // Fill pool, read at idle: bank free cells less the unused reserves
  // counted from each context's hand, which includes its pre-allocated cells
  function automatic int model_fill_pool();
    int pool = model_free();
    for (int i = 0; i < NUM_STREAMS; i++) begin
      int hand = used[i] + held[i].size() + int'(u_dut.pre_count[i]);
      pool -= int'(u_dut.pre_count[i]);
      if (hand < reserve_of(i)) pool -= reserve_of(i) - hand;
    end
    return pool;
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
          class_used[p][c] < int'(cfg.class_threshold[c]) && pool > 0 &&
          model_fill_pool() > FillMargin + int'(cfg.adm_headroom));
  endfunction

  task automatic fail(string msg);
    $fatal(1, "%s: cycle %0d: %s", NAME, cycle, msg);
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
      if (wr_valid[s] && wr_ready_o[s] && wr_req[s].unused) begin
        // An unused cell goes straight back to the free cells, uncharged
        int c = int'(wr_req[s].addr);
        if (wwait[s] > wait_max(s)) fail($sformatf("stream %0d: write waited %0d", s, wwait[s]));
        wwait[s] = 0;
        if (held[s].size() == 0 || held[s][0] != c || owner[c] != s)
          fail("unused write of a cell not held");
        void'(held[s].pop_front());
        owner[c] = OwnerFree;
        wr_valid_n[s] = 1'b0;
        n_unused++;
      end else if (wr_valid[s] && wr_ready_o[s]) begin
        int c = int'(wr_req[s].addr);
        bm_frame f = wframe[s];
        if (wwait[s] > wait_max(s)) fail($sformatf("stream %0d: write waited %0d", s, wwait[s]));
        if (wwait[s] > max_write_wait) max_write_wait = wwait[s];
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
        if (rwait[s] > wait_max(s)) fail($sformatf("stream %0d: read waited %0d", s, rwait[s]));
        if (rwait[s] > max_read_wait[s%2]) max_read_wait[s%2] = rwait[s];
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

    // Writers; an idle context sometimes gives a held cell back unused
    for (int s = 0; s < NUM_STREAMS; s++) begin
      bit allowed = s % 2 == SIDE_EXP ? stream_mask_exp[s/2] : stream_mask_pre[s/2];
      if (!wbusy[s] && !wr_valid_n[s] && writers_on && allowed && held[s].size() != 0 &&
          $urandom_range(0, 99) < unused_pct) begin
        wr_valid_n[s] = 1'b1;
        wr_req_n[s] = '0;
        wr_req_n[s].unused = 1'b1;
        wr_req_n[s].addr = bj_cell_t'(held[s][0]);
        wr_req_n[s].aclass = bj_class_t'($urandom_range(0, NUM_CLASSES - 1));
      end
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
          wr_req_n[s].unused = 1'b0;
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

  // Wheel model: bank b belongs to lane (t - WHEEL_OFFSET[b]) mod WHEEL_LEN
  // in cycle t after reset. At the owner's visit the owner's access must win,
  // express side first, and a visit the owner leaves unused must go to some
  // access waiting at the bank.
  int wheel_time;
  longint n_spare;

  task automatic wheel_check();
    logic [NUM_BANKS-1:0] any_gnt;
    logic [NUM_BANKS-1:0] any_req;
    if (int'(u_dut.u_wheel.pos_q) != wheel_time) fail("wheel position wrong");
    any_gnt = '0;
    any_req = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (wr_valid[s]) any_req[wr_req[s].addr[BANK_W-1:0]] = 1'b1;
      if (rd_valid[s]) any_req[rd_req[s].addr[BANK_W-1:0]] = 1'b1;
      if (wr_valid[s] && wr_ready_o[s]) any_gnt[wr_req[s].addr[BANK_W-1:0]] = 1'b1;
      if (rd_valid[s] && rd_ready_o[s]) any_gnt[rd_req[s].addr[BANK_W-1:0]] = 1'b1;
    end
    for (int l = 0; l < NUM_DISC_LANES; l++) begin
      if (u_dut.disc_op_valid[l]) any_req[u_dut.disc_op_cell[l][BANK_W-1:0]] = 1'b1;
      if (u_dut.disc_op_valid[l] && u_dut.disc_op_gnt[l]) begin
        any_gnt[u_dut.disc_op_cell[l][BANK_W-1:0]] = 1'b1;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      int lane = (wheel_time + WHEEL_LEN - int'(WHEEL_OFFSET[b])) % WHEEL_LEN;
      int owner = -1;
      bit owner_gnt = 1'b0;
      if (lane < NUM_PORTS) begin
        for (int side = 0; side < NUM_SIDES && owner < 0; side++) begin
          int s = NUM_SIDES * lane + side;
          if (wr_valid[s] && int'(wr_req[s].addr[BANK_W-1:0]) == b) begin
            owner = s;
            owner_gnt = wr_ready_o[s];
          end
        end
      end else if (lane < 2 * NUM_PORTS) begin
        for (int side = 0; side < NUM_SIDES && owner < 0; side++) begin
          int s = NUM_SIDES * (lane - NUM_PORTS) + side;
          if (rd_valid[s] && int'(rd_req[s].addr[BANK_W-1:0]) == b) begin
            owner = s;
            owner_gnt = rd_ready_o[s];
          end
        end
      end else begin
        int d = lane - 2 * NUM_PORTS;
        if (u_dut.disc_op_valid[d] && int'(u_dut.disc_op_cell[d][BANK_W-1:0]) == b) begin
          owner = d;
          owner_gnt = u_dut.disc_op_gnt[d];
        end
      end
      if (owner >= 0 && !owner_gnt) fail($sformatf("bank %0d: lane %0d lost its visit", b, lane));
      if (owner < 0 && any_req[b] && !any_gnt[b]) fail($sformatf("bank %0d: spare visit unused", b));
      if (owner < 0 && any_gnt[b]) n_spare++;
      n_checks++;
    end
    wheel_time = (wheel_time + 1) % WHEEL_LEN;
  endtask

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      wheel_time = 0;
    end else begin
      wheel_check();
      if (align_on) align_step();
      else step();
    end
  end

  // Wait of a context for its pre-allocated cell while the pool is not dry,
  // checked against its bound in tb_bm_cell_wait and reported here
  int cell_wait[NUM_STREAMS];
  int worst_cell_wait = 0;

  // The bound needs every reserve and the fill margin to fit in the buffer
  function automatic bit reserves_fit();
    int total = NUM_PORTS * (int'(cfg.reserve_exp) + int'(cfg.reserve_pre));
    return total + FillMargin <= NUM_CELLS;
  endfunction

  always @(posedge clk_i) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      // The one-bank run hoards the cells of the other banks in its pools
      if (!rst_ni || !alloc_ready[s] || alloc_valid_o[s] || alloc_dry_o[s] || one_bank ||
          !reserves_fit()) begin
        cell_wait[s] = 0;
      end else begin
        cell_wait[s]++;
        if (cell_wait[s] > worst_cell_wait) worst_cell_wait = cell_wait[s];
        if (CELL_WAIT_CHECK && cell_wait[s] > CellWaitMax) begin
          for (int b = 0; b < NUM_BANKS; b++) $display("bank %0d free %0d", b, u_dut.bank_free_count[b]);
          fail($sformatf("stream %0d: cell waited %0d, used %0d, held %0d, reserve %0d", s,
                         cell_wait[s], used[s], held[s].size(), reserve_of(s)));
        end
      end
    end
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

    // Headroom at its boundary: the fill pool must hold more than the margin
    // and the headroom
    begin
      int edge_room;
      set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
      run(30);
      edge_room = model_fill_pool() - FillMargin;
      if (edge_room <= 0) fail("headroom boundary not found");
      for (int h = edge_room - 1; h <= edge_room; h++) begin
        cfg.adm_headroom = CELL_CNT_W'(h);
        run(30);
        check_idle("headroom boundary");
        if (adm_ok_o[1][0] != (h != edge_room)) fail("headroom boundary not seen");
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Worst alignment: every stream's cells start in bank 0 and rotate over
  // the banks in step, every port receives the same frame sizes at the same
  // time, and the readers take the frames at line rate as a transmit side
  // would. A second mode keeps every cell in bank 0 to check the slot
  // bounds under saturation.
  // ---------------------------------------------------------------------

  localparam int ReadAhead = 8;
  // A side stages four cells before a frame starts, which covers the wait
  // for its lane's first visit and the row latency at 25 Gb/s
  localparam int StageCells = 4;
  localparam int PendMax = 2;
  localparam int StageAhead = 2;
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
  int debug_stream = -1;
  bit one_bank;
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
  abuf_e abuf[NUM_STREAMS][2];
  int abuf_delay[NUM_STREAMS][2];
  bj_wr_req_t abuf_req[NUM_STREAMS][2];
  bit abuf_last[NUM_STREAMS][2];
  bm_frame abuf_frame[NUM_STREAMS][2];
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
  aflight_t parked[NUM_STREAMS];
  bit park_valid[NUM_STREAMS];
  int job_base[NUM_STREAMS];

  // Results of the worst-alignment runs
  int worst_read_wait[NUM_SIDES];
  int worst_write_wait;
  int worst_disc_wait;
  int disc_wait[NUM_DISC_LANES];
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
      for (int b = 0; b < 2; b++) begin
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
      parked[s] = '{due: 0, addr: 0, stage: 1'b0, job: 0, idx: 0};
      park_valid[s] = 1'b0;
      job_base[s] = 0;
    end
    for (int l = 0; l < NUM_DISC_LANES; l++) disc_wait[l] = 0;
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
      // Every cell sits in bank 0 in that mode, so the pools of the other
      // banks just grow for the short run
      alloc_ready_n[s] = one_bank || pool[s][b].size() < PoolCap;
    end
  endtask

  // Contexts take cells in bank order, so all of them move over the banks in step
  task automatic refill_cells(int s);
    while (cq[s].size() < 3) begin
      int b = one_bank ? 0 : next_bank[s];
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

  // One receive context: beats from the MAC FIFO into two cell buffers
  task automatic context_step(int s, ref logic [NUM_STREAMS-1:0] wr_valid_n,
                              ref bj_wr_req_t [NUM_STREAMS-1:0] wr_req_n);
    int p = s / NUM_SIDES;
    for (int b = 0; b < 2; b++) begin
      if (abuf[s][b] == BUF_CHECK) begin
        if (abuf_delay[s][b] == 0) abuf[s][b] = BUF_WRITE;
        else abuf_delay[s][b]--;
      end
    end
    refill_cells(s);
    if (one_bank && wire_on && mac_len[s].size() == 0) begin
      int len = $urandom_range(MIN_FRAME_OCTETS, 8 * CELL_OCTETS);
      mac_len[s].push_back(len);
      mac_in[s].push_back(real'(len));
    end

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
          afill[s] = 1 - b;
          abeats[s] = 0;
          if (frame_end) afrm[s] = null;
        end
      end
    end
    if (p != MGMT_PORT && !one_bank) begin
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

  // One transmit side: staging reads, then frame reads two ahead at line rate
  task automatic side_step(int r, ref logic [NUM_STREAMS-1:0] rd_valid_n,
                           ref bj_rd_req_t [NUM_STREAMS-1:0] rd_req_n);
    int p = r / NUM_SIDES;
    real now = real'(cycle);
    bit starting;

    // Rows leave the FIFO when the fetcher starts the cell before them
    if (cur[r] != null) begin
      while (popped[r] < arrived[r].size() && (one_bank ||
             now >= cur_start[r] + real'(BEATS_PER_CELL * (popped[r] + StageCells - 1)) * beat_time[p] -
             real'(OfferLead - 1))) begin
        popped[r]++;
        fifo_rows[r]--;
      end

      // Frame done once its last beat is due and its rows are used
      if (popped[r] == cells_of(cur[r]) - StageCells || cells_of(cur[r]) <= StageCells) begin
        int beats = (cur[r].len + KEEP_W - 1) / KEEP_W;
        real end_time = cur_start[r] + real'(beats) * beat_time[p];
        if (one_bank || now >= end_time) begin
          next_start[r] = one_bank ? now : end_time + gap_time[p];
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
        stg_done[r][0] == (cells_of(ajobs[r][0]) < StageCells ? cells_of(ajobs[r][0]) : StageCells)) begin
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
      for (int k = StageCells; k < StageCells + 2 && k < cells_of(cur[r]); k++) begin
        addr_idx[r].push_back(k);
        addr_avail[r].push_back(cycle);
      end

      // A staging read still waiting steps aside for the first frame read
      if (rd_valid_n[r] && areq[r].stage && !park_valid[r] && cells_of(cur[r]) > StageCells) begin
        parked[r] = areq[r];
        park_valid[r] = 1'b1;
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
      end else if (park_valid[r]) begin
        areq[r] = parked[r];
        park_valid[r] = 1'b0;
        rd_valid_n[r] = 1'b1;
      end else if (rstage_pend[r] < PendMax) begin
        for (int j = 0; j < StageAhead && j < ajobs[r].size() && !rd_valid_n[r]; j++) begin
          int want = cells_of(ajobs[r][j]) < StageCells ? cells_of(ajobs[r][j]) : StageCells;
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
          if (!one_bank) begin
            if (slack < worst_slack) worst_slack = slack;
            if (slack < 0.0) begin
              a_late++;
              late_total++;
              $display("%s: cycle %0d: stream %0d: cell %0d of a %0d-octet frame %0.1f cycles late",
                       NAME, cycle, r, fl.idx, cur[r].len, -slack);
            end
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
        if (wwait[s] > wait_max(s)) fail($sformatf("stream %0d: write waited %0d", s, wwait[s]));
        if (wwait[s] > worst_write_wait) worst_write_wait = wwait[s];
        wwait[s] = 0;
        if (owner[c] != OwnerPool) fail("write of a cell not popped");
        owner[c] = OwnerFrame;
        rows[c] = wr_req[s].row;
        charge(s, int'(wr_req[s].aclass));
        abuf[s][b] = BUF_IDLE;
        awrite[s] = 1 - b;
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
        if (rwait[r] > wait_max(r)) fail($sformatf("stream %0d: read waited %0d", r, rwait[r]));
        if (rwait[r] > worst_read_wait[r%2]) worst_read_wait[r%2] = rwait[r];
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

    // Discards and the waits of the lanes' bank ops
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
    for (int l = 0; l < NUM_DISC_LANES; l++) begin
      if (u_dut.disc_op_valid[l] && !u_dut.disc_op_gnt[l]) begin
        disc_wait[l]++;
        if (disc_wait[l] > ExpWaitMax) fail($sformatf("discard lane %0d waited %0d", l, disc_wait[l]));
        if (disc_wait[l] > worst_disc_wait) worst_disc_wait = disc_wait[l];
      end else begin
        disc_wait[l] = 0;
      end
    end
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
    if (!one_bank) wire_step();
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
      if (afrm[s] != null || mac_len[s].size() != 0 || abuf[s][0] != BUF_IDLE ||
          abuf[s][1] != BUF_IDLE || ajobs[s].size() != 0 || cur[s] != null ||
          aflight[s].size() != 0)
        return 1'b0;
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
    worst_write_wait = 0;
    worst_disc_wait = 0;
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
    if (int'(free_cells_o) != NUM_CELLS - held_cells) begin
      fail($sformatf("%s: free_cells %0d with %0d cells held", name, free_cells_o, held_cells));
    end
    align_on = 1'b0;
    $display("%s: %s: %0d frames, %0d sent, %0d late cells, waits read %0d/%0d write %0d discard %0d, rx FIFO %0d/%0d octets, tx slack %0.1f",
             NAME, name, a_frames, a_sent, a_late, worst_read_wait[0], worst_read_wait[1], worst_write_wait,
             worst_disc_wait, worst_fifo[1], worst_fifo[0], worst_slack);
  endtask

  // Every port sends long frames to another port, so the sides start together
  // with cell 2 of every frame in bank 2, from many skews between the ports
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

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("debug=%d", debug_stream));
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
    align_on = 1'b0;
    one_bank = 1'b0;
    wire_on = 1'b0;
    force_mode = -1;
    port_skew = 0;
    unicast_shift = -1;
    max_read_wait = '{0, 0};
    max_write_wait = 0;
    worst_slack = 1.0e9;
    worst_write_wait = 0;
    worst_disc_wait = 0;
    worst_fifo = '{0, 0};
    worst_read_wait = '{0, 0};
    a_frames = 0;
    a_sent = 0;
    a_late = 0;
    late_total = 0;
    n_spare = 0;
    n_unused = 0;
    unused_pct = 0;
    stream_mask_exp = '1;
    stream_mask_pre = '1;
    set_traffic(20, 3, 3, 30, 1, 9, MAX_FRAME_CELLS, 50);
    set_cfg(16, 8, NUM_CELLS, NUM_CELLS);
    do_reset(5);
    run(40);
    check_empty("after reset");
    if (STORM_ONLY) begin
      // Four storm sets, each with new size and side sequences
      for (int k = 0; k < 4; k++) storms();
      aligned_starts();
      $display("%s: longest wait for a pre-allocated cell %0d", NAME, worst_cell_wait);
      if (late_total != 0) fail($sformatf("transmit side ran dry %0d times", late_total));
      $display("PASS %s: %0d checks", NAME, n_checks);
      $finish;
    end

    // Random traffic: every stream writes, reads, discards and gives cells back
    set_traffic(5, 12, 1, 30, 1, 4, MAX_FRAME_CELLS, 50);
    unused_pct = 4;
    writers_on = 1'b1;
    run(20_000);
    drain();
    check_empty("random traffic");
    unused_pct = 0;
    if (n_unused == 0) fail("no unused cell written");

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

    // Overload with one 24-cell frame of headroom per context: frames of up
    // to 24 cells are refused whole, never truncated
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    cfg.adm_headroom = CELL_CNT_W'(NUM_STREAMS * 24);
    set_traffic(60, 0, 40, 0, 1, 1, 24, 20);
    begin
      longint trunc_before;
      longint drops_before;
      int low_pool;
      trunc_before = n_trunc;
      drops_before = n_adm_drops;
      low_pool = NUM_CELLS;
      writers_on = 1'b1;
      for (int n = 0; n < 30_000; n++) begin
        run(1);
        if (int'(free_cells_o) < low_pool) low_pool = int'(free_cells_o);
      end
      writers_on = 1'b0;
      $display("%s: headroom overload: %0d refused, %0d truncated, %0d free cells at the least",
               NAME, n_adm_drops - drops_before, n_trunc - trunc_before, low_pool);
      if (n_trunc != trunc_before) fail("frame truncated under overload with the headroom set");
      if (n_adm_drops == drops_before) fail("overload never refused a frame");
      n_checks++;
    end
    drain();
    check_empty("headroom overload");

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

    // Slot bounds with every requester in bank 0
    set_cfg(0, 0, NUM_CELLS, NUM_CELLS);
    set_speeds(SPEED_25G, SPEED_10G);
    one_bank = 1'b1;
    bcast_pct = 50;
    burst_len = 1;
    align_run("one bank", 1200);
    if (worst_write_wait < 30 || worst_read_wait[1] < 20) fail("one bank run not saturated");
    one_bank = 1'b0;

    // Storms at line rate; late transmit cells are counted here and
    // failed in tb_bm_storm
    storms();
    aligned_starts();
    if (late_total != 0) $display("%s: %0d late transmit cells", NAME, late_total);

    $display("%s: %0d frames, %0d reads, %0d discards, %0d truncated, %0d unused cells", NAME,
             n_frames, n_reads, n_discards, n_trunc, n_unused);
    $display("%s: %0d admission drops, %0d back-to-back reads, waits %0d/%0d/%0d", NAME,
             n_adm_drops, n_back_to_back, max_read_wait[0], max_read_wait[1], max_write_wait);
    $display("%s: longest wait for a pre-allocated cell %0d, %0d spare visits", NAME,
             worst_cell_wait, n_spare);
    if (n_spare == 0) fail("no spare visit");
    $display("PASS %s: %0d checks", NAME, n_checks);
    $finish;
  end

endmodule
