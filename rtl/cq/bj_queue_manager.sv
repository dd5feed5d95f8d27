// Queue manager: 9 x 8 linked class queues over one pool of descriptor
// entries. An enqueue is checked against every destination queue and the
// unpromised free entries in its handshake cycle, which fixes the accept set
// and the fanout, and the copies are then linked one per cycle. Copies of a
// cut-through frame skip the linker and go into their empty queues' head
// caches in the handshake cycle, without an entry. Copies to preemptable
// queues must leave the express reserve free. One shared read port
// refills the head caches while the same grant returns a popped entry. The
// accept set only loads flops, and each queue adds an accepted copy to its
// counts in the next cycle.

`include "bj_assert.svh"

module bj_queue_manager
  import bj_pkg::*;
(
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    output logic                                                          init_done_o,
    // Only the queue thresholds, the descriptor reserve and the preemptable
    // classes of the configuration are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  bj_cfg_t                                                       cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Enqueue from commit; accept mask one cycle after the handshake
    input  logic                                                          enq_valid_i,
    output logic                                                          enq_ready_o,
    input  bj_enq_req_t                                                   enq_req_i,
    output logic                                                          enq_rsp_valid_o,
    output logic        [ NUM_PORTS-1:0]                                  enq_rsp_accept_o,
    // A pulse when a stored frame's last accepted copy is linked
    output logic                                                          link_done_o,
    output bj_stream_t                                                    link_stream_o,
    // Head of every queue, popped by the transmit side of its port
    output logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 head_valid_o,
    output bj_desc_t    [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 head_desc_o,
    input  logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 pop_i,
    // Status
    output logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 tail_drop_o,
    output logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames_o,
    output logic        [DESC_CNT_W-1:0]                                  free_desc_o
);

  localparam int QueueW = $clog2(NUM_QUEUES);
  localparam int PortCountW = $clog2(NUM_PORTS + 1);
  localparam int EntryW = $bits(bj_desc_t) + DESC_IDX_W;
  localparam int EntryBanks = 8;
  // Read latency of bj_ram_banked
  localparam int FillLatency = 3;

  typedef struct packed {
    bj_desc_t              desc;
    logic [DESC_IDX_W-1:0] next;
  } entry_t;

  // Per-queue signals, indexed by port * NUM_CLASSES + class
  logic [NUM_QUEUES-1:0] queue_accept;
  logic [NUM_QUEUES-1:0] queue_link;
  logic [NUM_QUEUES-1:0] queue_to_cache;
  logic [NUM_QUEUES-1:0] queue_service_req;
  logic [NUM_QUEUES-1:0] queue_refill;
  logic [NUM_QUEUES-1:0] queue_service_gnt;
  logic [NUM_QUEUES-1:0] queue_return_valid;
  logic [NUM_QUEUES-1:0] queue_fill;
  logic [NUM_QUEUES-1:0] queue_cut;
  logic [NUM_QUEUES-1:0] queue_cut_held;
  logic [DESC_IDX_W-1:0] queue_tail[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] queue_head[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] queue_return_entry[NUM_QUEUES];
  logic [DESC_IDX_W-1:0] queue_head_entry[NUM_QUEUES];
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] queue_cells;

  // Init
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Free entries
  logic alloc_valid;
  logic alloc_take;
  logic [DESC_IDX_W-1:0] alloc_entry;
  logic return_fire;
  logic [DESC_IDX_W-1:0] return_entry;
  logic [DESC_CNT_W-1:0] free_held;
  logic [PortCountW-1:0] candidate_count;
  logic [PortCountW-1:0] express_count;
  logic express_ok;
  logic preempt_ok;
  logic stored_fire;
  logic [DESC_CNT_W-1:0] avail;

  bj_qm_free #(
      .FIRST_FREE(NUM_QUEUES),
      .COPIES_W  (PortCountW)
  ) u_free (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .return_i        (return_fire),
      .return_entry_i  (return_entry),
      .reserve_i       (cfg_i.desc_reserve),
      .copies_i        (candidate_count),
      .express_copies_i(express_count),
      .express_ok_o    (express_ok),
      .preempt_ok_o    (preempt_ok),
      .promise_i       (stored_fire),
      .avail_o         (avail),
      .alloc_valid_o   (alloc_valid),
      .alloc_take_i    (alloc_take),
      .alloc_entry_o   (alloc_entry),
      .free_o          (free_held)
  );

  // Enqueue check
  bj_class_t enq_class;
  logic [NUM_PORTS-1:0] candidate;
  logic [NUM_PORTS-1:0] accept;
  logic [NUM_PORTS-1:0] express_port;
  logic [PortCountW-1:0] accept_count;
  logic enq_cut;
  logic enq_fire;
  logic cut_fire;
  logic [NUM_PORTS-1:0] cells_fit;
  logic [NUM_PORTS-1:0] frames_fit;

  assign enq_class   = enq_req_i.desc.qclass;
  assign enq_cut     = enq_req_i.desc.cut;
  assign enq_fire    = enq_valid_i && enq_ready_o;
  assign cut_fire    = enq_fire && enq_cut;
  assign stored_fire = enq_fire && !enq_cut;

  // A copy fits when queue cells + copy cells - threshold - 1 is negative.
  // The three terms are added in carry-save form, so a single carry chain
  // gives the sign.
  localparam int FitW = CELL_CNT_W + 2;
  logic [FitW-1:0] fit_queue[NUM_PORTS];
  logic [FitW-1:0] fit_copy;
  logic [FitW-1:0] fit_limit;
  logic [FitW-1:0] fit_sum[NUM_PORTS];
  logic [FitW-1:0] fit_carry[NUM_PORTS];
  logic [FitW-1:0] fit_total[NUM_PORTS];

  assign fit_copy  = FitW'(enq_req_i.desc.cells);
  assign fit_limit = ~FitW'(cfg_i.queue_cell_threshold[enq_class]);

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fit_queue[p] = FitW'(queue_cells[p][enq_class]);
      fit_sum[p] = fit_queue[p] ^ fit_copy ^ fit_limit;
      fit_carry[p] = {(fit_queue[p][FitW-2:0] & fit_copy[FitW-2:0]) |
                      (fit_queue[p][FitW-2:0] & fit_limit[FitW-2:0]) |
                      (fit_copy[FitW-2:0] & fit_limit[FitW-2:0]), 1'b0};
      fit_total[p] = fit_sum[p] + fit_carry[p];
      cells_fit[p] = fit_total[p][FitW-1];
      frames_fit[p] = queue_frames_o[p][enq_class] < cfg_i.queue_frame_threshold[enq_class];
    end
  end

  always_comb begin
    candidate_count = '0;
    express_count   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      candidate[p] = enq_req_i.dest[p] && cells_fit[p] && frames_fit[p] &&
          (!enq_cut || queue_frames_o[p][enq_class] == '0);
      express_port[p] = !cfg_i.port[p].preempt[enq_class];
      candidate_count = candidate_count + PortCountW'(candidate[p]);
      express_count = express_count + PortCountW'(candidate[p] && express_port[p]);
    end
  end

  // Pool check against the unpromised free entries. A cut-through copy takes
  // no entry.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      accept[p] = candidate[p] && (enq_cut || (express_port[p] ? express_ok : preempt_ok));
    end
  end

  always_comb begin
    if (enq_cut || preempt_ok) begin
      accept_count = candidate_count;
    end else if (express_ok) begin
      accept_count = express_count;
    end else begin
      accept_count = '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_accept[p*NUM_CLASSES+c] = enq_fire && accept[p] && enq_class == bj_class_t'(c);
      end
    end
  end

  // Cells of this cycle's copies, which the queues count from the next cycle
  logic [FRAME_CELLS_W-1:0] added_cells_q;

  always_ff @(posedge clk_i) begin
    added_cells_q <= enq_req_i.desc.cells;
  end

  assign free_desc_o = avail;

  // Answer and tail drops
  logic rsp_valid_q;
  logic [NUM_PORTS-1:0] rsp_accept_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q  <= 1'b0;
      rsp_accept_q <= '0;
      tail_drop_q  <= '0;
    end else begin
      rsp_valid_q  <= enq_fire;
      rsp_accept_q <= enq_fire ? accept : '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          tail_drop_q[p][c] <= enq_fire && enq_req_i.dest[p] && !accept[p] &&
              enq_class == bj_class_t'(c);
        end
      end
    end
  end

  assign enq_rsp_valid_o = rsp_valid_q;
  assign enq_rsp_accept_o = rsp_accept_q;
  assign tail_drop_o = tail_drop_q;

  // Link, one copy per cycle
  logic [NUM_PORTS-1:0] link_left_q;
  bj_desc_t link_desc_q;
  logic [NUM_PORTS-1:0][1:0] link_edit_q;
  logic [NUM_PORTS-1:0] link_pick;
  logic [PORT_W-1:0] link_port;
  logic [QueueW-1:0] link_queue;
  logic link_busy;
  logic link_last;
  logic link_fire;
  bj_desc_t link_desc;
  logic link_write;
  entry_t link_row;
  logic entry_wready;

  assign link_busy   = link_left_q != '0;
  assign link_last   = (link_left_q & (link_left_q - 1'b1)) == '0;
  assign link_pick   = link_left_q & ~(link_left_q - 1'b1);
  assign link_fire   = link_busy && alloc_valid && entry_wready && !cut_fire;
  assign alloc_take  = link_fire;

  // A new frame may load while the last copy of the previous one links. A
  // cut-through frame is always taken, and the linker waits in that cycle.
  assign enq_ready_o = init_done_q &&
      (enq_cut || !link_busy || (link_last && alloc_valid && entry_wready));

  always_comb begin
    link_port = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (link_pick[p]) link_port = PORT_W'(p);
    end
  end

  assign link_queue = QueueW'(link_port) * QueueW'(NUM_CLASSES) + QueueW'(link_desc_q.qclass);

  always_comb begin
    link_desc = link_desc_q;
    link_desc.edit = bj_edit_e'(link_edit_q[link_port]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_left_q <= '0;
    end else if (stored_fire) begin
      link_left_q <= accept;
    end else if (link_fire) begin
      link_left_q <= link_left_q & ~link_pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stored_fire) begin
      link_desc_q <= enq_req_i.desc;
      link_desc_q.fanout <= FANOUT_W'(accept_count);
      link_edit_q <= enq_req_i.edit;
    end
  end

  // Last copy linked
  logic link_done_q;
  bj_stream_t link_stream_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_done_q   <= 1'b0;
      link_stream_q <= '0;
    end else begin
      link_done_q   <= link_fire && link_last;
      link_stream_q <= link_desc_q.stream;
    end
  end

  assign link_done_o   = link_done_q;
  assign link_stream_o = link_stream_q;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_link[q] = link_fire && link_queue == QueueW'(q);
    end
  end

  // Cut-through copies, one per accepted port
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue_cut[p*NUM_CLASSES+c] = cut_fire && accept[p] && enq_class == bj_class_t'(c);
      end
    end
  end

  // Copies into the head caches, from the link register or from a cut-through
  // request. The linker waits while a cut-through frame is taken, so one bus
  // serves both, and only the edit differs between ports.
  bj_desc_t enq_copy;
  bj_desc_t [NUM_PORTS-1:0] port_copy;

  always_comb begin
    enq_copy = link_desc_q;
    if (cut_fire) begin
      enq_copy = enq_req_i.desc;
      enq_copy.fanout = FANOUT_W'(candidate_count);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_copy[p] = enq_copy;
      port_copy[p].edit = bj_edit_e'(cut_fire ? enq_req_i.edit[p] : link_edit_q[p]);
    end
  end

  assign link_write = link_fire && !queue_to_cache[link_queue];
  assign link_row.desc = link_desc;
  assign link_row.next = alloc_entry;

  // Service: one refill read and one entry return per cycle
  logic service_valid;
  logic [QueueW-1:0] service_queue;
  logic refill_read;
  logic [FillLatency-1:0] fill_q;
  logic [FillLatency-1:0][QueueW-1:0] fill_queue_q;
  entry_t fill_row;

  bj_rr_arb #(
      .N(NUM_QUEUES)
  ) u_service_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (queue_service_req),
      .take_i (1'b1),
      .gnt_o  (queue_service_gnt),
      .idx_o  (service_queue),
      .valid_o(service_valid)
  );

  assign refill_read  = service_valid && queue_refill[service_queue];
  assign return_fire  = service_valid && queue_return_valid[service_queue];
  assign return_entry = queue_return_entry[service_queue];

  // Refills in flight, in read order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
      fill_queue_q <= '0;
    end else begin
      fill_q <= {fill_q[FillLatency-2:0], refill_read};
      fill_queue_q <= {fill_queue_q[FillLatency-2:0], service_queue};
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_fill[q] = fill_q[FillLatency-1] && fill_queue_q[FillLatency-1] == QueueW'(q);
    end
  end

  // Entry rows, in eight single-port banks
  bj_ram_banked #(
      .DEPTH(NUM_DESC),
      .WIDTH(EntryW),
      .BANKS(EntryBanks)
  ) u_entries (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (link_write),
      .waddr_i (queue_tail[link_queue]),
      .wdata_i (link_row),
      .wready_o(entry_wready),
      .re_i    (refill_read),
      .raddr_i (queue_head[service_queue]),
      .rdata_o (fill_row)
  );

  // Queues
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      localparam int Q = p * NUM_CLASSES + c;

      bj_qm_queue #(
          .INIT_TAIL(Q),
          .CLASS    (c)
      ) u_queue (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .accept_i       (queue_accept[Q]),
          .added_cells_i  (added_cells_q),
          .link_i         (queue_link[Q]),
          .link_entry_i   (alloc_entry),
          .link_to_cache_o(queue_to_cache[Q]),
          .cut_i          (queue_cut[Q]),
          .cut_held_o     (queue_cut_held[Q]),
          .enq_desc_i     (port_copy[p]),
          .tail_o         (queue_tail[Q]),
          .service_req_o  (queue_service_req[Q]),
          .refill_o       (queue_refill[Q]),
          .service_gnt_i  (queue_service_gnt[Q]),
          .head_o         (queue_head[Q]),
          .return_valid_o (queue_return_valid[Q]),
          .return_entry_o (queue_return_entry[Q]),
          .fill_i         (queue_fill[Q]),
          .fill_desc_i    (fill_row.desc),
          .fill_next_i    (fill_row.next),
          .head_valid_o   (head_valid_o[p][c]),
          .head_desc_o    (head_desc_o[p][c]),
          .head_entry_o   (queue_head_entry[Q]),
          .pop_i          (pop_i[p][c]),
          .frames_o       (queue_frames_o[p][c]),
          .cells_o        (queue_cells[p][c])
      );
    end
  end

  // Checks
`ifdef BJ_ASSERT_ON
  logic [PortCountW-1:0] promised;
  logic [31:0] queued_total;
  logic [31:0] returning_total;
  logic [31:0] cut_total;

  always_comb begin
    promised = '0;
    for (int p = 0; p < NUM_PORTS; p++) promised = promised + PortCountW'(link_left_q[p]);
    queued_total = '0;
    returning_total = '0;
    cut_total = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued_total = queued_total + 32'(queue_frames_o[p][c]);
        returning_total = returning_total + 32'(queue_return_valid[p*NUM_CLASSES+c]);
        cut_total = cut_total + 32'(queue_cut_held[p*NUM_CLASSES+c]);
      end
    end
  end
