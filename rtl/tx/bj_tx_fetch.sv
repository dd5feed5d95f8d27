// Row fetcher and beat slicer of one transmit side. The staged rows of a
// frame come from the staging RAM and the rest from the reader's cell FIFO, in
// order, into a current and a next row register. The current row is cut into
// 16-octet beats by its octet count.

`include "bj_assert.svh"

module bj_tx_fetch
  import bj_pkg::*;
#(
    localparam int TagW = TX_STAGE_TAG_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  bj_class_t                        start_class_i,
    input  logic                             start_entry_i,
    input  logic         [FRAME_CELLS_W-1:0] start_cells_i,
    input  logic         [FRAME_CELLS_W-1:0] start_staged_i,
    // Staging RAM
    output logic                             stage_valid_o,
    output logic         [         TagW-1:0] stage_tag_o,
    output logic                             stage_done_o,
    input  logic                             stage_grant_i,
    input  bj_cell_row_t                     stage_row_i,
    // Reader cell FIFO
    input  logic                             cell_valid_i,
    output logic                             cell_ready_o,
    input  bj_cell_row_t                     cell_row_i,
    // Beats
    output logic                             beat_valid_o,
    input  logic                             beat_ready_i,
    output bj_beat_t                         beat_o,
    output logic                             beat_first_o,
    // First octets of the following beat, for a pop
    input  logic                             need_peek_i,
    output logic         [             31:0] beat_peek_o,
    // Head row fields, valid from the first beat on
    output bj_ts_t                           head_ts_o,
    output logic                             head_err_o
);

  localparam int BeatW = $clog2(BEATS_PER_CELL);

  logic active_q;
  bj_class_t class_q;
  logic entry_q;
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [FRAME_CELLS_W-1:0] staged_q;
  logic [FRAME_CELLS_W-1:0] source_q;
  logic pend_q;
  logic pend_first_q;

  logic cur_valid_q;
  logic cur_first_q;
  logic [BeatW-1:0] cur_beat_q;
  bj_cell_row_t cur_row_q;
  logic next_valid_q;
  logic next_first_q;
  bj_cell_row_t next_row_q;

  bj_ts_t head_ts_q;
  logic head_err_q;

  logic issuing;
  bj_class_t issue_class;
  logic issue_entry;
  logic [FRAME_CELLS_W-1:0] issue_cells;
  logic [FRAME_CELLS_W-1:0] issue_source;
  logic [FRAME_CELLS_W-1:0] staged_cells;
  logic stage_fire;
  logic take_cell;
  logic in_valid;
  logic in_first;
  bj_cell_row_t in_row;
  logic cur_free;
  logic beat_fire;
  logic [CELL_COUNT_W-1:0] beat_octets;
  logic load_cur;
  bj_cell_row_t load_row;
  logic load_first;
  logic next_write;
  logic bypass;
  logic cur_final;
  logic cur_leaves;
  bj_cell_row_t view_row;
  logic [BeatW-1:0] view_beat;
  logic view_first;
  logic view_final;
  logic head_err;
  logic peek_ready;
  logic [BeatW-1:0] peek_beat;
  logic unused_row;

  // Staging reads, from the start cycle on
  assign issuing = start_i || active_q;
  assign issue_class = start_i ? start_class_i : class_q;
  assign issue_entry = start_i ? start_entry_i : entry_q;
  assign issue_cells = start_i ? start_cells_i : cells_q;
  assign issue_source = start_i ? '0 : source_q;
  assign staged_cells = start_i ? start_staged_i : staged_q;

  assign stage_valid_o = issuing && issue_source < staged_cells && !pend_q && !next_valid_q;
  assign stage_tag_o = {issue_class, issue_entry, TX_CELL_IDX_W'(issue_source)};
  assign stage_done_o = issue_source + 1'b1 == staged_cells;
  assign stage_fire = stage_valid_o && stage_grant_i;

  // Reader rows once both staged rows are on their way
  assign cur_final = cur_beat_q == BeatW'((cur_row_q.count - 1'b1) >> 4);
  assign cur_leaves = cur_valid_q && cur_final && beat_ready_i
      && (!need_peek_i || cur_row_q.last || next_valid_q);
  assign take_cell = active_q && !pend_q && source_q >= staged_cells && source_q < cells_q
      && cell_valid_i && (cur_leaves || !next_valid_q);
  assign cell_ready_o = take_cell;

  assign in_valid = pend_q || take_cell;
  assign in_first = pend_q && pend_first_q;
  assign in_row = pend_q ? stage_row_i : cell_row_i;

  // A row arriving while both registers are empty offers its first beat at once
  assign bypass = !cur_valid_q && !next_valid_q && in_valid;
  assign view_row = bypass ? in_row : cur_row_q;
  assign view_beat = bypass ? '0 : cur_beat_q;
  assign view_first = bypass ? in_first : cur_first_q;
  assign view_final = view_beat == BeatW'((view_row.count - 1'b1) >> 4);
  assign beat_fire = beat_valid_o && beat_ready_i;

  assign cur_free = !cur_valid_q || (beat_fire && view_final);
  assign load_cur = cur_free && (next_valid_q || in_valid) && !(bypass && beat_fire && view_final);
  assign load_row = next_valid_q ? next_row_q : in_row;
  assign load_first = next_valid_q ? next_first_q : in_first;
  assign next_write = in_valid && (!cur_free || next_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      class_q      <= '0;
      entry_q      <= 1'b0;
      cells_q      <= '0;
      staged_q     <= '0;
      source_q     <= '0;
      pend_q       <= 1'b0;
      pend_first_q <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        class_q  <= start_class_i;
        entry_q  <= start_entry_i;
        cells_q  <= start_cells_i;
        staged_q <= start_staged_i;
      end

      if (stage_fire || take_cell) begin
        source_q <= issue_source + 1'b1;
        if (issue_source + 1'b1 == issue_cells) active_q <= 1'b0;
      end else if (start_i) begin
        source_q <= '0;
      end

      pend_q <= stage_fire;
      pend_first_q <= issue_source == '0;
    end
  end

  // Current and next rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_first_q  <= 1'b0;
      cur_beat_q   <= '0;
      next_valid_q <= 1'b0;
      next_first_q <= 1'b0;
      head_err_q   <= 1'b0;
      head_ts_q    <= '0;
    end else begin
      if (load_cur) begin
        cur_valid_q <= 1'b1;
        cur_first_q <= load_first;
        cur_beat_q  <= bypass && beat_fire ? BeatW'(1) : '0;
      end else if (cur_free) begin
        cur_valid_q <= 1'b0;
      end else if (beat_fire) begin
        cur_beat_q <= cur_beat_q + 1'b1;
      end

      if (next_write) begin
        next_valid_q <= 1'b1;
        next_first_q <= in_first;
      end else if (cur_free) begin
        next_valid_q <= 1'b0;
      end

      if (in_valid && in_first) begin
        head_err_q <= in_row.err;
        head_ts_q  <= in_row.ts;
      end
    end
  end

  // Row data needs no reset
  always_ff @(posedge clk_i) begin
    if (load_cur) cur_row_q <= load_row;
    if (next_write) next_row_q <= in_row;
  end

  // Beat slicer
  assign head_err = bypass && in_first ? in_row.err : head_err_q;
  assign beat_octets = view_row.count - CELL_COUNT_W'({view_beat, 4'b0});
  assign peek_ready = !view_final || view_row.last || (!bypass && next_valid_q);
  assign beat_valid_o = (cur_valid_q || bypass) && (peek_ready || !need_peek_i);
  assign peek_beat = view_beat + 1'b1;
  assign beat_peek_o = view_final ? next_row_q.data[31:0] : view_row.data[peek_beat*DATA_W+:32];
  assign beat_first_o = view_first && view_beat == '0;

  always_comb begin
    beat_o.data = view_row.data[view_beat*DATA_W+:DATA_W];
    beat_o.keep = '1;
    if (view_final) begin
      for (int i = 0; i < KEEP_W; i++) beat_o.keep[i] = CELL_COUNT_W'(i) < beat_octets;
    end
    beat_o.last = view_final && view_row.last;
    beat_o.err  = view_final && view_row.last && head_err;
  end

  assign unused_row = ^{view_row.next1, view_row.next2, view_row.first, view_row.err, view_row.ts};

  assign head_ts_o  = head_ts_q;
  assign head_err_o = head_err;

  `BJ_ASSERT(FetchNoStartBusy, start_i |-> !active_q && !cur_valid_q && !next_valid_q && !pend_q)
  `BJ_ASSERT(FetchPendHasRoom, pend_q |-> !next_valid_q || cur_free)
  `BJ_ASSERT(FetchCountLegal,
             beat_valid_o |-> view_row.count != '0 && view_row.count <= CELL_COUNT_W'(CELL_OCTETS))
  `BJ_ASSERT(FetchBeatStable, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `BJ_ASSERT(FetchLeavesWithRow, next_valid_q |-> cur_leaves == (cur_free && cur_valid_q))
  `BJ_ASSERT(FetchSourceBound, source_q <= cells_q)
  `BJ_ASSERT(
      FetchStagedInFrame,
      start_i |-> start_staged_i != '0 && start_staged_i <= start_cells_i && 32'(start_staged_i) <= TX_STAGE_MAX)

endmodule
