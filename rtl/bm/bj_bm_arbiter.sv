// Slot arbiter of one bank. Every other cycle is a write slot, in which writes
// and discard ops go first, and the cycles between are read slots, in which
// reads go first. Among the reads express wins, except that a preemptable read
// that has just lost a read grant to express takes the next one, as long as
// it is as urgent as the express read. Each of the
// three groups is round-robin, so every requester has a fixed wait bound.
// Inside a read group an urgent read (its side is close to running dry) goes
// ahead of the others. It has a round-robin of its own, and the group's
// pointer only moves on the grants it makes itself, so a read that is passed
// over keeps its place. An urgent read may also take a write slot, but only
// once every STEAL_GAP cycles per bank, so the write bound grows by a fixed
// number of slots.

`include "bj_assert.svh"

module bj_bm_arbiter #(
    parameter int NUM_EXP   = 9,
    parameter int NUM_PRE   = 9,
    parameter int NUM_WRITE = 21,
    parameter int STEAL_GAP = 16
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 write_slot_i,
    input  logic [  NUM_EXP-1:0] exp_req_i,
    input  logic [  NUM_EXP-1:0] exp_urgent_i,
    input  logic [  NUM_PRE-1:0] pre_req_i,
    input  logic [  NUM_PRE-1:0] pre_urgent_i,
    input  logic [NUM_WRITE-1:0] write_req_i,
    output logic [  NUM_EXP-1:0] exp_gnt_o,
    output logic [  NUM_PRE-1:0] pre_gnt_o,
    output logic [NUM_WRITE-1:0] write_gnt_o
);

  localparam int ExpIdxW = NUM_EXP > 1 ? $clog2(NUM_EXP) : 1;
  localparam int PreIdxW = NUM_PRE > 1 ? $clog2(NUM_PRE) : 1;
  localparam int WriteIdxW = NUM_WRITE > 1 ? $clog2(NUM_WRITE) : 1;
  localparam int GapW = $clog2(STEAL_GAP);
  localparam int StealHold = STEAL_GAP - 1;

  logic exp_any;
  logic pre_any;
  logic write_any;
  logic write_wins;
  logic pre_wins;
  logic exp_wins;
  logic pre_owed_d, pre_owed_q;
  logic steal;
  logic [GapW-1:0] gap_d, gap_q;

  logic [NUM_EXP-1:0] exp_urgent_req;
  logic [NUM_PRE-1:0] pre_urgent_req;
  logic exp_urgent_any;
  logic pre_urgent_any;
  logic [NUM_EXP-1:0] exp_pick;
  logic [NUM_PRE-1:0] pre_pick;
  logic [NUM_EXP-1:0] exp_rr_pick;
  logic [NUM_PRE-1:0] pre_rr_pick;
  logic [NUM_EXP-1:0] exp_urgent_pick;
  logic [NUM_PRE-1:0] pre_urgent_pick;
  logic [ExpIdxW-1:0] exp_urgent_idx;
  logic [PreIdxW-1:0] pre_urgent_idx;
  logic exp_urgent_valid;
  logic pre_urgent_valid;
  logic [NUM_WRITE-1:0] write_pick;
  logic [ExpIdxW-1:0] exp_idx;
  logic [PreIdxW-1:0] pre_idx;
  logic [WriteIdxW-1:0] write_idx;
  logic exp_valid;
  logic pre_valid;
  logic write_valid;

  assign exp_any = exp_req_i != '0;
  assign pre_any = pre_req_i != '0;
  assign write_any = write_req_i != '0;
  assign exp_urgent_req = exp_req_i & exp_urgent_i;
  assign pre_urgent_req = pre_req_i & pre_urgent_i;
  assign exp_urgent_any = exp_urgent_req != '0;
  assign pre_urgent_any = pre_urgent_req != '0;

  // Group of this slot
  assign steal = write_slot_i && write_any && (exp_urgent_any || pre_urgent_any) && gap_q == '0;
  assign write_wins = write_any && (write_slot_i && !steal || !(exp_any || pre_any));
  assign pre_wins = !write_wins && pre_any &&
      (exp_urgent_any ? pre_urgent_any && pre_owed_q : pre_urgent_any || pre_owed_q || !exp_any);
  assign exp_wins = !write_wins && !pre_wins && exp_any;

  bj_rr_arb #(
      .N(NUM_EXP)
  ) u_exp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (exp_req_i),
      .take_i (exp_wins && !exp_urgent_any),
      .gnt_o  (exp_rr_pick),
      .idx_o  (exp_idx),
      .valid_o(exp_valid)
  );

  bj_rr_arb #(
      .N(NUM_EXP)
  ) u_exp_urgent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (exp_urgent_req),
      .take_i (exp_wins),
      .gnt_o  (exp_urgent_pick),
      .idx_o  (exp_urgent_idx),
      .valid_o(exp_urgent_valid)
  );

  assign exp_pick = exp_urgent_any ? exp_urgent_pick : exp_rr_pick;

  bj_rr_arb #(
      .N(NUM_PRE)
  ) u_pre (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pre_req_i),
      .take_i (pre_wins && !pre_urgent_any),
      .gnt_o  (pre_rr_pick),
      .idx_o  (pre_idx),
      .valid_o(pre_valid)
  );

  bj_rr_arb #(
      .N(NUM_PRE)
  ) u_pre_urgent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pre_urgent_req),
      .take_i (pre_wins),
      .gnt_o  (pre_urgent_pick),
      .idx_o  (pre_urgent_idx),
      .valid_o(pre_urgent_valid)
  );

  assign pre_pick = pre_urgent_any ? pre_urgent_pick : pre_rr_pick;

  bj_rr_arb #(
      .N(NUM_WRITE)
  ) u_write (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (write_req_i),
      .take_i (write_wins),
      .gnt_o  (write_pick),
      .idx_o  (write_idx),
      .valid_o(write_valid)
  );

  assign exp_gnt_o   = exp_wins ? exp_pick : '0;
  assign pre_gnt_o   = pre_wins ? pre_pick : '0;
  assign write_gnt_o = write_wins ? write_pick : '0;

  // Preemptable read owed the next read grant
  always_comb begin
    pre_owed_d = pre_owed_q;
    if (pre_wins || !pre_any) begin
      pre_owed_d = 1'b0;
    end else if (exp_wins && (pre_urgent_any || !exp_urgent_any)) begin
      pre_owed_d = 1'b1;
    end
  end

  // Cycles left before the next write slot can be stolen
  always_comb begin
    gap_d = gap_q;
    if (steal) gap_d = GapW'(StealHold);
    else if (gap_q != '0) gap_d = gap_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_owed_q <= 1'b0;
      gap_q      <= '0;
    end else begin
      pre_owed_q <= pre_owed_d;
      gap_q      <= gap_d;
    end
  end

  `BJ_ASSERT(ArbAtMostOne, $onehot0({exp_gnt_o, pre_gnt_o, write_gnt_o}))
  `BJ_ASSERT(ArbWorkConserving,
             (exp_any || pre_any || write_any) |-> ({exp_gnt_o, pre_gnt_o, write_gnt_o} != '0))
  `BJ_ASSERT(ArbExpOnlyRequested, (exp_gnt_o & ~exp_req_i) == '0)
  `BJ_ASSERT(ArbPreOnlyRequested, (pre_gnt_o & ~pre_req_i) == '0)
  `BJ_ASSERT(ArbWriteOnlyRequested, (write_gnt_o & ~write_req_i) == '0)
  `BJ_ASSERT(ArbExpPickIdx, exp_valid |-> exp_rr_pick[exp_idx] && exp_any)
  `BJ_ASSERT(ArbPrePickIdx, pre_valid |-> pre_rr_pick[pre_idx] && pre_any)
  `BJ_ASSERT(ArbExpUrgentIdx, exp_urgent_valid |-> exp_urgent_pick[exp_urgent_idx])
  `BJ_ASSERT(ArbPreUrgentIdx, pre_urgent_valid |-> pre_urgent_pick[pre_urgent_idx])
  `BJ_ASSERT(ArbExpUrgentFirst, exp_urgent_any && exp_wins |-> (exp_gnt_o & exp_urgent_i) != '0)
  `BJ_ASSERT(ArbPreUrgentFirst, pre_urgent_any && pre_wins |-> (pre_gnt_o & pre_urgent_i) != '0)
  `BJ_ASSERT(ArbWritePickIdx, write_valid |-> write_pick[write_idx] && write_any)
  `BJ_ASSERT(ArbWriteSlotKept, write_slot_i && write_any && !steal |-> write_gnt_o != '0)
  `BJ_ASSERT(ArbStealUrgent,
             steal |-> ((exp_gnt_o & exp_urgent_i) | (pre_gnt_o & pre_urgent_i)) != '0)
  `BJ_ASSERT(ArbStealSpaced, steal |=> !steal [* StealHold])
  `BJ_ASSERT(ArbReadSlotKept, !write_slot_i && (exp_any || pre_any) |-> write_gnt_o == '0)
  `BJ_ASSERT(ArbOwedServed,
             pre_owed_q && pre_any && !write_wins && (pre_urgent_any || !exp_urgent_any)
             |-> pre_gnt_o != '0)

endmodule
