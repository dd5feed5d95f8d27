// Shares the express read stream of a port between the side reader and the
// cut-through reader. A request that waits for its grant keeps the stream, so
// both stay stable until taken, and responses go back by a shift register of
// RD_LAT owners. The side reader may withdraw a staging read, which releases
// the stream.

`include "bj_assert.svh"

module bj_tx_ct_rdmux
  import bj_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    // Side reader
    input  logic       side_valid_i,
    output logic       side_ready_o,
    input  bj_rd_req_t side_req_i,
    output logic       side_rsp_valid_o,
    // Cut-through reader
    input  logic       ct_valid_i,
    output logic       ct_ready_o,
    input  bj_rd_req_t ct_req_i,
    output logic       ct_rsp_valid_o,
    // Buffer manager
    output logic       rd_valid_o,
    input  logic       rd_ready_i,
    output bj_rd_req_t rd_req_o,
    input  logic       rd_rsp_valid_i
);

  typedef struct packed {
    logic valid;
    logic ct;
  } flight_t;

  logic lock_q;
  logic owner_q;
  flight_t [RD_LAT-1:0] flight_q;
  logic pick_ct;

  // Cut-through first, unless the side reader's request is already waiting
  assign pick_ct = lock_q && (owner_q || side_valid_i) ? owner_q : ct_valid_i;
  assign rd_valid_o = pick_ct ? ct_valid_i : side_valid_i;
  assign rd_req_o = pick_ct ? ct_req_i : side_req_i;
  assign ct_ready_o = pick_ct && rd_ready_i;
  assign side_ready_o = !pick_ct && rd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q   <= 1'b0;
      owner_q  <= 1'b0;
      flight_q <= '0;
    end else begin
      lock_q  <= rd_valid_o && !rd_ready_i;
      owner_q <= pick_ct;
      flight_q[0].valid <= rd_valid_o && rd_ready_i;
      flight_q[0].ct    <= pick_ct;
      for (int i = 1; i < RD_LAT; i++) flight_q[i] <= flight_q[i-1];
    end
  end

  assign ct_rsp_valid_o   = rd_rsp_valid_i && flight_q[RD_LAT-1].ct;
  assign side_rsp_valid_o = rd_rsp_valid_i && !flight_q[RD_LAT-1].ct;

  `BJ_ASSERT(RdmuxRspExpected, rd_rsp_valid_i == flight_q[RD_LAT-1].valid)
  `BJ_ASSERT(RdmuxLockHeld, lock_q && owner_q |-> rd_valid_o)
  `BJ_ASSERT_KNOWN(RdmuxValidKnown, rd_valid_o)

endmodule
