// Transmit adapter of one port. The staging block pops up to two heads per
// class and keeps their first cells, and each side has its own reader,
// fetcher and editor. A side is busy from the cycle its frame is selected
// until the last beat is taken, and on the wire from its first beat's offer
// until that last beat. A network port's side opens for the next
// selection in the cycle its last beat is taken, and port 8's side as soon as
// only that last beat is left in the output register. A side keeps the first
// beat of a frame back while selection blocks it (closed gate, hold). On a
// network port the express side also has a cut-through reader, which shares
// the side's read stream and feeds the editor in place of the fetcher.

`include "bj_assert.svh"

module bj_tx_adapter
  import bj_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               init_done_i,
    input  logic           [  NUM_CLASSES-1:0] preempt_i,
    input  logic           [    NUM_SIDES-1:0] first_block_i,
    input  bj_speed_e                          speed_i,
    // Cut-through claim, and the progress and stream of every express
    // receive context
    input  bj_ct_claim_t                       ct_claim_i,
    input  bj_ct_prog_t    [NUM_NET_PORTS-1:0] ct_prog_i,
    input  bj_ct_stream_t  [NUM_NET_PORTS-1:0] ct_stream_i,
    output logic                               ct_claimed_o,
    output logic                               ct_busy_o,
    input  logic           [  NUM_CLASSES-1:0] head_valid_i,
    input  bj_desc_t       [  NUM_CLASSES-1:0] head_desc_i,
    output logic           [  NUM_CLASSES-1:0] pop_o,
    // Selection
    input  logic           [    NUM_SIDES-1:0] start_i,
    input  bj_class_t      [    NUM_SIDES-1:0] start_class_i,
    output logic           [  NUM_CLASSES-1:0] staged_o,
    output logic           [  NUM_CLASSES-1:0] held_o,
    output bj_desc_t       [  NUM_CLASSES-1:0] front_desc_o,
    output logic           [    NUM_SIDES-1:0] busy_o,
    output bj_class_t      [    NUM_SIDES-1:0] busy_class_o,
    output logic           [    NUM_SIDES-1:0] open_o,
    output logic           [    NUM_SIDES-1:0] prev_o,
    output bj_class_t      [    NUM_SIDES-1:0] prev_class_o,
    output logic                               exp_pending_o,
    output logic                               exp_unsent_o,
    output logic           [    NUM_SIDES-1:0] flight_o,
    output logic           [    NUM_SIDES-1:0] wire_o,
    output bj_desc_t       [    NUM_SIDES-1:0] desc_o,
    // Cell reads
    output logic           [    NUM_SIDES-1:0] rd_valid_o,
    input  logic           [    NUM_SIDES-1:0] rd_ready_i,
    output bj_rd_req_t     [    NUM_SIDES-1:0] rd_req_o,
    input  logic           [    NUM_SIDES-1:0] rd_rsp_valid_i,
    input  bj_cell_row_t   [    NUM_SIDES-1:0] rd_rsp_row_i,
    // MAC service transmit
    output logic           [    NUM_SIDES-1:0] tx_valid_o,
    input  logic           [    NUM_SIDES-1:0] tx_ready_i,
    output bj_beat_t       [    NUM_SIDES-1:0] tx_beat_o,
    output bj_host_tx_sb_t [    NUM_SIDES-1:0] tx_host_o,
    output logic           [    NUM_SIDES-1:0] tx_first_o
);

  localparam int TagW = TX_STAGE_TAG_W;

  logic [NUM_SIDES-1:0] busy_q;
  logic [NUM_SIDES-1:0] flight_q;
  bj_class_t [NUM_SIDES-1:0] class_q;
  bj_class_t [NUM_SIDES-1:0] prev_class_q;
  bj_desc_t [NUM_SIDES-1:0] desc_q;
  logic exp_pending_q;

  bj_desc_t [NUM_SIDES-1:0] start_desc;
  logic [NUM_CLASSES-1:0] front;
  bj_desc_t [NUM_CLASSES-1:0] front_desc;
  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] front_staged;
  bj_cell_t [NUM_CLASSES-1:0] next1;
  bj_cell_t [NUM_CLASSES-1:0] next2;

  logic [NUM_SIDES-1:0] stage_req_valid;
  logic [NUM_SIDES-1:0] stage_req_ready;
  bj_rd_req_t [NUM_SIDES-1:0] stage_req;
  logic [NUM_SIDES-1:0][TagW-1:0] stage_req_tag;
  logic [NUM_SIDES-1:0] stage_rsp_valid;
  logic [NUM_SIDES-1:0][TagW-1:0] stage_rsp_tag;
  bj_cell_row_t [NUM_SIDES-1:0] stage_rsp_row;
  logic [NUM_SIDES-1:0] fetch_valid;
  logic [NUM_SIDES-1:0][TagW-1:0] fetch_tag;
  logic [NUM_SIDES-1:0] fetch_done;
  logic [NUM_SIDES-1:0] fetch_grant;
  bj_cell_row_t [NUM_SIDES-1:0] fetch_row;

  logic [NUM_SIDES-1:0] cell_valid;
  logic [NUM_SIDES-1:0] cell_ready;
  bj_cell_row_t [NUM_SIDES-1:0] cell_row;
  logic [NUM_SIDES-1:0] beat_valid;
  logic [NUM_SIDES-1:0] beat_ready;
  bj_beat_t [NUM_SIDES-1:0] beat;
  logic [NUM_SIDES-1:0] beat_first;
  logic [NUM_SIDES-1:0][31:0] beat_peek;
  logic [NUM_SIDES-1:0] need_peek;
  bj_ts_t [NUM_SIDES-1:0] head_ts;
  logic [NUM_SIDES-1:0] head_err;
  logic [NUM_SIDES-1:0] ed_valid;
  logic [NUM_SIDES-1:0] ed_ready;
  logic [NUM_SIDES-1:0] mac_open_q;
  logic [NUM_SIDES-1:0] mac_shown_q;
  logic [NUM_SIDES-1:0] offer_block;
  logic [NUM_SIDES-1:0] ed_frame;
  logic unused_frame;
  logic [NUM_SIDES-1:0] done;
  logic [NUM_SIDES-1:0] frame_end;
  logic [NUM_SIDES-1:0] tail;
  logic [NUM_SIDES-1:0] prev;
  logic [NUM_SIDES-1:0] first_out;

  // Cut-through
  logic [NUM_SIDES-1:0] cut_start;
  logic [NUM_SIDES-1:0] plain_start;
  logic [NUM_SIDES-1:0] ct_sel;
  logic [NUM_SIDES-1:0] ct_mode_q;
  logic [NUM_SIDES-1:0] side_rd_valid;
  logic [NUM_SIDES-1:0] side_rd_ready;
  bj_rd_req_t [NUM_SIDES-1:0] side_rd_req;
  logic [NUM_SIDES-1:0] side_rsp_valid;
  logic ct_beat_valid;
  logic ct_beat_ready;
  bj_beat_t ct_beat;
  logic ct_beat_first;
  logic [31:0] ct_beat_peek;
  logic ct_end_valid;
  logic [LEN_W-1:0] ct_end_len;
  logic ct_end_stomp;
  logic [NUM_SIDES-1:0] ed_beat_valid;
  bj_beat_t [NUM_SIDES-1:0] ed_beat;
  logic [NUM_SIDES-1:0] ed_beat_first;
  logic [NUM_SIDES-1:0][31:0] ed_beat_peek;
  logic [NUM_SIDES-1:0] ed_head_err;
  logic [NUM_SIDES-1:0] ed_end_valid;
  logic [NUM_SIDES-1:0] fetch_ready;
  logic [NUM_SIDES-1:0] frame_rd_valid;
  bj_speed_e stage_speed;
  logic [NUM_SIDES-1:0][BANK_W-1:0] frame_rd_bank;

  // The host takes a 64-bit beat per cycle, a cell per 8 cycles, so the
  // management port stages as deep as a 25 Gb/s port
  assign stage_speed = PORT == MGMT_PORT ? SPEED_25G : speed_i;

  bj_tx_stage u_stage (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .speed_i       (stage_speed),
      .preempt_i     (preempt_i),
      .head_valid_i  (head_valid_i),
      .head_desc_i   (head_desc_i),
      .pop_o         (pop_o),
      .start_i       (start_i),
      .start_class_i (start_class_i),
      .req_valid_o   (stage_req_valid),
      .req_ready_i   (stage_req_ready),
      .req_o         (stage_req),
      .req_tag_o     (stage_req_tag),
      .rsp_valid_i   (stage_rsp_valid),
      .rsp_tag_i     (stage_rsp_tag),
      .rsp_row_i     (stage_rsp_row),
      .fetch_valid_i (fetch_valid),
      .fetch_tag_i   (fetch_tag),
      .fetch_done_i  (fetch_done),
      .fetch_grant_o (fetch_grant),
      .fetch_row_o   (fetch_row),
      .staged_o      (staged_o),
      .held_o        (held_o),
      .front_o       (front),
      .front_desc_o  (front_desc),
      .front_staged_o(front_staged),
      .front_next1_o (next1),
      .front_next2_o (next2)
  );

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    assign start_desc[s] = front_desc[start_class_i[s]];
    assign cut_start[s] = start_i[s] && start_desc[s].cut;
    assign plain_start[s] = start_i[s] && !start_desc[s].cut;
    assign ct_sel[s] = start_i[s] ? start_desc[s].cut : ct_mode_q[s];

    bj_tx_reader u_reader (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .start_i          (plain_start[s]),
        .start_desc_i     (start_desc[s]),
        .start_first_i    (front_staged[start_class_i[s]]),
        .start_next1_i    (next1[start_class_i[s]]),
        .start_next2_i    (next2[start_class_i[s]]),
        .stage_valid_i    (stage_req_valid[s]),
        .stage_ready_o    (stage_req_ready[s]),
        .stage_req_i      (stage_req[s]),
        .stage_tag_i      (stage_req_tag[s]),
        .stage_rsp_valid_o(stage_rsp_valid[s]),
        .stage_rsp_tag_o  (stage_rsp_tag[s]),
        .stage_rsp_row_o  (stage_rsp_row[s]),
        .rd_valid_o       (side_rd_valid[s]),
        .rd_ready_i       (side_rd_ready[s]),
        .rd_req_o         (side_rd_req[s]),
        .rd_rsp_valid_i   (side_rsp_valid[s]),
        .rd_rsp_row_i     (rd_rsp_row_i[s]),
        .yield_valid_i    (s == SIDE_EXP && frame_rd_valid[SIDE_PRE]),
        .yield_bank_i     (frame_rd_bank[SIDE_PRE]),
        .frame_valid_o    (frame_rd_valid[s]),
        .frame_bank_o     (frame_rd_bank[s]),
        .cell_valid_o     (cell_valid[s]),
        .cell_ready_i     (cell_ready[s]),
        .cell_row_o       (cell_row[s])
    );

    bj_tx_fetch u_fetch (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (plain_start[s]),
        .start_class_i (start_class_i[s]),
        .start_entry_i (front[start_class_i[s]]),
        .start_cells_i (start_desc[s].cells),
        .start_staged_i(front_staged[start_class_i[s]]),
        .stage_valid_o (fetch_valid[s]),
        .stage_tag_o   (fetch_tag[s]),
        .stage_done_o  (fetch_done[s]),
        .stage_grant_i (fetch_grant[s]),
        .stage_row_i   (fetch_row[s]),
        .cell_valid_i  (cell_valid[s]),
        .cell_ready_o  (cell_ready[s]),
        .cell_row_i    (cell_row[s]),
        .beat_valid_o  (beat_valid[s]),
        .beat_ready_i  (fetch_ready[s]),
        .beat_o        (beat[s]),
        .beat_first_o  (beat_first[s]),
        .need_peek_i   (need_peek[s]),
        .beat_peek_o   (beat_peek[s]),
        .head_ts_o     (head_ts[s]),
        .head_err_o    (head_err[s])
    );

    bj_tx_editor u_editor (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (start_i[s]),
        .start_edit_i  (start_desc[s].edit),
        .start_len_i   (start_desc[s].len),
        .start_vid_i   (start_desc[s].vid),
        .start_pcp_i   (start_desc[s].pcp),
        .start_yellow_i(start_desc[s].yellow),
        .start_ct_i    (cut_start[s]),
        .head_err_i    (ed_head_err[s]),
        .end_valid_i   (ed_end_valid[s]),
        .end_len_i     (ct_end_len),
        .block_first_i (1'b0),
        .beat_valid_i  (ed_beat_valid[s]),
        .beat_ready_o  (beat_ready[s]),
        .beat_i        (ed_beat[s]),
        .beat_first_i  (ed_beat_first[s]),
        .beat_peek_i   (ed_beat_peek[s]),
        .need_peek_o   (need_peek[s]),
        .tx_valid_o    (ed_valid[s]),
        .tx_ready_i    (ed_ready[s]),
        .tx_beat_o     (tx_beat_o[s]),
        .frame_o       (ed_frame[s]),
        .done_o        (done[s]),
        .end_o         (frame_end[s]),
        .tail_o        (tail[s]),
        .prev_o        (prev[s]),
        .first_o       (first_out[s])
    );

    // Host sideband, taken with the first beat because the next frame can
    // start while the last beat of this one still waits
    if (PORT == MGMT_PORT) begin : g_host
      bj_host_tx_sb_t host_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          host_q <= '0;
        end else if (first_out[s]) begin
          host_q.ts     <= head_ts[s];
          host_q.port   <= port_of(desc_q[s].stream);
          host_q.tclass <= desc_q[s].qclass;
          host_q.reason <= desc_q[s].reason;
        end
      end

      assign tx_host_o[s] = host_q;
    end else begin : g_no_host
      logic unused_host;
      assign unused_host  = ^{desc_q[s], head_ts[s], first_out[s]};
      assign tx_host_o[s] = '0;
    end

    // Editor input, from the fetcher or the cut-through reader
    assign fetch_ready[s] = beat_ready[s] && !ct_sel[s];
    // A cut-through beat waits out the start cycle, which the editor spends loading
    assign ed_beat_valid[s] = ct_sel[s] ? ct_beat_valid && s == SIDE_EXP && !start_i[s]
        : beat_valid[s];
    assign ed_beat[s] = ct_sel[s] ? ct_beat : beat[s];
    assign ed_beat_first[s] = ct_sel[s] ? ct_beat_first : beat_first[s];
    assign ed_beat_peek[s] = ct_sel[s] ? ct_beat_peek : beat_peek[s];
    assign ed_head_err[s] = ct_sel[s] ? ct_end_stomp : head_err[s];
    assign ed_end_valid[s] = ct_sel[s] && ct_end_valid && s == SIDE_EXP;

    // First beat at the MAC. We track the frame from the output handshakes
    // rather than from the editor's first flag, so the block holds for
    // whatever beat the MAC would see as a new frame. A beat once shown stays.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mac_open_q[s]  <= 1'b0;
        mac_shown_q[s] <= 1'b0;
      end else begin
        mac_shown_q[s] <= tx_valid_o[s] && !tx_ready_i[s];
        if (tx_valid_o[s] && tx_ready_i[s]) mac_open_q[s] <= !tx_beat_o[s].last;
      end
    end

    assign offer_block[s] = !mac_open_q[s] && !mac_shown_q[s] && first_block_i[s];
    assign tx_valid_o[s] = ed_valid[s] && !offer_block[s];
    assign ed_ready[s] = tx_ready_i[s] && !offer_block[s];
    assign tx_first_o[s] = tx_valid_o[s] && !mac_open_q[s] && !mac_shown_q[s];

    // A network port's next frame is selected no earlier than the handshake
    // of the last beat before it, so its first beat follows the selection by
    // the 4 cycles that length-aware gating allows for, whatever the MAC's
    // pace. After a frame of one beat, which is also its first and may be
    // blocked, the side waits until it is idle. Port 8 has no gates, and its
    // host takes a beat in two cycles, so there the next frame is selected
    // while the last beat still waits.
    if (PORT == MGMT_PORT) begin : g_open_tail
      assign open_o[s] = !busy_q[s] || tail[s];
    end else begin : g_open_last
      assign open_o[s] = !busy_q[s] || (tail[s] && mac_open_q[s] && tx_ready_i[s]);

      `BJ_ASSERT(AdapterStartAfterLast,
                 start_i[s] && busy_q[s] |-> tx_valid_o[s] && tx_ready_i[s] && tx_beat_o[s].last)
    end

    `BJ_ASSERT(AdapterStartOpen, start_i[s] |-> open_o[s])
    `BJ_ASSERT(AdapterTailBusy, tail[s] |-> busy_q[s])
    `BJ_ASSERT(AdapterDoneBusy, done[s] |-> busy_q[s])
    `BJ_ASSERT(AdapterNoFirstUnderBlock, tx_first_o[s] |-> !first_block_i[s])
  end

  // The editor's first flag counts a beat the adapter still blocks
  assign unused_frame  = ^ed_frame;

  // Cut-through reader on the express side of a network port
  assign ct_beat_ready = beat_ready[SIDE_EXP] && ct_sel[SIDE_EXP] && !start_i[SIDE_EXP];

  if (PORT == MGMT_PORT) begin : g_no_ct
    logic unused_ct;
    assign unused_ct = ^{ct_claim_i, ct_prog_i, ct_stream_i, speed_i, ct_beat_ready};
    assign rd_valid_o = side_rd_valid;
    assign side_rd_ready = rd_ready_i;
    assign rd_req_o = side_rd_req;
    assign side_rsp_valid = rd_rsp_valid_i;
    assign ct_beat_valid = 1'b0;
    assign ct_beat = '0;
    assign ct_beat_first = 1'b0;
    assign ct_beat_peek = '0;
    assign ct_end_valid = 1'b0;
    assign ct_end_len = '0;
    assign ct_end_stomp = 1'b0;
    assign ct_claimed_o = 1'b0;
    assign ct_busy_o = 1'b0;

    `BJ_ASSERT(AdapterCutNetwork, !cut_start[SIDE_EXP])
  end else begin : g_ct
    logic ct_rd_valid;
    logic ct_rd_ready;
    bj_rd_req_t ct_rd_req;
    logic ct_rsp_valid;

    bj_tx_ct_reader u_ct_reader (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .speed_i       (speed_i),
        .claim_i       (ct_claim_i),
        .prog_i        (ct_prog_i),
        .stream_i      (ct_stream_i),
        .start_i       (cut_start[SIDE_EXP]),
        .start_desc_i  (start_desc[SIDE_EXP]),
        .rd_valid_o    (ct_rd_valid),
        .rd_ready_i    (ct_rd_ready),
        .rd_req_o      (ct_rd_req),
        .rd_rsp_valid_i(ct_rsp_valid),
        .rd_rsp_row_i  (rd_rsp_row_i[SIDE_EXP]),
        .beat_valid_o  (ct_beat_valid),
        .beat_ready_i  (ct_beat_ready),
        .beat_o        (ct_beat),
        .beat_first_o  (ct_beat_first),
        .beat_peek_o   (ct_beat_peek),
        .end_valid_o   (ct_end_valid),
        .end_len_o     (ct_end_len),
        .end_stomp_o   (ct_end_stomp),
        .claimed_o     (ct_claimed_o),
        .busy_o        (ct_busy_o)
    );

    bj_tx_ct_rdmux u_ct_rdmux (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .side_valid_i    (side_rd_valid[SIDE_EXP]),
        .side_ready_o    (side_rd_ready[SIDE_EXP]),
        .side_req_i      (side_rd_req[SIDE_EXP]),
        .side_rsp_valid_o(side_rsp_valid[SIDE_EXP]),
        .ct_valid_i      (ct_rd_valid),
        .ct_ready_o      (ct_rd_ready),
        .ct_req_i        (ct_rd_req),
        .ct_rsp_valid_o  (ct_rsp_valid),
        .rd_valid_o      (rd_valid_o[SIDE_EXP]),
        .rd_ready_i      (rd_ready_i[SIDE_EXP]),
        .rd_req_o        (rd_req_o[SIDE_EXP]),
        .rd_rsp_valid_i  (rd_rsp_valid_i[SIDE_EXP])
    );

    assign rd_valid_o[SIDE_PRE] = side_rd_valid[SIDE_PRE];
    assign side_rd_ready[SIDE_PRE] = rd_ready_i[SIDE_PRE];
    assign rd_req_o[SIDE_PRE] = side_rd_req[SIDE_PRE];
    assign side_rsp_valid[SIDE_PRE] = rd_rsp_valid_i[SIDE_PRE];
  end

  // Side state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q        <= '0;
      flight_q      <= '0;
      class_q       <= '0;
      prev_class_q  <= '0;
      desc_q        <= '0;
      exp_pending_q <= 1'b0;
      ct_mode_q     <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start_i[s]) begin
          busy_q[s] <= 1'b1;
          class_q[s] <= start_class_i[s];
          prev_class_q[s] <= class_q[s];
          desc_q[s] <= start_desc[s];
        end else if (done[s]) begin
          busy_q[s] <= 1'b0;
        end

        if (start_i[s]) ct_mode_q[s] <= start_desc[s].cut;
        else if (ct_sel[s] && ed_beat_valid[s] && beat_ready[s] && ed_beat[s].last)
          ct_mode_q[s] <= 1'b0;

        if (start_i[s]) flight_q[s] <= 1'b1;
        else if (frame_end[s]) flight_q[s] <= 1'b0;
      end
      if (start_i[SIDE_EXP]) exp_pending_q <= 1'b1;
      else if (tx_first_o[SIDE_EXP]) exp_pending_q <= 1'b0;
    end
  end

  assign busy_o = busy_q;
  assign flight_o = flight_q;
  assign wire_o = mac_open_q | mac_shown_q;
  assign exp_unsent_o = exp_pending_q;
  assign desc_o = desc_q;
  assign front_desc_o = front_desc;
  assign busy_class_o = class_q;
  assign prev_o = prev;
  assign prev_class_o = prev_class_q;

  // A frame started on the last beat of the one before is pending from the
  // cycle that beat leaves
  assign exp_pending_o = exp_pending_q && !(prev[SIDE_EXP] && !tx_ready_i[SIDE_EXP])
      && !tx_first_o[SIDE_EXP];

  `BJ_ASSERT(AdapterFramePulse, tx_first_o[SIDE_EXP] |-> tx_valid_o[SIDE_EXP] && exp_pending_q)
  `BJ_ASSERT(AdapterFlightBusy, (flight_q & ~busy_q) == '0)
  `BJ_ASSERT(AdapterPendingBusy, exp_pending_q |-> busy_q[SIDE_EXP])
  `BJ_ASSERT(AdapterCutExpress, !cut_start[SIDE_PRE])

endmodule
