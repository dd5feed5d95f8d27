// Transmission selection of one port. Each side picks the highest class whose
// front entry is staged, mapped to that side and allowed by the eligibility
// mask, and only while the side is open, which is idle or down to the last
// beat of its frame. The preemptable side also waits out
// the hold request. A class whose previous frame is still on the other side
// waits for it, so a status change never reorders a class.

`include "bj_assert.svh"

module bj_tx_select
  import bj_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_done_i,
    input  logic      [NUM_CLASSES-1:0] preempt_i,
    input  logic      [NUM_CLASSES-1:0] allow_i,
    input  logic                        hold_i,
    output logic                        hold_q_o,
    input  logic      [NUM_CLASSES-1:0] staged_i,
    input  logic      [  NUM_SIDES-1:0] busy_i,
    input  bj_class_t [  NUM_SIDES-1:0] busy_class_i,
    input  logic      [  NUM_SIDES-1:0] open_i,
    input  logic      [  NUM_SIDES-1:0] prev_i,
    input  bj_class_t [  NUM_SIDES-1:0] prev_class_i,
    output logic      [  NUM_SIDES-1:0] start_o,
    output bj_class_t [  NUM_SIDES-1:0] start_class_o,
    output logic                        exp_eligible_o
);

  logic hold_q;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] eligible;
  logic [NUM_SIDES-1:0] side_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= hold_i;
  end

  assign hold_q_o = hold_q;
  assign side_open[SIDE_EXP] = open_i[SIDE_EXP];
  assign side_open[SIDE_PRE] = open_i[SIDE_PRE] && !hold_q;

  // Eligibility per side and class
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        eligible[s][c] = init_done_i && staged_i[c] && allow_i[c]
            && (32'(preempt_i[c]) == s) && open_i[s]
            && !(busy_i[1-s] && busy_class_i[1-s] == CLASS_W'(c))
            && !(prev_i[1-s] && prev_class_i[1-s] == CLASS_W'(c));
      end
    end
  end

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

  `BJ_ASSERT(SelNoPreStartUnderHold, start_o[SIDE_PRE] |-> !hold_q)
  `BJ_ASSERT(SelStartOpen, (start_o & ~open_i) == '0)
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_check
    `BJ_ASSERT(SelStartStaged, start_o[s] |-> staged_i[start_class_o[s]])
    `BJ_ASSERT(SelStartSide, start_o[s] |-> 32'(preempt_i[start_class_o[s]]) == s)
  end
  `BJ_ASSERT(
      SelStartsDiffer,
      !(start_o[SIDE_EXP] && start_o[SIDE_PRE] && start_class_o[SIDE_EXP] == start_class_o[SIDE_PRE]))
  `BJ_ASSERT_KNOWN(SelStartKnown, start_o)

endmodule
