// Cut-through decision of commit. A forwarding result is registered with the
// conditions that follow from the result, the configuration and the gate
// times, and in the next cycle the conditions that change from cycle to
// cycle decide whether it cuts through. That cycle is also the enqueue
// handshake, because the queue manager always takes a cut-through request,
// and the claims go out with its answer one cycle later.

`include "bj_assert.svh"

module bj_commit_ct
  import bj_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Configuration and gate times of the network ports
    input  logic           [NUM_NET_PORTS-1:0]                    ct_enable_i,
    input  logic           [NUM_NET_PORTS-1:0][  NUM_CLASSES-1:0] preempt_i,
    input  bj_speed_e      [NUM_NET_PORTS-1:0]                    speed_i,
    input  logic           [NUM_NET_PORTS-1:0][NUM_CLASSES-1:0][TTC_W-1:0] ttc_i,
    input  logic           [NUM_NET_PORTS-1:0]                    ct_idle_i,
    // Filters and gates that can still discard a frame at its end record
    input  logic           [  NUM_FILTERS-1:0]                    psfp_filter_hold_i,
    input  logic           [   NUM_SGATES-1:0]                    psfp_gate_hold_i,
    // Head cells of the express headers, in the order of their results
    input  logic           [NUM_NET_PORTS-1:0]                    hdr_take_i,
    input  bj_cell_t       [NUM_NET_PORTS-1:0]                    hdr_head_i,
    // Progress of every express receive context
    input  bj_ct_count_t   [NUM_NET_PORTS-1:0]                    ct_count_i,
    // Results in, and out to the context FIFOs one cycle later
    input  logic                                                  res_valid_i,
    input  bj_fwd_res_t                                           res_i,
    output logic                                                  res_valid_o,
    output bj_fwd_res_t                                           res_o,
    input  logic           [  NUM_STREAMS-1:0][ COMMIT_CNT_W-1:0] pending_i,
    // Enqueue port, shared with stored frames
    input  logic                                                  enq_ready_i,
    input  logic                                                  enq_hold_i,
    input  logic                                                  enq_fire_i,
    input  logic           [    NUM_PORTS-1:0]                    enq_dest_i,
    input  bj_class_t                                             enq_class_i,
    output logic                                                  cut_o,
    output bj_enq_req_t                                           cut_req_o,
    output logic                                                  cut_wait_o,
    input  logic           [    NUM_PORTS-1:0]                    enq_rsp_accept_i,
    output bj_ct_claim_t   [NUM_NET_PORTS-1:0]                    ct_claim_o,
    output logic                                                  ct_late_o
);

  localparam int HeadDepth = COMMIT_DEPTH;
  localparam int HeadCountW = $clog2(HeadDepth + 1);
  localparam int GuardCycles = 16;
  localparam int GuardW = $clog2(GuardCycles + 1);
  localparam int MarginNs = 128;
  localparam int NetW = $clog2(NUM_NET_PORTS);

  // Wire time of a 9,216-octet frame plus the margin, per egress speed
  function automatic logic [TTC_W-1:0] ttc_needed(input bj_speed_e speed);
    case (speed)
      SPEED_1G: return TTC_W'(73_888 + MarginNs);
      SPEED_2G5: return TTC_W'(29_556 + MarginNs);
      SPEED_10G: return TTC_W'(7_389 + MarginNs);
      default: return TTC_W'(2_956 + MarginNs);
    endcase
  endfunction

  // Head cells
  logic [NUM_NET_PORTS-1:0] head_pop;
  logic [NUM_NET_PORTS-1:0] head_valid;
  logic [NUM_NET_PORTS-1:0] head_in_ready;
  bj_cell_t [NUM_NET_PORTS-1:0] head_cell;
  logic [NUM_NET_PORTS-1:0][HeadCountW-1:0] head_count;

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_head
    assign head_pop[p] = res_valid_i && res_i.stream == stream_of(p, SIDE_EXP);

    bj_fifo #(
        .WIDTH($bits(bj_cell_t)),
        .DEPTH(HeadDepth)
    ) u_head_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (hdr_take_i[p]),
        .in_ready_o (head_in_ready[p]),
        .in_data_i  (hdr_head_i[p]),
        .out_valid_o(head_valid[p]),
        .out_ready_i(head_pop[p]),
        .out_data_o (head_cell[p]),
        .count_o    (head_count[p])
    );
  end

  // Conditions of the result alone
  logic [PORT_W-1:0] ingress;
  logic from_express;
  logic [NUM_NET_PORTS-1:0] port_ok;
  logic psfp_hold;
  logic static_ok;
  bj_cell_t head;

  assign ingress = port_of(res_i.stream);
  assign from_express = ingress < PORT_W'(NUM_NET_PORTS) && res_i.stream[0] == 1'(SIDE_EXP);

  always_comb begin
    head = '0;
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      if (head_pop[p]) head = head_cell[p];
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      port_ok[p] = !res_i.dest[p] ||
          (ct_enable_i[p] && !preempt_i[p][res_i.qclass] && speed_i[p] <= speed_i[ingress[NetW-1:0]] &&
           ttc_i[p][res_i.qclass] >= ttc_needed(speed_i[p]));
    end
  end

  assign psfp_hold = res_i.psfp &&
      (psfp_filter_hold_i[res_i.filter] || psfp_gate_hold_i[res_i.sgate]);

  assign static_ok = from_express && ct_enable_i[ingress[NetW-1:0]] && res_i.drop == DROP_NONE &&
      res_i.dest != '0 && !res_i.dest[MGMT_PORT] && !res_i.meter_en && !psfp_hold && &port_ok;

  // Candidate register
  logic cand_valid_q;
  logic cand_ok_q;
  bj_fwd_res_t cand_res_q;
  bj_cell_t cand_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_ok_q    <= 1'b0;
    end else begin
      cand_valid_q <= res_valid_i;
      cand_ok_q    <= res_valid_i && static_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_valid_i) begin
      cand_res_q  <= res_i;
      cand_head_q <= head;
    end
  end

  // Express sides enqueued to recently, which ct_idle does not show yet. A
  // copy of a preemptable class at that port never touches the express side.
  logic [NUM_NET_PORTS-1:0][GuardW-1:0] guard_q;
  logic [NUM_NET_PORTS-1:0] guard_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      guard_q <= '0;
    end else begin
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        if (enq_fire_i && enq_dest_i[p] && !preempt_i[p][enq_class_i]) begin
          guard_q[p] <= GuardW'(GuardCycles);
        end else if (guard_q[p] != '0) begin
          guard_q[p] <= guard_q[p] - 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_guard
    assign guard_clear[p] = guard_q[p] == '0;
  end

  // Frames whose ring no longer holds beat 0. The record shows this frame
  // when its tag matches; a record that has moved on to the next frame
  // means the frame has ended and is read from the banks.
  logic [NetW-1:0] cand_ingress;
  logic [NUM_NET_PORTS-1:0] port_late;
  logic late;

  assign cand_ingress = cand_res_q.stream[NetW:1];

  always_comb begin
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      port_late[p] = ct_count_i[p].active && ct_count_i[p].tag == cand_res_q.tag &&
          32'(ct_count_i[p].beats) > CT_CLAIM_MAX_BEATS;
    end
  end

  assign late = port_late[cand_ingress];

  // Decision. It does not look at the queue manager's ready, which keeps
  // that signal out of the enqueue request's select. A cut-through request
  // that is not taken (only before the queue manager's init) waits in a
  // register, and meanwhile nothing else is enqueued, so its egress sides
  // stay idle.
  logic idle_ok;
  logic pending_ok;
  logic cut_ok;
  logic cut_new;
  logic late_q;
  logic wait_q;
  bj_enq_req_t new_req;
  bj_enq_req_t wait_req_q;
  bj_ct_claim_t new_claim;
  bj_ct_claim_t wait_claim_q;

  assign idle_ok = (cand_res_q.dest[NUM_NET_PORTS-1:0] & ~(ct_idle_i & guard_clear)) == '0;
  assign pending_ok = pending_i[cand_res_q.stream] == '0;
  assign cut_ok = cand_ok_q && idle_ok && pending_ok && !enq_hold_i && !wait_q;
  assign cut_new = cut_ok && !late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_q <= 1'b0;
    end else begin
      late_q <= cut_ok && late;
    end
  end

  assign ct_late_o = late_q;

  always_comb begin
    new_req             = '0;
    new_req.desc.head   = cand_head_q;
    new_req.desc.stream = cand_res_q.stream;
    new_req.desc.tag    = cand_res_q.tag;
    new_req.desc.qclass = cand_res_q.qclass;
    new_req.desc.aclass = cand_res_q.aclass;
    new_req.desc.vid    = cand_res_q.vid;
    new_req.desc.pcp    = cand_res_q.pcp;
    new_req.desc.reason = cand_res_q.reason;
    new_req.desc.cut    = 1'b1;
    new_req.desc.ts_req = cand_res_q.ts_req;
    new_req.desc.ts_tag = cand_res_q.ts_tag;
    new_req.dest        = cand_res_q.dest;
    new_req.edit        = cand_res_q.edit;
  end

  always_comb begin
    new_claim.valid   = 1'b1;
    new_claim.ingress = port_of(cand_res_q.stream);
    new_claim.tag     = cand_res_q.tag;
    new_claim.max_sdu = cand_res_q.max_sdu;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
    end else begin
      wait_q <= cut_o && !enq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_new) begin
      wait_req_q   <= new_req;
      wait_claim_q <= new_claim;
    end
  end

  assign cut_o = cut_new || wait_q;
  assign cut_req_o = wait_q ? wait_req_q : new_req;
  assign cut_wait_o = wait_q;

  always_comb begin
    res_o     = cand_res_q;
    res_o.cut = cut_new;
  end

  assign res_valid_o = cand_valid_q;

  // Claims, with the answer
  logic answer_q;
  bj_ct_claim_t claim_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= cut_o && enq_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cut_o && enq_ready_i) claim_q <= wait_q ? wait_claim_q : new_claim;
  end

  always_comb begin
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      ct_claim_o[p] = claim_q;
      ct_claim_o[p].valid = answer_q && enq_rsp_accept_i[p];
    end
  end

  `BJ_ASSERT(HeadFifoNoOverflow, (hdr_take_i & ~head_in_ready) == '0)
  `BJ_ASSERT(HeadBeforeResult, (head_pop & ~head_valid) == '0)

  // The receive credit bounds the headers of a context that have no result
  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_head_check
    `BJ_ASSERT(HeadsWithinCredit, 32'(head_count[p]) <= COMMIT_DEPTH)
  end
  `BJ_ASSERT(CutOnlyIdle, cut_new |-> (cand_res_q.dest[NUM_NET_PORTS-1:0] & ~ct_idle_i) == '0)
  `BJ_ASSERT(CutNetworkOnly, cut_o |-> !cut_req_o.dest[MGMT_PORT])
  `BJ_ASSERT(CutRingHoldsFirstBeat, cut_new |-> !port_late[cand_ingress])
  `BJ_ASSERT(CandFromNetwork, cand_ok_q |-> 32'(port_of(cand_res_q.stream)) < NUM_NET_PORTS)
  `BJ_ASSERT(WaitHoldsRequest, wait_q |-> !cut_new)
  `BJ_ASSERT(ClaimAfterCut, ct_claim_o[0].valid |-> answer_q)
  `BJ_ASSERT(NoCutBackToBack, cut_o && enq_ready_i |=> !cut_new ||
                              (cand_res_q.dest & $past(cut_req_o.dest)) == '0)
  `BJ_ASSERT_KNOWN(CutKnown, cut_o)
  `BJ_ASSERT_KNOWN(ResValidKnown, res_valid_o)

endmodule
