// One cell bank with its wheel grant, read counts and free list. Every cycle
// the bank belongs to one wheel lane, and the lane's access or, on a spare
// visit, one other access wins the bank. A read also serves every other stream
// asking for the same cell in that cycle. The op reaches the cell RAM one
// cycle later, and the read count, the free push and the credit follow in the
// stage after that. Read rows leave on row_o three cycles after the grant. An
// unused cell write skips the RAM and the count and only frees the cell.

`include "bj_assert.svh"

module bj_bm_bank
  import bj_pkg::*;
#(
    parameter int BANK = 0,
    parameter int NUM_LANES = NUM_DISC_LANES,
    localparam int LaneW = NUM_LANES > 1 ? $clog2(NUM_LANES) : 1
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // Owner lane of this cycle, and the requests
    input  logic         [     LANE_W-1:0]                  lane_i,
    input  logic         [NUM_STREAMS-1:0]                  wr_valid_i,
    input  bj_wr_req_t   [NUM_STREAMS-1:0]                  wr_req_i,
    output logic         [NUM_STREAMS-1:0]                  wr_gnt_o,
    input  logic         [NUM_STREAMS-1:0]                  rd_valid_i,
    input  bj_rd_req_t   [NUM_STREAMS-1:0]                  rd_req_i,
    input  logic         [NUM_STREAMS-1:0][NUM_STREAMS-1:0] rd_same_i,
    output logic         [NUM_STREAMS-1:0]                  rd_gnt_o,
    input  logic         [  NUM_LANES-1:0]                  disc_valid_i,
    input  bj_cell_t     [  NUM_LANES-1:0]                  disc_cell_i,
    input  logic         [  NUM_LANES-1:0]                  disc_read_i,
    input  bj_stream_t   [  NUM_LANES-1:0]                  disc_stream_i,
    input  bj_class_t    [  NUM_LANES-1:0]                  disc_aclass_i,
    output logic         [  NUM_LANES-1:0]                  disc_gnt_o,
    // Read rows and discard rows, three cycles after the grant
    output logic         [NUM_STREAMS-1:0]                  rsp_mask_o,
    output logic                                            ret_valid_o,
    output logic         [      LaneW-1:0]                  ret_lane_o,
    output bj_cell_row_t                                    row_o,
    // Freed cells and their credit
    output logic                                            free_valid_o,
    output logic         [      ROW_W-1:0]                  free_row_o,
    output logic                                            credit_valid_o,
    output bj_stream_t                                      credit_stream_o,
    output bj_class_t                                       credit_aclass_o,
    // Free list towards the allocator
    output logic                                            avail_valid_o,
    output logic         [      ROW_W-1:0]                  avail_row_o,
    input  logic                                            avail_ready_i,
    output logic         [        ROW_W:0]                  free_count_o
);

  localparam int ReadersW = $clog2(NUM_STREAMS + 1);

  typedef enum logic [1:0] {
    OP_NONE  = 2'd0,
    OP_WRITE = 2'd1,
    OP_READ  = 2'd2,
    OP_DISC  = 2'd3
  } op_e;

  logic [NUM_STREAMS-1:0] wr_here, rd_here;
  logic [NUM_LANES-1:0] disc_here;
  logic spare;
  logic [NUM_STREAMS-1:0] rd_pick;
  logic [ReadersW-1:0] readers;

  // Slot op fields, stage 1 and stage 2
  op_e op_d, op_q, op2_q;
  logic [ROW_W-1:0] row_d, row_q, row2_q;
  logic [NUM_STREAMS-1:0] mask_d, mask_q, mask2_q;
  logic [READ_COUNT_W-1:0] reads_d, reads_q;
  bj_stream_t owner_d, owner_q, owner2_q;
  bj_class_t aclass_d, aclass_q, aclass2_q;
  logic [FANOUT_W-1:0] fanout_d, fanout_q;
  logic disc_read_d, disc_read_q, disc_read2_q;
  logic unused_d, unused_q, unused2_q;
  logic [LaneW-1:0] lane_d, lane_q, lane2_q;
  bj_cell_row_t wdata_d, wdata_q;

  logic ram_req;
  bj_cell_row_t ram_rdata;
  logic reached;
  logic free_d;

  logic [NUM_STREAMS-1:0] rsp_mask_q;
  logic ret_valid_q;
  logic [LaneW-1:0] ret_lane_q;
  bj_cell_row_t row_out_q;
  logic credit_valid_q;
  bj_stream_t credit_stream_q;
  bj_class_t credit_aclass_q;

  // Requests for this bank
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_here[s] = rd_valid_i[s] && 32'(rd_req_i[s].addr[BANK_W-1:0]) == BANK;
      wr_here[s] = wr_valid_i[s] && 32'(wr_req_i[s].addr[BANK_W-1:0]) == BANK;
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      disc_here[l] = disc_valid_i[l] && 32'(disc_cell_i[l][BANK_W-1:0]) == BANK;
    end
  end

  bj_bm_wheel_grant #(
      .NUM_LANES(NUM_LANES)
  ) u_grant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lane_i     (lane_i),
      .wr_here_i  (wr_here),
      .rd_here_i  (rd_here),
      .disc_here_i(disc_here),
      .wr_gnt_o   (wr_gnt_o),
      .rd_gnt_o   (rd_pick),
      .disc_gnt_o (disc_gnt_o),
      .spare_o    (spare)
  );

  // Grants back to the requesters; readers of the winner's cell ride along
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      rd_gnt_o[s] = (rd_pick & rd_same_i[s]) != '0;
    end
    readers = '0;
    for (int s = 0; s < NUM_STREAMS; s++) readers += ReadersW'(rd_gnt_o[s]);
  end

  // Winning op
  always_comb begin
    op_d = OP_NONE;
    row_d = '0;
    mask_d = rd_gnt_o;
    reads_d = READ_COUNT_W'(readers);
    owner_d = '0;
    aclass_d = '0;
    fanout_d = '0;
    disc_read_d = 1'b0;
    unused_d = 1'b0;
    lane_d = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (rd_pick[s]) begin
        op_d = OP_READ;
        row_d = rd_req_i[s].addr[CELL_W-1:BANK_W];
        owner_d = rd_req_i[s].stream;
        aclass_d = rd_req_i[s].aclass;
        fanout_d = rd_req_i[s].fanout;
      end
      if (wr_gnt_o[s]) begin
        op_d = OP_WRITE;
        row_d = wr_req_i[s].addr[CELL_W-1:BANK_W];
        unused_d = wr_req_i[s].unused;
      end
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      if (disc_gnt_o[l]) begin
        op_d = OP_DISC;
        row_d = disc_cell_i[l][CELL_W-1:BANK_W];
        owner_d = disc_stream_i[l];
        aclass_d = disc_aclass_i[l];
        disc_read_d = disc_read_i[l];
        lane_d = LaneW'(l);
      end
    end
  end

  // Write row. The write grant is one-hot, so an AND-OR of the rows replaces
  // a priority chain of 18 multiplexers on every one of the row's bits.
  always_comb begin
    wdata_d = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wdata_d = wdata_d | ({$bits(bj_cell_row_t) {wr_gnt_o[s]}} & wr_req_i[s].row);
    end
  end

  // Stage 1: cell RAM access and count read
  assign ram_req = (op_q == OP_WRITE && !unused_q) || op_q == OP_READ ||
      (op_q == OP_DISC && disc_read_q);

  bj_ram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH($bits(bj_cell_row_t))
  ) u_cells (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (op_q == OP_WRITE),
      .addr_i (row_q),
      .wdata_i(wdata_q),
      .rdata_o(ram_rdata)
  );

  bj_bm_read_count u_read_count (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (op_q == OP_READ),
      .reads_i  (reads_q),
      .clear_i  (op_q == OP_WRITE && !unused_q),
      .row_i    (row_q),
      .fanout_i (fanout_q),
      .reached_o(reached)
  );

  // Stage 2: free and credit
  assign free_d = reached || op2_q == OP_DISC || (op2_q == OP_WRITE && unused2_q);

  bj_bm_free_list u_free_list (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (free_d),
      .push_row_i (row2_q),
      .out_valid_o(avail_valid_o),
      .out_row_o  (avail_row_o),
      .out_ready_i(avail_ready_i),
      .count_o    (free_count_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q            <= OP_NONE;
      row_q           <= '0;
      mask_q          <= '0;
      reads_q         <= '0;
      owner_q         <= '0;
      aclass_q        <= '0;
      fanout_q        <= '0;
      disc_read_q     <= 1'b0;
      unused_q        <= 1'b0;
      lane_q          <= '0;
      op2_q           <= OP_NONE;
      row2_q          <= '0;
      mask2_q         <= '0;
      owner2_q        <= '0;
      aclass2_q       <= '0;
      disc_read2_q    <= 1'b0;
      unused2_q       <= 1'b0;
      lane2_q         <= '0;
      rsp_mask_q      <= '0;
      ret_valid_q     <= 1'b0;
      ret_lane_q      <= '0;
      credit_valid_q  <= 1'b0;
      credit_stream_q <= '0;
      credit_aclass_q <= '0;
    end else begin
      op_q            <= op_d;
      row_q           <= row_d;
      mask_q          <= op_d == OP_READ ? mask_d : '0;
      reads_q         <= reads_d;
      owner_q         <= owner_d;
      aclass_q        <= aclass_d;
      fanout_q        <= fanout_d;
      disc_read_q     <= disc_read_d;
      unused_q        <= unused_d;
      lane_q          <= lane_d;
      op2_q           <= op_q;
      row2_q          <= row_q;
      mask2_q         <= mask_q;
      owner2_q        <= owner_q;
      aclass2_q       <= aclass_q;
      disc_read2_q    <= disc_read_q;
      unused2_q       <= unused_q;
      lane2_q         <= lane_q;
      rsp_mask_q      <= mask2_q;
      ret_valid_q     <= op2_q == OP_DISC && disc_read2_q;
      ret_lane_q      <= lane2_q;
      credit_valid_q  <= free_d && op2_q != OP_WRITE;
      credit_stream_q <= owner2_q;
      credit_aclass_q <= aclass2_q;
    end
  end

  // Row data needs no reset
  always_ff @(posedge clk_i) begin
    if (op_d == OP_WRITE && !unused_d) wdata_q <= wdata_d;
    if (op2_q == OP_READ || (op2_q == OP_DISC && disc_read2_q)) row_out_q <= ram_rdata;
  end

  assign rsp_mask_o      = rsp_mask_q;
  assign ret_valid_o     = ret_valid_q;
  assign ret_lane_o      = ret_lane_q;
  assign row_o           = row_out_q;
  assign free_valid_o    = free_d;
  assign free_row_o      = row2_q;
  assign credit_valid_o  = credit_valid_q;
  assign credit_stream_o = credit_stream_q;
  assign credit_aclass_o = credit_aclass_q;

  `BJ_ASSERT(BankOneAccess, $onehot0({rd_pick, wr_gnt_o, disc_gnt_o}))
  `BJ_ASSERT(BankSpareOnlyIdle, spare |-> ({rd_pick, wr_gnt_o, disc_gnt_o} != '0))
  `BJ_ASSERT(BankGrantMatchesOp, (op_d != OP_NONE) == ({rd_gnt_o, wr_gnt_o, disc_gnt_o} != '0))
  `BJ_ASSERT(BankReadGrantInBank, (rd_gnt_o & ~rd_valid_i) == '0)
  `BJ_ASSERT(BankWriteGrantInBank, (wr_gnt_o & ~wr_valid_i) == '0)
  `BJ_ASSERT(BankDiscGrantInBank, (disc_gnt_o & ~disc_valid_i) == '0)
  `BJ_ASSERT(BankPickGranted, (rd_pick & ~rd_gnt_o) == '0)
  `BJ_ASSERT(BankReadersFit, 32'(readers) < (1 << READ_COUNT_W))
  `BJ_ASSERT(BankFreeNotOnWrite, free_d && op2_q == OP_WRITE |-> unused2_q)
  `BJ_ASSERT(BankUnusedNoRam, op_q == OP_WRITE && unused_q |-> !ram_req)
  `BJ_ASSERT(BankRspFollowsRead, op_q == OP_READ |=> ##1 rsp_mask_q == $past(mask_q, 2))
  `BJ_ASSERT(BankRspOnlyRead, op_q != OP_READ |-> mask_q == '0)
  `BJ_ASSERT_KNOWN(BankOpKnown, op_q)

endmodule
