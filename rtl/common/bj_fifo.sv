// Synchronous FIFO in flops with valid/ready on both sides

`include "bj_assert.svh"

module bj_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic              in_valid_i,
    output logic              in_ready_o,
    input  logic [WIDTH-1:0]  in_data_i,
    output logic              out_valid_o,
    input  logic              out_ready_i,
    output logic [WIDTH-1:0]  out_data_o,
    output logic [CountW-1:0] count_o
);

  localparam int PtrW = DEPTH > 1 ? $clog2(DEPTH) : 1;

  logic [DEPTH-1:0][WIDTH-1:0] slot_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = count_q != CountW'(DEPTH);
  assign out_valid_o = count_q != '0;
  assign out_data_o = slot_q[rd_ptr_q];
  assign count_o = count_q;
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] bump(input logic [PtrW-1:0] ptr);
    return ptr == PtrW'(DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else if (clear_i) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) wr_ptr_q <= bump(wr_ptr_q);
      if (pop) rd_ptr_q <= bump(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
    end
  end

  // Storage needs no reset, only the pointers do. A packed vector of slots
  // keeps synthesis from inferring a memory, so a deep FIFO stays in flops.
  always_ff @(posedge clk_i) begin
    if (push) slot_q[wr_ptr_q] <= in_data_i;
  end

  `BJ_ASSERT(FifoNoOverflow, in_valid_i && !clear_i |-> in_ready_o || !push)
  `BJ_ASSERT(FifoCountInRange, count_q <= CountW'(DEPTH))
  `BJ_ASSERT(FifoInStable, in_valid_i && !in_ready_o && !clear_i |=> in_valid_i)
  `BJ_ASSERT_KNOWN(FifoOutValidKnown, out_valid_o)

endmodule
