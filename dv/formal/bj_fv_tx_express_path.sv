// Formal harness of the express side's frame path (bj_tx_fetch into
// bj_tx_editor, wired as in bj_tx_adapter) for stored frames. The staging
// RAM copy of the side answers every fetch one cycle later for the staged
// rows (any count the start rule allows), the reader hands
// over the later cells whenever it likes, and only the octet count and the
// last flag of each row follow the frame, every other row and payload bit is
// free. We count the wait exactly as bj_tx_assert_express does and show that
// the first beat is offered within Bound cycles of the first cycle in which
// the port reports the frame as eligible or pending. Frames run to 9,216
// octets here, beyond the 1,024 that the adapter harness can name.

module bj_fv_tx_express_path
  import bj_pkg::*;
#(
    parameter int Bound = 4
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 start_i,
    input bj_class_t            start_class_i,
    input logic                 start_entry_i,
    input bj_edit_e             start_edit_i,
    input logic     [LEN_W-1:0] start_len_i,
    input logic     [VID_W-1:0] start_vid_i,
    input logic     [PCP_W-1:0] start_pcp_i,
    input logic                 start_yellow_i,
    input logic     [FRAME_CELLS_W-1:0] start_staged_i,
    input bj_cell_row_t         stage_row_i,
    input logic                 cell_valid_i,
    input bj_cell_row_t         cell_row_i,
    input logic                 tx_ready_i
);

  localparam int TagW = TX_STAGE_TAG_W;
  localparam int WaitW = 4;

  logic [FRAME_CELLS_W-1:0] start_cells;

  logic stage_valid;
  logic [TagW-1:0] stage_tag;
  logic stage_done;
  bj_cell_row_t stage_row;
  logic cell_ready;
  bj_cell_row_t cell_row;

  logic beat_valid;
  logic beat_ready;
  bj_beat_t beat;
  logic beat_first;
  logic need_peek;
  logic [31:0] beat_peek;
  bj_ts_t head_ts;
  logic head_err;

  logic tx_valid;
  bj_beat_t tx_beat;
  logic frame;
  logic done;
  logic frame_end;
  logic tail;
  logic prev;
  logic first_out;

  assign start_cells = FRAME_CELLS_W'((start_len_i + LEN_W'(CELL_OCTETS - 1)) >> 6);

  bj_tx_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start_i),
      .start_class_i(start_class_i),
      .start_entry_i(start_entry_i),
      .start_cells_i(start_cells),
      .start_staged_i(start_staged_i),
      .stage_valid_o(stage_valid),
      .stage_tag_o  (stage_tag),
      .stage_done_o (stage_done),
      .stage_grant_i(stage_valid),
      .stage_row_i  (stage_row),
      .cell_valid_i (cell_valid_i),
      .cell_ready_o (cell_ready),
      .cell_row_i   (cell_row),
      .beat_valid_o (beat_valid),
      .beat_ready_i (beat_ready),
      .beat_o       (beat),
      .beat_first_o (beat_first),
      .need_peek_i  (need_peek),
      .beat_peek_o  (beat_peek),
      .head_ts_o    (head_ts),
      .head_err_o   (head_err)
  );

  bj_tx_editor u_editor (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i),
      .start_edit_i  (start_edit_i),
      .start_len_i   (start_len_i),
      .start_vid_i   (start_vid_i),
      .start_pcp_i   (start_pcp_i),
      .start_yellow_i(start_yellow_i),
      .start_ct_i    (1'b0),
      .head_err_i    (head_err),
      .end_valid_i   (1'b0),
      .end_len_i     ('0),
      .block_first_i (1'b0),
      .beat_valid_i  (beat_valid),
      .beat_ready_o  (beat_ready),
      .beat_i        (beat),
      .beat_first_i  (beat_first),
      .beat_peek_i   (beat_peek),
      .need_peek_o   (need_peek),
      .tx_valid_o    (tx_valid),
      .tx_ready_i    (tx_ready_i),
      .tx_beat_o     (tx_beat),
      .frame_o       (frame),
      .done_o        (done),
      .end_o         (frame_end),
      .tail_o        (tail),
      .prev_o        (prev),
      .first_o       (first_out)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Frame in progress, and the side state of the adapter
  logic [LEN_W-1:0] len_q;
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [FRAME_CELLS_W-1:0] taken_q;
  logic [FRAME_CELLS_W-1:0] staged_q;
  logic [TX_CELL_IDX_W-1:0] stage_cell_q;
  logic busy_q;
  logic pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
      cells_q <= '0;
      taken_q <= '0;
      staged_q <= '0;
      stage_cell_q <= '0;
      busy_q <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      if (start_i) begin
        len_q <= start_len_i;
        cells_q <= start_cells;
        staged_q <= start_staged_i;
      end

      if (start_i) taken_q <= start_staged_i;
      else if (cell_valid_i && cell_ready) taken_q <= taken_q + 1'b1;

      if (stage_valid) stage_cell_q <= stage_tag[TX_CELL_IDX_W-1:0];

      if (start_i) busy_q <= 1'b1;
      else if (done) busy_q <= 1'b0;

      if (start_i) pending_q <= 1'b1;
      else if (frame) pending_q <= 1'b0;
    end
  end

  // Rows of the frame: full but for the last
  function automatic bj_cell_row_t shape_row(bj_cell_row_t row, logic [FRAME_CELLS_W-1:0] index);
    shape_row = row;
    shape_row.first = index == '0;
    shape_row.last = index + 1'b1 == cells_q;
    shape_row.count = index + 1'b1 == cells_q ?
        CELL_COUNT_W'(len_q - LEN_W'({index, 6'b0})) : CELL_COUNT_W'(CELL_OCTETS);
  endfunction

  assign stage_row = shape_row(stage_row_i, FRAME_CELLS_W'(stage_cell_q));
  assign cell_row = shape_row(cell_row_i, taken_q);

  // Stored frames of a legal length, started only while the side is open
  always_comb begin
    if (rst_ni && start_i) begin
      assume (!busy_q || tail);
      assume (start_len_i >= LEN_W'(MIN_FRAME_OCTETS));
      assume (start_len_i <= LEN_W'(MAX_FRAME_OCTETS));
      assume (start_staged_i != '0 && start_staged_i <= start_cells);
      assume (32'(start_staged_i) <= TX_STAGE_MAX);
    end
  end

  // The port's exp_eligible_o, formed as bj_tx_select and bj_tx_adapter form
  // it, which tx_express proves on the units for frames up to 1,024 octets
  logic eligible;
  assign eligible = (start_i && !busy_q) || (pending_q && !(prev && !tx_ready_i) && !frame);

  // Wait count of bj_tx_assert_express
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;

  assign wait_active = wait_active_q || eligible;
  assign wait_cycles = wait_active_q ? wait_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_q <= '0;
    end else begin
      wait_active_q <= wait_active && !frame;
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!(wait_active && !frame) || wait_cycles < WaitW'(Bound));
      assert (!frame || wait_active_q);
    end
  end

  // Rows the fetcher holds, and the raw octets it has handed on
  logic [FRAME_CELLS_W-1:0] held_rows;
  logic [FRAME_CELLS_W-1:0] next_index;
  logic [FRAME_CELLS_W-1:0] cur_index;
  logic body_over;

  assign held_rows = u_fetch.source_q - FRAME_CELLS_W'(u_fetch.pend_q);
  assign next_index = held_rows - 1'b1;
  assign cur_index = held_rows - 1'b1 - FRAME_CELLS_W'(u_fetch.next_valid_q);
  assign body_over = u_editor.edited ? u_editor.rem_q == '0 : u_editor.raw_end_q;

  logic [LEN_W-1:0] raw_used;
  logic [LEN_W-1:0] body_left;

  always_comb begin
    if (u_fetch.cur_valid_q)
      raw_used = LEN_W'({cur_index, 6'b0}) + LEN_W'({u_fetch.cur_beat_q, 4'b0});
    else if (held_rows == cells_q) raw_used = len_q;
    else raw_used = LEN_W'({held_rows, 6'b0});
    case (u_editor.edit_q)
      EDIT_PUSH: body_left = len_q - raw_used;
      EDIT_POP:
      if (len_q < LEN_W'(PAD_OCTETS + 8))
        body_left = raw_used < LEN_W'(PAD_OCTETS) ? LEN_W'(PAD_OCTETS) - raw_used : '0;
      else body_left = raw_used < len_q - LEN_W'(8) ? len_q - LEN_W'(8) - raw_used : '0;
      default: body_left = raw_used < len_q - LEN_W'(4) ? len_q - LEN_W'(4) - raw_used : '0;
    endcase
  end

  // Where the first beat is, from the cycle after the start until it is
  // offered. The invariants below hold in every reachable state and make the
  // bound inductive.
  logic at_read;
  logic at_shape;
  logic at_crc;
  logic at_out;

  assign at_read = u_fetch.pend_q && u_fetch.pend_first_q && !u_fetch.cur_valid_q
      && !u_fetch.next_valid_q && u_editor.first_pending_q && !u_editor.s1_valid_q
      && !u_editor.c_valid_q && !u_editor.spill_valid_q;
  assign at_shape = u_editor.s1_valid_q && u_editor.s1_first_q && !u_editor.first_pending_q
      && !u_editor.c_valid_q && !u_editor.spill_valid_q;
  assign at_crc = u_editor.c_valid_q && u_editor.c_first_q && !u_editor.first_pending_q
      && !u_editor.spill_valid_q;
  assign at_out = frame;

  always_comb begin
    if (rst_ni) begin
      assert (!wait_active_q || pending_q);
      assert (!pending_q || busy_q);
      assert (!pending_q || (32'(at_read) + 32'(at_shape) + 32'(at_crc) + 32'(at_out)) == 1);
      assert (!(pending_q && !at_out) || !u_editor.out_first_q);
      assert (!(pending_q && u_editor.out_valid_q && !at_out) || prev && u_editor.out_beat_q.last);
      assert (!prev || busy_q);
      if (u_fetch.pend_q && u_fetch.pend_first_q || u_fetch.cur_valid_q && u_fetch.cur_first_q
          && u_fetch.cur_beat_q == '0) begin
        assert (u_editor.first_pending_q);
      end
      if (u_editor.first_pending_q) begin
        assert (!(u_editor.s1_valid_q && u_editor.s1_first_q) && !u_editor.out_first_q);
        assert (!(u_editor.c_valid_q && u_editor.c_first_q));
      end
      if (u_editor.s1_valid_q && u_editor.s1_first_q) begin
        assert (!(u_editor.c_valid_q && u_editor.c_first_q) && !u_editor.out_first_q);
      end
      if (u_editor.c_valid_q && u_editor.c_first_q) assert (!u_editor.out_first_q);
      assert (!u_editor.out_first_q || u_editor.out_valid_q && !u_editor.out_beat_q.last);
      assert (!(u_editor.c_valid_q && u_editor.c_first_q) || !u_editor.c_beat_q.last);
      assert (!(u_editor.s1_valid_q && u_editor.s1_first_q) || !u_editor.s1_beat_q.last);
      assert (!at_read || u_fetch.source_q == FRAME_CELLS_W'(1) && raw_used == '0);
      if (pending_q && (at_shape || at_crc || at_out)) begin
        assert (u_fetch.source_q <= FRAME_CELLS_W'(2));
      end
      assert (!(pending_q && at_shape) || raw_used <= LEN_W'(16));
      assert (!(pending_q && at_crc) || raw_used <= LEN_W'(32));
      assert (!(pending_q && at_out) || raw_used <= LEN_W'(48));
      assert (!(at_read && wait_active_q) || wait_q <= WaitW'(1) && !prev);
      assert (!(at_shape && wait_active_q) || wait_q <= WaitW'(2) && !prev);
      assert (!(at_crc && wait_active_q) || wait_q <= WaitW'(3) && !prev);
      assert (!(at_crc && wait_active_q) || !u_editor.out_valid_q);
      assert (!(pending_q && !wait_active_q) || prev || at_read && !u_editor.out_valid_q);
      assert (pending_q || !u_editor.first_pending_q);
      assert (pending_q || !(u_editor.s1_valid_q && u_editor.s1_first_q));
      assert (pending_q || !(u_editor.c_valid_q && u_editor.c_first_q));
      assert (pending_q || !(u_fetch.pend_q && u_fetch.pend_first_q));
      assert (u_editor.out_valid_q || !u_editor.shown_q);

      // Frame of a legal length, and the body left in step with the raw
      // octets left
      assert (cells_q == FRAME_CELLS_W'((len_q + LEN_W'(CELL_OCTETS - 1)) >> 6));
      if (len_q != '0) begin
        assert (len_q >= LEN_W'(MIN_FRAME_OCTETS) && len_q <= LEN_W'(MAX_FRAME_OCTETS));
      end
      if (busy_q) assert (len_q != '0);
      if (busy_q && u_editor.edited) assert (u_editor.rem_q == body_left);
      assert (!u_editor.ct_q);

      // Rows held by the fetcher, numbered from the rows it has issued
      assert (u_fetch.cells_q == cells_q);
      assert (u_fetch.source_q <= cells_q);
      assert (u_fetch.active_q == (u_fetch.source_q < cells_q));
      assert (u_fetch.staged_q == staged_q);
      if (busy_q) assert (staged_q != '0 && staged_q <= cells_q && 32'(staged_q) <= TX_STAGE_MAX);
      if (u_fetch.source_q < staged_q) assert (taken_q == staged_q);
      else assert (taken_q == u_fetch.source_q);
      if (u_fetch.pend_q) begin
        assert (FRAME_CELLS_W'(stage_cell_q) + 1'b1 == u_fetch.source_q);
        assert (u_fetch.pend_first_q == (stage_cell_q == '0));
      end
      if (u_fetch.next_valid_q) begin
        assert (u_fetch.cur_valid_q);
        assert (u_fetch.next_row_q == shape_row(u_fetch.next_row_q, next_index));
        assert (u_fetch.next_first_q == (next_index == '0));
      end
      if (u_fetch.cur_valid_q) begin
        assert (held_rows >= FRAME_CELLS_W'(32'(u_fetch.next_valid_q) + 1));
        assert (u_fetch.cur_row_q == shape_row(u_fetch.cur_row_q, cur_index));
        assert (u_fetch.cur_first_q == (cur_index == '0));
        assert (u_fetch.cur_beat_q <= 2'((u_fetch.cur_row_q.count - 1'b1) >> 4));
      end
      if (!busy_q || busy_q && u_editor.raw_end_q) begin
        assert (!u_fetch.active_q && !u_fetch.cur_valid_q && !u_fetch.next_valid_q);
        assert (!u_fetch.pend_q);
      end

      // Once the last beat of the body is on its way nothing follows it
      if (u_editor.s1_valid_q && u_editor.s1_beat_q.last) assert (body_over);
      if (u_editor.c_valid_q && u_editor.c_beat_q.last) assert (body_over && !u_editor.s1_valid_q);
      if (u_editor.spill_valid_q) begin
        assert (body_over && u_editor.edited && !u_editor.s1_valid_q && !u_editor.c_valid_q);
        assert (u_editor.out_valid_q && !u_editor.out_beat_q.last);
      end
      if (u_editor.out_valid_q && u_editor.out_beat_q.last && !prev) begin
        assert (body_over && !u_editor.s1_valid_q && !u_editor.c_valid_q);
        assert (!u_editor.spill_valid_q);
      end
      if (busy_q && u_editor.out_end_q) begin
        assert (body_over && !u_editor.s1_valid_q && !u_editor.c_valid_q);
        assert (!u_editor.spill_valid_q && !u_editor.out_valid_q);
      end
      if (u_editor.s1_valid_q) assert (u_editor.s1_edited_q == u_editor.edited);
      if (u_editor.c_valid_q) assert (u_editor.c_edited_q == u_editor.edited);
      if (prev) begin
        assert (u_editor.out_valid_q && u_editor.out_beat_q.last && !u_editor.spill_valid_q);
      end

      // A side that is idle or down to its last beat can take a start
      if (!busy_q || tail) begin
        assert (!u_fetch.active_q && !u_fetch.cur_valid_q && !u_fetch.next_valid_q);
        assert (!u_fetch.pend_q && !pending_q);
        assert (!u_editor.s1_valid_q && !u_editor.c_valid_q && !u_editor.spill_valid_q);
      end
      if (!busy_q) assert (!u_editor.out_valid_q);
    end
  end

endmodule
