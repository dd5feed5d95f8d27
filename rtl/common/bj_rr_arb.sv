// Round-robin arbiter. The grant is combinational from the requests; the
// priority pointer moves past the winner only when the grant is taken.

`include "bj_assert.svh"

module bj_rr_arb #(
    parameter int N = 4,
    localparam int IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [N-1:0]    req_i,
    input  logic            take_i,
    output logic [N-1:0]    gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic            valid_o
);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  assign masked = req_i & mask_q;

  // Lowest set bit of each candidate vector
  assign pick_masked = masked & ~(masked - 1'b1);
  assign pick_all = req_i & ~(req_i - 1'b1);
  assign gnt_o = masked != '0 ? pick_masked : pick_all;
  assign valid_o = req_i != '0;

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (gnt_o[i]) idx_o = IdxW'(i);
    end
  end

  // Requests above the winner go first next time; past the top bit the
  // mask empties and the plain lowest request wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (take_i && valid_o) begin
      mask_q <= ~((gnt_o << 1) - 1'b1);
    end
  end

  `BJ_ASSERT(ArbOneHot, $onehot0(gnt_o))
  `BJ_ASSERT(ArbGrantsRequester, (gnt_o & ~req_i) == '0)
  `BJ_ASSERT(ArbValidMeansGrant, valid_o == (gnt_o != '0))

endmodule
