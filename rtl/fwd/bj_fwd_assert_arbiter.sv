// Wait bounds of the header arbiter, bound into bj_fwd_arbiter by testbenches.
// The bounds are those of the fwd_arbiter proof. A cycle whose grant slot was
// skipped because enable_i was low the cycle before is not counted.

`include "bj_assert.svh"

module bj_fwd_assert_arbiter
  import bj_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   enable_i,
    input logic [NUM_STREAMS-1:0] valid_i,
    input logic [NUM_STREAMS-1:0] ready_o
);

  localparam int ExpressBound = 13;
  localparam int PreemptBound = 27;

  logic enable_q;
  int   wait_q[NUM_STREAMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      for (int s = 0; s < NUM_STREAMS; s++) wait_q[s] <= 0;
    end else begin
      enable_q <= enable_i;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (!valid_i[s] || ready_o[s]) wait_q[s] <= 0;
        else if (enable_q) wait_q[s] <= wait_q[s] + 1;
      end
    end
  end

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    if (s % NUM_SIDES == SIDE_EXP) begin : g_express
      `BJ_ASSERT(ArbExpressWaitBound, wait_q[s] <= ExpressBound)
    end else begin : g_preempt
      `BJ_ASSERT(ArbPreemptWaitBound, wait_q[s] <= PreemptBound)
    end
  end

endmodule

bind bj_fwd_arbiter bj_fwd_assert_arbiter u_fwd_assert_arbiter (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .enable_i(enable_i),
    .valid_i (valid_i),
    .ready_o (ready_o)
);
