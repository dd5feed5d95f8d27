// Formal harness of the header arbiter (bj_fwd_arbiter) with all 18 contexts.
// A context holds its header until ready, as the receive contexts do, and
// we prove that no network express header waits more than ExpressBound
// cycles for ready and no header of the second group (preemptable and
// management contexts) more than SecondBound. We count the wait of one
// context per group, picked freely at reset and then held, which covers every
// context with two counters. BJ_FV_TIGHT_EXPRESS and BJ_FV_TIGHT_SECOND take
// one cycle off a bound, and must fail. The second bound is asserted only
// with BJ_FV_SECOND, because PDR has not decided it; the job proves the
// express bound.

module bj_fv_fwd_arbiter
  import bj_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NUM_STREAMS-1:0] valid_i,
    input bj_stream_t             express_pick_i,
    input bj_stream_t             second_pick_i
);

  localparam int WaitW = 7;
`ifdef BJ_FV_TIGHT_EXPRESS
  localparam int ExpressBound = 7;
`else
  localparam int ExpressBound = 8;
`endif
`ifdef BJ_FV_TIGHT_SECOND
  localparam int SecondBound = 89;
`else
  localparam int SecondBound = 90;
`endif

  logic [NUM_STREAMS-1:0] ready;
  bj_stream_t stream;

  bj_fwd_arbiter u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .valid_i (valid_i),
      .ready_o (ready),
      .stream_o(stream)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Headers held until taken, and the two tracked contexts held after reset
  logic [NUM_STREAMS-1:0] held_q;
  bj_stream_t express_pick_q, second_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= valid_i & ~ready;
  end

  // Picks taken in the reset cycle, by a plain flop to keep them exact
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      express_pick_q <= express_pick_i;
      second_pick_q  <= second_pick_i;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume ((valid_i & held_q) == held_q);
    assume (32'(express_pick_i) < NUM_STREAMS);
    assume (32'(second_pick_i) < NUM_STREAMS);
    assume (32'(port_of(express_pick_i)) != MGMT_PORT && express_pick_i[0] == 1'(SIDE_EXP));
    assume (32'(port_of(second_pick_i)) == MGMT_PORT || second_pick_i[0] == 1'(SIDE_PRE));
    if (rst_ni) begin
      assume (express_pick_i == express_pick_q);
      assume (second_pick_i == second_pick_q);
    end
  end

  // Cycles each tracked header has waited
  logic [WaitW-1:0] express_wait_q, second_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_wait_q <= '0;
      second_wait_q  <= '0;
    end else begin
      express_wait_q <= valid_i[express_pick_q] && !ready[express_pick_q] ?
          express_wait_q + 1'b1 : '0;
      second_wait_q <= valid_i[second_pick_q] && !ready[second_pick_q] ?
          second_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (express_wait_q <= WaitW'(ExpressBound));
`ifdef BJ_FV_SECOND
      assert (second_wait_q <= WaitW'(SecondBound));
`endif
    end
  end

  logic unused_stream;
  assign unused_stream = ^stream;

endmodule
