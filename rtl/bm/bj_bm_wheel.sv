// Bank wheel. The position steps through 0 to WHEEL_LEN-1 once a cycle, and
// in every cycle bank b belongs to lane wheel_lane(pos, b). The owner lanes
// are registered, so the banks see a flop and not the offset arithmetic.

`include "bj_assert.svh"

module bj_bm_wheel
  import bj_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    output logic [NUM_BANKS-1:0][LANE_W-1:0] lane_o
);

  logic [WHEEL_W-1:0] pos_d, pos_q;
  logic [NUM_BANKS-1:0][LANE_W-1:0] lane_d, lane_q;

  assign pos_d = pos_q == WHEEL_W'(WHEEL_LEN - 1) ? '0 : pos_q + 1'b1;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) lane_d[b] = wheel_lane(pos_d, b);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      for (int b = 0; b < NUM_BANKS; b++) lane_q[b] <= wheel_lane('0, b);
    end else begin
      pos_q  <= pos_d;
      lane_q <= lane_d;
    end
  end

  assign lane_o = lane_q;

  `BJ_ASSERT(WheelPosInRange, 32'(pos_q) < WHEEL_LEN)
  `BJ_ASSERT(WheelPosNext, ##1 32'(pos_q) == (32'($past(pos_q)) + 1) % WHEEL_LEN)
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    `BJ_ASSERT(WheelLaneInRange, 32'(lane_q[b]) < WHEEL_LEN)
    // Every lane comes to the bank once per turn
    `BJ_ASSERT(WheelLaneSteps, ##1 32'(lane_q[b]) == (32'($past(lane_q[b])) + 1) % WHEEL_LEN)
    `BJ_ASSERT(WheelLaneOfPos,
               32'(lane_q[b]) == (32'(pos_q) + WHEEL_LEN - 32'(WHEEL_OFFSET[b])) % WHEEL_LEN)
    for (genvar c = b + 1; c < NUM_BANKS; c++) begin : g_pair
      `BJ_ASSERT(WheelLanesApart, lane_q[b] != lane_q[c])
    end
`ifndef BJ_FORMAL
    // A lane reaches the next bank two or three cycles after this one
    if (b + 1 < NUM_BANKS) begin : g_order
      `BJ_ASSERT(WheelBankOrder,
                 ##3 lane_q[b+1] == $past(lane_q[b], 2) || lane_q[b+1] == $past(lane_q[b], 3))
    end
`endif
  end

endmodule
