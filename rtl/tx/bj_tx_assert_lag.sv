// Checks of length-aware gating against the wire time of the front frame
// and of each side's frame, bound into bj_tx_port by testbenches.

`include "bj_assert.svh"

module bj_tx_assert_lag
  import bj_pkg::*;
  import bj_tx_fit_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input bj_speed_e                              speed_i,
    input bj_desc_t  [NUM_CLASSES-1:0]            front_desc_i,
    input logic      [NUM_CLASSES-1:0]            front_change_i,
    input logic      [NUM_CLASSES-1:0]            front_valid_i,
    input logic      [NUM_CLASSES-1:0][TTC_W-1:0] ttc_i,
    input logic      [NUM_CLASSES-1:0]            fresh_o,
    input logic      [NUM_CLASSES-1:0]            fit_o,
    input bj_desc_t  [  NUM_SIDES-1:0]            side_desc_i,
    input bj_class_t [  NUM_SIDES-1:0]            side_class_i,
    input logic      [  NUM_SIDES-1:0]            side_fit_o
);

  localparam int Stages = 3;
  localparam int ClassLatencyNs = 32;
  localparam int SideLatencyNs = 10;

  // Cycles since reset, to skip the first pass through the stages, and
  // changes flagged in the last three cycles
  logic [Stages-1:0] known_q;
  logic [Stages-1:0][NUM_CLASSES-1:0] change_past_q;
  logic [NUM_CLASSES-1:0] changed;
  logic [NUM_SIDES-1:0][TTC_W-1:0] side_ttc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
      change_past_q <= '0;
    end else begin
      known_q <= {known_q[Stages-2:0], 1'b1};
      change_past_q <= {change_past_q[Stages-2:0], front_change_i};
    end
  end

  always_comb begin
    changed = '0;
    for (int i = 0; i < Stages; i++) changed = changed | change_past_q[i];
  end

  // Time to close of each side's class
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) side_ttc[s] = ttc_i[side_class_i[s]];
  end

  // An empty front entry keeps whatever descriptor it last held, or none
  // since reset, so its length can be anything and only held entries are checked
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    // A front entry changes only in the cycle after its change is flagged
    `BJ_ASSERT(LagFrontStable,
               front_valid_i[c] && !front_change_i[c] |=> $stable(
                   {front_desc_i[c].len, front_desc_i[c].edit}
               ))
    `BJ_ASSERT(LagFreshAfterStages,
               front_valid_i[c] && front_desc_i[c].len != '0 && known_q[Stages-1]
               |-> fresh_o[c] == !changed[c])
    `BJ_ASSERT(LagFitExact,
               front_valid_i[c] && fresh_o[c] && known_q[Stages-1] |-> fit_o[c] == fits(
                   front_desc_i[c].len, front_desc_i[c].edit, $past(ttc_i[c], 3), $past(speed_i, 3),
                   ClassLatencyNs
               ))
  end

  // A side's frame and class are reset and change only at a selection, so
  // every cycle is checked, idle sides included
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    `BJ_ASSERT(LagSideFitExact,
               known_q[Stages-1] |-> side_fit_o[s] == fits(
                   $past(side_desc_i[s].len, 3), $past(side_desc_i[s].edit, 3),
                   $past(side_ttc[s], 3), $past(speed_i, 3), SideLatencyNs
               ))
  end

endmodule

bind bj_tx_port bj_tx_assert_lag u_tx_assert_lag (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .speed_i       (cfg_i.speed),
    .front_desc_i  (front_desc),
    .front_change_i(front_change),
    .front_valid_i (held),
    .ttc_i         (port_gate_i.ttc),
    .fresh_o       (fresh),
    .fit_o         (fit),
    .side_desc_i   (side_desc),
    .side_class_i  (busy_class),
    .side_fit_o    (side_fit)
);
