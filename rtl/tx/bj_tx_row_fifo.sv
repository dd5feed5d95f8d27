// FIFO of wide rows kept in a two-port RAM, with one output register in
// front of it. It shows the same handshake and count as bj_fifo: a row pushed
// into an empty FIFO is at the output in the next cycle, and a pop is
// followed by the next row in the next cycle. A push goes straight into the
// output register when the RAM is empty and the output is free or leaving,
// and otherwise into the RAM, which is read as soon as the output frees up.

`include "bj_assert.svh"

module bj_tx_row_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 8,
    parameter int RAM_DEPTH = DEPTH,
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

  // RAM_DEPTH may exceed DEPTH, so that a small FIFO still maps to a macro
  localparam int PtrW = RAM_DEPTH > 1 ? $clog2(RAM_DEPTH) : 1;

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] ram_count_q;
  logic out_valid_q;
  logic out_ram_q;
  logic [WIDTH-1:0] out_q;
  logic [WIDTH-1:0] ram_rdata;

  logic push;
  logic pop;
  logic out_free;
  logic ram_read;
  logic direct;
  logic ram_write;

  assign in_ready_o = count_q != CountW'(DEPTH);
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_q && out_ready_i;
  assign out_free = !out_valid_q || out_ready_i;

  // Output refill, from the RAM first and else from the push
  assign ram_read = out_free && ram_count_q != '0;
  assign direct = push && out_free && ram_count_q == '0;
  assign ram_write = push && !direct;

  function automatic logic [PtrW-1:0] bump(input logic [PtrW-1:0] ptr);
    return ptr == PtrW'(RAM_DEPTH - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      ram_count_q <= '0;
      out_valid_q <= 1'b0;
      out_ram_q   <= 1'b0;
    end else if (clear_i) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      count_q     <= '0;
      ram_count_q <= '0;
      out_valid_q <= 1'b0;
      out_ram_q   <= 1'b0;
    end else begin
      if (ram_write) wr_ptr_q <= bump(wr_ptr_q);
      if (ram_read) rd_ptr_q <= bump(rd_ptr_q);
      count_q <= count_q + CountW'(push) - CountW'(pop);
      ram_count_q <= ram_count_q + CountW'(ram_write) - CountW'(ram_read);
      if (out_free) begin
        out_valid_q <= ram_read || direct;
        out_ram_q   <= ram_read;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct) out_q <= in_data_i;
  end

  // A RAM read never meets the write of its own row, because the row being
  // written is always behind the one being read
  bj_ram_tp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(in_data_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  assign out_valid_o = out_valid_q;
  assign out_data_o = out_ram_q ? ram_rdata : out_q;
  assign count_o = count_q;

  `BJ_ASSERT(RowFifoRamFits, 32'(ram_count_q) <= RAM_DEPTH)
  `BJ_ASSERT(RowFifoCountInRange, count_q <= CountW'(DEPTH))
  `BJ_ASSERT(RowFifoCountSplit, count_q == ram_count_q + CountW'(out_valid_q))
  `BJ_ASSERT(RowFifoRamBound, ram_count_q < CountW'(DEPTH))
  `BJ_ASSERT(RowFifoReadApart, ram_read && ram_write |-> rd_ptr_q != wr_ptr_q)
  `BJ_ASSERT_KNOWN(RowFifoOutValidKnown, out_valid_o)

endmodule
