// One receive context of the commit stage: its result and end-record FIFOs
// and the count of frames that have a result but are not yet retired.

`include "bj_assert.svh"

module bj_commit_context
  import bj_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           res_valid_i,
    input  bj_fwd_res_t                    res_i,
    input  logic                           end_valid_i,
    input  bj_end_t                        end_i,
    output logic                           ready_o,
    output bj_fwd_res_t                    res_o,
    output bj_end_t                        end_o,
    input  logic                           take_i,
    input  logic                           retire_i,
    output logic        [COMMIT_CNT_W-1:0] pending_o
);

  localparam int FifoCountW = $clog2(COMMIT_DEPTH + 1);

  logic res_in_ready;
  logic res_out_valid;
  logic [FifoCountW-1:0] res_count;
  logic end_in_ready;
  logic end_out_valid;
  logic [FifoCountW-1:0] end_count;
  logic [COMMIT_CNT_W-1:0] pending_q;

  // Results
  bj_fifo #(
      .WIDTH($bits(bj_fwd_res_t)),
      .DEPTH(COMMIT_DEPTH)
  ) u_res_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (res_valid_i),
      .in_ready_o (res_in_ready),
      .in_data_i  (res_i),
      .out_valid_o(res_out_valid),
      .out_ready_i(take_i),
      .out_data_o (res_o),
      .count_o    (res_count)
  );

  // End records
  bj_fifo #(
      .WIDTH($bits(bj_end_t)),
      .DEPTH(COMMIT_DEPTH)
  ) u_end_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (end_valid_i),
      .in_ready_o (end_in_ready),
      .in_data_i  (end_i),
      .out_valid_o(end_out_valid),
      .out_ready_i(take_i),
      .out_data_o (end_o),
      .count_o    (end_count)
  );

  assign ready_o = res_out_valid && end_out_valid;

  // Frames awaiting commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + COMMIT_CNT_W'(res_valid_i) - COMMIT_CNT_W'(retire_i);
    end
  end

  assign pending_o = pending_q;

  // The receive adapter's credit keeps both FIFOs from overflowing
  `BJ_ASSERT(ResFifoNoOverflow, res_valid_i |-> res_in_ready)
  `BJ_ASSERT(EndFifoNoOverflow, end_valid_i |-> end_in_ready)
  `BJ_ASSERT(EndNotAheadOfFrames, 32'(end_count) <= COMMIT_DEPTH)
  `BJ_ASSERT(ResCountedPending, COMMIT_CNT_W'(res_count) <= pending_q)
  `BJ_ASSERT(PendingBound, 32'(pending_q) <= COMMIT_DEPTH)
  `BJ_ASSERT(RetireHasPending, retire_i |-> pending_q != '0 || res_valid_i)
  `BJ_ASSERT(TakeWhenReady, take_i |-> ready_o)
  `BJ_ASSERT(TagsPair, ready_o |-> res_o.tag == end_o.tag)
  `BJ_ASSERT_KNOWN(ReadyKnown, ready_o)

endmodule
