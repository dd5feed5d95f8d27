// Cut-through reader of a network port's express side. From the claim on it
// registers the ingress context's counters and its cut-through stream every
// cycle, and keeps the claimed frame's beats in a window RAM of its own.
// Beats go out in order from the window or from rows read back from the
// banks, whichever has them first, and a beat that finds the window full
// comes from the banks with the rest of the frame. Every cell of the frame
// is read once after its write has completed, which also frees it. Beats go
// to the editor with one beat of lookahead, so the length and the stomp are
// known before the body ends.

`include "bj_assert.svh"

module bj_tx_ct_reader
  import bj_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  bj_speed_e                              speed_i,
    input  bj_ct_claim_t                           claim_i,
    input  bj_ct_prog_t   [NUM_NET_PORTS-1:0]      prog_i,
    input  bj_ct_stream_t [NUM_NET_PORTS-1:0]      stream_i,
    // Claimed frame selected
    input  logic                                   start_i,
    input  bj_desc_t                               start_desc_i,
    // Cell reads
    output logic                                   rd_valid_o,
    input  logic                                   rd_ready_i,
    output bj_rd_req_t                             rd_req_o,
    input  logic                                   rd_rsp_valid_i,
    input  bj_cell_row_t                           rd_rsp_row_i,
    // Raw beats to the editor
    output logic                                   beat_valid_o,
    input  logic                                   beat_ready_i,
    output bj_beat_t                               beat_o,
    output logic                                   beat_first_o,
    output logic          [                  31:0] beat_peek_o,
    // Frame length and stomp, valid while this beat or the next is the last
    output logic                                   end_valid_o,
    output logic          [             LEN_W-1:0] end_len_o,
    output logic                                   end_stomp_o,
    // Claim outstanding until the frame's last beat is taken, and the reader
    // busy until its cells are read as well
    output logic                                   claimed_o,
    output logic                                   busy_o
);

  localparam int RowDepth = 4;
  localparam int RowCountW = $clog2(RowDepth + 1);
  localparam int BeatDepth = 4;
  localparam int BeatCountW = $clog2(BeatDepth + 1);
  localparam int InFlightW = $clog2(RowDepth + 1);
  localparam int CountOctetW = $clog2(KEEP_W + 1);
  localparam int AddrDepth = 8;
  localparam int AddrCountW = $clog2(AddrDepth + 1);
  localparam int OutDepth = 3;
  localparam int OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [FRAME_CELLS_W-1:0] index;
    bj_cell_row_t             row;
  } row_entry_t;

  typedef struct packed {
    bj_beat_t beat;
    logic     first;
  } beat_entry_t;

  // Lead in beats before the first beat is offered
  function automatic logic [BEAT_IDX_W-1:0] lead_of(input bj_speed_e speed);
    case (speed)
      SPEED_25G: return BEAT_IDX_W'(27);
      SPEED_10G: return BEAT_IDX_W'(11);
      SPEED_2G5: return BEAT_IDX_W'(3);
      default:   return BEAT_IDX_W'(1);
    endcase
  endfunction

  // Beats at hand before the first beat is offered, which covers a bank read
  // at the egress speed
  function automatic int hand_of(input bj_speed_e speed);
    case (speed)
      SPEED_25G: return 8;
      SPEED_10G: return 4;
      SPEED_2G5: return 2;
      default:   return 1;
    endcase
  endfunction

  // Claim and record
  logic track_q;
  logic started_q;
  logic [PORT_W-1:0] ingress_q;
  logic [TAG_W-1:0] tag_q;
  logic [LEN_W-1:0] max_sdu_q;
  bj_ct_count_t snap_q;
  bj_ct_stream_t stream_q;
  logic snap_valid_q;
  logic lost_q;
  logic done_q;
  logic [BEAT_IDX_W-1:0] total_q;
  logic err_q;
  logic settled_q;
  logic lead_rec_q;
  logic lead_q;
  logic [31:0] at_hand;

  // Cell reads
  bj_rd_req_t frame_req_q;
  logic [FRAME_CELLS_W-1:0] issue_q;
  bj_cell_t addr_q;
  logic addr_ok_q;
  logic chain_end_q;
  logic [InFlightW-1:0] inflight_q;
  logic [FRAME_CELLS_W-1:0] rsp_index_q;
  logic slot_valid_q;
  bj_rd_req_t slot_req_q;

  // Window
  logic [BEAT_IDX_W-1:0] win_in_q;
  logic [BEAT_IDX_W-1:0] win_rd_q;
  logic [BEAT_IDX_W-1:0] win_head_q;
  logic win_stop_q;
  logic win_pend_q;
  bj_beat_t [OutDepth-1:0] out_q;
  logic [OutCountW-1:0] out_count_q;
  bj_beat_t win_rdata;

  // Beat collection
  logic [BEAT_IDX_W-1:0] fill_q;
  logic fill_end_q;
  logic [FRAME_CELLS_W-1:0] cells_total_q;
  logic [LEN_W-1:0] len_q;
  logic stomp_q;
  beat_entry_t [BeatDepth-1:0] bq_q;
  logic [BeatCountW-1:0] bq_count_q;

  logic [PORT_W-1:0] snap_sel;
  logic match;
  logic done_now;
  logic [BEAT_IDX_W-1:0] total_now;
  logic err_now;
  logic [FRAME_CELLS_W-1:0] fill_cell;
  logic [1:0] fill_part;

  logic [FRAME_CELLS_W-1:0] learn_q;
  logic learn_stop_q;
  logic [BEAT_IDX_W-1:0] learn_beat;
  logic learn_seen;
  logic learn_passed;
  logic learn_push;
  logic learn_ready;
  logic learn_valid;
  logic learn_pop;
  bj_cell_t learn_addr;
  logic [AddrCountW-1:0] learn_count;
  logic stream_push;
  logic row_next1;
  logic hint_push;
  bj_cell_t learn_in;
  logic hint_valid_q;
  logic [FRAME_CELLS_W-1:0] hint_index_q;
  bj_cell_t hint_addr_q;
  logic [FRAME_CELLS_W-1:0] total_cells;
  logic in_frame;
  logic written;
  logic issue;
  logic slot_free;
  logic slot_fire;
  logic [RowCountW-1:0] row_count;
  logic row_in_valid;
  logic row_in_ready;
  row_entry_t row_in;
  logic row_valid;
  logic row_pop;
  row_entry_t row_head;
  logic row_stale;
  logic use_row;
  logic from_row;
  logic row_final;
  logic [CELL_COUNT_W-1:0] row_octets;
  bj_beat_t row_beat;
  logic ours;
  logic take;
  logic take_direct;
  logic win_read;
  logic win_here;
  logic win_stale;
  logic win_ok;
  logic out_pop;
  logic out_push;
  bj_beat_t out_in;
  bj_beat_t win_beat;
  logic push;
  bj_beat_t push_beat;
  logic push_last;
  logic push_err;
  logic [CountOctetW-1:0] push_octets;
  logic pop;
  logic finish;
  logic sdu_over;
  logic [CountOctetW-1:0] win_next_octets;
  logic next_long;
  logic unused_desc;

  // Record of the claimed context, one cycle late
  assign snap_sel = claim_i.valid ? claim_i.ingress : ingress_q;
  assign match = snap_valid_q && !lost_q && snap_q.active && snap_q.tag == tag_q;
  assign done_now = done_q || (match && snap_q.done);
  assign total_now = done_q ? total_q : snap_q.beats;
  assign err_now = done_q ? err_q : snap_q.err;
  assign fill_cell = FRAME_CELLS_W'(fill_q >> 2);
  assign fill_part = fill_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snap_q       <= '0;
      snap_valid_q <= 1'b0;
      stream_q     <= '0;
    end else begin
      snap_q       <= prog_i[snap_sel].count;
      snap_valid_q <= claim_i.valid || (track_q && !finish);
      stream_q     <= stream_i[snap_sel];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q   <= 1'b0;
      ingress_q <= '0;
      tag_q     <= '0;
      max_sdu_q <= '0;
      lost_q    <= 1'b0;
      done_q    <= 1'b0;
      total_q   <= '0;
      err_q     <= 1'b0;
      settled_q <= 1'b0;
      lead_rec_q <= 1'b0;
    end else if (claim_i.valid) begin
      track_q   <= 1'b1;
      ingress_q <= claim_i.ingress;
      tag_q     <= claim_i.tag;
      max_sdu_q <= claim_i.max_sdu;
      lost_q    <= 1'b0;
      done_q    <= 1'b0;
      err_q     <= 1'b0;
      settled_q <= 1'b0;
      lead_rec_q <= 1'b0;
    end else if (finish) begin
      track_q <= 1'b0;
    end else if (snap_valid_q) begin
      if (!lost_q && !(snap_q.active && snap_q.tag == tag_q)) lost_q <= 1'b1;
      if (match && snap_q.done && !done_q) begin
        done_q  <= 1'b1;
        total_q <= snap_q.beats;
        err_q   <= snap_q.err;
      end
      if (!match && snap_q.settled) settled_q <= 1'b1;
      if (!match || snap_q.done || snap_q.beats >= lead_of(speed_i)) lead_rec_q <= 1'b1;
    end
  end

  // The first beat also waits for a few beats at hand, so a frame that
  // starts from the banks has rows ahead before it goes
  assign at_hand = 32'(bq_count_q) + BEATS_PER_CELL * 32'(row_count)
      + (win_in_q > fill_q ? 32'(win_in_q - fill_q) : 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q <= 1'b0;
    end else if (claim_i.valid) begin
      lead_q <= 1'b0;
    end else if (lead_rec_q && started_q && (at_hand >= 32'(hand_of(speed_i)) || fill_end_q || chain_end_q)) begin
      lead_q <= 1'b1;
    end
  end

  // Addresses of cells 1 on go into a FIFO in order: from the stream while
  // it brings them, and once one is missed from the rows, next1 to catch up
  // and then next2 one cycle later, so that two reads can be in flight
  assign learn_beat = BEAT_IDX_W'({learn_q, 2'b00});
  assign learn_seen = ours && stream_q.index == learn_beat;
  assign learn_passed = ours && stream_q.index[1:0] == 2'b00 && stream_q.index > learn_beat;
  assign stream_push = track_q && !learn_stop_q && learn_seen;
  assign row_next1 = rd_rsp_valid_i && !rd_rsp_row_i.last && rsp_index_q + 1'b1 == learn_q;
  assign hint_push = hint_valid_q && hint_index_q == learn_q;
  assign learn_push = (stream_push || row_next1 || hint_push) && learn_ready;
  assign learn_in = stream_push ? stream_q.beat.addr
      : row_next1 ? rd_rsp_row_i.next1 : hint_addr_q;
  assign learn_pop = started_q && !addr_ok_q && learn_valid && !start_i;

  bj_fifo #(
      .WIDTH(CELL_W),
      .DEPTH(AddrDepth)
  ) u_addr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (claim_i.valid),
      .in_valid_i (learn_push),
      .in_ready_o (learn_ready),
      .in_data_i  (learn_in),
      .out_valid_o(learn_valid),
      .out_ready_i(learn_pop),
      .out_data_o (learn_addr),
      .count_o    (learn_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      learn_q      <= '0;
      learn_stop_q <= 1'b0;
      hint_valid_q <= 1'b0;
      hint_index_q <= '0;
      hint_addr_q  <= '0;
    end else if (claim_i.valid) begin
      learn_q      <= FRAME_CELLS_W'(1);
      learn_stop_q <= 1'b0;
      hint_valid_q <= 1'b0;
    end else begin
      if (learn_push) learn_q <= learn_q + 1'b1;
      if (learn_passed || stream_push && !learn_ready) learn_stop_q <= 1'b1;

      // next2 is only a hint, a read of it waits until the cell is known to
      // be part of the frame
      if (rd_rsp_valid_i && !rd_rsp_row_i.last) begin
        hint_valid_q <= 1'b1;
        hint_index_q <= rsp_index_q + FRAME_CELLS_W'(2);
        hint_addr_q  <= rd_rsp_row_i.next2;
      end else if (hint_push && learn_ready) begin
        hint_valid_q <= 1'b0;
      end
    end
  end

  // A cell is read once written and known to be part of the frame
  assign total_cells = FRAME_CELLS_W'((total_q + BEAT_IDX_W'(BEATS_PER_CELL - 1)) >> 2);
  assign in_frame = done_q ? issue_q < total_cells : rsp_index_q == issue_q;
  assign written = (match && snap_q.cells > issue_q)
      || (snap_valid_q && !match && (settled_q || snap_q.settled) && in_frame);
  assign slot_free = !slot_valid_q || rd_ready_i;
  assign slot_fire = slot_valid_q && rd_ready_i;
  assign issue = started_q && addr_ok_q && !chain_end_q && written && slot_free
      && 32'(inflight_q) + 32'(slot_valid_q) + 32'(row_count) < RowDepth
      && !(fill_end_q && issue_q >= cells_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_req_q   <= '0;
    end else if (slot_free) begin
      slot_valid_q <= issue;
      slot_req_q   <= frame_req_q;
      slot_req_q.addr <= addr_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q   <= 1'b0;
      frame_req_q <= '0;
      issue_q     <= '0;
      addr_q      <= '0;
      addr_ok_q   <= 1'b0;
      chain_end_q <= 1'b0;
      inflight_q  <= '0;
      rsp_index_q <= '0;
    end else begin
      inflight_q <= inflight_q + InFlightW'(slot_fire) - InFlightW'(rd_rsp_valid_i);
      if (rd_rsp_valid_i) rsp_index_q <= rsp_index_q + 1'b1;

      if (start_i) begin
        started_q          <= 1'b1;
        frame_req_q.addr   <= '0;
        frame_req_q.fanout <= start_desc_i.fanout;
        frame_req_q.stream <= start_desc_i.stream;
        frame_req_q.aclass <= start_desc_i.aclass;
        issue_q            <= '0;
        addr_q             <= start_desc_i.head;
        addr_ok_q          <= 1'b1;
        chain_end_q        <= 1'b0;
        rsp_index_q        <= '0;
      end else if (finish) begin
        started_q <= 1'b0;
        addr_ok_q <= 1'b0;
      end else begin
        if (issue) begin
          issue_q   <= issue_q + 1'b1;
          addr_ok_q <= 1'b0;
        end else if (learn_pop) begin
          addr_q    <= learn_addr;
          addr_ok_q <= 1'b1;
        end
        if (rd_rsp_valid_i && rd_rsp_row_i.last) chain_end_q <= 1'b1;
      end
    end
  end

  // Rows read back; those of cells already sent from the window are dropped
  assign row_in.index = rsp_index_q;
  assign row_in.row = rd_rsp_row_i;
  assign row_in_valid = rd_rsp_valid_i && !fill_end_q && rsp_index_q >= fill_cell;

  // The RAM gets twice the rows the FIFO needs, so that it is placed in a
  // register-file macro (128 rows per tile anyway) and not in flops
  bj_tx_row_fifo #(
      .WIDTH($bits(row_entry_t)),
      .DEPTH(RowDepth),
      .RAM_DEPTH(2 * RowDepth)
  ) u_row_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (row_in_valid),
      .in_ready_o (row_in_ready),
      .in_data_i  (row_in),
      .out_valid_o(row_valid),
      .out_ready_i(row_pop),
      .out_data_o (row_head),
      .count_o    (row_count)
  );

  // Next beat from the row at the FIFO head
  assign row_stale = row_valid && (fill_end_q || row_head.index < fill_cell);
  assign use_row = row_valid && !fill_end_q && row_head.index == fill_cell;
  assign row_final = fill_part == 2'((row_head.row.count - 1'b1) >> 4);
  assign row_octets = row_head.row.count - CELL_COUNT_W'({fill_part, 4'b0000});

  always_comb begin
    row_beat.data = row_head.row.data[fill_part*DATA_W+:DATA_W];
    row_beat.keep = '1;
    if (row_final) begin
      for (int i = 0; i < KEEP_W; i++) row_beat.keep[i] = CELL_COUNT_W'(i) < row_octets;
    end
    row_beat.last = row_final && row_head.row.last;
    row_beat.err  = row_final && row_head.row.last && row_head.row.err;
  end

  // Window. Stream beats of the claimed frame are taken in order from beat
  // 0. The first beat that can't be taken stops the window for the rest of
  // the frame, because those beats come from the banks anyway.
  assign ours = stream_q.valid && track_q && stream_q.tag == tag_q;
  assign take = ours && !win_stop_q && stream_q.index == win_in_q
      && win_in_q - win_rd_q < BEAT_IDX_W'(CT_WINDOW_BEATS);
  assign take_direct = take && win_rd_q == win_in_q && !win_pend_q
      && out_count_q != OutCountW'(OutDepth);
  assign win_read = win_rd_q != win_in_q
      && 32'(out_count_q) + 32'(win_pend_q) < OutDepth;

  bj_ram_tp #(
      .DEPTH(CT_WINDOW_BEATS),
      .WIDTH($bits(bj_beat_t))
  ) u_window (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (take && !take_direct),
      .waddr_i(stream_q.index[CT_WINDOW_W-1:0]),
      .wdata_i(stream_q.beat.beat),
      .re_i   (win_read),
      .raddr_i(win_rd_q[CT_WINDOW_W-1:0]),
      .rdata_o(win_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_in_q   <= '0;
      win_rd_q   <= '0;
      win_stop_q <= 1'b0;
      win_pend_q <= 1'b0;
    end else if (claim_i.valid) begin
      win_in_q   <= '0;
      win_rd_q   <= '0;
      win_stop_q <= 1'b0;
      win_pend_q <= 1'b0;
    end else begin
      if (take) win_in_q <= win_in_q + 1'b1;
      if (ours && !take) win_stop_q <= 1'b1;
      if (take_direct || win_read) win_rd_q <= win_rd_q + 1'b1;
      win_pend_q <= win_read;
    end
  end

  // Window output, up to three beats from beat win_head_q on
  assign out_push = take_direct || win_pend_q;
  assign out_in = win_pend_q ? win_rdata : stream_q.beat.beat;
  assign win_here = out_count_q != '0 && !fill_end_q && win_head_q == fill_q;
  assign win_stale = out_count_q != '0 && (fill_end_q || win_head_q < fill_q);
  assign out_pop = win_stale || (push && !from_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_count_q <= '0;
      win_head_q  <= '0;
    end else if (claim_i.valid) begin
      out_count_q <= '0;
      win_head_q  <= '0;
    end else begin
      out_count_q <= out_count_q + OutCountW'(out_push) - OutCountW'(out_pop);
      if (out_pop) win_head_q <= win_head_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_pop) begin
      for (int i = 0; i < OutDepth - 1; i++) out_q[i] <= out_q[i+1];
    end
    if (out_push) out_q[out_pop ? out_count_q - 1'b1 : out_count_q] <= out_in;
  end

  // A window beat flagged last goes once the counters show the frame done,
  // because only then is its error known. If the record moves on first, the
  // beat comes from its row instead.
  assign win_ok = win_here && (!out_q[0].last || done_now);

  always_comb begin
    win_beat = out_q[0];
    if (!out_q[0].last) win_beat.keep = '1;
    win_beat.err = out_q[0].last && err_now;
  end

  // The window goes first, so a frame at equal speeds passes wholly through it
  assign from_row = use_row && !win_ok;
  assign push = track_q && !fill_end_q && (use_row || win_ok)
      && (bq_count_q != BeatCountW'(BeatDepth) || pop);
  assign push_beat = from_row ? row_beat : win_beat;
  assign push_last = push_beat.last;
  assign push_err = push_beat.err || (push_last && done_now && err_now);
  assign row_pop = row_stale || (push && from_row && row_final);

  always_comb begin
    push_octets = '0;
    for (int i = 0; i < KEEP_W; i++) push_octets += CountOctetW'(push_beat.keep[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q        <= '0;
      fill_end_q    <= 1'b0;
      cells_total_q <= '0;
      len_q         <= '0;
      stomp_q       <= 1'b0;
    end else if (claim_i.valid) begin
      fill_q     <= '0;
      fill_end_q <= 1'b0;
      stomp_q    <= 1'b0;
    end else if (push) begin
      fill_q <= fill_q + 1'b1;
      if (push_last) begin
        fill_end_q    <= 1'b1;
        cells_total_q <= fill_cell + 1'b1;
        len_q         <= LEN_W'({fill_q, 4'b0000}) + LEN_W'(push_octets);
        stomp_q       <= push_err;
      end
    end
  end

  // Beats waiting for the editor, shifted down on each pop
  assign pop = beat_valid_o && beat_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count_q <= '0;
    end else if (claim_i.valid) begin
      bq_count_q <= '0;
    end else begin
      bq_count_q <= bq_count_q + BeatCountW'(push) - BeatCountW'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      for (int i = 0; i < BeatDepth - 1; i++) bq_q[i] <= bq_q[i+1];
    end
    if (push) begin
      bq_q[pop ? bq_count_q - 1'b1 : bq_count_q].beat  <= push_beat;
      bq_q[pop ? bq_count_q - 1'b1 : bq_count_q].first <= fill_q == '0;
    end
  end

  assign sdu_over = max_sdu_q != '0 && len_q > max_sdu_q;
  assign end_valid_o = fill_end_q && bq_count_q != '0
      && (bq_q[0].beat.last || (bq_count_q >= BeatCountW'(2) && bq_q[1].beat.last));
  assign end_len_o = len_q;
  assign end_stomp_o = stomp_q || sdu_over;

  // A beat may also go with only the next one seen in the window, when that
  // one holds more than eight octets, because the body can't end before it
  always_comb begin
    win_next_octets = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      win_next_octets += CountOctetW'(out_q[0].keep[i]);
    end
  end

  assign next_long = bq_count_q == BeatCountW'(1) && win_here
      && win_next_octets > CountOctetW'(KEEP_W / 2);
  assign beat_valid_o = bq_count_q != '0 && lead_q
      && (bq_q[0].beat.last || bq_count_q >= BeatCountW'(2) || next_long);
  always_comb begin
    beat_o = bq_q[0].beat;
    beat_o.err = bq_q[0].beat.last && end_stomp_o;
  end
  assign beat_first_o = bq_q[0].first;
  assign beat_peek_o = bq_count_q >= BeatCountW'(2) ? bq_q[1].beat.data[31:0]
      : out_q[0].data[31:0];

  // Done once the beats are out and every cell is read
  assign finish = started_q && fill_end_q && bq_count_q == '0 && issue_q == cells_total_q
      && !slot_valid_q && inflight_q == '0;

  assign rd_valid_o = slot_valid_q;
  assign rd_req_o = slot_req_q;
  assign claimed_o = track_q && !(started_q && fill_end_q && bq_count_q == '0);
  assign busy_o = track_q;

  assign unused_desc = ^{start_desc_i.second, start_desc_i.len, start_desc_i.cells,
                        start_desc_i.tag, start_desc_i.qclass, start_desc_i.edit, start_desc_i.vid,
                        start_desc_i.pcp, start_desc_i.reason, start_desc_i.cut,
                        start_desc_i.ts_req, start_desc_i.ts_tag, start_desc_i.yellow, row_in_ready,
                        learn_count};

  `BJ_ASSERT(CtClaimIdle, claim_i.valid |-> !track_q)
  `BJ_ASSERT(CtClaimedBusy, claimed_o |-> busy_o)
  `BJ_ASSERT(CtReleaseOnce, !claimed_o && busy_o |=> !claimed_o)
  `BJ_ASSERT(CtStartClaimed, start_i |-> track_q && !started_q)
  `BJ_ASSERT(CtStartFrame,
             start_i |-> start_desc_i.cut && start_desc_i.tag == tag_q
                         && port_of(start_desc_i.stream) == ingress_q)
  `BJ_ASSERT(CtReqStable, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_req_o))
  `BJ_ASSERT(CtRowRoom, row_in_valid |-> row_in_ready)
  `BJ_ASSERT(CtInFlightBound, inflight_q <= InFlightW'(RowDepth))
  `BJ_ASSERT(CtRspExpected, rd_rsp_valid_i |-> inflight_q != '0)
  `BJ_ASSERT(CtBeatBound, bq_count_q <= BeatCountW'(BeatDepth))
  `BJ_ASSERT(CtBeatStable, beat_valid_o && !beat_ready_i |=> !beat_valid_o || $stable(beat_o))
  `BJ_ASSERT(CtLearnInOrder, learn_pop |-> 32'(learn_q) == 32'(issue_q) + 32'(learn_count))
  `BJ_ASSERT(CtRowInOrder, from_row |-> row_head.index == fill_cell)
  `BJ_ASSERT(CtWindowBound, win_in_q - win_rd_q <= BEAT_IDX_W'(CT_WINDOW_BEATS))
  `BJ_ASSERT(CtWindowLast, win_ok && out_q[0].last |-> fill_q + 1'b1 == total_now)
  `BJ_ASSERT(CtOutRoom, out_push |-> out_count_q != OutCountW'(OutDepth) || out_pop)
  `BJ_ASSERT(CtWindowOrder,
             win_head_q + BEAT_IDX_W'(out_count_q) + BEAT_IDX_W'(win_pend_q) == win_rd_q)
  `BJ_ASSERT(CtReadWithinFrame, rd_rsp_valid_i && rd_rsp_row_i.last |-> inflight_q == InFlightW'(1))
  `BJ_ASSERT_KNOWN(CtValidKnown, rd_valid_o)
  `BJ_ASSERT_KNOWN(CtBeatValidKnown, beat_valid_o)

endmodule
