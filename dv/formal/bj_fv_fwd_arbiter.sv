// Formal harness of the header arbiter (bj_fwd_arbiter) with all 18 contexts.
// A context holds its header until ready, as the receive contexts do, and
// we prove that no express header waits more than ExpressBound cycles for
// ready and no preemptable one more than PreemptBound. We count the wait of
// one express and one preemptable context, picked freely at reset and then
// held, which covers every context with two counters. BJ_FV_TIGHT_EXPRESS
// and BJ_FV_TIGHT_PREEMPT take one cycle off a bound, and must fail.

module bj_fv_fwd_arbiter
  import bj_pkg::*;
#(
    localparam int GroupIdxW = $clog2(NUM_PORTS)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NUM_STREAMS-1:0] valid_i,
    input logic [  GroupIdxW-1:0] express_pick_i,
    input logic [  GroupIdxW-1:0] preempt_pick_i
);

  localparam int WaitW = 6;
`ifdef BJ_FV_TIGHT_EXPRESS
  localparam int ExpressBound = 12;
`else
  localparam int ExpressBound = 13;
`endif
`ifdef BJ_FV_TIGHT_PREEMPT
  localparam int PreemptBound = 26;
`else
  localparam int PreemptBound = 27;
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
  logic [GroupIdxW-1:0] express_pick_q, preempt_pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      express_pick_q <= express_pick_i;
      preempt_pick_q <= preempt_pick_i;
    end else begin
      held_q <= valid_i & ~ready;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume ((valid_i & held_q) == held_q);
    assume (32'(express_pick_i) < NUM_PORTS);
    assume (32'(preempt_pick_i) < NUM_PORTS);
    if (rst_ni) begin
      assume (express_pick_i == express_pick_q);
      assume (preempt_pick_i == preempt_pick_q);
    end
  end

  // Cycles each tracked header has waited
  bj_stream_t express_stream, preempt_stream;
  logic [WaitW-1:0] express_wait_q, preempt_wait_q;

  assign express_stream = {express_pick_q, 1'b0};
  assign preempt_stream = {preempt_pick_q, 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      express_wait_q <= '0;
      preempt_wait_q <= '0;
    end else begin
      express_wait_q <= valid_i[express_stream] && !ready[express_stream] ?
          express_wait_q + 1'b1 : '0;
      preempt_wait_q <= valid_i[preempt_stream] && !ready[preempt_stream] ?
          preempt_wait_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (express_wait_q <= WaitW'(ExpressBound));
      assert (preempt_wait_q <= WaitW'(PreemptBound));
    end
  end

  logic unused_stream;
  assign unused_stream = ^stream;

endmodule
