// Transmission selection of one port. Each side picks the highest class whose
// head is present, staged, mapped to that side and allowed by the eligibility
// mask, and only while the side is idle. The preemptable side also waits out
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
    input  logic      [NUM_CLASSES-1:0] head_valid_i,
    input  logic      [NUM_CLASSES-1:0] staged_i,
    input  logic      [  NUM_SIDES-1:0] busy_i,
    input  bj_class_t [  NUM_SIDES-1:0] busy_class_i,
    output logic      [  NUM_SIDES-1:0] start_o,
    output bj_class_t [  NUM_SIDES-1:0] start_class_o,
    output logic      [NUM_CLASSES-1:0] pop_o,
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
  assign side_open[SIDE_EXP] = !busy_i[SIDE_EXP];
  assign side_open[SIDE_PRE] = !busy_i[SIDE_PRE] && !hold_q;

  // Eligibility per side and class
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        eligible[s][c] = init_done_i && head_valid_i[c] && staged_i[c] && allow_i[c]
            && (32'(preempt_i[c]) == s) && !busy_i[s]
            && !(busy_i[1-s] && busy_class_i[1-s] == CLASS_W'(c));
      end
    end
  end

  // Strict priority, class 7 first
  always_comb begin
    pop_o = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      start_o[s] = 1'b0;
      start_class_o[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (eligible[s][c] && side_open[s]) begin
          start_o[s] = 1'b1;
          start_class_o[s] = CLASS_W'(c);
        end
      end
      if (start_o[s]) pop_o[start_class_o[s]] = 1'b1;
    end
  end

  assign exp_eligible_o = |eligible[SIDE_EXP];

  `BJ_ASSERT(SelNoPreStartUnderHold, start_o[SIDE_PRE] |-> !hold_q)
  `BJ_ASSERT(SelOnePopPerSide, $countones(pop_o) == 32'($countones(start_o)))
  `BJ_ASSERT(SelPopHasHead, (pop_o & ~head_valid_i) == '0)
  `BJ_ASSERT(SelPopStaged, (pop_o & ~staged_i) == '0)
  `BJ_ASSERT(SelStartIdle, (start_o & busy_i) == '0)
  `BJ_ASSERT_KNOWN(SelPopKnown, pop_o)

endmodule
