// Staging of the first two cells of every class head of one port. A head is
// read through the read stream of its class's side, cell 0 first and cell 1
// from cell 0's next pointer, and both rows land in a 16-entry RAM with one
// slot pair per class. A class slot is locked from the start of its frame
// until the fetcher has read its staged rows back, and only then is the next
// head of that class staged.

`include "bj_assert.svh"

module bj_tx_stage
  import bj_pkg::*;
#(
    localparam int TagW = CLASS_W + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     init_done_i,
    input  logic         [NUM_CLASSES-1:0]           preempt_i,
    input  logic         [NUM_CLASSES-1:0]           head_valid_i,
    input  bj_desc_t     [NUM_CLASSES-1:0]           head_desc_i,
    input  logic         [  NUM_SIDES-1:0]           start_i,
    input  bj_class_t    [  NUM_SIDES-1:0]           start_class_i,
    // Staging reads, handed to the side readers
    output logic         [  NUM_SIDES-1:0]           req_valid_o,
    input  logic         [  NUM_SIDES-1:0]           req_ready_i,
    output bj_rd_req_t   [  NUM_SIDES-1:0]           req_o,
    output logic         [  NUM_SIDES-1:0][TagW-1:0] req_tag_o,
    input  logic         [  NUM_SIDES-1:0]           rsp_valid_i,
    input  logic         [  NUM_SIDES-1:0][TagW-1:0] rsp_tag_i,
    input  bj_cell_row_t [  NUM_SIDES-1:0]           rsp_row_i,
    // Staged rows read back by the side fetchers
    input  logic         [  NUM_SIDES-1:0]           fetch_valid_i,
    input  logic         [  NUM_SIDES-1:0][TagW-1:0] fetch_tag_i,
    input  logic         [  NUM_SIDES-1:0]           fetch_done_i,
    output logic         [  NUM_SIDES-1:0]           fetch_grant_o,
    output bj_cell_row_t                             fetch_row_o,
    // Per class status
    output logic         [NUM_CLASSES-1:0]           staged_o,
    output bj_cell_t     [NUM_CLASSES-1:0]           next1_o,
    output bj_cell_t     [NUM_CLASSES-1:0]           next2_o
);

  localparam int RowW = $bits(bj_cell_row_t);
  localparam int SlotW = TagW;
  localparam int WriteDepth = 2;
  localparam int CreditW = $clog2(WriteDepth + 1);
  localparam int CountW = 2;

  typedef struct packed {
    logic [TagW-1:0] tag;
    bj_cell_row_t    row;
  } stage_write_t;

  logic [NUM_CLASSES-1:0][CountW-1:0] issued_q;
  logic [NUM_CLASSES-1:0][CountW-1:0] written_q;
  logic [NUM_CLASSES-1:0] lock_q;
  bj_cell_t [NUM_CLASSES-1:0] next1_q;
  bj_cell_t [NUM_CLASSES-1:0] next2_q;
  logic [NUM_SIDES-1:0][CreditW-1:0] inflight_q;

  logic [NUM_CLASSES-1:0][CountW-1:0] need;
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] candidate;
  bj_class_t [NUM_SIDES-1:0] pick;
  logic [NUM_SIDES-1:0] req_fire;

  logic [NUM_SIDES-1:0] wq_valid;
  logic [NUM_SIDES-1:0] wq_ready;
  logic [NUM_SIDES-1:0] wq_in_ready;
  logic [NUM_SIDES-1:0][CreditW-1:0] wq_count;
  stage_write_t [NUM_SIDES-1:0] wq_in;
  stage_write_t [NUM_SIDES-1:0] wq_out;

  logic ram_we;
  stage_write_t ram_write;
  logic ram_re;
  logic [SlotW-1:0] ram_raddr;

  // Cells to stage per head
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      need[c] = head_desc_i[c].cells > FRAME_CELLS_W'(1) ? CountW'(2) : CountW'(1);
      staged_o[c] = head_valid_i[c] && !lock_q[c] && written_q[c] == need[c];
    end
  end

  // Next staging read per side, highest class first
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      pick[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        candidate[s][c] = init_done_i && head_valid_i[c] && !lock_q[c]
            && issued_q[c] == written_q[c] && issued_q[c] < need[c]
            && 32'(preempt_i[c]) == s && inflight_q[s] < CreditW'(WriteDepth);
        if (candidate[s][c]) pick[s] = CLASS_W'(c);
      end
      req_valid_o[s] = |candidate[s];
      req_o[s].addr = issued_q[pick[s]] == '0 ? head_desc_i[pick[s]].head : next1_q[pick[s]];
      req_o[s].fanout = head_desc_i[pick[s]].fanout;
      req_o[s].stream = head_desc_i[pick[s]].stream;
      req_o[s].aclass = head_desc_i[pick[s]].aclass;
      req_tag_o[s] = {pick[s], issued_q[pick[s]][0]};
      req_fire[s] = req_valid_o[s] && req_ready_i[s];
    end
  end

  // Responses wait here for the single write port
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_write
    assign wq_in[s].tag = rsp_tag_i[s];
    assign wq_in[s].row = rsp_row_i[s];

    bj_fifo #(
        .WIDTH($bits(stage_write_t)),
        .DEPTH(WriteDepth)
    ) u_write_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (rsp_valid_i[s]),
        .in_ready_o (wq_in_ready[s]),
        .in_data_i  (wq_in[s]),
        .out_valid_o(wq_valid[s]),
        .out_ready_i(wq_ready[s]),
        .out_data_o (wq_out[s]),
        .count_o    (wq_count[s])
    );
  end

  assign wq_ready[SIDE_EXP] = 1'b1;
  assign wq_ready[SIDE_PRE] = !wq_valid[SIDE_EXP];
  assign ram_we = |wq_valid;
  assign ram_write = wq_valid[SIDE_EXP] ? wq_out[SIDE_EXP] : wq_out[SIDE_PRE];

  // Fetch port, express side first
  assign fetch_grant_o[SIDE_EXP] = fetch_valid_i[SIDE_EXP];
  assign fetch_grant_o[SIDE_PRE] = fetch_valid_i[SIDE_PRE] && !fetch_valid_i[SIDE_EXP];
  assign ram_re = |fetch_valid_i;
  assign ram_raddr = fetch_valid_i[SIDE_EXP] ? fetch_tag_i[SIDE_EXP] : fetch_tag_i[SIDE_PRE];

  bj_ram_tp #(
      .DEPTH(NUM_CLASSES * 2),
      .WIDTH(RowW)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_write.tag),
      .wdata_i(ram_write.row),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(fetch_row_o)
  );

  // Slot state per class
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q   <= '0;
      written_q  <= '0;
      lock_q     <= '0;
      next1_q    <= '0;
      next2_q    <= '0;
      inflight_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (req_fire[s]) issued_q[pick[s]] <= issued_q[pick[s]] + 1'b1;
        inflight_q[s] <= inflight_q[s] + CreditW'(req_fire[s])
            - CreditW'(wq_valid[s] && wq_ready[s]);
      end

      if (ram_we) begin
        written_q[ram_write.tag[TagW-1:1]] <= written_q[ram_write.tag[TagW-1:1]] + 1'b1;
        next1_q[ram_write.tag[TagW-1:1]]   <= ram_write.row.next1;
        next2_q[ram_write.tag[TagW-1:1]]   <= ram_write.row.next2;
      end

      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start_i[s]) begin
          issued_q[start_class_i[s]]  <= '0;
          written_q[start_class_i[s]] <= '0;
          lock_q[start_class_i[s]]    <= 1'b1;
        end
      end

      for (int s = 0; s < NUM_SIDES; s++) begin
        if (fetch_grant_o[s] && fetch_done_i[s]) lock_q[fetch_tag_i[s][TagW-1:1]] <= 1'b0;
      end
    end
  end

  assign next1_o = next1_q;
  assign next2_o = next2_q;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    `BJ_ASSERT(StageIssuedBound, issued_q[c] <= CountW'(2))
    `BJ_ASSERT(StageWrittenBound, written_q[c] <= issued_q[c])
    `BJ_ASSERT(StageLockedIdle, lock_q[c] |-> issued_q[c] == '0)
  end

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side_check
    `BJ_ASSERT(StageWriteNoOverflow, rsp_valid_i[s] |-> wq_in_ready[s])
    `BJ_ASSERT(StageCreditBound, inflight_q[s] <= CreditW'(WriteDepth))
    `BJ_ASSERT(StageWriteCount, wq_count[s] <= inflight_q[s])
    `BJ_ASSERT(StageStartStaged, start_i[s] |-> staged_o[start_class_i[s]])
  end

  `BJ_ASSERT(StageOneWriteFlow,
             !(req_fire[SIDE_EXP] && req_fire[SIDE_PRE] && pick[SIDE_EXP] == pick[SIDE_PRE]))

endmodule
