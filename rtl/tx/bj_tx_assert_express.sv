// Express delay check of one transmit port, bound into bj_tx_port by
// testbenches.

`include "bj_assert.svh"

module bj_tx_assert_express
  import bj_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        exp_eligible_i,
    input logic      [  NUM_SIDES-1:0] start_i,
    input bj_class_t [  NUM_SIDES-1:0] start_class_i,
    input bj_desc_t  [NUM_CLASSES-1:0] front_desc_i,
    input bj_desc_t  [  NUM_SIDES-1:0] side_desc_i,
    input logic      [  NUM_SIDES-1:0] tx_first_i
);

  localparam int Bound = 8;
  localparam int WaitW = 4;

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
      wait_active_q <= wait_active && !tx_first_i[SIDE_EXP];
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
    end
  end

  `BJ_ASSERT(PortExpressBound,
             wait_active && !tx_first_i[SIDE_EXP] && !cut |-> wait_cycles < WaitW'(Bound))
  `BJ_ASSERT(PortExpressAfterEligible, tx_first_i[SIDE_EXP] |-> wait_active_q)

endmodule

bind bj_tx_port bj_tx_assert_express u_tx_assert_express (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .exp_eligible_i(exp_eligible_o),
    .start_i       (start),
    .start_class_i (start_class),
    .front_desc_i  (front_desc),
    .side_desc_i   (side_desc),
    .tx_first_i    (tx_first)
);
