// Buffer manager. Eight cell banks each grant one write, read or discard op a
// cycle, keep read counts and a free list, and push freed cells back to their
// own free list. The bank wheel decides which lane owns each bank in each
// cycle. The allocator fills the contexts' pre-allocation FIFOs from the free
// lists, the admission unit keeps the cell counters and pools, and the
// discard engine frees rejected frames on its own wheel lanes.

`include "bj_assert.svh"

module bj_buffer_manager
  import bj_pkg::*;
(
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    output logic                                                            init_done_o,
    input  bj_cfg_t                                                         cfg_i,
    // Pre-allocation and admission, per stream
    output logic         [NUM_STREAMS-1:0]                                  alloc_valid_o,
    output bj_cell_t     [NUM_STREAMS-1:0]                                  alloc_cell_o,
    input  logic         [NUM_STREAMS-1:0]                                  alloc_ready_i,
    output logic         [NUM_STREAMS-1:0]                                  alloc_dry_o,
    output logic         [NUM_STREAMS-1:0][NUM_CLASSES-1:0]                 adm_ok_o,
    // Cell writes, per stream
    input  logic         [NUM_STREAMS-1:0]                                  wr_valid_i,
    output logic         [NUM_STREAMS-1:0]                                  wr_ready_o,
    input  bj_wr_req_t   [NUM_STREAMS-1:0]                                  wr_req_i,
    // Cell reads, per stream; data RD_LAT cycles after the handshake
    input  logic         [NUM_STREAMS-1:0]                                  rd_valid_i,
    output logic         [NUM_STREAMS-1:0]                                  rd_ready_o,
    input  bj_rd_req_t   [NUM_STREAMS-1:0]                                  rd_req_i,
    output logic         [NUM_STREAMS-1:0]                                  rd_rsp_valid_o,
    output bj_cell_row_t [NUM_STREAMS-1:0]                                  rd_rsp_row_o,
    // Frame discards from commit
    input  logic                                                            disc_valid_i,
    output logic                                                            disc_ready_o,
    input  bj_disc_req_t                                                    disc_req_i,
    // Status for registers
    output logic         [ CELL_CNT_W-1:0]                                  free_cells_o,
    output logic         [NUM_STREAMS-1:0][ CELL_CNT_W-1:0]                 ctx_used_o,
    output logic         [  NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used_o
);

  localparam int NumLanes = NUM_DISC_LANES;
  localparam int LaneW = $clog2(NumLanes);
  localparam int PreCntW = $clog2(PREALLOC_DEPTH + 1);

  // Wheel and bank side
  logic [NUM_BANKS-1:0][LANE_W-1:0] bank_lane;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_wr_gnt;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_rd_gnt;
  logic [NUM_BANKS-1:0][NumLanes-1:0] bank_disc_gnt;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_rsp_mask;
  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] rd_same;
  logic [NUM_BANKS-1:0] bank_ret_valid;
  logic [NUM_BANKS-1:0][LaneW-1:0] bank_ret_lane;
  bj_cell_row_t [NUM_BANKS-1:0] bank_row;
  logic [NUM_BANKS-1:0] bank_free_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] bank_free_row;
  logic [NUM_BANKS-1:0] credit_valid;
  bj_stream_t [NUM_BANKS-1:0] credit_stream;
  bj_class_t [NUM_BANKS-1:0] credit_aclass;
  logic [NUM_BANKS-1:0] avail_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] avail_row;
  logic [NUM_BANKS-1:0] avail_ready;
  logic [NUM_BANKS-1:0][ROW_W:0] bank_free_count;

  // Discard engine side
  logic [NumLanes-1:0] disc_op_valid;
  bj_cell_t [NumLanes-1:0] disc_op_cell;
  logic [NumLanes-1:0] disc_op_read;
  bj_stream_t [NumLanes-1:0] disc_op_stream;
  bj_class_t [NumLanes-1:0] disc_op_aclass;
  logic [NumLanes-1:0] disc_op_gnt;
  logic [NumLanes-1:0] disc_ret_valid;
  bj_cell_t [NumLanes-1:0] disc_ret_next2;
  logic [NumLanes-1:0] disc_ret_last;

  // Allocator and admission side
  logic [NUM_STREAMS-1:0] entitled;
  logic [NUM_STREAMS-1:0][PreCntW-1:0] pre_count;
  logic [NUM_STREAMS-1:0] alloc_fill;
  logic [NUM_STREAMS-1:0] charge_valid;
  bj_class_t [NUM_STREAMS-1:0] charge_aclass;
  logic [NUM_STREAMS-1:0] alloc_pop;
  logic [NUM_STREAMS-1:0] release_valid;

  logic init_done_q;

  // Free lists start full, so the unit is ready one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // Streams reading the same cell, served by one bank op
  always_comb begin
    for (int i = 0; i < NUM_STREAMS; i++) begin
      for (int j = 0; j < NUM_STREAMS; j++) begin
        rd_same[i][j] = rd_valid_i[i] && rd_valid_i[j] && rd_req_i[i].addr == rd_req_i[j].addr;
      end
    end
  end

  bj_bm_wheel u_wheel (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_o(bank_lane)
  );

  // Banks
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bj_bm_bank #(
        .BANK     (b),
        .NUM_LANES(NumLanes)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lane_i         (bank_lane[b]),
        .wr_valid_i     (wr_valid_i),
        .wr_req_i       (wr_req_i),
        .wr_gnt_o       (bank_wr_gnt[b]),
        .rd_valid_i     (rd_valid_i),
        .rd_req_i       (rd_req_i),
        .rd_same_i      (rd_same),
        .rd_gnt_o       (bank_rd_gnt[b]),
        .disc_valid_i   (disc_op_valid),
        .disc_cell_i    (disc_op_cell),
        .disc_read_i    (disc_op_read),
        .disc_stream_i  (disc_op_stream),
        .disc_aclass_i  (disc_op_aclass),
        .disc_gnt_o     (bank_disc_gnt[b]),
        .rsp_mask_o     (bank_rsp_mask[b]),
        .ret_valid_o    (bank_ret_valid[b]),
        .ret_lane_o     (bank_ret_lane[b]),
        .row_o          (bank_row[b]),
        .free_valid_o   (bank_free_valid[b]),
        .free_row_o     (bank_free_row[b]),
        .credit_valid_o (credit_valid[b]),
        .credit_stream_o(credit_stream[b]),
        .credit_aclass_o(credit_aclass[b]),
        .avail_valid_o  (avail_valid[b]),
        .avail_row_o    (avail_row[b]),
        .avail_ready_i  (avail_ready[b]),
        .free_count_o   (bank_free_count[b])
    );
  end

  // Grants
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] wr_gnt_by_bank;
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] rd_gnt_by_bank;
  logic [NUM_STREAMS-1:0][NUM_BANKS-1:0] rsp_by_bank;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wr_gnt_by_bank[s][b] = bank_wr_gnt[b][s];
        rd_gnt_by_bank[s][b] = bank_rd_gnt[b][s];
        rsp_by_bank[s][b]    = bank_rsp_mask[b][s];
      end
    end
  end

  always_comb begin
    wr_ready_o  = '0;
    rd_ready_o  = '0;
    disc_op_gnt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      wr_ready_o  = wr_ready_o | bank_wr_gnt[b];
      rd_ready_o  = rd_ready_o | bank_rd_gnt[b];
      disc_op_gnt = disc_op_gnt | bank_disc_gnt[b];
    end
  end

  // Read rows to their streams, chain rows to their lanes
  always_comb begin
    rd_rsp_valid_o = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_rsp_row_o[s] = bank_row[0];
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_rsp_mask[b][s]) begin
          rd_rsp_valid_o[s] = 1'b1;
          rd_rsp_row_o[s]   = bank_row[b];
        end
      end
    end
    disc_ret_valid = '0;
    disc_ret_next2 = '0;
    disc_ret_last  = '0;
    for (int l = 0; l < NumLanes; l++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_ret_valid[b] && 32'(bank_ret_lane[b]) == l) begin
          disc_ret_valid[l] = 1'b1;
          disc_ret_next2[l] = bank_row[b].next2;
          disc_ret_last[l]  = bank_row[b].last;
        end
      end
    end
  end

  bj_bm_discard #(
      .NUM_LANES(NumLanes)
  ) u_discard (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .disc_valid_i(disc_valid_i),
      .disc_ready_o(disc_ready_o),
      .disc_req_i  (disc_req_i),
      .op_valid_o  (disc_op_valid),
      .op_cell_o   (disc_op_cell),
      .op_read_o   (disc_op_read),
      .op_stream_o (disc_op_stream),
      .op_aclass_o (disc_op_aclass),
      .op_gnt_i    (disc_op_gnt),
      .ret_valid_i (disc_ret_valid),
      .ret_next2_i (disc_ret_next2),
      .ret_last_i  (disc_ret_last)
  );

  bj_bm_allocator u_allocator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .avail_valid_i(avail_valid),
      .avail_row_i  (avail_row),
      .avail_ready_o(avail_ready),
      .entitled_i   (entitled),
      .alloc_valid_o(alloc_valid_o),
      .alloc_cell_o (alloc_cell_o),
      .alloc_ready_i(alloc_ready_i),
      .pre_count_o  (pre_count),
      .fill_o       (alloc_fill)
  );

  // Admission events; an unused cell was never charged
  logic [NUM_STREAMS-1:0] wr_fire;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wr_fire[s]       = wr_valid_i[s] && wr_ready_o[s];
      charge_valid[s]  = wr_fire[s] && !wr_req_i[s].unused;
      release_valid[s] = wr_fire[s] && wr_req_i[s].unused;
      charge_aclass[s] = wr_req_i[s].aclass;
      alloc_pop[s]     = alloc_valid_o[s] && alloc_ready_i[s];
    end
  end

  bj_bm_admission u_admission (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg_i),
      .charge_valid_i (charge_valid),
      .charge_aclass_i(charge_aclass),
      .alloc_pop_i    (alloc_pop),
      .release_valid_i(release_valid),
      .credit_valid_i (credit_valid),
      .credit_stream_i(credit_stream),
      .credit_aclass_i(credit_aclass),
      .pre_count_i    (pre_count),
      .fill_i         (alloc_fill),
      .bank_free_i    (bank_free_count),
      .adm_ok_o       (adm_ok_o),
      .entitled_o     (entitled),
      .dry_o          (alloc_dry_o),
      .free_cells_o   (free_cells_o),
      .ctx_used_o     (ctx_used_o),
      .class_used_o   (class_used_o)
  );

  // Handshakes
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    `BJ_ASSERT(BmWrStable,
               wr_valid_i[s] && !wr_ready_o[s] |=> wr_valid_i[s] && $stable(wr_req_i[s]))
    // A read is not held: a bank grants from this cycle's requests alone, and
    // an express side lets a waiting staging read go for a visit its port's
    // preemptable frame needs
    `BJ_ASSERT(BmRdRspLatency, rd_valid_i[s] && rd_ready_o[s] |-> ##RD_LAT rd_rsp_valid_o[s])
    `BJ_ASSERT(BmRdRspOnlyAfterRead,
               rd_rsp_valid_o[s] |-> $past(rd_valid_i[s] && rd_ready_o[s], RD_LAT))
    `BJ_ASSERT(BmOneBankPerWrite, $onehot0(wr_gnt_by_bank[s]))
    `BJ_ASSERT(BmOneBankPerRead, $onehot0(rd_gnt_by_bank[s]))
    `BJ_ASSERT(BmOneRowPerStream, $onehot0(rsp_by_bank[s]))
    `BJ_ASSERT_KNOWN(BmWrValidKnown, wr_valid_i[s])
    `BJ_ASSERT_KNOWN(BmRdValidKnown, rd_valid_i[s])
    `BJ_ASSERT_KNOWN(BmAllocReadyKnown, alloc_ready_i[s])
  end
  `BJ_ASSERT_KNOWN(BmDiscValidKnown, disc_valid_i)

`ifdef BJ_ASSERT_ON
  // Debug copy of the free state of every cell, set on a free push and
  // cleared when a context pops the cell. It is not part of the design.
  logic [NUM_BANKS-1:0][BANK_ROWS-1:0] free_map_q;
  logic [NUM_BANKS-1:0] double_free;
  logic [NUM_STREAMS-1:0] alloc_not_free;
  logic [NUM_STREAMS-1:0] write_free;
  logic [NUM_STREAMS-1:0] read_free;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      double_free[b] = bank_free_valid[b] && free_map_q[b][bank_free_row[b]];
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      alloc_not_free[s] = alloc_pop[s] && !free_map_q[alloc_cell_o[s][BANK_W-1:0]][alloc_cell_o[s][CELL_W-1:BANK_W]];
      write_free[s] = wr_fire[s] && free_map_q[wr_req_i[s].addr[BANK_W-1:0]][wr_req_i[s].addr[CELL_W-1:BANK_W]];
      read_free[s] = rd_valid_i[s] && rd_ready_o[s] && free_map_q[rd_req_i[s].addr[BANK_W-1:0]][rd_req_i[s].addr[CELL_W-1:BANK_W]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < NUM_BANKS; b++) free_map_q[b] <= '1;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (bank_free_valid[b]) free_map_q[b][bank_free_row[b]] <= 1'b1;
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (alloc_pop[s])
          free_map_q[alloc_cell_o[s][BANK_W-1:0]][alloc_cell_o[s][CELL_W-1:BANK_W]] <= 1'b0;
      end
    end
  end

  `BJ_ASSERT(BmNoDoubleFree, double_free == '0)
  `BJ_ASSERT(BmAllocOnlyFree, alloc_not_free == '0)
  `BJ_ASSERT(BmWriteOnlyOwned, write_free == '0)
  `BJ_ASSERT(BmReadOnlyOwned, read_free == '0)
`endif

endmodule
