// Prefetch and staging of one port. Each class has two entries, and a queue
// head is popped into a free entry as soon as there is one, so the next frame
// of a class is staged while the current one is on the wire. An entry holds
// the frame's first cells, as many as cover the longest first bank read at
// the port's speed, read in order through the read stream of the class's
// side. Cells 0 and 1 come from desc.head and desc.second and every later one
// from the next2 pointer of the row two before it. The rows land in a RAM kept
// as two copies, so that both sides can start a frame in the same cycle.
// Frames start from the front entry, which stays locked until the fetcher has
// read its rows. A cut-through descriptor stages nothing, because its cells
// may not be written yet. An entry's reads stay on one side while any of
// them is in flight, because rows must land in cell order.

`include "bj_assert.svh"

module bj_tx_stage
  import bj_pkg::*;
#(
    localparam int TagW = TX_STAGE_TAG_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              init_done_i,
    input  bj_speed_e                                         speed_i,
    input  logic         [NUM_CLASSES-1:0]                    preempt_i,
    // Queue heads
    input  logic         [NUM_CLASSES-1:0]                    head_valid_i,
    input  bj_desc_t     [NUM_CLASSES-1:0]                    head_desc_i,
    output logic         [NUM_CLASSES-1:0]                    pop_o,
    // Frame starts
    input  logic         [  NUM_SIDES-1:0]                    start_i,
    input  bj_class_t    [  NUM_SIDES-1:0]                    start_class_i,
    // Staging reads, handed to the side readers
    output logic         [  NUM_SIDES-1:0]                    req_valid_o,
    input  logic         [  NUM_SIDES-1:0]                    req_ready_i,
    output bj_rd_req_t   [  NUM_SIDES-1:0]                    req_o,
    output logic         [  NUM_SIDES-1:0][         TagW-1:0] req_tag_o,
    input  logic         [  NUM_SIDES-1:0]                    rsp_valid_i,
    input  logic         [  NUM_SIDES-1:0][         TagW-1:0] rsp_tag_i,
    input  bj_cell_row_t [  NUM_SIDES-1:0]                    rsp_row_i,
    // Staged rows read back by the side fetchers
    input  logic         [  NUM_SIDES-1:0]                    fetch_valid_i,
    input  logic         [  NUM_SIDES-1:0][         TagW-1:0] fetch_tag_i,
    input  logic         [  NUM_SIDES-1:0]                    fetch_done_i,
    output logic         [  NUM_SIDES-1:0]                    fetch_grant_o,
    output bj_cell_row_t [  NUM_SIDES-1:0]                    fetch_row_o,
    // Front entry of every class
    output logic         [NUM_CLASSES-1:0]                    staged_o,
    output logic         [NUM_CLASSES-1:0]                    held_o,
    output logic         [NUM_CLASSES-1:0]                    front_o,
    output bj_desc_t     [NUM_CLASSES-1:0]                    front_desc_o,
    output logic         [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] front_staged_o,
    output bj_cell_t     [NUM_CLASSES-1:0]                    front_next1_o,
    output bj_cell_t     [NUM_CLASSES-1:0]                    front_next2_o
);

  localparam int Entries = 2;
  localparam int RowW = $bits(bj_cell_row_t);
  localparam int WriteDepth = 2;
  localparam int CreditW = $clog2(WriteDepth + 1);
  localparam int CountW = TX_STAGE_W;
  localparam int IdxW = TX_CELL_IDX_W;
  localparam int SlotW = CLASS_W + 1;

  typedef struct packed {
    logic [TagW-1:0] tag;
    bj_cell_row_t    row;
  } stage_write_t;

  // Entry state: valid holds a popped head, lock marks a started frame whose
  // rows are still to be fetched
  logic [NUM_CLASSES-1:0][Entries-1:0] valid_q;
  logic [NUM_CLASSES-1:0][Entries-1:0] lock_q;
  bj_desc_t [NUM_CLASSES-1:0][Entries-1:0] desc_q;
  logic [NUM_CLASSES-1:0][Entries-1:0][CountW-1:0] issued_q;
  logic [NUM_CLASSES-1:0][Entries-1:0][CountW-1:0] written_q;
  // Addresses of the next cells, by the parity of the cell index
  bj_cell_t [NUM_CLASSES-1:0][Entries-1:0][1:0] ahead_q;
  logic [NUM_CLASSES-1:0] front_q;
  // Side of the last staging read of each entry
  logic [NUM_CLASSES-1:0][Entries-1:0] side_q;
  logic [NUM_SIDES-1:0][CreditW-1:0] inflight_q;

  logic [NUM_CLASSES-1:0][Entries-1:0][CountW-1:0] need;
  logic [NUM_CLASSES-1:0] fill;
  logic [NUM_SIDES-1:0][NUM_CLASSES*Entries-1:0] candidate;
  logic [NUM_SIDES-1:0][SlotW-1:0] pick;
  bj_class_t [NUM_SIDES-1:0] pick_class;
  logic [NUM_SIDES-1:0] pick_entry;
  bj_desc_t [NUM_SIDES-1:0] pick_desc;
  logic [NUM_SIDES-1:0][CountW-1:0] pick_issued;
  logic [NUM_CLASSES-1:0][Entries-1:0] settled;
  logic [NUM_SIDES-1:0] req_fire;

  logic [NUM_SIDES-1:0] wq_valid;
  logic [NUM_SIDES-1:0] wq_ready;
  logic [NUM_SIDES-1:0] wq_in_ready;
  logic [NUM_SIDES-1:0][CreditW-1:0] wq_count;
  stage_write_t [NUM_SIDES-1:0] wq_in;
  stage_write_t [NUM_SIDES-1:0] wq_out;

  logic ram_we;
  stage_write_t ram_write;
  bj_class_t write_class;
  logic write_entry;
  logic write_odd;
  logic [CountW-1:0] depth;

  // Cells to stage per entry, the whole frame if it is short
  assign depth = tx_stage_depth(speed_i);

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int e = 0; e < Entries; e++) begin
        if (desc_q[c][e].cut) need[c][e] = '0;
        else if (desc_q[c][e].cells >= FRAME_CELLS_W'(depth)) need[c][e] = depth;
        else if (desc_q[c][e].cells == '0) need[c][e] = CountW'(1);
        else need[c][e] = CountW'(desc_q[c][e].cells);
      end
    end
  end

  // Pop into the front entry when it is free, else into the other one
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      fill[c] = valid_q[c][front_q[c]] ? !front_q[c] : front_q[c];
      pop_o[c] = init_done_i && head_valid_i[c] && !valid_q[c][fill[c]] && !lock_q[c][fill[c]];
      staged_o[c] = valid_q[c][front_q[c]] && written_q[c][front_q[c]] >= need[c][front_q[c]]
          && issued_q[c][front_q[c]] == written_q[c][front_q[c]];
      held_o[c] = valid_q[c][front_q[c]];
      front_o[c] = front_q[c];
      front_desc_o[c] = desc_q[c][front_q[c]];
      front_staged_o[c] = FRAME_CELLS_W'(written_q[c][front_q[c]]);
      front_next1_o[c] = ahead_q[c][front_q[c]][written_q[c][front_q[c]][0]];
      front_next2_o[c] = ahead_q[c][front_q[c]][!written_q[c][front_q[c]][0]];
    end
  end

  // A status change moves an entry's reads to the other side only once every
  // read issued on the old side has written its row. Otherwise a row from the
  // new side can land first, and written_q then lets a read of cell k + 2 go
  // out with the address of cell k, which frees that cell before its last
  // reader.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int e = 0; e < Entries; e++) begin
        settled[c][e] = issued_q[c][e] == written_q[c][e] || side_q[c][e] == preempt_i[c];
      end
    end
  end

  // Next staging read per side, highest class first and its front entry first
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      pick[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int k = 0; k < Entries; k++) begin
          automatic logic e = k == 0 ? !front_q[c] : front_q[c];
          candidate[s][c*Entries+k] = init_done_i && valid_q[c][e]
              && issued_q[c][e] < need[c][e] && 32'(issued_q[c][e]) < 32'(written_q[c][e]) + 2
              && 32'(preempt_i[c]) == s && settled[c][e]
              && inflight_q[s] < CreditW'(WriteDepth);
          if (candidate[s][c*Entries+k]) pick[s] = {CLASS_W'(c), e};
        end
      end
      pick_class[s] = pick[s][SlotW-1:1];
      pick_entry[s] = pick[s][0];
      pick_desc[s] = desc_q[pick_class[s]][pick_entry[s]];
      pick_issued[s] = issued_q[pick_class[s]][pick_entry[s]];
      req_valid_o[s] = |candidate[s];
      req_o[s].addr = ahead_q[pick_class[s]][pick_entry[s]][pick_issued[s][0]];
      req_o[s].fanout = pick_desc[s].fanout;
      req_o[s].stream = pick_desc[s].stream;
      req_o[s].aclass = pick_desc[s].aclass;
      req_tag_o[s] = {pick[s], IdxW'(pick_issued[s])};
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
  assign write_class = ram_write.tag[TagW-1:IdxW+1];
  assign write_entry = ram_write.tag[IdxW];
  assign write_odd = ram_write.tag[0];

  // One staged-row copy per side, written together
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_copy
    assign fetch_grant_o[s] = fetch_valid_i[s];

    bj_ram_tp #(
        .DEPTH(NUM_CLASSES * Entries * (2 ** IdxW)),
        .WIDTH(RowW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (ram_we),
        .waddr_i(ram_write.tag),
        .wdata_i(ram_write.row),
        .re_i   (fetch_valid_i[s]),
        .raddr_i(fetch_tag_i[s]),
        .rdata_o(fetch_row_o[s])
    );
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      lock_q     <= '0;
      issued_q   <= '0;
      written_q  <= '0;
      ahead_q    <= '0;
      front_q    <= '0;
      side_q     <= '0;
      inflight_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (req_fire[s]) begin
          issued_q[pick_class[s]][pick_entry[s]] <= pick_issued[s] + 1'b1;
          side_q[pick_class[s]][pick_entry[s]]   <= 1'(s);
        end
        inflight_q[s] <= inflight_q[s] + CreditW'(req_fire[s])
            - CreditW'(wq_valid[s] && wq_ready[s]);
      end

      // Row k points at cell k + 2, of the same parity
      if (ram_we) begin
        written_q[write_class][write_entry] <= written_q[write_class][write_entry] + 1'b1;
        ahead_q[write_class][write_entry][write_odd] <= ram_write.row.next2;
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (pop_o[c]) begin
          valid_q[c][fill[c]]    <= 1'b1;
          issued_q[c][fill[c]]   <= '0;
          written_q[c][fill[c]]  <= '0;
          ahead_q[c][fill[c]][0] <= head_desc_i[c].head;
          ahead_q[c][fill[c]][1] <= head_desc_i[c].second;
        end
      end

      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start_i[s]) begin
          valid_q[start_class_i[s]][front_q[start_class_i[s]]] <= 1'b0;
          lock_q[start_class_i[s]][front_q[start_class_i[s]]] <=
              !desc_q[start_class_i[s]][front_q[start_class_i[s]]].cut;
          front_q[start_class_i[s]] <= !front_q[start_class_i[s]];
        end
      end

      for (int s = 0; s < NUM_SIDES; s++) begin
        if (fetch_grant_o[s] && fetch_done_i[s]) begin
          lock_q[fetch_tag_i[s][TagW-1:IdxW+1]][fetch_tag_i[s][IdxW]] <= 1'b0;
        end
      end
    end
  end

  // Descriptors need no reset, valid_q qualifies them
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pop_o[c]) desc_q[c][fill[c]] <= head_desc_i[c];
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    `BJ_ASSERT(StageFrontFirst, !valid_q[c][front_q[c]] |-> !valid_q[c][!front_q[c]])
    `BJ_ASSERT(StagePopFree, pop_o[c] |-> !valid_q[c][fill[c]] && !lock_q[c][fill[c]])
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      `BJ_ASSERT(StageIssuedBound, 32'(issued_q[c][e]) <= TX_STAGE_MAX)
      `BJ_ASSERT(StageAheadKnown, 32'(issued_q[c][e]) <= 32'(written_q[c][e]) + 2)
      `BJ_ASSERT(StageWrittenBound, written_q[c][e] <= issued_q[c][e])
      `BJ_ASSERT(StageLockedNotHeld, !(lock_q[c][e] && valid_q[c][e]))
    end
  end

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side_check
    `BJ_ASSERT(StageWriteNoOverflow, rsp_valid_i[s] |-> wq_in_ready[s])
    `BJ_ASSERT(StageCreditBound, inflight_q[s] <= CreditW'(WriteDepth))
    `BJ_ASSERT(StageWriteCount, wq_count[s] <= inflight_q[s])
    `BJ_ASSERT(StageStartStaged, start_i[s] |-> staged_o[start_class_i[s]])
    `BJ_ASSERT(StageEntryOneSide,
               req_fire[s] |-> issued_q[pick_class[s]][pick_entry[s]] == written_q[pick_class[s]][pick_entry[s]]
        || 32'(side_q[pick_class[s]][pick_entry[s]]) == s)
    `BJ_ASSERT(StageFetchLocked,
               fetch_grant_o[s] |-> start_i[s]
        || lock_q[fetch_tag_i[s][TagW-1:IdxW+1]][fetch_tag_i[s][IdxW]])
  end

  `BJ_ASSERT(StageWriteHeld, ram_we |-> valid_q[write_class][write_entry])
  `BJ_ASSERT(StageWriteInOrder,
             ram_we |-> ram_write.tag[IdxW-1:0] == IdxW'(written_q[write_class][write_entry]))
  `BJ_ASSERT(
      StageFetchTagsApart,
      fetch_valid_i[SIDE_EXP] && fetch_valid_i[SIDE_PRE] |-> fetch_tag_i[SIDE_EXP][TagW-1:IdxW+1] != fetch_tag_i[SIDE_PRE][TagW-1:IdxW+1])
  `BJ_ASSERT(StageOneWriteFlow,
             !(req_fire[SIDE_EXP] && req_fire[SIDE_PRE] && pick[SIDE_EXP] == pick[SIDE_PRE]))
  `BJ_ASSERT(
      StageOneStartPerClass,
      !(start_i[SIDE_EXP] && start_i[SIDE_PRE] && start_class_i[SIDE_EXP] == start_class_i[SIDE_PRE]))

endmodule
