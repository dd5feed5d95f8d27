// Header arbiter over the receive contexts. The express contexts of the
// network ports form the first group and win over the second group, which
// holds the preemptable contexts and both contexts of the management port.
// Each group is round-robin. While a second-group header waits we count the
// express grants made past it, and after EXPRESS_RUN of them the next grant is
// owed to the second group. The grant is registered so ready never depends on
// valid in the same cycle: we pick the next winner from the contexts that are
// waiting and not being served now, and a granted context is sure to transfer
// because it must hold valid.

`include "bj_assert.svh"

module bj_fwd_arbiter
  import bj_pkg::*;
#(
    parameter int EXPRESS_RUN = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         enable_i,
    input  logic       [NUM_STREAMS-1:0] valid_i,
    output logic       [NUM_STREAMS-1:0] ready_o,
    output bj_stream_t                   stream_o
);

  localparam int NumFirst = NUM_NET_PORTS;
  localparam int NumSecond = NUM_STREAMS - NUM_NET_PORTS;
  localparam int FirstIdxW = NumFirst > 1 ? $clog2(NumFirst) : 1;
  localparam int SecondIdxW = $clog2(NumSecond);
  localparam int RunW = $clog2(EXPRESS_RUN + 1);

  logic       [NUM_STREAMS-1:0] grant_d;
  logic       [NUM_STREAMS-1:0] grant_q;
  bj_stream_t                   stream_d;
  bj_stream_t                   stream_q;
  logic       [NUM_STREAMS-1:0] waiting;
  logic       [   NumFirst-1:0] first_req;
  logic       [  NumSecond-1:0] second_req;
  logic       [   NumFirst-1:0] first_gnt;
  logic       [  NumSecond-1:0] second_gnt;
  logic       [  FirstIdxW-1:0] first_idx;
  logic       [ SecondIdxW-1:0] second_idx;
  logic                         first_any;
  logic                         second_any;
  logic                         second_wins;
  logic                         owed;
  logic       [       RunW-1:0] run_d, run_q;
  logic       [NUM_STREAMS-1:0] first_mask;
  logic       [NUM_STREAMS-1:0] first_grant;
  logic       [NUM_STREAMS-1:0] second_grant;
  bj_stream_t                   second_stream;

  assign waiting = valid_i & ~grant_q;

  // Second group: network preemptable contexts, then the management port's
  for (genvar p = 0; p < NumFirst; p++) begin : g_first
    assign first_req[p] = waiting[NUM_SIDES*p+SIDE_EXP];
    assign first_mask[NUM_SIDES*p+SIDE_EXP] = 1'b1;
    assign first_mask[NUM_SIDES*p+SIDE_PRE] = 1'b0;
    assign first_grant[NUM_SIDES*p+SIDE_EXP] = first_gnt[p];
    assign first_grant[NUM_SIDES*p+SIDE_PRE] = 1'b0;
    assign second_req[p] = waiting[NUM_SIDES*p+SIDE_PRE];
    assign second_grant[NUM_SIDES*p+SIDE_EXP] = 1'b0;
    assign second_grant[NUM_SIDES*p+SIDE_PRE] = second_gnt[p];
  end

  for (genvar k = 0; k < NUM_SIDES; k++) begin : g_mgmt
    assign first_mask[NUM_SIDES*MGMT_PORT+k] = 1'b0;
    assign first_grant[NUM_SIDES*MGMT_PORT+k] = 1'b0;
    assign second_req[NumFirst+k] = waiting[NUM_SIDES*MGMT_PORT+k];
    assign second_grant[NUM_SIDES*MGMT_PORT+k] = second_gnt[NumFirst+k];
  end

  bj_rr_arb #(
      .N(NumFirst)
  ) u_first (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (first_req),
      .take_i (enable_i && !second_wins),
      .gnt_o  (first_gnt),
      .idx_o  (first_idx),
      .valid_o(first_any)
  );

  bj_rr_arb #(
      .N(NumSecond)
  ) u_second (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (second_req),
      .take_i (enable_i && second_wins),
      .gnt_o  (second_gnt),
      .idx_o  (second_idx),
      .valid_o(second_any)
  );

  // First group unless the second is owed
  assign owed = run_q == RunW'(EXPRESS_RUN);
  assign second_wins = second_any && (!first_any || owed);

  always_comb begin
    grant_d = '0;
    if (enable_i) grant_d = second_wins ? second_grant : first_grant;
    if (32'(second_idx) < NumFirst) second_stream = stream_of(32'(second_idx), SIDE_PRE);
    else second_stream = stream_of(MGMT_PORT, 32'(second_idx) - NumFirst);
    stream_d = second_wins ? second_stream : stream_of(32'(first_idx), SIDE_EXP);
  end

  // Express grants past a waiting second-group header
  always_comb begin
    run_d = run_q;
    if (enable_i) begin
      if (!second_any || second_wins) run_d = '0;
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
  `BJ_ASSERT(ArbFirstGroupFirst,
             enable_i && first_any && !owed |=> (grant_q & ~first_mask) == '0)
  `BJ_ASSERT(ArbSecondWhenFirstIdle,
             enable_i && !first_any && second_any |=> (grant_q & ~first_mask) != '0)
  `BJ_ASSERT(ArbOwedServed, enable_i && owed && second_any |=> (grant_q & ~first_mask) != '0)
  `BJ_ASSERT(ArbWorkConserving, enable_i && waiting != '0 |=> grant_q != '0)
  `BJ_ASSERT_KNOWN(ArbReadyKnown, ready_o)

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_hold
    `BJ_ASSERT(HdrValidHeld, valid_i[s] && !ready_o[s] |=> valid_i[s])
  end

endmodule