`endif

`ifdef BJ_ASSERT_ON
  // Debug tracking of every entry's owner and of the order within each queue
  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_TAIL,
    ENTRY_QUEUED,
    ENTRY_RETURNING
  } entry_state_e;

  entry_state_e debug_state[NUM_DESC];
  logic [31:0] debug_order[NUM_DESC];
  logic [31:0] debug_linked[NUM_QUEUES];
  logic [31:0] debug_popped[NUM_QUEUES];
  logic [31:0] debug_cut_order[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] queue_pop;
  logic [NUM_QUEUES-1:0] entry_pop;

  assign queue_pop = pop_i & head_valid_o;
  assign entry_pop = queue_pop & ~queue_cut_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_DESC; e++) begin
        debug_state[e] <= e < NUM_QUEUES ? ENTRY_TAIL : ENTRY_FREE;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        debug_linked[q] <= '0;
        debug_popped[q] <= '0;
      end
    end else begin
      if (link_fire) begin
        debug_state[alloc_entry] <= ENTRY_TAIL;
        debug_state[queue_tail[link_queue]] <= ENTRY_QUEUED;
        debug_linked[link_queue] <= debug_linked[link_queue] + 1;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (queue_cut[q]) debug_linked[q] <= debug_linked[q] + 1;
        if (entry_pop[q]) debug_state[queue_head_entry[q]] <= ENTRY_RETURNING;
        if (queue_pop[q]) debug_popped[q] <= debug_popped[q] + 1;
      end
      if (return_fire) debug_state[return_entry] <= ENTRY_FREE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_fire) debug_order[queue_tail[link_queue]] <= debug_linked[link_queue];
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue_cut[q]) debug_cut_order[q] <= debug_linked[q];
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_order_check
    `BJ_ASSERT(PopQueuedEntry, entry_pop[q] |-> debug_state[queue_head_entry[q]] == ENTRY_QUEUED)
    `BJ_ASSERT(PopInOrder, entry_pop[q] |-> debug_order[queue_head_entry[q]] == debug_popped[q])
    `BJ_ASSERT(PopCutInOrder, queue_pop[q] && queue_cut_held[q] |->
                              debug_cut_order[q] == debug_popped[q])
  end
`endif

  `BJ_ASSERT(LinkTakesFreeEntry, link_fire |-> debug_state[alloc_entry] == ENTRY_FREE)
  `BJ_ASSERT(LinkAtTail, link_fire |-> debug_state[queue_tail[link_queue]] == ENTRY_TAIL)
  `BJ_ASSERT(ReturnPoppedEntry, return_fire |-> debug_state[return_entry] == ENTRY_RETURNING)

  // Every entry is free, promised, queued, on its way back or a queue's tail
  `BJ_ASSERT(FreeCoversPromised, free_held == avail + DESC_CNT_W'(promised))
  `BJ_ASSERT(EntriesConserved,
             32'(avail) + queued_total - cut_total + returning_total + NUM_QUEUES == NUM_DESC)
  `BJ_ASSERT(CutAlwaysTaken, enq_valid_i && enq_cut && init_done_q |-> enq_ready_o)
  `BJ_ASSERT(LinkerWaitsForCut, cut_fire |-> !link_fire)
  `BJ_ASSERT(AvailNotNegative, stored_fire |-> DESC_CNT_W'(accept_count) <= avail)
  `BJ_ASSERT(AcceptCounted, enq_fire |-> 32'(accept_count) == 32'($countones(accept)))
  `BJ_ASSERT(PreemptOutsideReserve, stored_fire && (accept & ~express_port) != '0 |->
                                    32'(avail) >= 32'(accept_count) + 32'(cfg_i.desc_reserve))
  `BJ_ASSERT(AnswerNextCycle, enq_fire |=> enq_rsp_valid_o)
  `BJ_ASSERT(FanoutFits, enq_fire |-> 32'(candidate_count) < (1 << FANOUT_W))
  `BJ_ASSERT(EnqValidHeld, enq_valid_i && !enq_ready_o |=> enq_valid_i)
  `BJ_ASSERT(EnqReqStable, enq_valid_i && !enq_ready_o |=> $stable(enq_req_i))
  `BJ_ASSERT(LoadOnlyWhenLinked, stored_fire |-> !link_busy || (link_last && link_fire))
  `BJ_ASSERT(OneReadPerCycle, $onehot0(queue_service_gnt))
  `BJ_ASSERT_KNOWN(EnqReadyKnown, enq_ready_o)
  `BJ_ASSERT_KNOWN(RspValidKnown, enq_rsp_valid_o)
  `BJ_ASSERT_KNOWN(HeadValidKnown, head_valid_o)
  `BJ_ASSERT_KNOWN(LinkDoneKnown, link_done_o)

endmodule
