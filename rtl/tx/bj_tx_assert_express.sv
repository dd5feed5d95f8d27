// Express delay, hold and gate checks of one transmit port at its stream
// outputs, bound into bj_tx_port by testbenches.

`include "bj_assert.svh"

module bj_tx_assert_express
  import bj_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            exp_eligible_i,
    input logic          [  NUM_SIDES-1:0] start_i,
    input bj_class_t     [  NUM_SIDES-1:0] start_class_i,
    input bj_desc_t      [NUM_CLASSES-1:0] front_desc_i,
    input bj_desc_t      [  NUM_SIDES-1:0] side_desc_i,
    input logic          [  NUM_SIDES-1:0] tx_first_i,
    input logic                            hold_req_i,
    input logic                            preempt_active_i,
    input bj_port_gate_t                   port_gate_i,
    input bj_class_t     [  NUM_SIDES-1:0] busy_class_i,
    input logic          [  NUM_SIDES-1:0] tx_valid_i,
    input logic          [  NUM_SIDES-1:0] tx_ready_i,
    input bj_beat_t      [  NUM_SIDES-1:0] tx_beat_i
);

  localparam int Bound = 8;
  localparam int WaitW = 4;
  localparam int ReadyGap = 3;
  localparam int Recent = 12;

  // First beats as the MAC sees them: tvalid rising while no frame is open
  // on the side
  logic [NUM_SIDES-1:0] open_frame_q;
  logic [NUM_SIDES-1:0] shown_q;
  logic [NUM_SIDES-1:0] first_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_frame_q <= '0;
      shown_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        shown_q[s] <= tx_valid_i[s] && !tx_ready_i[s];
        if (tx_valid_i[s] && tx_ready_i[s]) open_frame_q[s] <= !tx_beat_i[s].last;
      end
    end
  end

  assign first_new = tx_valid_i & ~open_frame_q & ~shown_q;

  // Cycles from the first cycle of exp_eligible_i to the first beat. A
  // cut-through frame is left out, because its first beat also waits for
  // the lead of its ingress.
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;
  logic cut;

  assign wait_active = wait_active_q || exp_eligible_i;
  assign wait_cycles = wait_active_q ? wait_q : '0;
  assign cut = start_i[SIDE_EXP] ? front_desc_i[start_class_i[SIDE_EXP]].cut
      : side_desc_i[SIDE_EXP].cut;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_q <= '0;
    end else begin
      wait_active_q <= wait_active && !first_new[SIDE_EXP];
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
    end
  end

  `BJ_ASSERT(PortFirstSeen, tx_first_i == first_new)
  `BJ_ASSERT(PortExpressBound,
             wait_active && !first_new[SIDE_EXP] && !cut |-> wait_cycles < WaitW'(Bound))
  `BJ_ASSERT(PortExpressAfterEligible, first_new[SIDE_EXP] |-> wait_active_q)
  `BJ_ASSERT(PortNoPreFirstUnderHold, first_new[SIDE_PRE] |-> !hold_req_i)

  // Gate at the first beat, for a frame under length-aware gating that no
  // hold kept back, while the MAC takes every offered beat within ReadyGap
  // cycles and every open gate's time to close falls by at most
  // 4 ns a cycle. A preemptable frame counts only when preemption was
  // inactive through the last Recent cycles.
  logic [NUM_SIDES-1:0][Recent-1:0] low_past_q;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_q;
  logic [NUM_CLASSES-1:0] gate_open_q;
  logic [Recent-1:0] smooth_past_q;
  logic [Recent-1:0] active_past_q;
  logic hold_req_q;
  logic smooth;
  logic [NUM_SIDES-1:0] ready_kept;
  logic exp_gate_due;
  logic pre_gate_due;
  logic unused_hold;

  // The schedule's hold reaches the check through hold_req_i
  assign unused_hold = port_gate_i.hold;

  always_comb begin
    smooth = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (port_gate_i.open[c] != (port_gate_i.ttc[c] != '0)) smooth = 1'b0;
      if (gate_open_q[c] && {1'b0, ttc_q[c]} > {1'b0, port_gate_i.ttc[c]} + 33'd4) smooth = 1'b0;
    end
    for (int s = 0; s < NUM_SIDES; s++) begin
      ready_kept[s] = 1'b1;
      for (int i = 0; i + ReadyGap < Recent; i++) begin
        if (low_past_q[s][i+:ReadyGap+1] == '1) ready_kept[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_past_q <= '1;
      ttc_q <= '0;
      gate_open_q <= '0;
      smooth_past_q <= '0;
      active_past_q <= '1;
      hold_req_q <= 1'b1;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        low_past_q[s] <= {low_past_q[s][Recent-2:0], tx_valid_i[s] && !tx_ready_i[s]};
      end
      ttc_q <= port_gate_i.ttc;
      gate_open_q <= port_gate_i.open;
      smooth_past_q <= {smooth_past_q[Recent-2:0], smooth};
      active_past_q <= {active_past_q[Recent-2:0], preempt_active_i};
      hold_req_q <= hold_req_i;
    end
  end

  assign exp_gate_due = first_new[SIDE_EXP] && !side_desc_i[SIDE_EXP].cut
      && ready_kept[SIDE_EXP] && smooth_past_q == '1 && smooth;
  assign pre_gate_due = first_new[SIDE_PRE] && !hold_req_q && active_past_q == '0
      && !preempt_active_i && ready_kept[SIDE_PRE] && smooth_past_q == '1 && smooth;

  `BJ_ASSERT(PortExpressFirstOnOpenGate, exp_gate_due |-> port_gate_i.open[busy_class_i[SIDE_EXP]])
  `BJ_ASSERT(PortPreFirstOnOpenGate, pre_gate_due |-> port_gate_i.open[busy_class_i[SIDE_PRE]])

endmodule

bind bj_tx_port bj_tx_assert_express u_tx_assert_express (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .exp_eligible_i  (exp_eligible_o),
    .start_i         (start),
    .start_class_i   (start_class),
    .front_desc_i    (front_desc),
    .side_desc_i     (side_desc),
    .tx_first_i      (tx_first),
    .hold_req_i      (hold_req_o),
    .preempt_active_i(preempt_active_i),
    .port_gate_i     (port_gate_i),
    .busy_class_i    (busy_class),
    .tx_valid_i      (tx_valid_o),
    .tx_ready_i      (tx_ready_i),
    .tx_beat_i       (tx_beat_o)
);
