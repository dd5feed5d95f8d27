// Grant of one bank on the wheel. The owner lane takes the bank when it has
// an access here: a port's express stream before its preemptable one, or the
// discard lane's op. A visit the owner leaves unused goes round-robin to one
// other write, read or discard op waiting at this bank.

`include "bj_assert.svh"

module bj_bm_wheel_grant
  import bj_pkg::*;
#(
    parameter int NUM_LANES = NUM_DISC_LANES
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [     LANE_W-1:0] lane_i,
    // Accesses waiting at this bank
    input  logic [NUM_STREAMS-1:0] wr_here_i,
    input  logic [NUM_STREAMS-1:0] rd_here_i,
    input  logic [  NUM_LANES-1:0] disc_here_i,
    // Grants, at most one in all
    output logic [NUM_STREAMS-1:0] wr_gnt_o,
    output logic [NUM_STREAMS-1:0] rd_gnt_o,
    output logic [  NUM_LANES-1:0] disc_gnt_o,
    output logic                   spare_o
);

  localparam int NumReq = 2 * NUM_STREAMS + NUM_LANES;

  logic [WHEEL_LEN-1:0] lane_hot;
  logic [NUM_STREAMS-1:0] own_wr, own_rd;
  logic [NUM_LANES-1:0] own_disc;
  logic owner_has;
  logic [NumReq-1:0] spare_req;
  logic [NumReq-1:0] spare_pick;
  logic [NumReq-1:0] pick;
  logic [$clog2(NumReq)-1:0] spare_idx;
  logic spare_valid;

  // Owner lane decode
  always_comb begin
    lane_hot = '0;
    for (int l = 0; l < WHEEL_LEN; l++) lane_hot[l] = 32'(lane_i) == l;
  end

  // Owner access, express side first
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      own_wr[2*p+SIDE_EXP] = lane_hot[LANE_WRITE0+p] && wr_here_i[2*p+SIDE_EXP];
      own_wr[2*p+SIDE_PRE] = lane_hot[LANE_WRITE0+p] && !wr_here_i[2*p+SIDE_EXP] &&
          wr_here_i[2*p+SIDE_PRE];
      own_rd[2*p+SIDE_EXP] = lane_hot[LANE_READ0+p] && rd_here_i[2*p+SIDE_EXP];
      own_rd[2*p+SIDE_PRE] = lane_hot[LANE_READ0+p] && !rd_here_i[2*p+SIDE_EXP] &&
          rd_here_i[2*p+SIDE_PRE];
    end
    for (int d = 0; d < NUM_LANES; d++) own_disc[d] = lane_hot[LANE_DISC0+d] && disc_here_i[d];
  end

  assign owner_has = {own_wr, own_rd, own_disc} != '0;

  // Spare visit
  assign spare_req = {disc_here_i, rd_here_i, wr_here_i};
  assign spare_o   = !owner_has && spare_valid;

  bj_rr_arb #(
      .N(NumReq)
  ) u_spare (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (spare_req),
      .take_i (!owner_has),
      .gnt_o  (spare_pick),
      .idx_o  (spare_idx),
      .valid_o(spare_valid)
  );

  assign pick       = owner_has ? {own_disc, own_rd, own_wr} : spare_pick;
  assign wr_gnt_o   = pick[NUM_STREAMS-1:0];
  assign rd_gnt_o   = pick[2*NUM_STREAMS-1:NUM_STREAMS];
  assign disc_gnt_o = pick[NumReq-1:2*NUM_STREAMS];

  `BJ_ASSERT(GrantOne, $onehot0(pick))
  `BJ_ASSERT(GrantOnlyHere, (pick & ~spare_req) == '0)
  `BJ_ASSERT(GrantOwnerFirst, owner_has |-> pick == {own_disc, own_rd, own_wr})
  `BJ_ASSERT(GrantBusy, spare_req != '0 |-> pick != '0)
  `BJ_ASSERT(GrantSpare, spare_o == (!owner_has && spare_req != '0))
  `BJ_ASSERT(GrantSpareIdx, spare_valid |-> spare_pick[spare_idx])
  `BJ_ASSERT(GrantLaneInRange, 32'(lane_i) < WHEEL_LEN)

endmodule
