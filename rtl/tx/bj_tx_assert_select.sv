// Checks of transmission selection across the two sides, bound into
// bj_tx_select by testbenches.

`include "bj_assert.svh"

module bj_tx_assert_select
  import bj_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      sw_hold_i,
    input logic                      sched_hold_i,
    input logic                      hold_req_o,
    input logic      [NUM_SIDES-1:0] busy_i,
    input bj_class_t [NUM_SIDES-1:0] busy_class_i,
    input logic      [NUM_SIDES-1:0] prev_i,
    input bj_class_t [NUM_SIDES-1:0] prev_class_i,
    input logic      [NUM_SIDES-1:0] start_o,
    input bj_class_t [NUM_SIDES-1:0] start_class_o
);

  `BJ_ASSERT(SelHoldFollowsSources, hold_req_o == ($past(sw_hold_i) || sched_hold_i))

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    `BJ_ASSERT(SelNotBusyOther,
               start_o[s] |-> !(busy_i[1-s] && busy_class_i[1-s] == start_class_o[s]))
    `BJ_ASSERT(SelNotPrevOther,
               start_o[s] |-> !(prev_i[1-s] && prev_class_i[1-s] == start_class_o[s]))
  end

endmodule

bind bj_tx_select bj_tx_assert_select u_tx_assert_select (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .sw_hold_i    (sw_hold_i),
    .sched_hold_i (sched_hold_i),
    .hold_req_o   (hold_req_o),
    .busy_i       (busy_i),
    .busy_class_i (busy_class_i),
    .prev_i       (prev_i),
    .prev_class_i (prev_class_i),
    .start_o      (start_o),
    .start_class_o(start_class_o)
);
