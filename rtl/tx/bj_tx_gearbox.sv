// Management port transmit. The two sides of port 8 are merged at frame
// boundaries, express first, and each 128-bit beat leaves as one or two
// 64-bit beats. A side is locked from the first presented beat of its frame
// to the last, so the output never changes under a waiting tvalid.

`include "bj_assert.svh"

module bj_tx_gearbox
  import bj_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    // From the port 8 transmit sides
    input  logic           [  NUM_SIDES-1:0] tx_valid_i,
    output logic           [  NUM_SIDES-1:0] tx_ready_o,
    input  bj_beat_t       [  NUM_SIDES-1:0] tx_beat_i,
    input  bj_host_tx_sb_t [  NUM_SIDES-1:0] tx_host_i,
    // Management port transmit, 64-bit, sideband valid with the first beat
    output logic                             mgmt_tvalid_o,
    input  logic                             mgmt_tready_i,
    output logic           [MGMT_DATA_W-1:0] mgmt_tdata_o,
    output logic           [MGMT_KEEP_W-1:0] mgmt_tkeep_o,
    output logic                             mgmt_tlast_o,
    output logic                             mgmt_tuser_o,
    output bj_host_tx_sb_t                   mgmt_sb_o
);

  logic locked_q;
  logic side_q;
  logic upper_q;

  logic side;
  bj_beat_t beat;
  logic two_halves;
  logic final_half;
  logic fire;

  assign side = locked_q ? side_q : !tx_valid_i[SIDE_EXP];
  assign beat = tx_beat_i[side];
  assign two_halves = beat.keep[MGMT_KEEP_W];
  assign final_half = upper_q || !two_halves;
  assign fire = mgmt_tvalid_o && mgmt_tready_i;

  assign mgmt_tvalid_o = init_done_i && tx_valid_i[side];
  assign mgmt_tdata_o = upper_q ? beat.data[DATA_W-1:MGMT_DATA_W] : beat.data[MGMT_DATA_W-1:0];
  assign mgmt_tkeep_o = upper_q ? beat.keep[KEEP_W-1:MGMT_KEEP_W] : beat.keep[MGMT_KEEP_W-1:0];
  assign mgmt_tlast_o = beat.last && final_half;
  assign mgmt_tuser_o = beat.err && final_half;
  assign mgmt_sb_o = tx_host_i[side];

  always_comb begin
    tx_ready_o = '0;
    tx_ready_o[side] = init_done_i && mgmt_tready_i && final_half;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locked_q <= 1'b0;
      side_q   <= 1'b0;
      upper_q  <= 1'b0;
    end else begin
      if (fire && final_half && beat.last) locked_q <= 1'b0;
      else if (mgmt_tvalid_o) locked_q <= 1'b1;

      if (mgmt_tvalid_o) side_q <= side;

      if (fire) upper_q <= !final_half;
    end
  end

  `BJ_ASSERT(GearboxStable, mgmt_tvalid_o && !mgmt_tready_i |=> mgmt_tvalid_o && $stable
                            (mgmt_tdata_o) && $stable(mgmt_tkeep_o) && $stable(mgmt_tlast_o)
                            && $stable(mgmt_sb_o))
  `BJ_ASSERT(GearboxUpperValid, upper_q |-> locked_q && tx_valid_i[side_q])
  `BJ_ASSERT(GearboxKeepLow, mgmt_tvalid_o |-> mgmt_tkeep_o[0])
  `BJ_ASSERT_KNOWN(GearboxValidKnown, mgmt_tvalid_o)

endmodule
