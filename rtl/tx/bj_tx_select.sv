// Transmission selection of one port. Each side picks the highest class whose
// front entry is staged, mapped to that side, open at its gate and allowed by
// the shaper and length-aware gating, and only while the adapter shows the side
// open. The preemptable side also waits out the hold request. While preemption
// is inactive the two sides take turns on the wire as one transmitter, and the
// preemptable side yields to express frames that can go. A selected frame's
// first beat is checked again at the MAC, where it waits while its gate is
// closed, while a hold is requested (preemptable side) or while length-aware
// gating applies and the frame does not fit. Up to the 4 cycles after
// selection that the check allows for, the selection's fit stands, and after
// that the side's own check of its frame.

`include "bj_assert.svh"

module bj_tx_select
  import bj_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_done_i,
    input  logic      [NUM_CLASSES-1:0] preempt_i,
    input  logic                        preempt_active_i,
    // Gate state, shaper credit and length-aware gating per class
    input  logic      [NUM_CLASSES-1:0] gate_open_i,
    input  logic      [NUM_CLASSES-1:0] fresh_i,
    input  logic      [NUM_CLASSES-1:0] fit_i,
    input  logic      [  NUM_SIDES-1:0] side_fit_i,
    input  logic      [NUM_CLASSES-1:0] credit_ok_i,
    // Software hold, registered here, and the schedule's hold
    input  logic                        sw_hold_i,
    input  logic                        sched_hold_i,
    output logic                        hold_req_o,
    input  logic      [NUM_CLASSES-1:0] staged_i,
    input  logic      [  NUM_SIDES-1:0] busy_i,
    input  bj_class_t [  NUM_SIDES-1:0] busy_class_i,
    input  logic      [  NUM_SIDES-1:0] wire_i,
    input  logic                        exp_unsent_i,
    input  logic      [  NUM_SIDES-1:0] open_i,
    input  logic      [  NUM_SIDES-1:0] prev_i,
    input  bj_class_t [  NUM_SIDES-1:0] prev_class_i,
    output logic      [  NUM_SIDES-1:0] start_o,
    output bj_class_t [  NUM_SIDES-1:0] start_class_o,
    output logic                        exp_eligible_o,
    output logic      [  NUM_SIDES-1:0] first_block_o
);

  logic sw_hold_q;
  logic active_q;
  logic hold_req;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] ready;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] clear;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] eligible;
  logic [NUM_SIDES-1:0] stop;
  logic exp_clear;
  logic exp_going;
  logic [NUM_SIDES-1:0] side_open;
  logic [NUM_SIDES-1:0] lag_off;
  logic [NUM_SIDES-1:0] fit_q;
  logic [NUM_SIDES-1:0][2:0] age_q;
  logic [NUM_SIDES-1:0] late;
  logic [NUM_SIDES-1:0] fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_hold_q <= 1'b0;
      active_q  <= 1'b0;
    end else begin
      sw_hold_q <= sw_hold_i;
      active_q  <= preempt_active_i;
    end
  end

  // The schedule's hold edges are exact, so it joins after the register
  assign hold_req = sw_hold_q || sched_hold_i;
  assign hold_req_o = hold_req;

  // Length-aware gating always applies to express frames, and to preemptable
  // ones while preemption is inactive
  assign lag_off[SIDE_EXP] = 1'b0;
  assign lag_off[SIDE_PRE] = active_q;

  // Readiness in every respect the other side can't change, clear of the
  // other side's classes, then eligibility
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        ready[s][c] = init_done_i && staged_i[c] && gate_open_i[c] && fresh_i[c]
            && credit_ok_i[c] && (fit_i[c] || lag_off[s]) && (32'(preempt_i[c]) == s);
        clear[s][c] = ready[s][c]
            && !(busy_i[1-s] && busy_class_i[1-s] == CLASS_W'(c))
            && !(prev_i[1-s] && prev_class_i[1-s] == CLASS_W'(c));
        eligible[s][c] = clear[s][c] && open_i[s] && (active_q || !wire_i[1-s]);
      end
    end
  end

  // While the port is one transmitter, express goes first when it can go: an
  // express side that can select a frame, or an express frame selected and
  // not yet offered whose first beat nothing blocks. An express frame that is
  // kept back lets the preemptable side use the wire. The test of a frame to
  // select leaves out the preemptable frame on the wire, so that the
  // preemptable side does not select again on its own last beat and keep the
  // express frame out for its whole backlog.
  assign exp_clear = |clear[SIDE_EXP];
  assign exp_going = exp_unsent_i && !stop[SIDE_EXP];

  assign side_open[SIDE_EXP] = open_i[SIDE_EXP];
  assign side_open[SIDE_PRE] = open_i[SIDE_PRE] && !hold_req
      && (active_q || !((open_i[SIDE_EXP] && exp_clear) || exp_going));

  // Strict priority, class 7 first
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      start_o[s] = 1'b0;
      start_class_o[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[s][c] && side_open[s]) begin
          start_o[s] = 1'b1;
          start_class_o[s] = CLASS_W'(c);
        end
      end
    end
  end

  // An express frame counts as eligible only once the side is idle
  assign exp_eligible_o = |eligible[SIDE_EXP] && !busy_i[SIDE_EXP];

  // First beat check. The class's fit already describes the next front entry
  // by the time the first beat is ready, so the selection's fit is kept. The
  // side's check of its own frame is valid from the fourth cycle after
  // selection, with the time to close of three cycles before, and takes over
  // from the fifth.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q <= '0;
      age_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start_o[s]) begin
          fit_q[s] <= fit_i[start_class_o[s]];
          age_q[s] <= 3'd1;
        end else if (!late[s]) begin
          age_q[s] <= age_q[s] + 3'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_fits
    assign late[s] = age_q[s] > 3'd4;
    assign fits[s] = late[s] ? side_fit_i[s] : fit_q[s];
  end

  assign stop[SIDE_EXP] = !gate_open_i[busy_class_i[SIDE_EXP]] || !fits[SIDE_EXP];
  assign stop[SIDE_PRE] = hold_req || !gate_open_i[busy_class_i[SIDE_PRE]]
      || !(fits[SIDE_PRE] || active_q);

  // One transmitter: a first beat waits while the other side is on the wire,
  // and a preemptable one also while express goes first. A busy express side
  // opens only on its last beat, so the idle test stands for it here.
  assign first_block_o[SIDE_EXP] = stop[SIDE_EXP] || (!active_q && wire_i[SIDE_PRE]);
  assign first_block_o[SIDE_PRE] = stop[SIDE_PRE] || (!active_q
      && (wire_i[SIDE_EXP] || exp_going || (!busy_i[SIDE_EXP] && exp_clear)));

  `BJ_ASSERT(SelAgeSaturates, age_q[SIDE_EXP] <= 3'd5 && age_q[SIDE_PRE] <= 3'd5)
  `BJ_ASSERT(SelNoPreStartUnderHold, start_o[SIDE_PRE] |-> !hold_req)
  `BJ_ASSERT(SelStartOpen, (start_o & ~open_i) == '0)
  `BJ_ASSERT(SelOneTransmitter, !active_q |-> !(start_o[SIDE_EXP] && start_o[SIDE_PRE]))
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_check
    `BJ_ASSERT(SelStartStaged, start_o[s] |-> staged_i[start_class_o[s]])
    `BJ_ASSERT(SelStartSide, start_o[s] |-> 32'(preempt_i[start_class_o[s]]) == s)
    `BJ_ASSERT(SelStartGateOpen, start_o[s] |-> gate_open_i[start_class_o[s]])
    `BJ_ASSERT(SelStartCredit, start_o[s] |-> credit_ok_i[start_class_o[s]])
    `BJ_ASSERT(SelStartFits, start_o[s] && !lag_off[s] |-> fit_i[start_class_o[s]])
    `BJ_ASSERT(SelAloneWhenInactive, start_o[s] && !active_q |-> !wire_i[1-s])
    `BJ_ASSERT(SelFirstAloneWhenInactive, !active_q && wire_i[1-s] |-> first_block_o[s])
  end
  `BJ_ASSERT(SelPreYieldsWhenInactive, start_o[SIDE_PRE] && !active_q
                                       |-> !exp_going && !(open_i[SIDE_EXP] && exp_clear))
  `BJ_ASSERT(SelPreFirstYields,
             !active_q && ((start_o[SIDE_EXP] && !busy_i[SIDE_EXP]) || exp_going)
             |-> first_block_o[SIDE_PRE])
  `BJ_ASSERT(
      SelStartsDiffer,
      !(start_o[SIDE_EXP] && start_o[SIDE_PRE] && start_class_o[SIDE_EXP] == start_class_o[SIDE_PRE]))
  `BJ_ASSERT_KNOWN(SelStartKnown, start_o)

endmodule
