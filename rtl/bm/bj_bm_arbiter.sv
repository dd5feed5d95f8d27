// Slot arbiter of one bank. Every other cycle is a write slot, in which writes
// and discard ops go first, and the cycles between are read slots. Urgent reads
// (a transmit side about to run dry) go ahead of everything else in a read slot,
// with one round-robin over the ports. They may also take write slots, in
// bursts of up to STEAL_MAX, and a new burst needs STEAL_WINDOW cycles without
// a steal, so no STEAL_WINDOW - 1 cycles ever hold more than STEAL_MAX steals. The other reads alternate between the
// express and preemptable groups by an owed grant, and every group is
// round-robin, so each requester has a fixed wait bound.

`include "bj_assert.svh"

module bj_bm_arbiter #(
    parameter int NUM_EXP      = 9,
    parameter int NUM_PRE      = 9,
    parameter int NUM_WRITE    = 21,
    parameter int STEAL_MAX    = 4,
    parameter int STEAL_WINDOW = 50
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

  // Express and preemptable reader p belong to the same port
  localparam int NumPorts = NUM_EXP;
  localparam int PortIdxW = NumPorts > 1 ? $clog2(NumPorts) : 1;
  localparam int ExpIdxW = NUM_EXP > 1 ? $clog2(NUM_EXP) : 1;
  localparam int PreIdxW = NUM_PRE > 1 ? $clog2(NUM_PRE) : 1;
  localparam int WriteIdxW = NUM_WRITE > 1 ? $clog2(NUM_WRITE) : 1;
  localparam int QuietW = $clog2(STEAL_WINDOW);
  localparam int StealHold = STEAL_WINDOW - 1;
  localparam int StealCountW = $clog2(STEAL_MAX + 1);

  logic exp_any;
  logic pre_any;
  logic write_any;
  logic urgent_any;
  logic write_wins;
  logic urgent_wins;
  logic pre_wins;
  logic exp_wins;
  logic pre_owed_d, pre_owed_q;
  logic steal;
  logic steal_free;

  logic [NUM_EXP-1:0] exp_urgent_req;
  logic [NUM_PRE-1:0] pre_urgent_req;
  logic [NumPorts-1:0] port_urgent;
  logic [NumPorts-1:0] urgent_pick;
  logic [PortIdxW-1:0] urgent_idx;
  logic urgent_valid;
  logic [NUM_EXP-1:0] urgent_exp_gnt;
  logic [NUM_PRE-1:0] urgent_pre_gnt;
  logic [NUM_EXP-1:0] exp_pick;
  logic [NUM_PRE-1:0] pre_pick;
  logic [NUM_WRITE-1:0] write_pick;
  logic [ExpIdxW-1:0] exp_idx;
  logic [PreIdxW-1:0] pre_idx;
  logic [WriteIdxW-1:0] write_idx;
  logic exp_valid;
  logic pre_valid;
  logic write_valid;

  // Steals of the current burst, and cycles since the last one
  logic [StealCountW-1:0] steals_d, steals_q;
  logic [QuietW-1:0] quiet_d, quiet_q;
  logic quiet;

  assign exp_any = exp_req_i != '0;
  assign pre_any = pre_req_i != '0;
  assign write_any = write_req_i != '0;
  assign exp_urgent_req = exp_req_i & exp_urgent_i;
  assign pre_urgent_req = pre_req_i & pre_urgent_i;
  assign port_urgent = exp_urgent_req | pre_urgent_req;
  assign urgent_any = port_urgent != '0;

  // Group of this slot
  assign steal = write_slot_i && write_any && urgent_any && steal_free;
  assign write_wins = write_any && (write_slot_i && !steal || !(exp_any || pre_any));
  assign urgent_wins = !write_wins && urgent_any;
  assign pre_wins = !write_wins && !urgent_any && pre_any && (pre_owed_q || !exp_any);
  assign exp_wins = !write_wins && !urgent_any && !pre_wins && exp_any;

  // Urgent reads by port, express first when both sides of a port ask
  bj_rr_arb #(
      .N(NumPorts)
  ) u_urgent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (port_urgent),
      .take_i (urgent_wins),
      .gnt_o  (urgent_pick),
      .idx_o  (urgent_idx),
      .valid_o(urgent_valid)
  );

  assign urgent_exp_gnt = urgent_pick & exp_urgent_req;
  assign urgent_pre_gnt = urgent_pick & pre_urgent_req & ~exp_urgent_req;

  bj_rr_arb #(
      .N(NUM_EXP)
  ) u_exp (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (exp_req_i),
      .take_i (exp_wins),
      .gnt_o  (exp_pick),
      .idx_o  (exp_idx),
      .valid_o(exp_valid)
  );

  bj_rr_arb #(
      .N(NUM_PRE)
  ) u_pre (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pre_req_i),
      .take_i (pre_wins),
      .gnt_o  (pre_pick),
      .idx_o  (pre_idx),
      .valid_o(pre_valid)
  );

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

  assign exp_gnt_o   = urgent_wins ? urgent_exp_gnt : exp_wins ? exp_pick : '0;
  assign pre_gnt_o   = urgent_wins ? urgent_pre_gnt : pre_wins ? pre_pick : '0;
  assign write_gnt_o = write_wins ? write_pick : '0;

  // Preemptable read owed the next read grant that is not urgent
  always_comb begin
    pre_owed_d = pre_owed_q;
    if (pre_wins || !pre_any) pre_owed_d = 1'b0;
    else if (exp_wins) pre_owed_d = 1'b1;
  end

  // Steal budget
  assign quiet = quiet_q == QuietW'(StealHold);
  assign steal_free = quiet || steals_q < StealCountW'(STEAL_MAX);

  always_comb begin
    steals_d = steals_q;
    quiet_d  = quiet ? quiet_q : quiet_q + 1'b1;
    if (steal) begin
      steals_d = quiet ? StealCountW'(1) : steals_q + 1'b1;
      quiet_d  = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_owed_q <= 1'b0;
      steals_q   <= '0;
      quiet_q    <= QuietW'(StealHold);
    end else begin
      pre_owed_q <= pre_owed_d;
      steals_q   <= steals_d;
      quiet_q    <= quiet_d;
    end
  end

  `BJ_ASSERT(ArbAtMostOne, $onehot0({exp_gnt_o, pre_gnt_o, write_gnt_o}))
  `BJ_ASSERT(ArbWorkConserving,
             (exp_any || pre_any || write_any) |-> ({exp_gnt_o, pre_gnt_o, write_gnt_o} != '0))
  `BJ_ASSERT(ArbExpOnlyRequested, (exp_gnt_o & ~exp_req_i) == '0)
  `BJ_ASSERT(ArbPreOnlyRequested, (pre_gnt_o & ~pre_req_i) == '0)
  `BJ_ASSERT(ArbWriteOnlyRequested, (write_gnt_o & ~write_req_i) == '0)
  `BJ_ASSERT(ArbUrgentPickIdx, urgent_valid |-> urgent_pick[urgent_idx] && urgent_any)
  `BJ_ASSERT(ArbExpPickIdx, exp_valid |-> exp_pick[exp_idx] && exp_any)
  `BJ_ASSERT(ArbPrePickIdx, pre_valid |-> pre_pick[pre_idx] && pre_any)
  `BJ_ASSERT(ArbWritePickIdx, write_valid |-> write_pick[write_idx] && write_any)
  `BJ_ASSERT(
      ArbUrgentFirst,
      urgent_any && !write_wins |-> ((exp_gnt_o & exp_urgent_i) | (pre_gnt_o & pre_urgent_i)) != '0)
  `BJ_ASSERT(ArbWriteSlotKept, write_slot_i && write_any && !steal |-> write_gnt_o != '0)
  `BJ_ASSERT(ArbStealUrgent,
             steal |-> ((exp_gnt_o & exp_urgent_i) | (pre_gnt_o & pre_urgent_i)) != '0)
  `BJ_ASSERT(ArbStealBudget, steals_q <= StealCountW'(STEAL_MAX))
  `BJ_ASSERT(ArbStealBurstApart, steal && steals_q == StealCountW'(STEAL_MAX) |-> quiet)
  `BJ_ASSERT(ArbReadSlotKept, !write_slot_i && (exp_any || pre_any) |-> write_gnt_o == '0)
  `BJ_ASSERT(ArbOwedServed, pre_owed_q && pre_any && !write_wins && !urgent_any |-> pre_gnt_o != '0)

endmodule
