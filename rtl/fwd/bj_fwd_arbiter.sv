// Header arbiter over the receive contexts. Express contexts (even streams)
// win over preemptable ones, and each group is round-robin. While a
// preemptable header waits we count the express grants made past it, and
// after EXPRESS_RUN of them the next grant is owed to the preemptable group,
// so an express header loses at most one grant in EXPRESS_RUN to the other
// group. The grant is registered so ready never depends on valid in the same
// cycle: we pick the next winner from the contexts that are waiting and not
// being served now, and a granted context is sure to transfer because it must
// hold valid.

`include "bj_assert.svh"

module bj_fwd_arbiter
  import bj_pkg::*;
#(
    parameter int EXPRESS_RUN = 2
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic       [NUM_STREAMS-1:0] valid_i,
    output logic       [NUM_STREAMS-1:0] ready_o,
    output bj_stream_t                   stream_o
);

  localparam int GroupIdxW = $clog2(NUM_PORTS);
  localparam int RunW = $clog2(EXPRESS_RUN + 1);

  logic       [NUM_STREAMS-1:0] grant_d;
  logic       [NUM_STREAMS-1:0] grant_q;
  bj_stream_t                   stream_d;
  bj_stream_t                   stream_q;
  logic       [NUM_STREAMS-1:0] waiting;
  logic       [  NUM_PORTS-1:0] express_req;
  logic       [  NUM_PORTS-1:0] preempt_req;
  logic       [  NUM_PORTS-1:0] express_gnt;
  logic       [  NUM_PORTS-1:0] preempt_gnt;
  logic       [  GroupIdxW-1:0] express_idx;
  logic       [  GroupIdxW-1:0] preempt_idx;
  logic                         express_any;
  logic                         preempt_any;
  logic                         preempt_wins;
  logic                         owed;
  logic       [       RunW-1:0] run_d, run_q;

  assign waiting = valid_i & ~grant_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      express_req[p] = waiting[NUM_SIDES*p+SIDE_EXP];
      preempt_req[p] = waiting[NUM_SIDES*p+SIDE_PRE];
    end
  end

  bj_rr_arb #(
      .N(NUM_PORTS)
  ) u_express (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (express_req),
      .take_i (enable_i && !preempt_wins),
      .gnt_o  (express_gnt),
      .idx_o  (express_idx),
      .valid_o(express_any)
  );

  bj_rr_arb #(
      .N(NUM_PORTS)
  ) u_preempt (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (preempt_req),
      .take_i (enable_i && preempt_wins),
      .gnt_o  (preempt_gnt),
      .idx_o  (preempt_idx),
      .valid_o(preempt_any)
  );

  // Express group first unless the preemptable group is owed
  assign owed = run_q == RunW'(EXPRESS_RUN);
  assign preempt_wins = preempt_any && (!express_any || owed);

  always_comb begin
    grant_d = '0;
    if (enable_i) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        grant_d[NUM_SIDES*p+SIDE_EXP] = express_gnt[p] && !preempt_wins;
        grant_d[NUM_SIDES*p+SIDE_PRE] = preempt_gnt[p] && preempt_wins;
      end
    end
    stream_d = preempt_wins ? {preempt_idx, 1'b1} : {express_idx, 1'b0};
  end

  // Express grants past a waiting preemptable header
  always_comb begin
    run_d = run_q;
    if (enable_i) begin
      if (!preempt_any || preempt_wins) run_d = '0;
      else run_d = run_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q  <= '0;
      stream_q <= '0;
      run_q    <= '0;
    end else begin
      grant_q  <= grant_d;
      stream_q <= stream_d;
      run_q    <= run_d;
    end
  end

  assign ready_o  = grant_q;
  assign stream_o = stream_q;

  `BJ_ASSERT(ArbGrantOneHot, $onehot0(grant_q))
  `BJ_ASSERT(ArbGrantedIsValid, (grant_q & ~valid_i) == '0)
  `BJ_ASSERT(ArbStreamMatchesGrant, grant_q != '0 |-> grant_q[stream_q])
  `BJ_ASSERT(ArbRunInRange, 32'(run_q) <= EXPRESS_RUN)
  `BJ_ASSERT(ArbExpressFirst,
             enable_i && express_any && !owed |=> (grant_q & {NUM_PORTS{2'b10}}) == '0)
  `BJ_ASSERT(ArbPreemptWhenNoExpress,
             enable_i && !express_any && preempt_any |=> (grant_q & {NUM_PORTS{2'b10}}) != '0)
  `BJ_ASSERT(ArbOwedServed,
             enable_i && owed && preempt_any |=> (grant_q & {NUM_PORTS{2'b10}}) != '0)
  `BJ_ASSERT(ArbWorkConserving, enable_i && waiting != '0 |=> grant_q != '0)
  `BJ_ASSERT_KNOWN(ArbReadyKnown, ready_o)

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_hold
    `BJ_ASSERT(HdrValidHeld, valid_i[s] && !ready_o[s] |=> valid_i[s])
  end

endmodule
