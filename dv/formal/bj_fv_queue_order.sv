// Queue order and descriptor ownership of the queue manager at the formal
// size. We keep a shadow FIFO per queue of the copies accepted into it and
// check every pop against its head. To make this inductive we also state how
// the shadow sits in the unit (head cache, linked entries walked from the
// head to the tail, the copy still to be linked) and keep a map of the owner
// of every descriptor entry. The free list is taken to hand out free entries
// only, which the queue_free job proves.

module bj_fv_queue_order
  import bj_pkg::*;
(
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic                                           enq_valid_i,
    input bj_enq_req_t                                    enq_req_i,
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0] pop_i,
    input logic        [NUM_CLASSES-1:0][ CELL_CNT_W-1:0] cell_threshold_i,
    input logic        [NUM_CLASSES-1:0][ DESC_CNT_W-1:0] frame_threshold_i,
    input logic        [  NUM_PORTS-1:0][NUM_CLASSES-1:0] preempt_i,
    input logic        [ DESC_CNT_W-1:0]                  reserve_i
);

  localparam int QueueW = $clog2(NUM_QUEUES);
  // Frame thresholds up to 6, so two full queues still drain the pool
  localparam int Depth = 6;
  localparam int Banks = 8;
  localparam int BankW = 3;
  localparam int Rows = NUM_DESC / Banks;
  localparam int EntryPark = 4;
  localparam int FetchLatency = 3;
  // The unit never reads the tag, so two bits of it show a swap or a loss
  localparam int TagBits = 2;

  typedef struct packed {
    bj_desc_t              desc;
    logic [DESC_IDX_W-1:0] next;
  } entry_t;

  // The fields a copy carries through the unit
  typedef struct packed {
    logic [TagBits-1:0]       tag;
    logic [FRAME_CELLS_W-1:0] cells;
    logic [FANOUT_W-1:0]      fanout;
    logic [1:0]               edit;
    logic                     cut;
  } copy_t;

  typedef enum logic [1:0] {
    ENTRY_FREE,
    ENTRY_TAIL,
    ENTRY_LIST,
    ENTRY_HELD
  } place_e;

  typedef struct packed {
    place_e              place;
    logic [QueueW-1:0]   queue;
  } owner_t;

  function automatic copy_t copy_of(bj_desc_t desc);
    copy_t copy;
    copy.tag = desc.tag[TagBits-1:0];
    copy.cells = desc.cells;
    copy.fanout = desc.fanout;
    copy.edit = desc.edit;
    copy.cut = desc.cut;
    return copy;
  endfunction

  function automatic copy_t row_copy(bj_desc_t desc);
    copy_t copy;
    copy = copy_of(desc);
    copy.cut = 1'b0;
    return copy;
  endfunction

  // Carried fields and link of an entry row
  function automatic logic [$bits(copy_t)+DESC_IDX_W-1:0] row_key(entry_t row);
    return {row_copy(row.desc), row.next};
  endfunction

  function automatic owner_t owner(place_e place, int queue);
    owner_t result;
    result.place = place;
    result.queue = QueueW'(queue);
    return result;
  endfunction

  // Unit
  bj_cfg_t cfg;
  logic init_done;
  logic enq_ready;
  logic rsp_valid;
  logic [NUM_PORTS-1:0] rsp_accept;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_valid;
  bj_desc_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] head_desc;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames;
  logic [DESC_CNT_W-1:0] free_desc;

  always_comb begin
    cfg = '0;
    cfg.queue_cell_threshold = cell_threshold_i;
    cfg.queue_frame_threshold = frame_threshold_i;
    cfg.desc_reserve = reserve_i;
    for (int p = 0; p < NUM_PORTS; p++) cfg.port[p].preempt = preempt_i[p];
  end

  bj_queue_manager u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (init_done),
      .cfg_i           (cfg),
      .enq_valid_i     (enq_valid_i),
      .enq_ready_o     (enq_ready),
      .enq_req_i       (enq_req_i),
      .enq_rsp_valid_o (rsp_valid),
      .enq_rsp_accept_o(rsp_accept),
      .head_valid_o    (head_valid),
      .head_desc_o     (head_desc),
      .pop_i           (pop_i),
      .tail_drop_o     (tail_drop),
      .queue_frames_o  (queue_frames),
      .free_desc_o     (free_desc)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic enq_fire;
  assign enq_fire = enq_valid_i && enq_ready;

  // Request held while it waits
  logic waiting_q;
  bj_enq_req_t waiting_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= enq_valid_i && !enq_ready;
    end
  end

  always_ff @(posedge clk_i) waiting_req_q <= enq_req_i;

  always_comb begin
    assume (rst_ni == started_q);
    assume (32'(enq_req_i.desc.qclass) < NUM_CLASSES);
    for (int c = 0; c < NUM_CLASSES; c++) assume (32'(frame_threshold_i[c]) <= Depth);
    if (waiting_q) assume (enq_valid_i && enq_req_i == waiting_req_q);
  end

  // Handshake seen one cycle later with its answer
  logic fired_q;
  bj_enq_req_t fired_req_q;
  logic [FANOUT_W-1:0] copies;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fired_q <= 1'b0;
    end else begin
      fired_q <= enq_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire) fired_req_q <= enq_req_i;
  end

  always_comb begin
    copies = '0;
    for (int p = 0; p < NUM_PORTS; p++) copies = copies + FANOUT_W'(rsp_accept[p]);
  end

  // Entry rows as a read would see them, the newest write first
  entry_t [NUM_DESC-1:0] entry_store;
  entry_t [NUM_DESC-1:0] entry_row;
  entry_t [Banks-1:0] entry_bank_out;

  for (genvar b = 0; b < Banks; b++) begin : g_entry_bank
    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign entry_store[r*Banks+b] = entry_t'(u_dut.u_entries.g_bank[b].u_ram.g_flops.mem[r]);
    end
    assign entry_bank_out[b] = entry_t'(u_dut.u_entries.g_bank[b].u_ram.g_flops.rdata_q);
  end

  always_comb begin
    for (int a = 0; a < NUM_DESC; a++) begin
      entry_row[a] = entry_store[a];
      for (int i = 0; i < EntryPark; i++) begin
        if (u_dut.u_entries.park_valid_q[i] && 32'(u_dut.u_entries.park_addr_q[i]) == a) begin
          entry_row[a] = entry_t'(u_dut.u_entries.park_data_q[i]);
        end
      end
      if (u_dut.u_entries.we_q && 32'(u_dut.u_entries.waddr_q) == a) begin
        entry_row[a] = entry_t'(u_dut.u_entries.wdata_q);
      end
    end
  end

  // Owner of every entry
  owner_t [NUM_DESC-1:0] map_d, map_q;
  logic [NUM_QUEUES-1:0] queue_fill;
  logic [NUM_QUEUES-1:0] queue_reading;
  logic [NUM_QUEUES-1:0][DESC_IDX_W-1:0] queue_head;
  logic [NUM_QUEUES-1:0][DESC_IDX_W-1:0] queue_tail;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      queue_fill[q] = u_dut.queue_fill[q];
      queue_head[q] = u_dut.queue_head[q];
      queue_tail[q] = u_dut.queue_tail[q];
    end
  end

  always_comb begin
    map_d = map_q;
    if (u_dut.return_fire) map_d[u_dut.return_entry] = owner(ENTRY_FREE, 0);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue_fill[q]) map_d[queue_head[q]] = owner(ENTRY_HELD, q);
    end
    if (u_dut.link_fire) begin
      map_d[u_dut.alloc_entry] = owner(ENTRY_TAIL, 32'(u_dut.link_queue));
      map_d[queue_tail[u_dut.link_queue]] =
          owner(u_dut.queue_to_cache[u_dut.link_queue] ? ENTRY_HELD : ENTRY_LIST,
                32'(u_dut.link_queue));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_DESC; e++) begin
        map_q[e] <= e < NUM_QUEUES ? owner(ENTRY_TAIL, e) : owner(ENTRY_FREE, 0);
      end
    end else begin
      map_q <= map_d;
    end
  end

  // The free list hands out free entries only, which queue_free proves
  always_comb begin
    if (u_dut.alloc_valid) assume (map_q[u_dut.alloc_entry].place == ENTRY_FREE);
  end

  // Shadow FIFOs, one per queue, and how each sits in the unit
  logic [NUM_QUEUES-1:0][12:0] queue_ok;
  logic [NUM_QUEUES-1:0] queue_cut_held;
  logic [NUM_QUEUES-1:0] queue_return;

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    localparam int P = q / NUM_CLASSES;
    localparam int C = q % NUM_CLASSES;

    copy_t shadow_d[Depth], shadow_q[Depth], view[Depth];
    logic [DESC_CNT_W-1:0] count_d, count_q, view_count;
    logic arrive;
    logic pop;
    logic pend;
    logic cache_valid;
    logic cache_owned;
    logic [DESC_IDX_W-1:0] cache_entry;
    copy_t arriving;
    bj_desc_t link_copy;
    int stored;
    logic [Depth:0][DESC_IDX_W-1:0] walk;

    assign cache_valid = u_dut.g_port[P].g_class[C].u_queue.cache_valid_q;
    assign cache_owned = u_dut.g_port[P].g_class[C].u_queue.cache_owned_q;
    assign cache_entry = u_dut.g_port[P].g_class[C].u_queue.cache_entry_q;
    assign queue_reading[q] = u_dut.g_port[P].g_class[C].u_queue.reading_q;
    assign queue_return[q] = u_dut.g_port[P].g_class[C].u_queue.return_valid_q;
    assign queue_cut_held[q] = cache_valid && !cache_owned;

    assign arrive = rsp_valid && rsp_accept[P] && fired_req_q.desc.qclass == bj_class_t'(C);
    assign pop = pop_i[P][C] && head_valid[P][C];
    assign pend = u_dut.link_left_q[P] && u_dut.link_desc_q.qclass == bj_class_t'(C);

    always_comb begin
      arriving.tag = fired_req_q.desc.tag[TagBits-1:0];
      arriving.cells = fired_req_q.desc.cells;
      arriving.fanout = copies;
      arriving.edit = fired_req_q.edit[P];
      arriving.cut = fired_req_q.desc.cut;

      for (int k = 0; k < Depth; k++) view[k] = shadow_q[k];
      view_count = count_q + DESC_CNT_W'(arrive);
      for (int k = 0; k < Depth; k++) begin
        if (arrive && 32'(count_q) == k) view[k] = arriving;
      end

      for (int k = 0; k < Depth; k++) shadow_d[k] = view[k];
      count_d = view_count;
      if (pop) begin
        for (int k = 0; k < Depth - 1; k++) shadow_d[k] = view[k+1];
        count_d = view_count - 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= count_d;
      end
    end

    always_ff @(posedge clk_i) begin
      for (int k = 0; k < Depth; k++) shadow_q[k] <= shadow_d[k];
    end

    always_comb begin
      link_copy = u_dut.link_desc_q;
      link_copy.edit = bj_edit_e'(u_dut.link_edit_q[P]);
      stored = 32'(view_count) - 32'(cache_valid) - 32'(pend);

      walk[0] = queue_head[q];
      for (int k = 1; k <= Depth; k++) walk[k] = entry_row[walk[k-1]].next;

      queue_ok[q] = '1;

      // Copies in the unit
      if (32'(view_count) > Depth) queue_ok[q][0] = 1'b0;
      if (queue_frames[P][C] != view_count) queue_ok[q][1] = 1'b0;
      if (stored < 0 || stored > Depth) queue_ok[q][2] = 1'b0;

      // Head cache, oldest copy
      if (cache_valid && copy_of(head_desc[P][C]) != view[0]) queue_ok[q][3] = 1'b0;
      if (cache_valid && cache_owned && map_q[cache_entry] != owner(ENTRY_HELD, q)) queue_ok[q][4] = 1'b0;

      // Entry on its way back to the free list
      if (queue_return[q] && (cache_valid && cache_owned)) queue_ok[q][5] = 1'b0;
      if (queue_return[q] && map_q[cache_entry] != owner(ENTRY_HELD, q)) queue_ok[q][6] = 1'b0;

      // Linked entries from the head to the tail
      if (map_q[queue_tail[q]] != owner(ENTRY_TAIL, q)) queue_ok[q][7] = 1'b0;
      for (int k = 0; k <= Depth; k++) begin
        if (k < stored) begin
          if (map_q[walk[k]] != owner(ENTRY_LIST, q)) queue_ok[q][8] = 1'b0;
          if (row_copy(entry_row[walk[k]].desc) != view[k+32'(cache_valid)] ||
              view[k+32'(cache_valid)].cut) begin
            queue_ok[q][9] = 1'b0;
          end
        end
        if (k == stored && walk[k] != queue_tail[q]) queue_ok[q][10] = 1'b0;
      end

      // Copy still to be linked, the newest
      if (pend && (row_copy(link_copy) != view[view_count-1'b1] || view[view_count-1'b1].cut)) begin
        queue_ok[q][11] = 1'b0;
      end

      // Refill in flight
      if (queue_reading[q] && (cache_valid || queue_return[q] || stored == 0)) queue_ok[q][12] = 1'b0;
    end

    // Every pop shows the oldest copy accepted into the queue
    always_comb begin
      if (rst_ni) begin
        assert (!pop || copy_of(head_desc[P][C]) == view[0]);
        assert (queue_frames[P][C] == view_count);
      end
    end
  end

  // Refills in flight, one per reading queue, with the row of its head
  logic [6:0] fill_ok;
  entry_t entry_stage1;

  assign entry_stage1 = u_dut.u_entries.forward_q ? entry_t'(u_dut.u_entries.forward_data_q) :
      entry_bank_out[u_dut.u_entries.read_bank_q];

  always_comb begin
    fill_ok = '1;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      int stages;
      stages = 0;
      for (int k = 0; k < FetchLatency; k++) begin
        if (u_dut.fill_q[k] && 32'(u_dut.fill_queue_q[k]) == q) stages = stages + 1;
      end
      if (stages != (queue_reading[q] ? 1 : 0)) fill_ok[0] = 1'b0;
    end
    if (u_dut.u_entries.re_q != u_dut.fill_q[0]) fill_ok[1] = 1'b0;
    if (u_dut.u_entries.read_q != u_dut.fill_q[1]) fill_ok[2] = 1'b0;
    if (u_dut.fill_q[0] && u_dut.u_entries.raddr_q != queue_head[u_dut.fill_queue_q[0]]) fill_ok[3] = 1'b0;
    if (u_dut.fill_q[0] && u_dut.u_entries.we_q && u_dut.u_entries.raddr_q == u_dut.u_entries.waddr_q) begin
      fill_ok[4] = 1'b0;
    end
    if (u_dut.fill_q[1] && row_key(entry_stage1) != row_key(entry_row[queue_head[u_dut.fill_queue_q[1]]])) begin
      fill_ok[5] = 1'b0;
    end
    if (u_dut.fill_q[2] &&
        row_key(entry_t'(u_dut.u_entries.rdata_q)) != row_key(entry_row[queue_head[u_dut.fill_queue_q[2]]])) begin
      fill_ok[6] = 1'b0;
    end
  end

  // Writes waiting in the entry RAM, each to a linked entry of its own. A
  // parked write drains before the refill of its entry completes.
  logic [9:0] entry_park_ok;
  logic [DESC_IDX_W-1:0] park_first;
  logic [BankW:0] read_bank;
  logic [BankW:0] issue_bank;

  // Banks of the read in the bank stage and of the refill issued now, one
  // past the top bank when there is none
  assign park_first = u_dut.u_entries.park_addr_q[u_dut.u_entries.park_head_q];
  assign read_bank = u_dut.u_entries.re_q ? {1'b0, BankW'(u_dut.u_entries.raddr_q)} : (BankW + 1)'(Banks);
  assign issue_bank = u_dut.refill_read ? {1'b0, BankW'(queue_head[u_dut.service_queue])} :
      (BankW + 1)'(Banks);

  always_comb begin
    int count;
    int head;
    entry_park_ok = '1;
    count = 32'(u_dut.u_entries.park_count_q);
    head = 32'(u_dut.u_entries.park_head_q);
    if (count > 2) entry_park_ok[0] = 1'b0;
    if (32'(u_dut.u_entries.park_tail_q) != (head + count) % EntryPark) entry_park_ok[1] = 1'b0;
    for (int i = 0; i < EntryPark; i++) begin
      if (u_dut.u_entries.park_valid_q[i] != ((i - head + EntryPark) % EntryPark < count)) begin
        entry_park_ok[2] = 1'b0;
      end
      if (u_dut.u_entries.park_valid_q[i]) begin
        if (map_q[u_dut.u_entries.park_addr_q[i]].place != ENTRY_LIST) entry_park_ok[3] = 1'b0;
        for (int k = 0; k < FetchLatency; k++) begin
          if (u_dut.fill_q[k] && queue_head[u_dut.fill_queue_q[k]] == u_dut.u_entries.park_addr_q[i]) begin
            if (k == 2 && (i != head || BankW'(u_dut.u_entries.park_addr_q[i]) == read_bank)) begin
              entry_park_ok[7] = 1'b0;
            end
            if (k == 1 && i != head && BankW'(park_first) == read_bank) entry_park_ok[8] = 1'b0;
            if (k == 1 && (i != head || BankW'(park_first) == read_bank) &&
                BankW'(u_dut.u_entries.park_addr_q[i]) == issue_bank) begin
              entry_park_ok[8] = 1'b0;
            end
            if (k == 0 && i != head && BankW'(park_first) == read_bank &&
                BankW'(park_first) == issue_bank) begin
              entry_park_ok[9] = 1'b0;
            end
          end
        end
        if (u_dut.u_entries.we_q && u_dut.u_entries.park_addr_q[i] == u_dut.u_entries.waddr_q) begin
          entry_park_ok[4] = 1'b0;
        end
        for (int j = i + 1; j < EntryPark; j++) begin
          if (u_dut.u_entries.park_valid_q[j] &&
              u_dut.u_entries.park_addr_q[i] == u_dut.u_entries.park_addr_q[j]) begin
            entry_park_ok[5] = 1'b0;
          end
        end
      end
    end
    if (u_dut.u_entries.we_q && map_q[u_dut.u_entries.waddr_q].place != ENTRY_LIST) entry_park_ok[6] = 1'b0;
  end

  // Free count plus queued copies plus pending returns equal the pool
  logic count_ok;

  always_comb begin
    int total;
    total = 32'(free_desc) + NUM_QUEUES;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      total = total + 32'(queue_frames[q/NUM_CLASSES][q%NUM_CLASSES]) - 32'(queue_cut_held[q]) +
          32'(queue_return[q]);
    end
    count_ok = total == NUM_DESC && rsp_valid == fired_q;
    if (u_dut.link_left_q != '0 && 32'(u_dut.link_desc_q.qclass) >= NUM_CLASSES) count_ok = 1'b0;
    if (rsp_valid && !fired_req_q.desc.cut && u_dut.link_left_q != rsp_accept) count_ok = 1'b0;
    if (rsp_valid && 32'(fired_req_q.desc.qclass) >= NUM_CLASSES) count_ok = 1'b0;
  end

  // Hand-offs
  logic [1:0] handoff_ok;

  always_comb begin
    handoff_ok = '1;
    if (u_dut.return_fire && map_q[u_dut.return_entry] != owner(ENTRY_HELD, 32'(u_dut.service_queue))) begin
      handoff_ok[0] = 1'b0;
    end
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (queue_fill[q] && map_q[queue_head[q]] != owner(ENTRY_LIST, q)) handoff_ok[1] = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (queue_ok == '1);
      assert (fill_ok == '1);
      assert (entry_park_ok == '1);
      assert (count_ok);
      assert (handoff_ok == '1);
    end
  end

  // A stored frame with an accepted copy in a preemptable queue leaves the
  // reserve free after all its copies are taken
  logic [NUM_PORTS-1:0] fired_preempt_q;
  logic [DESC_CNT_W-1:0] fired_reserve_q;
  logic fired_cut_q;

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      for (int p = 0; p < NUM_PORTS; p++) fired_preempt_q[p] <= preempt_i[p][enq_req_i.desc.qclass];
      fired_reserve_q <= reserve_i;
      fired_cut_q <= enq_req_i.desc.cut;
    end
  end

  always_comb begin
    if (rst_ni && rsp_valid && !fired_cut_q && (rsp_accept & fired_preempt_q) != '0) begin
      assert (free_desc >= fired_reserve_q);
    end
  end

  logic unused;
  assign unused = ^{init_done, tail_drop, enq_ready};

endmodule
