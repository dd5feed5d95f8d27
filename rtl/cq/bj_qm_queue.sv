// State of one class queue: head and tail entry, frame and cell counts, the
// head cache and one returned entry waiting for the free list. The tail entry
// is always an empty placeholder, so a link writes one whole row and never
// reads back the previous one. A cut-through copy sits in the cache without
// an entry of its own. The cache loads from the refill row or the enqueue
// copy, two buses shared by all queues, and keeps no class or cut flag. An
// accepted copy enters the counts one cycle late and is added back at the
// count outputs, so the accept decision drives only a flop.

`include "bj_assert.svh"

module bj_qm_queue
  import bj_pkg::*;
#(
    parameter int INIT_TAIL = 0,
    parameter int CLASS = 0
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Enqueue check
    input  logic                         accept_i,
    input  logic     [FRAME_CELLS_W-1:0] added_cells_i,
    // Link of one copy behind the tail
    input  logic                         link_i,
    input  logic     [   DESC_IDX_W-1:0] link_entry_i,
    output logic                         link_to_cache_o,
    output logic     [   DESC_IDX_W-1:0] tail_o,
    // Cut-through copy straight into the cache of the empty queue
    input  logic                         cut_i,
    output logic                         cut_held_o,
    // Linked or cut-through copy for the cache
    input  bj_desc_t                     enq_desc_i,
    // Service: refill read and entry return
    output logic                         service_req_o,
    output logic                         refill_o,
    input  logic                         service_gnt_i,
    output logic     [   DESC_IDX_W-1:0] head_o,
    output logic                         return_valid_o,
    output logic     [   DESC_IDX_W-1:0] return_entry_o,
    input  logic                         fill_i,
    input  bj_desc_t                     fill_desc_i,
    input  logic     [   DESC_IDX_W-1:0] fill_next_i,
    // Head cache
    output logic                         head_valid_o,
    output bj_desc_t                     head_desc_o,
    output logic     [DESC_IDX_W-1:0]    head_entry_o,
    input  logic                         pop_i,
    // Counts
    output logic     [   DESC_CNT_W-1:0] frames_o,
    output logic     [   CELL_CNT_W-1:0] cells_o
);

  logic [DESC_IDX_W-1:0] head_q, head_d;
  logic [DESC_IDX_W-1:0] tail_q, tail_d;
  logic [DESC_CNT_W-1:0] frames_q, frames_d;
  logic [CELL_CNT_W-1:0] cells_q, cells_d;
  logic cache_valid_q, cache_valid_d;
  bj_desc_t cache_desc_q, cache_desc_d;
  logic [DESC_IDX_W-1:0] cache_entry_q, cache_entry_d;
  logic cache_owned_q, cache_owned_d;
  logic reading_q, reading_d;
  logic return_valid_q, return_valid_d;
  logic added_q;
  logic [DESC_CNT_W-1:0] frames;
  logic [CELL_CNT_W-1:0] cells;
  logic pop;
  logic in_ram;
  logic link_cache;
  logic enq_load;
  logic cache_hold;

  assign pop = pop_i && cache_valid_q;
  assign in_ram = head_q != tail_q;

  // A pending return keeps new copies out of the cache, so a queue never
  // holds more than one returned entry
  assign link_to_cache_o = !cache_valid_q && !in_ram && !return_valid_q;
  assign refill_o = !cache_valid_q && !reading_q && in_ram;
  assign service_req_o = refill_o || return_valid_q;
  assign link_cache = link_i && link_to_cache_o;

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    cache_valid_d = cache_valid_q;
    cache_entry_d = cache_entry_q;
    cache_owned_d = cache_owned_q;
    reading_d = reading_q;
    return_valid_d = return_valid_q;

    // Service grant
    if (service_gnt_i) begin
      if (refill_o) reading_d = 1'b1;
      return_valid_d = 1'b0;
    end

    // Refill data
    if (fill_i) begin
      cache_valid_d = 1'b1;
      cache_entry_d = head_q;
      cache_owned_d = 1'b1;
      head_d = fill_next_i;
      reading_d = 1'b0;
    end

    // Link
    if (link_i) begin
      tail_d = link_entry_i;
      if (link_to_cache_o) begin
        cache_valid_d = 1'b1;
        cache_entry_d = tail_q;
        cache_owned_d = 1'b1;
        head_d = link_entry_i;
      end
    end

    // Cut-through copy
    if (cut_i) begin
      cache_valid_d = 1'b1;
      cache_owned_d = 1'b0;
    end

    // Pop; a cut-through copy has no entry to return. The returned entry
    // stays in cache_entry_q, which nothing loads while the return waits.
    if (pop) begin
      cache_valid_d = 1'b0;
      if (cache_owned_q) return_valid_d = 1'b1;
    end
  end

  // Cache load. A refill needs entries in RAM and an enqueue copy needs
  // none, so the two never meet, and the select is written as one-hot AND-OR
  // to keep it to one gate level in every bit.
  assign enq_load   = link_cache || cut_i;
  assign cache_hold = !fill_i && !enq_load;

  always_comb begin
    cache_desc_d = ({$bits(bj_desc_t){fill_i}} & fill_desc_i) |
        ({$bits(bj_desc_t){enq_load}} & enq_desc_i) |
        ({$bits(bj_desc_t){cache_hold}} & cache_desc_q);
  end

  // Counts. The copy accepted in the previous cycle (added_q) is not yet in
  // frames_q and cells_q, and added_cells_i holds its cells for this cycle
  // only. The pop arrives late and only selects between two sums.
  assign frames = frames_q + DESC_CNT_W'(added_q);
  assign cells  = added_q ? cells_q + CELL_CNT_W'(added_cells_i) : cells_q;

  always_comb begin
    frames_d = pop ? frames - 1'b1 : frames;
    cells_d  = pop ? cells - CELL_CNT_W'(cache_desc_q.cells) : cells;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= DESC_IDX_W'(INIT_TAIL);
      tail_q <= DESC_IDX_W'(INIT_TAIL);
      frames_q <= '0;
      cells_q <= '0;
      added_q <= 1'b0;
      cache_valid_q <= 1'b0;
      cache_entry_q <= '0;
      cache_owned_q <= 1'b0;
      reading_q <= 1'b0;
      return_valid_q <= 1'b0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      frames_q <= frames_d;
      cells_q <= cells_d;
      added_q <= accept_i;
      cache_valid_q <= cache_valid_d;
      cache_entry_q <= cache_entry_d;
      cache_owned_q <= cache_owned_d;
      reading_q <= reading_d;
      return_valid_q <= return_valid_d;
    end
  end

  // Descriptor flops need no reset, the valid bit guards them
  always_ff @(posedge clk_i) begin
    cache_desc_q <= cache_desc_d;
  end

  assign tail_o = tail_q;
  assign head_o = head_q;
  assign return_valid_o = return_valid_q;
  assign return_entry_o = cache_entry_q;
  assign head_valid_o = cache_valid_q;
  assign head_entry_o = cache_entry_q;
  assign cut_held_o = cache_valid_q && !cache_owned_q;
  assign frames_o = frames;
  assign cells_o = cells;

  // The class is the queue's own, and only a cut-through copy is not owned
  always_comb begin
    head_desc_o = cache_desc_q;
    head_desc_o.qclass = bj_class_t'(CLASS);
    head_desc_o.cut = !cache_owned_q;
  end

  // Checks
  `BJ_ASSERT(GrantOnRequest, service_gnt_i |-> service_req_o)
  `BJ_ASSERT(FillAfterRead, fill_i |-> reading_q && !cache_valid_q)
  `BJ_ASSERT(ReadingHasEntries, reading_q |-> in_ram)
  `BJ_ASSERT(ReturnOnlyWhenEmpty, return_valid_q |-> !cache_valid_q || !cache_owned_q)
  `BJ_ASSERT(PopFindsNoReturn, pop && cache_owned_q |-> !return_valid_q && !service_gnt_i && !fill_i)
  `BJ_ASSERT(CutOnlyIntoEmpty, cut_i |-> !cache_valid_q && !in_ram && !reading_q && frames == '0)
  `BJ_ASSERT(CutAlone, cut_i |-> !link_i && !fill_i && !pop)
  `BJ_ASSERT(LinkNotToTail, link_i |-> link_entry_i != tail_q && link_entry_i != head_q)
  `BJ_ASSERT(FramesNotNegative, pop |-> frames != '0)
  `BJ_ASSERT(CellsNotNegative, pop |-> cells >= CELL_CNT_W'(cache_desc_q.cells))
  `BJ_ASSERT(FramesCoverQueue, frames == '0 |-> !cache_valid_q && !in_ram)
  `BJ_ASSERT(NoFrameOverflow, accept_i |-> frames != '1)
  `BJ_ASSERT(AddedCopyCounted, added_q |-> frames != '0)
  `BJ_ASSERT(LoadsApart, !(fill_i && enq_load))
  `BJ_ASSERT(ReturnEntryHeld, return_valid_q |-> !fill_i && !link_cache)
  `BJ_ASSERT(FillOwnClass, fill_i |-> fill_desc_i.qclass == bj_class_t'(CLASS) && !fill_desc_i.cut)
  `BJ_ASSERT(EnqOwnClass, enq_load |-> enq_desc_i.qclass == bj_class_t'(CLASS) &&
                                       enq_desc_i.cut == cut_i)
  `BJ_ASSERT_KNOWN(HeadValidKnown, head_valid_o)
  `BJ_ASSERT_KNOWN(ServiceReqKnown, service_req_o)

endmodule
