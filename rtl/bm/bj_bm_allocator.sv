// Allocator. Each stream points at one bank and asks it for a cell while its
// pre-allocation FIFO has room and the admission unit lets it take one; the
// pointer then moves on, and skips banks that are empty. Each bank hands one
// cell per cycle to a round-robin choice among the streams pointing at it.

`include "bj_assert.svh"

module bj_bm_allocator
  import bj_pkg::*;
#(
    localparam int PreCntW = $clog2(PREALLOC_DEPTH + 1)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic     [  NUM_BANKS-1:0]              avail_valid_i,
    input  logic     [  NUM_BANKS-1:0][  ROW_W-1:0] avail_row_i,
    output logic     [  NUM_BANKS-1:0]              avail_ready_o,
    input  logic     [NUM_STREAMS-1:0]              entitled_i,
    output logic     [NUM_STREAMS-1:0]              alloc_valid_o,
    output bj_cell_t [NUM_STREAMS-1:0]              alloc_cell_o,
    input  logic     [NUM_STREAMS-1:0]              alloc_ready_i,
    output logic     [NUM_STREAMS-1:0][PreCntW-1:0] pre_count_o,
    output logic     [NUM_STREAMS-1:0]              fill_o
);

  localparam int StreamIdxW = $clog2(NUM_STREAMS);

  logic [NUM_STREAMS-1:0][BANK_W-1:0] bank_ptr_d, bank_ptr_q;
  logic [NUM_STREAMS-1:0] room;
  logic [NUM_STREAMS-1:0] fill;
  bj_cell_t [NUM_STREAMS-1:0] fill_cell;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_req;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_gnt;
  logic [NUM_BANKS-1:0][StreamIdxW-1:0] bank_idx;
  logic [NUM_BANKS-1:0] bank_any;

  // Requests per bank
  always_comb begin
    bank_req = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (32'(bank_ptr_q[s]) == b && avail_valid_i[b] && room[s] && entitled_i[s]) begin
          bank_req[b][s] = 1'b1;
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bj_rr_arb #(
        .N(NUM_STREAMS)
    ) u_arb (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_req[b]),
        .take_i (1'b1),
        .gnt_o  (bank_gnt[b]),
        .idx_o  (bank_idx[b]),
        .valid_o(bank_any[b])
    );
    assign avail_ready_o[b] = bank_any[b];
  end

  // Fills and bank pointers
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      fill[s] = 1'b0;
      fill_cell[s] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_gnt[b][s]) begin
          fill[s] = 1'b1;
          fill_cell[s] = {avail_row_i[b], BANK_W'(b)};
        end
      end
      bank_ptr_d[s] = bank_ptr_q[s];
      if (fill[s] || !avail_valid_i[bank_ptr_q[s]]) bank_ptr_d[s] = bank_ptr_q[s] + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        // Spread the streams over the banks from the start
        bank_ptr_q[s] <= BANK_W'(s);
      end
    end else begin
      bank_ptr_q <= bank_ptr_d;
    end
  end

  assign fill_o = fill;

  // Pre-allocation FIFOs
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream
    bj_fifo #(
        .WIDTH(CELL_W),
        .DEPTH(PREALLOC_DEPTH)
    ) u_prealloc (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (fill[s]),
        .in_ready_o (room[s]),
        .in_data_i  (fill_cell[s]),
        .out_valid_o(alloc_valid_o[s]),
        .out_ready_i(alloc_ready_i[s]),
        .out_data_o (alloc_cell_o[s]),
        .count_o    (pre_count_o[s])
    );

    `BJ_ASSERT(
        AllocPopStable,
        alloc_valid_o[s] && !alloc_ready_i[s] |=> alloc_valid_o[s] && $stable(alloc_cell_o[s]))
    `BJ_ASSERT(AllocFillHasRoom, fill[s] |-> room[s])
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_checks
    `BJ_ASSERT(AllocBankGrantIdx, bank_any[b] |-> bank_gnt[b][bank_idx[b]])
    `BJ_ASSERT(AllocBankHasCell, bank_any[b] |-> avail_valid_i[b])
  end

endmodule
