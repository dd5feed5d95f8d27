// Bank slot arbiter. High requesters (express reads) win over low ones, both
// groups are round-robin, and a low request that has lost PATIENCE cycles in a
// row takes the next slot, so both groups have a fixed wait bound.

`include "bj_assert.svh"

module bj_bm_arbiter #(
    parameter int NUM_HIGH = 9,
    parameter int NUM_LOW  = 30,
    parameter int PATIENCE = 3
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic [NUM_HIGH-1:0] high_req_i,
    input  logic [ NUM_LOW-1:0] low_req_i,
    output logic [NUM_HIGH-1:0] high_gnt_o,
    output logic [ NUM_LOW-1:0] low_gnt_o
);

  localparam int WaitW = $clog2(PATIENCE + 1);
  localparam int HighIdxW = NUM_HIGH > 1 ? $clog2(NUM_HIGH) : 1;
  localparam int LowIdxW = NUM_LOW > 1 ? $clog2(NUM_LOW) : 1;

  logic [WaitW-1:0] wait_d, wait_q;
  logic high_any;
  logic low_any;
  logic low_wins;
  logic [NUM_HIGH-1:0] high_pick;
  logic [NUM_LOW-1:0] low_pick;
  logic [HighIdxW-1:0] high_idx;
  logic [LowIdxW-1:0] low_idx;
  logic high_valid;
  logic low_valid;

  assign high_any = high_req_i != '0;
  assign low_any  = low_req_i != '0;
  assign low_wins = low_any && (!high_any || wait_q == WaitW'(PATIENCE));

  bj_rr_arb #(
      .N(NUM_HIGH)
  ) u_high (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (high_req_i),
      .take_i (!low_wins),
      .gnt_o  (high_pick),
      .idx_o  (high_idx),
      .valid_o(high_valid)
  );

  bj_rr_arb #(
      .N(NUM_LOW)
  ) u_low (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (low_req_i),
      .take_i (low_wins),
      .gnt_o  (low_pick),
      .idx_o  (low_idx),
      .valid_o(low_valid)
  );

  assign high_gnt_o = low_wins ? '0 : high_pick;
  assign low_gnt_o  = low_wins ? low_pick : '0;

  // Cycles the low group has waited
  always_comb begin
    wait_d = wait_q;
    if (!low_any || low_wins) begin
      wait_d = '0;
    end else if (wait_q != WaitW'(PATIENCE)) begin
      wait_d = wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      wait_q <= wait_d;
    end
  end

  `BJ_ASSERT(ArbAtMostOne, $onehot0({high_gnt_o, low_gnt_o}))
  `BJ_ASSERT(ArbWorkConserving, (high_any || low_any) |-> ({high_gnt_o, low_gnt_o} != '0))
  `BJ_ASSERT(ArbHighOnlyRequested, (high_gnt_o & ~high_req_i) == '0)
  `BJ_ASSERT(ArbLowOnlyRequested, (low_gnt_o & ~low_req_i) == '0)
  `BJ_ASSERT(ArbHighPickIdx, high_valid |-> high_pick[high_idx] && high_any)
  `BJ_ASSERT(ArbLowPickIdx, low_valid |-> low_pick[low_idx] && low_any)
  `BJ_ASSERT(ArbLowNotStarved, low_any && wait_q == WaitW'(PATIENCE) |-> low_gnt_o != '0)

endmodule
