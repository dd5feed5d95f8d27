// Express delay, hold and gate checks of one transmit port at its stream
// outputs, bound into bj_tx_port by testbenches.

`include "bj_assert.svh"

module bj_tx_assert_express
  import bj_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            preempt_active_i,
    input logic                            exp_eligible_i,
    input logic          [  NUM_SIDES-1:0] start_i,
    input bj_class_t     [  NUM_SIDES-1:0] start_class_i,
    input bj_desc_t      [NUM_CLASSES-1:0] front_desc_i,
    input bj_desc_t      [  NUM_SIDES-1:0] side_desc_i,
    input logic          [  NUM_SIDES-1:0] tx_first_i,
    input logic                            hold_req_i,
    input bj_port_gate_t                   port_gate_i,
    input bj_class_t     [  NUM_SIDES-1:0] busy_class_i,
    input logic          [  NUM_SIDES-1:0] tx_valid_i,
    input logic          [  NUM_SIDES-1:0] tx_ready_i,
    input bj_beat_t      [  NUM_SIDES-1:0] tx_beat_i
);

  localparam int Bound = 8;
  localparam int WaitW = 4;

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

  // Preemption status as selection sees it
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= preempt_active_i;
  end

  // Cycles from the first cycle of exp_eligible_i to the first beat. A
  // cut-through frame is left out, because its first beat also waits for
  // the lead of its ingress, and so is a wait in which the gate of the frame's
  // class closed, because the first beat then waits for it to open again, or
  // in which preemption was inactive with a preemptable frame on the wire
  // that started before the wait or while preemption was active, because the
  // first beat then waits for its end. A preemptable frame that starts inside
  // the wait with preemption inactive is no excuse.
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;
  logic cut;
  bj_class_t exp_class;
  logic shut_q;
  logic shut;
  logic pre_inside_q;

  assign wait_active = wait_active_q || exp_eligible_i;
  assign wait_cycles = wait_active_q ? wait_q : '0;
  assign cut = start_i[SIDE_EXP] ? front_desc_i[start_class_i[SIDE_EXP]].cut
      : side_desc_i[SIDE_EXP].cut;
  assign exp_class = start_i[SIDE_EXP] ? start_class_i[SIDE_EXP] : busy_class_i[SIDE_EXP];
  assign shut = (wait_active_q && shut_q) || !port_gate_i.open[exp_class]
      || (!active_q && (open_frame_q[SIDE_PRE] || shown_q[SIDE_PRE]) && !pre_inside_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_q <= '0;
      shut_q <= 1'b0;
      pre_inside_q <= 1'b0;
    end else begin
      wait_active_q <= wait_active && !first_new[SIDE_EXP];
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
      shut_q <= shut;
      if (first_new[SIDE_PRE]) pre_inside_q <= !active_q && wait_active;
      else if (!wait_active_q) pre_inside_q <= 1'b0;
    end
  end

  `BJ_ASSERT(PortFirstSeen, tx_first_i == first_new)
  `BJ_ASSERT(PortExpressBound,
             wait_active && !first_new[SIDE_EXP] && !cut && !shut |-> wait_cycles < WaitW'(Bound))
  `BJ_ASSERT(PortExpressAfterEligible, first_new[SIDE_EXP] |-> wait_active_q)
  `BJ_ASSERT(PortNoPreFirstUnderHold, first_new[SIDE_PRE] |-> !hold_req_i)

  // Every first beat, either side and cut-through included, on an open gate,
  // and with preemption inactive alone on the wire
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_gate
    `BJ_ASSERT(PortFirstOnOpenGate, first_new[s] |-> port_gate_i.open[busy_class_i[s]])
    `BJ_ASSERT(PortOneTransmitter, first_new[s] && !active_q
               |-> !open_frame_q[1-s] && !shown_q[1-s] && !first_new[1-s])
  end

  // The schedule's hold reaches the check through hold_req_i
  logic unused;
  assign unused = ^{port_gate_i.hold, port_gate_i.ttc};

endmodule

bind bj_tx_port bj_tx_assert_express u_tx_assert_express (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .preempt_active_i(preempt_active_i),
    .exp_eligible_i  (exp_eligible_o),
    .start_i         (start),
    .start_class_i   (start_class),
    .front_desc_i    (front_desc),
    .side_desc_i     (side_desc),
    .tx_first_i      (tx_first),
    .hold_req_i      (hold_req_o),
    .port_gate_i     (port_gate_i),
    .busy_class_i    (busy_class),
    .tx_valid_i      (tx_valid_o),
    .tx_ready_i      (tx_ready_i),
    .tx_beat_i       (tx_beat_o)
);
