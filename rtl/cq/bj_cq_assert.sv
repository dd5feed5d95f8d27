// Port-level checks of the queue manager, bound into bj_queue_manager by
// testbenches. The model keeps every accepted copy per queue in enqueue order.

`include "bj_assert.svh"

module bj_cq_assert
  import bj_pkg::*;
(
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          enq_valid_i,
    input logic                                                          enq_ready_o,
    input bj_enq_req_t                                                   enq_req_i,
    input logic                                                          enq_rsp_valid_o,
    input logic        [ NUM_PORTS-1:0]                                  enq_rsp_accept_o,
    input logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 head_valid_o,
    input bj_desc_t    [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 head_desc_o,
    input logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 pop_i,
    input logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0]                 tail_drop_o,
    input logic        [ NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames_o,
    input logic        [DESC_CNT_W-1:0]                                  free_desc_o
);

  logic enq_fire;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] pop;

  assign enq_fire = enq_valid_i && enq_ready_o;
  assign pop = pop_i & head_valid_o;

  // Last handshake
  logic fired_q;
  bj_enq_req_t fired_req_q;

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

  // Copies expected per queue, oldest first
  bj_desc_t expected_q[NUM_PORTS][NUM_CLASSES][$];
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] arrive;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] empty;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] front_match;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][31:0] held;
  logic [31:0] queued_total;
  logic [31:0] cut_held;
  int unsigned cut_held_q;
  bj_desc_t [NUM_PORTS-1:0] copy;

  always_comb begin
    queued_total = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      copy[p] = fired_req_q.desc;
      copy[p].fanout = FANOUT_W'($countones(enq_rsp_accept_o));
      copy[p].edit = bj_edit_e'(fired_req_q.edit[p]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        arrive[p][c] = enq_rsp_valid_o && enq_rsp_accept_o[p] &&
            fired_req_q.desc.qclass == bj_class_t'(c);
        held[p][c] = 32'(expected_q[p][c].size());
        empty[p][c] = held[p][c] == 0;
        // A cut-through copy reaches the head cache in the cycle of its answer
        front_match[p][c] = empty[p][c] ? arrive[p][c] && copy[p] == head_desc_o[p][c] :
            expected_q[p][c][0] == head_desc_o[p][c];
        queued_total = queued_total + held[p][c] + 32'(arrive[p][c] && !fired_req_q.desc.cut);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) expected_q[p][c].delete();
      end
      cut_held_q <= 0;
    end else begin
      int unsigned cuts;
      cuts = cut_held_q;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (pop[p][c] && !empty[p][c]) begin
            if (expected_q[p][c][0].cut) cuts--;
            void'(expected_q[p][c].pop_front());
          end
          if (arrive[p][c] && !(pop[p][c] && empty[p][c])) begin
            if (copy[p].cut) cuts++;
            expected_q[p][c].push_back(copy[p]);
          end
        end
      end
      cut_held_q <= cuts;
    end
  end

  // Answers and tail drops
  `BJ_ASSERT(QmAnswerPerEnqueue, enq_rsp_valid_o == fired_q)
  `BJ_ASSERT(QmAcceptInDest, enq_rsp_valid_o |-> (enq_rsp_accept_o & ~fired_req_q.dest) == '0)

  // Pool: the free entries and the queued copies account for every entry, up
  // to one popped entry per queue still on its way back
  // to one popped entry per queue still on its way back. Cut-through copies
  // hold no entry.
  assign cut_held = 32'(cut_held_q);
  `BJ_ASSERT(QmPoolNoGain, 32'(free_desc_o) + queued_total - cut_held <= NUM_DESC - NUM_QUEUES)
  `BJ_ASSERT(QmPoolNoLoss,
             32'(free_desc_o) + queued_total - cut_held + NUM_QUEUES >= NUM_DESC - NUM_QUEUES)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      `BJ_ASSERT(QmTailDropExact,
                 tail_drop_o[p][c] == (enq_rsp_valid_o && fired_req_q.dest[p] &&
                                       !enq_rsp_accept_o[p] &&
                                       fired_req_q.desc.qclass == bj_class_t'(c)))
      `BJ_ASSERT(QmFramesCounted, 32'(queue_frames_o[p][c]) == held[p][c] + 32'(arrive[p][c]))
      `BJ_ASSERT(QmHeadQueued, head_valid_o[p][c] |-> !empty[p][c] || arrive[p][c])
      `BJ_ASSERT(QmPopInOrder, pop[p][c] |-> front_match[p][c])
    end
  end

endmodule

bind bj_queue_manager bj_cq_assert u_cq_assert (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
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
