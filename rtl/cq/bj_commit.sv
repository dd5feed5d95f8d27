// Commit stage. Results and end records are queued per receive context and
// paired in order. One paired frame per cycle is taken, express contexts
// first, policed by PSFP over a fixed number of cycles while it waits in a
// FIFO, and then loaded into a register, from where it is either offered to
// the queue manager or sent to the discard FIFO. A frame that cuts through is
// enqueued at its result instead (bj_commit_ct), and its end record only
// retires it, learns, and discards it when no copy was accepted.

`include "bj_assert.svh"

module bj_commit
  import bj_pkg::*;
(
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Cut-through inputs of the network ports
    input  logic            [NUM_NET_PORTS-1:0]                 ct_enable_i,
    input  logic            [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0] preempt_i,
    input  bj_speed_e       [NUM_NET_PORTS-1:0]                 speed_i,
    input  logic [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0][TTC_W-1:0] ttc_i,
    input  logic            [NUM_NET_PORTS-1:0]                 ct_idle_i,
    input  logic            [  NUM_FILTERS-1:0]                 psfp_filter_hold_i,
    input  logic            [   NUM_SGATES-1:0]                 psfp_gate_hold_i,
    input  logic            [NUM_NET_PORTS-1:0]                 hdr_take_i,
    input  bj_cell_t        [NUM_NET_PORTS-1:0]                 hdr_head_i,
    input  bj_ct_count_t    [NUM_NET_PORTS-1:0]                 ct_count_i,
    output bj_ct_claim_t    [NUM_NET_PORTS-1:0]                 ct_claim_o,
    output logic                                                ct_late_o,
    // Forwarding results and end records
    input  logic                                                res_valid_i,
    input  bj_fwd_res_t                                         res_i,
    input  logic            [NUM_STREAMS-1:0]                   end_valid_i,
    input  bj_end_t         [NUM_STREAMS-1:0]                   end_i,
    // One pulse per frame enqueued or discarded, to its receive context
    output logic            [NUM_STREAMS-1:0]                   retire_o,
    // Frames with a result whose last accepted copy is not yet linked, or
    // that are not yet discarded
    output logic            [NUM_STREAMS-1:0][COMMIT_CNT_W-1:0] pending_o,
    // Enqueue; the accept mask comes exactly one cycle after the handshake
    output logic                                                enq_valid_o,
    input  logic                                                enq_ready_i,
    output bj_enq_req_t                                         enq_req_o,
    input  logic                                                enq_rsp_valid_i,
    input  logic            [  NUM_PORTS-1:0]                   enq_rsp_accept_i,
    // The last accepted copy of a stored frame is linked
    input  logic                                                link_done_i,
    input  bj_stream_t                                          link_stream_i,
    // Discards to the buffer manager
    output logic                                                disc_valid_o,
    input  logic                                                disc_ready_i,
    output bj_disc_req_t                                        disc_req_o,
    // Policing of every frame taken, answered in order POLICE_LAT cycles later
    output logic                                                pol_valid_o,
    output bj_police_req_t                                      pol_req_o,
    input  logic                                                pol_hold_i,
    input  logic                                                pol_valid_i,
    input  bj_drop_e                                            pol_drop_i,
    input  logic                                                pol_yellow_i,
    // One outcome per cycle at most
    output bj_commit_stat_t                                     stat_o,
    // Source learning of enqueued frames
    output logic                                                learn_valid_o,
    output bj_learn_req_t                                       learn_o
);

  localparam int DiscDepth = 2;
  localparam int SlotAddrW = $clog2(NUM_STREAMS * COMMIT_DEPTH);
  localparam int DiscCountW = $clog2(DiscDepth + 1);
  localparam int PoliceDepth = POLICE_LAT + 2;
  localparam int PoliceCountW = $clog2(PoliceDepth + 1);

  // Cut-through decision, ahead of the context FIFOs
  logic ct_res_valid;
  bj_fwd_res_t ct_res;
  logic cut;
  logic cut_wait;
  bj_enq_req_t cut_req;
  logic normal_valid;
  logic normal_hold_q;
  logic enq_fire;

  bj_commit_ct u_ct (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ct_enable_i     (ct_enable_i),
      .preempt_i       (preempt_i),
      .speed_i         (speed_i),
      .ttc_i           (ttc_i),
      .ct_idle_i       (ct_idle_i),
      .psfp_filter_hold_i(psfp_filter_hold_i),
      .psfp_gate_hold_i(psfp_gate_hold_i),
      .hdr_take_i      (hdr_take_i),
      .hdr_head_i      (hdr_head_i),
      .ct_count_i      (ct_count_i),
      .res_valid_i     (res_valid_i),
      .res_i           (res_i),
      .res_valid_o     (ct_res_valid),
      .res_o           (ct_res),
      .pending_i       (pending_o),
      .enq_ready_i     (enq_ready_i),
      .enq_hold_i      (normal_hold_q),
      .enq_fire_i      (enq_fire),
      .enq_dest_i      (enq_req_o.dest),
      .enq_class_i     (enq_req_o.desc.qclass),
      .cut_o           (cut),
      .cut_req_o       (cut_req),
      .cut_wait_o      (cut_wait),
      .enq_rsp_accept_i(enq_rsp_accept_i),
      .ct_claim_o      (ct_claim_o),
      .ct_late_o       (ct_late_o)
  );

  // Receive contexts
  logic [NUM_STREAMS-1:0] ready;
  logic [NUM_STREAMS-1:0] take;
  logic [NUM_STREAMS-1:0] retire;
  logic [NUM_STREAMS-1:0] settle;
  logic [NUM_STREAMS-1:0] linked;

  // Frame choice, defined below
  logic [NUM_STREAMS-1:0] grant;
  bj_commit_head_t grant_head;
  bj_end_t grant_end;
  logic [SlotAddrW-1:0] grant_slot;

  // Frame register, defined below
  logic police_pop;
  logic [SlotAddrW-1:0] police_slot;
  bj_fwd_res_t frame_res;

  bj_commit_context u_context (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .res_valid_i(ct_res_valid),
      .res_i      (ct_res),
      .end_valid_i(end_valid_i),
      .end_i      (end_i),
      .ready_o    (ready),
      .select_i   (grant),
      .head_o     (grant_head),
      .end_o      (grant_end),
      .slot_o     (grant_slot),
      .take_i     (take),
      .frame_load_i(police_pop),
      .frame_slot_i(police_slot),
      .frame_res_o (frame_res),
      .settle_i   (settle),
      .linked_i   (linked),
      .pending_o  (pending_o)
  );

  // Frame choice, express contexts first
  logic [NUM_PORTS-1:0] express_ready;
  logic [NUM_PORTS-1:0] preempt_ready;
  logic [NUM_PORTS-1:0] express_grant;
  logic [NUM_PORTS-1:0] preempt_grant;
  logic [PORT_W-1:0] express_index;
  logic [PORT_W-1:0] preempt_index;
  logic express_valid;
  logic preempt_valid;
  logic preempt_open;
  logic [STREAM_W-1:0] grant_index;
  logic grant_valid;
  logic admit;
  logic advance;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_group
    assign express_ready[p] = ready[stream_of(p, SIDE_EXP)];
    assign preempt_ready[p] = ready[stream_of(p, SIDE_PRE)] && preempt_open;
    assign grant[stream_of(p, SIDE_EXP)] = express_grant[p];
    assign grant[stream_of(p, SIDE_PRE)] = preempt_grant[p] && !express_valid;
  end

  bj_rr_arb #(
      .N(NUM_PORTS)
  ) u_express_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (express_ready),
      .take_i (admit && express_valid),
      .gnt_o  (express_grant),
      .idx_o  (express_index),
      .valid_o(express_valid)
  );

  bj_rr_arb #(
      .N(NUM_PORTS)
  ) u_preempt_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (preempt_ready),
      .take_i (admit && !express_valid),
      .gnt_o  (preempt_grant),
      .idx_o  (preempt_index),
      .valid_o(preempt_valid)
  );

  assign grant_valid = express_valid || preempt_valid;
  assign grant_index = express_valid ? STREAM_W'({express_index, 1'(SIDE_EXP)}) :
      STREAM_W'({preempt_index, 1'(SIDE_PRE)});

  // Copies of preemptable frames between the arbiter and the end of the
  // frame register. A preemptable frame is taken only while they are below
  // the budget, because a taken frame stays in the police FIFO ahead of every
  // express frame that comes after it, and a broadcast costs the linker one
  // cycle per copy.
  localparam int PreemptCopyBudget = 16;
  localparam int CopyCountW = $clog2(PreemptCopyBudget + NUM_PORTS + 1);
  localparam int DestCountW = $clog2(NUM_PORTS + 1);

  function automatic logic [DestCountW-1:0] copies_of(input logic [NUM_PORTS-1:0] dest);
    logic [DestCountW-1:0] count;
    count = '0;
    for (int p = 0; p < NUM_PORTS; p++) count = count + DestCountW'(dest[p]);
    return count;
  endfunction

  logic [CopyCountW-1:0] preempt_copies_q;
  logic preempt_taken;
  logic preempt_left;
  logic frame_leave;
  logic frame_valid_q;

  assign preempt_open  = preempt_copies_q < CopyCountW'(PreemptCopyBudget);
  assign preempt_taken = admit && !express_valid;
  assign preempt_left  = frame_leave && frame_res.stream[0] == 1'(SIDE_PRE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_copies_q <= '0;
    end else begin
      preempt_copies_q <= preempt_copies_q +
          (preempt_taken ? CopyCountW'(copies_of(grant_head.dest)) : '0) -
          (preempt_left ? CopyCountW'(copies_of(frame_res.dest)) : '0);
    end
  end

  assign take = admit ? grant : '0;

  // Policing. A frame is taken only when the police FIFO has room for it,
  // so the fixed policing pipeline never has to stop. The FIFO holds the end
  // record and the slot of the result, which stays in the context RAM.
  localparam int PoliceW = $bits(bj_end_t) + SlotAddrW;

  logic police_in_ready;
  logic police_valid;
  logic verdict_valid;
  logic verdict_in_ready;
  logic [PoliceCountW-1:0] police_count;
  logic [PoliceCountW-1:0] verdict_count;
  bj_end_t police_end;
  bj_drop_e police_drop;
  logic [$bits(bj_drop_e)-1:0] police_drop_bits;
  logic police_yellow;

  assign admit = grant_valid && police_in_ready && !pol_hold_i;

  always_comb begin
    pol_req_o             = '0;
    pol_req_o.psfp        = grant_head.psfp;
    pol_req_o.filter      = grant_head.filter;
    pol_req_o.sgate       = grant_head.sgate;
    pol_req_o.meter_en    = grant_head.meter_en;
    pol_req_o.meter       = grant_head.meter;
    pol_req_o.max_sdu     = grant_head.max_sdu;
    pol_req_o.dei         = grant_head.dei;
    pol_req_o.gate_closed = grant_head.drop == DROP_STREAM_GATE;
    pol_req_o.early_drop  = grant_end.err != RXERR_NONE ||
        grant_head.drop inside {DROP_VLAN, DROP_NO_DEST} ||
        grant_head.drop == DROP_NONE && grant_head.dest == '0;
    pol_req_o.len         = grant_end.len;
  end

  assign pol_valid_o = admit;

  bj_fifo #(
      .WIDTH(PoliceW),
      .DEPTH(PoliceDepth)
  ) u_police_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (admit),
      .in_ready_o (police_in_ready),
      .in_data_i  ({grant_end, grant_slot}),
      .out_valid_o(police_valid),
      .out_ready_i(police_pop),
      .out_data_o ({police_end, police_slot}),
      .count_o    (police_count)
  );

  bj_fifo #(
      .WIDTH($bits(bj_drop_e) + 1),
      .DEPTH(PoliceDepth)
  ) u_verdict_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (pol_valid_i),
      .in_ready_o (verdict_in_ready),
      .in_data_i  ({pol_yellow_i, pol_drop_i}),
      .out_valid_o(verdict_valid),
      .out_ready_i(police_pop),
      .out_data_o ({police_yellow, police_drop_bits}),
      .count_o    (verdict_count)
  );

  assign police_drop = bj_drop_e'(police_drop_bits);

  // Frame register
  bj_end_t frame_end_q;
  bj_drop_e frame_police_q;
  logic frame_yellow_q;
  bj_drop_e frame_cause;
  bj_disc_req_t frame_disc;

  assign advance = !frame_valid_q || frame_leave;
  assign police_pop = advance && police_valid && verdict_valid;

  // Policing fields were used on the way in
  logic unused_res;
  assign unused_res = ^{frame_res.psfp, frame_res.filter, frame_res.sgate,
                        frame_res.meter_en, frame_res.meter, frame_res.max_sdu,
                        frame_res.dei};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_valid_q <= 1'b0;
    end else if (advance) begin
      frame_valid_q <= police_valid && verdict_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (police_pop) begin
      frame_end_q <= police_end;
      frame_police_q <= police_drop;
      frame_yellow_q <= police_yellow;
    end
  end

  // Outcome of the frame
  always_comb begin
    if (frame_end_q.err != RXERR_NONE) begin
      frame_cause = DROP_RX_ERROR;
    end else if (frame_police_q != DROP_NONE) begin
      frame_cause = frame_police_q;
    end else if (frame_res.drop != DROP_NONE) begin
      frame_cause = frame_res.drop;
    end else if (frame_res.dest == '0) begin
      frame_cause = DROP_NO_DEST;
    end else begin
      frame_cause = DROP_NONE;
    end
  end

  always_comb begin
    frame_disc        = '0;
    frame_disc.cell0  = frame_end_q.cell0;
    frame_disc.cell1  = frame_end_q.cell1;
    frame_disc.cell2  = frame_end_q.cell2;
    frame_disc.cells  = frame_end_q.cells;
    frame_disc.stream = frame_res.stream;
    frame_disc.aclass = frame_res.aclass;
  end

  // Enqueue request; a cut-through enqueue goes first
  bj_enq_req_t normal_req;

  always_comb begin
    normal_req = '0;
    normal_req.desc.head   = frame_end_q.cell0;
    normal_req.desc.second = frame_end_q.cell1;
    normal_req.desc.len    = frame_end_q.len;
    normal_req.desc.cells  = frame_end_q.cells;
    normal_req.desc.stream = frame_res.stream;
    normal_req.desc.tag    = frame_res.tag;
    normal_req.desc.qclass = frame_res.qclass;
    normal_req.desc.aclass = frame_res.aclass;
    normal_req.desc.vid    = frame_res.vid;
    normal_req.desc.pcp    = frame_res.pcp;
    normal_req.desc.reason = frame_res.reason;
    normal_req.desc.cut    = frame_res.cut;
    normal_req.desc.ts_req = frame_res.ts_req;
    normal_req.desc.ts_tag = frame_res.ts_tag;
    normal_req.desc.yellow = frame_yellow_q;
    normal_req.dest        = frame_res.dest;
    normal_req.edit        = frame_res.edit;
  end

  assign enq_req_o = cut ? cut_req : normal_req;

  // Discard FIFO
  logic disc_push;
  logic disc_in_ready;
  bj_disc_req_t disc_in;
  logic [DiscCountW-1:0] disc_count;
  logic [DiscCountW-1:0] disc_free;

  assign disc_free = DiscCountW'(DiscDepth) - disc_count;

  // Answer of the queue manager
  logic answer_due_q;
  logic answer_cut_q;
  bj_stream_t answer_stream_q;
  logic frame_discard;
  logic cut_end;
  logic cut_learn;
  bj_disc_req_t answer_disc_q;
  logic answer;
  logic refused;

  // A refusal needs a discard slot in the cycle it comes back
  assign normal_valid = frame_valid_q && !frame_res.cut && frame_cause == DROP_NONE &&
      disc_free > DiscCountW'(answer_due_q);
  assign enq_valid_o = cut || normal_valid;
  assign enq_fire = enq_valid_o && enq_ready_i;

  // A stored frame offered and not taken must stay on the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_due_q  <= 1'b0;
      answer_cut_q  <= 1'b0;
      normal_hold_q <= 1'b0;
    end else begin
      answer_due_q  <= enq_fire;
      answer_cut_q  <= cut && enq_ready_i;
      normal_hold_q <= normal_valid && !cut && !enq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      answer_disc_q   <= frame_disc;
      answer_stream_q <= enq_req_o.desc.stream;
    end
  end

  // Whether a cut-through frame had a copy accepted, per context. A context
  // has at most one cut-through frame in commit, because a frame cuts through
  // only with none pending before it.
  logic [NUM_STREAMS-1:0] cut_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cut_sent_q <= '0;
    end else if (answer && answer_cut_q) begin
      cut_sent_q[answer_stream_q] <= !refused;
    end
  end

  // Learning waits for the answer, so a frame refused everywhere learns nothing
  logic answer_learn_q;
  bj_learn_req_t answer_learn_req_q;
  logic learn_valid_q;
  bj_learn_req_t learn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_learn_q <= 1'b0;
      learn_valid_q  <= 1'b0;
    end else begin
      if (enq_fire) answer_learn_q <= frame_res.learn && !cut;
      learn_valid_q <= (answer && !refused && answer_learn_q) || cut_learn;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_fire) begin
      answer_learn_req_q.fid  <= frame_res.fid;
      answer_learn_req_q.mac  <= frame_res.sa;
      answer_learn_req_q.port <= port_of(frame_res.stream);
    end
    if (cut_learn) begin
      learn_q.fid  <= frame_res.fid;
      learn_q.mac  <= frame_res.sa;
      learn_q.port <= port_of(frame_res.stream);
    end else begin
      learn_q <= answer_learn_req_q;
    end
  end

  assign learn_valid_o = learn_valid_q;
  assign learn_o = learn_q;

  assign answer  = answer_due_q && enq_rsp_valid_i;
  assign refused = answer && enq_rsp_accept_i == '0;

  // Discards wait while an answer is due, to keep one outcome per cycle. The
  // end of a cut-through frame leaves the same way, and its cells are
  // discarded only when no copy was accepted.
  assign frame_discard = frame_valid_q && (frame_cause != DROP_NONE || frame_res.cut) &&
      !answer_due_q && !cut_wait && disc_in_ready;
  assign cut_end = frame_discard && frame_res.cut;
  assign cut_learn = cut_end && cut_sent_q[frame_res.stream] && frame_cause == DROP_NONE &&
      frame_res.learn;
  assign frame_leave = frame_discard || (enq_fire && !cut);

  assign disc_push = (frame_discard && !(cut_end && cut_sent_q[frame_res.stream])) ||
      (refused && !answer_cut_q);
  assign disc_in = frame_discard ? frame_disc : answer_disc_q;

  bj_fifo #(
      .WIDTH($bits(bj_disc_req_t)),
      .DEPTH(DiscDepth)
  ) u_disc_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (disc_push),
      .in_ready_o (disc_in_ready),
      .in_data_i  (disc_in),
      .out_valid_o(disc_valid_o),
      .out_ready_i(disc_ready_i),
      .out_data_o (disc_req_o),
      .count_o    (disc_count)
  );

  // Outcomes. A cut-through frame is counted at its answer and retired at
  // its end record.
  logic outcome;
  logic retire_any;
  bj_stream_t outcome_stream;
  bj_commit_stat_t outcome_stat;
  logic [NUM_STREAMS-1:0] retire_q;
  bj_commit_stat_t stat_q;

  assign outcome = (frame_discard && !cut_end) || answer;
  assign retire_any = frame_discard || (answer && !answer_cut_q);
  assign outcome_stream = frame_discard ? frame_res.stream : answer_stream_q;

  always_comb begin
    outcome_stat.valid = outcome;
    outcome_stat.enqueued = answer && !refused;
    if (frame_discard) begin
      outcome_stat.drop = frame_cause;
    end else if (refused) begin
      outcome_stat.drop = DROP_QUEUE;
    end else begin
      outcome_stat.drop = DROP_NONE;
    end
  end

  // A stored frame with an accepted copy stays pending until the queue
  // manager has linked its last copy. A cut-through frame of the same
  // context would otherwise overtake it.
  logic settle_any;

  assign settle_any = frame_discard || (refused && !answer_cut_q);

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_retire
    assign retire[s] = retire_any && outcome_stream == bj_stream_t'(s);
    assign settle[s] = settle_any && outcome_stream == bj_stream_t'(s);
    assign linked[s] = link_done_i && link_stream_i == bj_stream_t'(s);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_q <= '0;
      stat_q   <= '0;
    end else begin
      retire_q <= retire;
      stat_q   <= outcome_stat;
    end
  end

  assign retire_o = retire_q;
  assign stat_o   = stat_q;

  // Checks
  `BJ_ASSERT(EnqValidHeld, enq_valid_o && !enq_ready_i |=> enq_valid_o)
  `BJ_ASSERT(EnqReqStable, enq_valid_o && !enq_ready_i |=> $stable(enq_req_o))
  `BJ_ASSERT(AnswerAfterEnqueue, enq_rsp_valid_i == answer_due_q)
  `BJ_ASSERT(RefusalHasRoom, refused && !answer_cut_q |-> disc_in_ready)
  `BJ_ASSERT(OneOutcome, !(frame_discard && answer))
  `BJ_ASSERT(CutNotWithHeldEnqueue, cut |-> !normal_hold_q)
  `BJ_ASSERT(CutAnsweredBeforeEnd, frame_valid_q && frame_res.cut |-> !answer_cut_q ||
                                   answer_stream_q != frame_res.stream)
  `BJ_ASSERT(DiscValidHeld, disc_valid_o && !disc_ready_i |=> disc_valid_o)
  `BJ_ASSERT(DiscReqStable, disc_valid_o && !disc_ready_i |=> $stable(disc_req_o))
  `BJ_ASSERT(RetireOneHot, $onehot0(retire_o))
  `BJ_ASSERT(FrameTagsPair, frame_valid_q |-> frame_end_q.tag == frame_res.tag)
  `BJ_ASSERT(GrantIndexMatches, grant_valid |-> grant[grant_index])
  `BJ_ASSERT(GrantOneHot, $onehot0(grant))
  `BJ_ASSERT(ExpressFirst, (express_ready != '0) |-> grant_index[0] == 1'(SIDE_EXP))
  `BJ_ASSERT(PreemptWithinBudget, preempt_taken |-> preempt_copies_q <
                                  CopyCountW'(PreemptCopyBudget))
  `BJ_ASSERT(PreemptCopiesNotNegative, preempt_left |->
                                       preempt_copies_q >= CopyCountW'(copies_of(frame_res.dest)))
  `BJ_ASSERT(SlotMatchesContext, admit |-> 32'(grant_slot) / COMMIT_DEPTH == 32'(grant_index))
  `BJ_ASSERT(VerdictHasFrame, pol_valid_i |-> verdict_in_ready && verdict_count < police_count)
  `BJ_ASSERT(VerdictNotAhead, verdict_valid |-> police_valid)
  `BJ_ASSERT_KNOWN(EnqValidKnown, enq_valid_o)
  `BJ_ASSERT_KNOWN(DiscValidKnown, disc_valid_o)
  `BJ_ASSERT_KNOWN(RetireKnown, retire_o)

endmodule
