// Unit test of bj_queue_manager against a reference model

module tb_queue_manager;
  import bj_pkg::*;

  localparam int Watchdog = 400000;
  localparam int ReturnWindow = 100;
  localparam int CellsMax = (1 << CELL_CNT_W) - 1;
  localparam int FramesMax = (1 << DESC_CNT_W) - 1;

  logic clk_i;
  logic rst_ni;
  logic init_done_o;
  bj_cfg_t cfg_i;
  bj_cfg_t cfg_next;
  logic enq_valid_i;
  logic enq_ready_o;
  bj_enq_req_t enq_req_i;
  logic enq_rsp_valid_o;
  logic [NUM_PORTS-1:0] enq_rsp_accept_o;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid_o;
  bj_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_desc_o;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pop_i;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop_o;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames_o;
  logic [DESC_CNT_W-1:0] free_desc_o;

  bj_queue_manager dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done_o),
      .cfg_i           (cfg_i),
      .enq_valid_i     (enq_valid_i),
      .enq_ready_o     (enq_ready_o),
      .enq_req_i       (enq_req_i),
      .enq_rsp_valid_o (enq_rsp_valid_o),
      .enq_rsp_accept_o(enq_rsp_accept_o),
      .head_valid_o    (head_valid_o),
      .head_desc_o     (head_desc_o),
      .pop_i           (pop_i),
      .tail_drop_o     (tail_drop_o),
      .queue_frames_o  (queue_frames_o),
      .free_desc_o     (free_desc_o)
  );

  initial clk_i = 1'b0;
  always #1 clk_i = ~clk_i;

  // Model
  bj_desc_t model[NUM_PORTS][NUM_CLASSES][$];
  int frames[NUM_PORTS][NUM_CLASSES];
  int cells[NUM_PORTS][NUM_CLASSES];
  int frames_total = 0;
  int cut_total = 0;
  int pop_times[$];

  int checks = 0;
  int cycle = 0;
  int enqueues = 0;
  int copies = 0;
  int cell_drops = 0;
  int frame_drops = 0;
  int pool_drops = 0;
  int cell_edges = 0;
  int frame_edges = 0;
  int pool_edges = 0;
  int pops = 0;
  int cuts = 0;
  int cut_copies = 0;
  int cut_refused = 0;
  int cuts_while_linking = 0;
  int mixed_partial = 0;
  int reserve_kept = 0;
  int reserve_refused = 0;
  int reserve_last = 0;
  int reserve_express_refused = 0;

  // Answer expected for the handshake of the last cycle
  bit answer_due = 1'b0;
  bj_enq_req_t answer_req;
  bit [NUM_PORTS-1:0] answer_candidates;
  bit [NUM_PORTS-1:0] answer_allowed[$];
  bit answer_cut;

  // Traffic knobs
  bit generate_enq = 1'b0;
  int p_enq = 80;
  int p_multicast = 30;
  int p_pop = 50;
  int p_cut = 0;
  int cells_limit = 145;
  int classes = NUM_CLASSES;
  bit pool_edge = 1'b0;
  bit reserve_edge = 1'b0;
  int pop_until_free = -1;
  bit request_held = 1'b0;

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic fail(string what);
    $fatal(1, "tb_queue_manager: cycle %0d: %s", cycle, what);
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) fail(what);
  endtask

  function automatic int ones(logic [NUM_PORTS-1:0] mask);
    int n = 0;
    for (int p = 0; p < NUM_PORTS; p++) n += int'(mask[p]);
    return n;
  endfunction

  // Free entries: every entry holds a queued copy, is a queue's tail or is
  // free, except popped entries still on their way back (at most one per
  // queue and only for a short while after the pop). Cut-through copies
  // hold no entry.
  function automatic int free_upper();
    return NUM_DESC - NUM_QUEUES - (frames_total - cut_total);
  endfunction

  function automatic int free_lower();
    int recent = pop_times.size();
    return free_upper() - (recent < NUM_QUEUES ? recent : NUM_QUEUES);
  endfunction

  // Copies accepted from the candidates with avail unpromised free entries.
  // Express copies may take every free entry. Preemptable copies are taken
  // only when the frame's copies leave at least the reserve free.
  function automatic bit [NUM_PORTS-1:0] rule_accept(bit [NUM_PORTS-1:0] candidates,
                                                     bit [NUM_PORTS-1:0] express, int avail,
                                                     int reserve);
    bit [NUM_PORTS-1:0] result = '0;
    if (ones(candidates & express) <= avail) result |= candidates & express;
    if (ones(candidates) + reserve <= avail) result |= candidates & ~express;
    return result;
  endfunction

  function automatic bit [NUM_PORTS-1:0] express_ports(int c);
    bit [NUM_PORTS-1:0] mask;
    for (int p = 0; p < NUM_PORTS; p++) mask[p] = !cfg_i.port[p].preempt[c];
    return mask;
  endfunction

  // k ports picked at random from mask
  function automatic bit [NUM_PORTS-1:0] pick_ports(bit [NUM_PORTS-1:0] mask, int k);
    bit [NUM_PORTS-1:0] result = '0;
    int left = k;
    while (left > 0 && mask != '0) begin
      int p = $urandom % NUM_PORTS;
      if (mask[p]) begin
        result[p] = 1'b1;
        mask[p] = 1'b0;
        left--;
      end
    end
    return result;
  endfunction

  // Request at the reserve boundary while the free count is exact: a frame
  // with a preemptable copy whose copies leave the reserve or one entry
  // less, or express copies that take the last free entries or one more
  task automatic reserve_request(ref bj_enq_req_t r);
    bit [NUM_PORTS-1:0] express;
    int avail;
    int reserve;
    int n;
    int k;
    avail = free_upper();
    reserve = int'(cfg_i.desc_reserve);
    express = express_ports(int'(r.desc.qclass));
    if (avail >= reserve && chance(60)) begin
      n = avail - reserve + int'(chance(50));
      if (n < 1) n = 1;
      if (n > NUM_PORTS) n = NUM_PORTS;
      k = 1 + $urandom % n;
      if (k > ones(~express)) k = ones(~express);
      if (n - k > ones(express)) k = n - ones(express);
      r.dest = pick_ports(~express, k) | pick_ports(express, n - k);
    end else begin
      n = avail + int'(chance(50));
      if (n < 1) n = 1;
      if (n > ones(express)) n = ones(express);
      r.dest = pick_ports(express, n);
      if (chance(50)) r.dest |= pick_ports(~express, 1 + $urandom % 3);
    end
    if (r.dest == '0) r.dest = NUM_PORTS'(1 << ($urandom % NUM_PORTS));
  endtask

  task automatic new_request();
    bj_enq_req_t r;
    r = bj_enq_req_t'({$urandom, $urandom, $urandom, $urandom});
    r.desc.fanout = '0;
    r.desc.edit = EDIT_KEEP;
    r.desc.cut = 1'b0;
    if (chance(p_cut)) begin
      new_cut_request(r);
      return;
    end
    r.desc.cells = FRAME_CELLS_W'(1 + $urandom % cells_limit);
    r.desc.qclass = bj_class_t'($urandom % classes);
    if (chance(p_multicast)) begin
      r.dest = NUM_PORTS'($urandom);
      if (chance(30)) r.dest = '1;
      if (r.dest == '0) r.dest = 9'h101;
    end else begin
      r.dest = NUM_PORTS'(1 << ($urandom % NUM_PORTS));
    end
    // Exactly as many copies as free entries, or one more
    if (pool_edge && free_upper() > 0 && free_upper() < NUM_PORTS) begin
      r.dest = NUM_PORTS'((1 << (free_upper() + int'(chance(50)))) - 1);
    end
    if (reserve_edge && free_lower() == free_upper()) reserve_request(r);
    enq_req_i   = r;
    enq_valid_i = 1'b1;
  endtask

  // Cut-through request: length zero, network ports only, mostly to
  // queues that are empty now
  task automatic new_cut_request(bj_enq_req_t r);
    int c;
    r.desc.cut = 1'b1;
    r.desc.len = '0;
    r.desc.cells = '0;
    r.desc.qclass = bj_class_t'($urandom % classes);
    c = int'(r.desc.qclass);
    r.dest = '0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (chance(frames[p][c] == 0 ? 40 : 5)) r.dest[p] = 1'b1;
    end
    if (r.dest == '0) r.dest = NUM_PORTS'(1 << ($urandom % NUM_NET_PORTS));
    enq_req_i   = r;
    enq_valid_i = 1'b1;
  endtask

  // Expected answer of a handshake in this cycle
  task automatic expect_answer();
    int c;
    int n;
    c = int'(enq_req_i.desc.qclass);
    answer_req = enq_req_i;
    answer_cut = enq_req_i.desc.cut;
    answer_candidates = '0;
    if (answer_cut) begin
      cuts++;
      if (dut.link_busy) cuts_while_linking++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit cell_ok;
      bit frame_ok;
      if (!enq_req_i.dest[p]) continue;
      // A cut-through copy needs an empty queue
      if (answer_cut && frames[p][c] != 0) begin
        cut_refused++;
        continue;
      end
      cell_ok  = cells[p][c] + int'(enq_req_i.desc.cells) <= int'(cfg_i.queue_cell_threshold[c]);
      frame_ok = frames[p][c] + 1 <= int'(cfg_i.queue_frame_threshold[c]);
      if (cells[p][c] + int'(enq_req_i.desc.cells) == int'(cfg_i.queue_cell_threshold[c]))
        cell_edges++;
      if (frames[p][c] + 1 == int'(cfg_i.queue_frame_threshold[c])) frame_edges++;
      if (!cell_ok) cell_drops++;
      if (!frame_ok) frame_drops++;
      answer_candidates[p] = cell_ok && frame_ok;
    end
    n = ones(answer_candidates);
    answer_allowed.delete();
    if (answer_cut) begin
      answer_allowed.push_back(answer_candidates);
    end else begin
      bit [NUM_PORTS-1:0] express;
      int reserve;
      int e;
      express = express_ports(c);
      reserve = int'(cfg_i.desc_reserve);
      e = ones(answer_candidates & express);
      // The free count is known only within the returns still on their way
      for (int avail = free_lower(); avail <= free_upper(); avail++) begin
        bit [NUM_PORTS-1:0] outcome;
        bit seen = 1'b0;
        outcome = rule_accept(answer_candidates, express, avail, reserve);
        foreach (answer_allowed[i]) if (answer_allowed[i] == outcome) seen = 1'b1;
        if (!seen) answer_allowed.push_back(outcome);
      end
      if (n != 0 && n == free_upper()) pool_edges++;
      if (answer_allowed.size() == 1 && answer_allowed[0] != answer_candidates) pool_drops++;
      // Cases at the reserve with an exact free count
      if (free_lower() == free_upper() && n != 0) begin
        int avail = free_upper();
        if (e != n && e != 0 && answer_allowed[0] == (answer_candidates & express)) mixed_partial++;
        if (e != n && n + reserve == avail && reserve > 0) reserve_kept++;
        if (e != n && n + reserve == avail + 1 && reserve > 0) reserve_refused++;
        if (e != 0 && e == avail && reserve >= avail) reserve_last++;
        if (e != 0 && e == avail + 1 && reserve > avail) reserve_express_refused++;
      end
    end
    answer_due = 1'b1;
  endtask

  task automatic take_answer();
    int c;
    logic [FANOUT_W-1:0] fanout;
    logic [NUM_PORTS-1:0] acc;
    bj_desc_t d;
    check(enq_rsp_valid_o, "no answer one cycle after the enqueue");
    acc = enq_rsp_accept_o;
    begin
      bit allowed = 1'b0;
      foreach (answer_allowed[i]) if (acc == answer_allowed[i]) allowed = 1'b1;
      check(allowed, $sformatf("accept %b, candidates %b, expected one of %p", acc,
                               answer_candidates, answer_allowed));
    end
    c = int'(answer_req.desc.qclass);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_CLASSES; k++) begin
        check(tail_drop_o[p][k] == (k == c && answer_req.dest[p] && !acc[p]), $sformatf(
              "tail drop of queue %0d.%0d", p, k));
      end
    end
    fanout = FANOUT_W'(ones(acc));
    enqueues++;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!acc[p]) continue;
      d = answer_req.desc;
      d.fanout = fanout;
      d.edit = bj_edit_e'(answer_req.edit[p]);
      model[p][c].push_back(d);
      frames[p][c]++;
      cells[p][c] += int'(d.cells);
      frames_total++;
      copies++;
      if (answer_cut) begin
        // Straight into the head cache, in the cycle of the handshake
        check(head_valid_o[p][c] && head_desc_o[p][c] == d, $sformatf(
              "cut-through copy not at the head of queue %0d.%0d after its handshake", p, c));
        cut_total++;
        cut_copies++;
      end
    end
  endtask

  // Everything happens at the falling edge: outputs are settled and inputs
  // driven here are sampled at the next rising edge.
  task automatic step();
    int popped_ports;
    cycle++;
    cfg_i = cfg_next;
    while (pop_times.size() != 0 && pop_times[0] < cycle - ReturnWindow)
      void'(pop_times.pop_front());

    // Answer to last cycle's enqueue
    if (answer_due) begin
      answer_due = 1'b0;
      take_answer();
    end else begin
      check(!enq_rsp_valid_o, "answer without an enqueue");
      check(tail_drop_o == '0, "tail drop without an enqueue");
    end

    // Counts and heads
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        check(int'(queue_frames_o[p][c]) == frames[p][c], $sformatf(
              "frames of queue %0d.%0d: %0d expected %0d", p, c, queue_frames_o[p][c], frames[p][c]
              ));
        if (head_valid_o[p][c]) begin
          check(model[p][c].size() != 0, $sformatf("head valid on empty queue %0d.%0d", p, c));
          check(head_desc_o[p][c] == model[p][c][0], $sformatf(
                "head of queue %0d.%0d: tag %0h expected %0h",
                p,
                c,
                head_desc_o[p][c].tag,
                model[p][c][0].tag
                ));
        end
      end
    end
    check(int'(free_desc_o) <= free_upper() && int'(free_desc_o) >= free_lower(), $sformatf(
          "free %0d outside %0d..%0d", free_desc_o, free_lower(), free_upper()));

    // Enqueue, held until ready
    if (!request_held && generate_enq && chance(p_enq)) new_request();
    // Ready depends on the request's cut flag, so let it settle
    #0.1;
    if (enq_valid_i && enq_req_i.desc.cut) begin
      check(enq_ready_o, "cut-through request not taken at once");
    end
    if (enq_valid_i && enq_ready_o) begin
      expect_answer();
      request_held = 1'b0;
    end else begin
      request_held = enq_valid_i;
    end

    // Pops, at most two per port
    for (int p = 0; p < NUM_PORTS; p++) begin
      popped_ports = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        pop_i[p][c] = 1'b0;
        if (head_valid_o[p][c] && popped_ports < 2 && chance(p_pop) &&
            (pop_until_free < 0 || free_upper() < pop_until_free)) begin
          pop_i[p][c] = 1'b1;
          popped_ports++;
          void'(model[p][c].pop_front());
          frames[p][c]--;
          cells[p][c] -= int'(head_desc_o[p][c].cells);
          frames_total--;
          pops++;
          if (head_desc_o[p][c].cut) cut_total--;
          else pop_times.push_back(cycle);
        end else if (!head_valid_o[p][c] && chance(5)) begin
          // A pop without a head must be ignored
          pop_i[p][c] = 1'b1;
        end
      end
    end
  endtask

  task automatic finish_request();
    while (request_held) run(1);
  endtask

  task automatic run(int n);
    repeat (n) begin
      @(negedge clk_i);
      if (!request_held) enq_valid_i = 1'b0;
      step();
    end
  endtask

  task automatic set_thresholds(bit wide);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (wide) begin
        cfg_next.queue_cell_threshold[c]  = CELL_CNT_W'(CellsMax);
        cfg_next.queue_frame_threshold[c] = DESC_CNT_W'(FramesMax);
      end else begin
        cfg_next.queue_cell_threshold[c]  = CELL_CNT_W'(c == 7 ? 3000 : 20 + $urandom % 400);
        cfg_next.queue_frame_threshold[c] = DESC_CNT_W'(c == 6 ? 200 : 2 + $urandom % 20);
      end
    end
  endtask

  // Drain every queue and check the pool is whole again
  task automatic drain_and_check();
    generate_enq = 1'b0;
    finish_request();
    p_pop = 100;
    while (frames_total != 0) run(1);
    run(ReturnWindow + NUM_QUEUES);
    check(frames_total == 0, "frames left after drain");
    check(head_valid_o == '0, "head valid at idle");
    check(int'(free_desc_o) == NUM_DESC - NUM_QUEUES, $sformatf(
          "free %0d at idle, expected %0d", free_desc_o, NUM_DESC - NUM_QUEUES));
  endtask

  initial begin
    int seed;
    int start;
    int done;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));
    cfg_next = bj_cfg_t'({32{$urandom}});
    cfg_next.desc_reserve = '0;
    set_thresholds(1'b0);
    cfg_i = cfg_next;
    enq_valid_i = 1'b0;
    enq_req_i = '0;
    pop_i = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        frames[p][c] = 0;
        cells[p][c]  = 0;
      end
    end
    rst_ni = 1'b0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);
    check(init_done_o, "init not done");

    // Random traffic against tight thresholds
    generate_enq = 1'b1;
    for (int phase = 0; phase < 6; phase++) begin
      set_thresholds(1'b0);
      p_enq = 40 + 10 * phase;
      p_multicast = phase * 15;
      p_pop = phase == 3 ? 5 : 10 + 15 * phase;
      cells_limit = phase % 2 == 1 ? 6 : 145;
      classes = phase % 2 == 1 ? 2 : NUM_CLASSES;
      if (phase % 2 == 1) p_pop = 1;
      p_cut = phase >= 2 ? 10 * phase : 0;
      run(5000);
    end
    drain_and_check();

    // Fill the pool with unicast frames at one per cycle
    p_cut = 0;
    set_thresholds(1'b1);
    p_pop = 0;
    p_multicast = 0;
    cells_limit = 4;
    classes = NUM_CLASSES;
    p_enq = 100;
    generate_enq = 1'b1;
    start = cycle;
    done = enqueues;
    while (free_upper() > 40) run(1);
    check(cycle - start <= (enqueues - done) + 8, $sformatf(
          "unicast enqueues took %0d cycles for %0d", cycle - start, enqueues - done));
    generate_enq = 1'b0;
    finish_request();
    run(ReturnWindow + NUM_QUEUES);

    // Multicast into the nearly empty pool, each answer now exact
    p_multicast = 100;
    p_enq = 60;
    pool_edge = 1'b1;
    generate_enq = 1'b1;
    run(400);
    pool_edge = 1'b0;
    check(free_upper() < NUM_PORTS, "pool not exhausted by multicast");
    drain_and_check();

    // Mixed traffic again, multicast heavy, with pool pressure and a reserve
    cfg_next.desc_reserve = DESC_CNT_W'(32 + $urandom % 200);
    set_thresholds(1'b0);
    for (int c = 0; c < NUM_CLASSES; c++)
    cfg_next.queue_frame_threshold[c] = DESC_CNT_W'(FramesMax);
    cells_limit = 145;
    classes = NUM_CLASSES;
    p_multicast = 70;
    p_enq = 90;
    p_pop = 20;
    generate_enq = 1'b1;
    run(10000);
    drain_and_check();

    // Broadcast being linked while cut-through frames come in, with quick pops
    set_thresholds(1'b1);
    p_multicast = 100;
    p_enq = 100;
    p_pop = 80;
    p_cut = 50;
    generate_enq = 1'b1;
    run(10000);
    drain_and_check();

    // Reserve boundary. The pool is run down to a few entries, and in each
    // round pops release a few entries more than a new reserve. Requests
    // then take the pool through the reserve to empty, with the free count
    // exact at every request.
    p_cut = 0;
    set_thresholds(1'b1);
    cfg_next.desc_reserve = '0;
    cells_limit = 4;
    classes = NUM_CLASSES;
    p_multicast = 0;
    p_pop = 0;
    p_enq = 100;
    generate_enq = 1'b1;
    while (free_upper() > 8) run(1);
    generate_enq = 1'b0;
    finish_request();
    for (int round = 0; round < 40; round++) begin
      cfg_next.desc_reserve = DESC_CNT_W'(1 + $urandom % 200);
      for (int p = 0; p < NUM_PORTS; p++) cfg_next.port[p].preempt = NUM_CLASSES'($urandom);
      pop_until_free = int'(cfg_next.desc_reserve) + 4 + $urandom % 16;
      p_pop = 30;
      while (free_upper() < pop_until_free) run(1);
      p_pop = 0;
      pop_until_free = -1;
      run(ReturnWindow + NUM_QUEUES);
      reserve_edge = 1'b1;
      p_enq = 60;
      generate_enq = 1'b1;
      start = cycle;
      while (free_upper() > 0 && cycle - start < 400) run(1);
      generate_enq = 1'b0;
      finish_request();
      run(1);
      reserve_edge = 1'b0;
    end
    drain_and_check();

    $display("tb_queue_manager: %0d enqueues, %0d copies, %0d pops", enqueues, copies, pops);
    $display("tb_queue_manager: refused copies %0d on cells, %0d on frames, %0d frames on the pool",
             cell_drops, frame_drops, pool_drops);
    $display("tb_queue_manager: threshold edges %0d cells, %0d frames, %0d pool", cell_edges,
             frame_edges, pool_edges);
    $display("tb_queue_manager: %0d cut-through frames, %0d copies, %0d copies to busy queues, %0d taken while linking",
             cuts, cut_copies, cut_refused, cuts_while_linking);
    check(cuts > 1000 && cut_copies > 1000 && cut_refused > 100 && cuts_while_linking > 200,
          "too few cut-through enqueues");
    check(cell_drops > 100 && frame_drops > 100 && pool_drops > 20, "too few tail drops");
    check(cell_edges > 10 && frame_edges > 10 && pool_edges > 0, "threshold edges not reached");
    $display("tb_queue_manager: reserve cases %0d kept, %0d refused, %0d last entries, %0d express refused, %0d mixed",
             reserve_kept, reserve_refused, reserve_last, reserve_express_refused, mixed_partial);
    check(reserve_kept > 10 && reserve_refused > 10 && reserve_last > 10 &&
          reserve_express_refused > 5 && mixed_partial > 10, "reserve boundary not reached");
    $display("PASS tb_queue_manager: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk_i);
    $fatal(1, "tb_queue_manager: watchdog");
  end

endmodule
