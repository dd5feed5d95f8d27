// Transmit adapter of network port 0 with its selection, seen from the MAC

module bj_fv_tx_adapter
  import bj_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       init_done_i,
    input bj_speed_e                                  speed_i,
    input logic          [NUM_CLASSES-1:0]            preempt_i,
    input logic                                       preempt_active_i,
    input logic          [NUM_CLASSES-1:0]            gate_open_i,
    input logic          [NUM_CLASSES-1:0]            fresh_i,
    input logic          [NUM_CLASSES-1:0]            fit_i,
    input logic          [  NUM_SIDES-1:0]            side_fit_i,
    input logic          [NUM_CLASSES-1:0]            credit_ok_i,
    input logic                                       sw_hold_i,
    input logic                                       sched_hold_i,
    input bj_ct_claim_t                               ct_claim_i,
    input bj_ct_prog_t   [NUM_NET_PORTS-1:0]          ct_prog_i,
    input bj_ct_stream_t [NUM_NET_PORTS-1:0]          ct_stream_i,
    input logic          [NUM_CLASSES-1:0]            head_valid_i,
    input bj_desc_t      [NUM_CLASSES-1:0]            head_desc_i,
    input logic          [NUM_CLASSES-1:0][LEN_W-1:0] len_i,
    input logic          [  NUM_SIDES-1:0]            rd_ready_i,
    input logic          [  NUM_SIDES-1:0]            rd_rsp_valid_i,
    input bj_cell_row_t  [  NUM_SIDES-1:0]            rd_row_i,
    input logic          [  NUM_SIDES-1:0]            tx_ready_i
);

  localparam int IndexW = CELL_W - 1;
  localparam int Bound = 8;
  localparam int WaitW = 4;

  logic hold_req;
  logic [NUM_SIDES-1:0] start;
  bj_class_t [NUM_SIDES-1:0] start_class;
  logic exp_eligible;
  logic [NUM_SIDES-1:0] first_block;
  logic [NUM_CLASSES-1:0] staged;
  logic [NUM_CLASSES-1:0] held;
  bj_desc_t [NUM_CLASSES-1:0] front_desc;
  logic [NUM_SIDES-1:0] busy;
  bj_class_t [NUM_SIDES-1:0] busy_class;
  logic [NUM_SIDES-1:0] open;
  logic [NUM_SIDES-1:0] prev;
  bj_class_t [NUM_SIDES-1:0] prev_class;
  logic exp_pending;
  logic exp_unsent;
  logic [NUM_SIDES-1:0] flight;
  logic [NUM_SIDES-1:0] on_wire;
  bj_desc_t [NUM_SIDES-1:0] side_desc;
  logic ct_claimed;
  logic ct_busy;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_SIDES-1:0] rd_valid;
  bj_rd_req_t [NUM_SIDES-1:0] rd_req;
  logic [NUM_SIDES-1:0] rsp_valid;
  bj_cell_row_t [NUM_SIDES-1:0] rsp_row;
  logic [NUM_SIDES-1:0] tx_valid;
  bj_beat_t [NUM_SIDES-1:0] tx_beat;
  bj_host_tx_sb_t [NUM_SIDES-1:0] tx_host;
  logic [NUM_SIDES-1:0] tx_first;

  bj_tx_select u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .preempt_i       (preempt_i),
      .preempt_active_i(preempt_active_i),
      .gate_open_i     (gate_open_i),
      .fresh_i         (fresh_i),
      .fit_i           (fit_i),
      .side_fit_i      (side_fit_i),
      .credit_ok_i     (credit_ok_i),
      .sw_hold_i       (sw_hold_i),
      .sched_hold_i    (sched_hold_i),
      .hold_req_o      (hold_req),
      .staged_i        (staged),
      .busy_i          (busy),
      .busy_class_i    (busy_class),
      .wire_i          (on_wire),
      .exp_unsent_i    (exp_unsent),
      .open_i          (open),
      .prev_i          (prev),
      .prev_class_i    (prev_class),
      .start_o         (start),
      .start_class_o   (start_class),
      .exp_eligible_o  (exp_eligible),
      .first_block_o   (first_block)
  );

  bj_tx_adapter #(
      .PORT(0)
  ) u_adapter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .preempt_i     (preempt_i),
      .first_block_i (first_block),
      .speed_i       (speed_i),
      .ct_claim_i    (ct_claim_i),
      .ct_prog_i     (ct_prog_i),
      .ct_stream_i   (ct_stream_i),
      .ct_claimed_o  (ct_claimed),
      .ct_busy_o     (ct_busy),
      .head_valid_i  (head_valid_i),
      .head_desc_i   (head_desc_i),
      .pop_o         (pop),
      .start_i       (start),
      .start_class_i (start_class),
      .staged_o      (staged),
      .held_o        (held),
      .front_desc_o  (front_desc),
      .busy_o        (busy),
      .busy_class_o  (busy_class),
      .open_o        (open),
      .prev_o        (prev),
      .prev_class_o  (prev_class),
      .exp_pending_o (exp_pending),
      .exp_unsent_o  (exp_unsent),
      .flight_o      (flight),
      .wire_o        (on_wire),
      .desc_o        (side_desc),
      .rd_valid_o    (rd_valid),
      .rd_ready_i    (rd_ready_i),
      .rd_req_o      (rd_req),
      .rd_rsp_valid_i(rsp_valid),
      .rd_rsp_row_i  (rsp_row),
      .tx_valid_o    (tx_valid),
      .tx_ready_i    (tx_ready_i),
      .tx_beat_o     (tx_beat),
      .tx_host_o     (tx_host),
      .tx_first_o    (tx_first)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  // Frames as the MAC sees them. A beat is the first of a frame when no
  // frame is open on the side, and it is new in the cycle tvalid rises.
  logic [NUM_SIDES-1:0] open_frame_q;
  logic [NUM_SIDES-1:0] shown_q;
  logic [NUM_SIDES-1:0] first_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_frame_q <= '0;
      shown_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        shown_q[s] <= tx_valid[s] && !tx_ready_i[s];
        if (tx_valid[s] && tx_ready_i[s]) open_frame_q[s] <= !tx_beat[s].last;
      end
    end
  end

  assign first_new = tx_valid & ~open_frame_q & ~shown_q;

  // What selection saw of each side's last frame, and from the fifth cycle
  // after it the side's own check
  bj_class_t [NUM_SIDES-1:0] class_q;
  logic [NUM_SIDES-1:0] fit_q;
  logic [NUM_SIDES-1:0][2:0] age_q;
  logic [NUM_SIDES-1:0] fits;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q <= '0;
      fit_q <= '0;
      age_q <= '0;
      active_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start[s]) begin
          class_q[s] <= start_class[s];
          fit_q[s] <= fit_i[start_class[s]];
          age_q[s] <= 3'd1;
        end else if (age_q[s] < 3'd5) begin
          age_q[s] <= age_q[s] + 3'd1;
        end
      end
      active_q <= preempt_active_i;
    end
  end

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_fits
    assign fits[s] = age_q[s] >= 3'd5 ? side_fit_i[s] : fit_q[s];
  end

  // The harness's records agree with the units' own
  always_comb begin
    if (rst_ni) begin
      assert (open_frame_q == u_adapter.mac_open_q);
      assert (shown_q == u_adapter.mac_shown_q);
      assert (class_q == u_adapter.class_q);
      assert (fit_q == u_select.fit_q);
      assert (age_q == u_select.age_q);
      for (int s = 0; s < NUM_SIDES; s++) assert (age_q[s] <= 3'd5);
      assert (active_q == u_select.active_q);
    end
  end

`ifdef BJ_FV_HOLD
  always_comb begin
    if (rst_ni) assert (!(first_new[SIDE_PRE] && hold_req));
  end
`endif

`ifdef BJ_FV_GATE
  // Length-aware gating applies to every express frame, and to a
  // preemptable one while preemption is inactive
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (first_new[s]) assert (gate_open_i[class_q[s]]);
      end
      if (first_new[SIDE_EXP]) assert (fits[SIDE_EXP]);
      if (first_new[SIDE_PRE] && !active_q) assert (fits[SIDE_PRE]);
    end
  end

  // With preemption inactive the port is one transmitter: no first beat
  // while the other side has a frame open or a beat shown. That the two
  // sides never offer first beats in one cycle is proved in the express
  // section, because it needs the express side's pipeline invariants.
  always_comb begin
    if (rst_ni && !active_q) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (first_new[s]) assert (!open_frame_q[1-s] && !shown_q[1-s]);
      end
    end
  end

  // A busy side opens for selection only with its frame on the wire, which
  // the selection harness assumes
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (busy[s] && open[s]) assert (on_wire[s]);
      end
    end
  end
`endif

`ifdef BJ_FV_EXPRESS
  // Settings held from reset, stored frames of one length per class, and no
  // cut-through. The bound is stated for stored frames on a running port, and
  // a setting changed under traffic is left to simulation. One length per
  // class lets a row's octet count follow from its address, and 1,024 octets
  // are the 16 cells that a class can name at the formal size.
  bj_speed_e speed_q;
  logic [NUM_CLASSES-1:0] preempt_q;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] len_q;
  logic init_done_q;
  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] cells;

  always_ff @(posedge clk_i) begin
    speed_q <= speed_i;
    preempt_q <= preempt_i;
    len_q <= len_i;
    init_done_q <= init_done_i;
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cells
    assign cells[c] = FRAME_CELLS_W'((len_i[c] + LEN_W'(CELL_OCTETS - 1)) >> 6);
  end

  always_comb begin
    if (rst_ni) begin
      assume (speed_i == speed_q && preempt_i == preempt_q && len_i == len_q);
      assume (init_done_i || !init_done_q);
    end
    assume (!ct_claim_i.valid);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (len_i[c] >= LEN_W'(MIN_FRAME_OCTETS) && len_i[c] <= LEN_W'(1024));
      assume (head_desc_i[c].head == {1'(c), IndexW'(0)});
      assume (head_desc_i[c].second == {1'(c), IndexW'(1)});
      assume (head_desc_i[c].len == len_i[c]);
      assume (head_desc_i[c].cells == cells[c]);
      assume (head_desc_i[c].qclass == CLASS_W'(c));
      assume (!head_desc_i[c].cut);
    end
  end

  // Row shape of a stored frame: full but for the last
  function automatic logic row_ok(bj_cell_row_t row, logic [LEN_W-1:0] len,
                                  logic [FRAME_CELLS_W-1:0] frame_cells,
                                  logic [FRAME_CELLS_W-1:0] index);
    logic last;
    last = index + 1'b1 == frame_cells;
    return row.last == last && row.count == (last ?
        CELL_COUNT_W'(len - LEN_W'({index, 6'b0})) : CELL_COUNT_W'(CELL_OCTETS));
  endfunction

  function automatic bj_cell_t cell_of(logic cls, logic [FRAME_CELLS_W-1:0] index);
    return {cls, IndexW'(index)};
  endfunction

  // Read model: every stream answers RD_LAT cycles after the handshake, as
  // the bank wheel does, with the row of the frame that the address names.
  // Rows carry no error flag, which only marks the last beat.
  logic [NUM_SIDES-1:0][RD_LAT-1:0] pipe_valid;
  bj_cell_t [NUM_SIDES-1:0][RD_LAT-1:0] pipe_addr;

  for (genvar l = 0; l < NUM_SIDES; l++) begin : g_bank
    logic [RD_LAT-1:0] pipe_valid_q;
    bj_cell_t [RD_LAT-1:0] pipe_addr_q;
    bj_cell_t addr;
    logic [IndexW-1:0] index;
    logic cls;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pipe_valid_q <= '0;
        pipe_addr_q  <= '0;
      end else begin
        pipe_valid_q <= {pipe_valid_q[RD_LAT-2:0], rd_valid[l] && rd_ready_i[l]};
        pipe_addr_q  <= {pipe_addr_q[RD_LAT-2:0], rd_req[l].addr};
      end
    end

    assign pipe_valid[l] = pipe_valid_q;
    assign pipe_addr[l] = pipe_addr_q;
    assign addr = pipe_addr_q[RD_LAT-1];
    assign cls = addr[CELL_W-1];
    assign index = addr[IndexW-1:0];
    assign rsp_valid[l] = pipe_valid_q[RD_LAT-1];

    always_comb begin
      rsp_row[l] = rd_row_i[l];
      rsp_row[l].next1 = {cls, index + IndexW'(1)};
      rsp_row[l].next2 = {cls, index + IndexW'(2)};
      rsp_row[l].first = index == '0;
      rsp_row[l].last = FRAME_CELLS_W'(index) + 1'b1 == cells[cls];
      rsp_row[l].count = rsp_row[l].last ?
          CELL_COUNT_W'(len_i[cls] - LEN_W'({index, 6'b0})) : CELL_COUNT_W'(CELL_OCTETS);
      rsp_row[l].err = 1'b0;
    end
  end

  // Wait count as bj_tx_assert_express counts it, from the port's
  // exp_eligible_o. As in the checker, a wait is left out if the gate of the
  // frame's class closes, because the first beat then waits for the gate to
  // open again, or if preemption is inactive while a preemptable frame is on
  // the wire that started before the wait or while preemption was active,
  // because the first beat then waits for that frame to end.
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic shut_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;
  bj_class_t exp_class;
  logic shut;
  logic pre_inside_q;

  assign wait_active = wait_active_q || exp_eligible || exp_pending;
  assign wait_cycles = wait_active_q ? wait_q : '0;
  assign exp_class = start[SIDE_EXP] ? start_class[SIDE_EXP] : busy_class[SIDE_EXP];
  assign shut = (wait_active_q && shut_q) || !gate_open_i[exp_class]
      || (!active_q && (open_frame_q[SIDE_PRE] || shown_q[SIDE_PRE]) && !pre_inside_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_q <= '0;
      shut_q <= 1'b0;
      pre_inside_q <= 1'b0;
    end else begin
      wait_active_q <= wait_active && !first_new[SIDE_EXP];
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
      shut_q <= shut;
      if (first_new[SIDE_PRE]) pre_inside_q <= !active_q && wait_active;
      else if (!wait_active_q) pre_inside_q <= 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!(wait_active && !first_new[SIDE_EXP] && !shut) || wait_cycles < WaitW'(Bound));
      assert (!first_new[SIDE_EXP] || wait_active_q);
      // A preemptable frame starts inside an express wait with preemption
      // inactive only while the express frame's gate is closed
      assert (!(wait_active_q && pre_inside_q) || shut_q);
    end
  end

  // One transmitter while preemption is inactive, as in the gate section,
  // and never two first beats in one cycle
  always_comb begin
    if (rst_ni && !active_q) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (first_new[s]) begin
          assert (!open_frame_q[1-s] && !shown_q[1-s]);
          assert (!first_new[1-s]);
        end
      end
    end
  end

`define FV_F u_adapter.g_side[0].u_fetch
`define FV_E u_adapter.g_side[0].u_editor
`define FV_R u_adapter.g_side[0].u_reader
`define FV_S u_adapter.u_stage

  // Express side: the frame in progress, the rows the fetcher holds and the
  // raw octets it has handed on
  logic busy_exp;
  logic cls_exp;
  logic [LEN_W-1:0] len_exp;
  logic [FRAME_CELLS_W-1:0] cells_exp;
  logic pending;
  logic exp_prev;
  logic [FRAME_CELLS_W-1:0] held_rows;
  logic [FRAME_CELLS_W-1:0] next_index;
  logic [FRAME_CELLS_W-1:0] cur_index;
  logic [FRAME_CELLS_W-1:0] fetch_next;
  logic body_over;
  logic [LEN_W-1:0] raw_used;
  logic [LEN_W-1:0] body_left;

  assign busy_exp = u_adapter.busy_q[SIDE_EXP];
  assign cls_exp = u_adapter.class_q[SIDE_EXP][0];
  assign len_exp = len_i[cls_exp];
  assign cells_exp = cells[cls_exp];
  assign pending = u_adapter.exp_pending_q;
  assign exp_prev = `FV_E.prev_frame_q;
  assign held_rows = `FV_F.source_q - FRAME_CELLS_W'(`FV_F.pend_q);
  assign next_index = held_rows - 1'b1;
  assign cur_index = held_rows - 1'b1 - FRAME_CELLS_W'(`FV_F.next_valid_q);
  assign fetch_next = `FV_F.source_q < `FV_F.staged_q ? `FV_F.staged_q : `FV_F.source_q;
  assign body_over = `FV_E.edited ? `FV_E.rem_q == '0 : `FV_E.raw_end_q;

  always_comb begin
    if (`FV_F.cur_valid_q)
      raw_used = LEN_W'({cur_index, 6'b0}) + LEN_W'({`FV_F.cur_beat_q, 4'b0});
    else if (held_rows == cells_exp) raw_used = len_exp;
    else raw_used = LEN_W'({held_rows, 6'b0});
    case (`FV_E.edit_q)
      EDIT_PUSH: body_left = len_exp - raw_used;
      EDIT_POP:
      if (len_exp < LEN_W'(PAD_OCTETS + 8))
        body_left = raw_used < LEN_W'(PAD_OCTETS) ? LEN_W'(PAD_OCTETS) - raw_used : '0;
      else body_left = raw_used < len_exp - LEN_W'(8) ? len_exp - LEN_W'(8) - raw_used : '0;
      default: body_left = raw_used < len_exp - LEN_W'(4) ? len_exp - LEN_W'(4) - raw_used : '0;
    endcase
  end

  // Where the first beat is, from the cycle after the start until it is
  // offered
  logic at_read;
  logic at_shape;
  logic at_crc;
  logic at_out;

  assign at_read = `FV_F.pend_q && `FV_F.pend_first_q && !`FV_F.cur_valid_q
      && !`FV_F.next_valid_q && `FV_E.first_pending_q && !`FV_E.s1_valid_q
      && !`FV_E.c_valid_q && !`FV_E.spill_valid_q;
  assign at_shape = `FV_E.s1_valid_q && `FV_E.s1_first_q && !`FV_E.first_pending_q
      && !`FV_E.c_valid_q && !`FV_E.spill_valid_q;
  assign at_crc = `FV_E.c_valid_q && `FV_E.c_first_q && !`FV_E.first_pending_q
      && !`FV_E.spill_valid_q;
  assign at_out = `FV_E.out_valid_q && `FV_E.out_first_q;

  // First beat path, wait count, selection and MAC records
  always_comb begin
    if (rst_ni) begin
      assert (!wait_active_q || pending);
      assert (!pending || busy_exp);
      assert (!pending || (32'(at_read) + 32'(at_shape) + 32'(at_crc) + 32'(at_out)) == 1);
      assert (!(pending && !at_out) || !`FV_E.out_first_q);
      assert (!(pending && `FV_E.out_valid_q && !at_out) || exp_prev && `FV_E.out_beat_q.last);
      assert (!exp_prev || busy_exp);
      if (`FV_F.pend_q && `FV_F.pend_first_q || `FV_F.cur_valid_q && `FV_F.cur_first_q
          && `FV_F.cur_beat_q == '0) begin
        assert (`FV_E.first_pending_q);
      end
      if (`FV_E.first_pending_q) begin
        assert (!(`FV_E.s1_valid_q && `FV_E.s1_first_q) && !`FV_E.out_first_q);
        assert (!(`FV_E.c_valid_q && `FV_E.c_first_q));
      end
      if (`FV_E.s1_valid_q && `FV_E.s1_first_q) begin
        assert (!(`FV_E.c_valid_q && `FV_E.c_first_q) && !`FV_E.out_first_q);
      end
      if (`FV_E.c_valid_q && `FV_E.c_first_q) assert (!`FV_E.out_first_q);
      assert (!`FV_E.out_first_q || `FV_E.out_valid_q && !`FV_E.out_beat_q.last);
      assert (!(`FV_E.c_valid_q && `FV_E.c_first_q) || !`FV_E.c_beat_q.last);
      assert (!(`FV_E.s1_valid_q && `FV_E.s1_first_q) || !`FV_E.s1_beat_q.last);
      assert (!at_read || `FV_F.source_q == FRAME_CELLS_W'(1) && raw_used == '0);
      if (pending && (at_shape || at_crc)) assert (`FV_F.source_q <= FRAME_CELLS_W'(2));
      assert (!(pending && at_shape) || raw_used <= LEN_W'(16));
      assert (!(pending && at_crc) || raw_used <= LEN_W'(32));
      assert (!(at_read && wait_active_q) || wait_q <= WaitW'(1) && !exp_prev);
      assert (!(at_shape && wait_active_q) || wait_q <= WaitW'(2) && !exp_prev);
      assert (!(at_crc && wait_active_q) || wait_q <= WaitW'(3) && !exp_prev);
      assert (!(at_crc && wait_active_q) || !`FV_E.out_valid_q);
      assert (!(pending && !wait_active_q) || exp_prev || at_read && !`FV_E.out_valid_q);
      assert (pending || !`FV_E.first_pending_q);
      assert (pending || !(`FV_E.s1_valid_q && `FV_E.s1_first_q));
      assert (pending || !(`FV_E.c_valid_q && `FV_E.c_first_q));
      assert (pending || !(`FV_F.pend_q && `FV_F.pend_first_q));
      assert (pending || !at_out || u_adapter.mac_shown_q[SIDE_EXP]
              || u_adapter.mac_open_q[SIDE_EXP]);
      assert (!pending || u_select.fit_q[SIDE_EXP]);
      assert (!exp_prev || u_select.age_q[SIDE_EXP] <= 3'd1);
      assert (!(pending && at_read) || u_select.age_q[SIDE_EXP] <= 3'd1);
      assert (!(pending && at_shape) || u_select.age_q[SIDE_EXP] <= 3'd2);
      assert (!(pending && at_crc) || u_select.age_q[SIDE_EXP] <= 3'd3);
      assert (!(pending && wait_active_q && !shut_q) || u_select.age_q[SIDE_EXP] <= 3'd4);
      if (exp_prev) assert (pending && u_adapter.mac_open_q[SIDE_EXP]);
      if (busy_exp && !pending && !exp_prev && !`FV_E.out_end_q) begin
        assert (u_adapter.mac_open_q[SIDE_EXP] || u_adapter.mac_shown_q[SIDE_EXP] && at_out);
      end
      if (pending && !exp_prev) begin
        assert (!u_adapter.mac_open_q[SIDE_EXP] && !u_adapter.mac_shown_q[SIDE_EXP]);
      end
      if (!busy_exp || `FV_E.out_end_q) begin
        assert (!u_adapter.mac_open_q[SIDE_EXP] && !u_adapter.mac_shown_q[SIDE_EXP]);
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        assert (32'(u_adapter.class_q[s]) < NUM_CLASSES);
      end
      assert (u_adapter.ct_mode_q == '0);
      assert (!`FV_E.ct_q);
    end
  end

  // Editor and fetcher of the express side, for the frame in progress
  always_comb begin
    if (rst_ni) begin
      if (busy_exp && `FV_E.edited) assert (`FV_E.rem_q == body_left);
      if (busy_exp) begin
        assert (`FV_F.cells_q == cells_exp);
        assert (`FV_F.class_q == u_adapter.class_q[SIDE_EXP]);
        assert (`FV_F.staged_q != '0 && `FV_F.staged_q <= cells_exp);
        assert (32'(`FV_F.staged_q) <= TX_STAGE_MAX);
      end
      assert (`FV_F.source_q <= `FV_F.cells_q);
      assert (`FV_F.active_q == (`FV_F.source_q < `FV_F.cells_q));
      if (`FV_F.pend_q) begin
        assert (`FV_F.source_q != '0 && `FV_F.source_q <= `FV_F.staged_q);
        assert (`FV_F.pend_first_q == (`FV_F.source_q == FRAME_CELLS_W'(1)));
        assert (row_ok(`FV_S.g_copy[0].u_ram.g_flops.rdata_q, len_exp, cells_exp,
                       `FV_F.source_q - 1'b1));
      end
      if (`FV_F.next_valid_q) begin
        assert (`FV_F.cur_valid_q);
        assert (row_ok(`FV_F.next_row_q, len_exp, cells_exp, next_index));
        assert (`FV_F.next_first_q == (next_index == '0));
      end
      if (`FV_F.cur_valid_q) begin
        assert (held_rows >= FRAME_CELLS_W'(32'(`FV_F.next_valid_q) + 1));
        assert (row_ok(`FV_F.cur_row_q, len_exp, cells_exp, cur_index));
        assert (`FV_F.cur_first_q == (cur_index == '0));
        assert (`FV_F.cur_beat_q <= 2'((`FV_F.cur_row_q.count - 1'b1) >> 4));
      end
      if (!busy_exp || busy_exp && `FV_E.raw_end_q) begin
        assert (!`FV_F.active_q && !`FV_F.cur_valid_q && !`FV_F.next_valid_q);
        assert (!`FV_F.pend_q);
      end

      // Once the last beat of the body is on its way nothing follows it
      if (`FV_E.s1_valid_q && `FV_E.s1_beat_q.last) assert (body_over);
      if (`FV_E.c_valid_q && `FV_E.c_beat_q.last) assert (body_over && !`FV_E.s1_valid_q);
      if (`FV_E.spill_valid_q) begin
        assert (body_over && `FV_E.edited && !`FV_E.s1_valid_q && !`FV_E.c_valid_q);
        assert (`FV_E.out_valid_q && !`FV_E.out_beat_q.last);
      end
      if (`FV_E.out_valid_q && `FV_E.out_beat_q.last && !exp_prev) begin
        assert (body_over && !`FV_E.s1_valid_q && !`FV_E.c_valid_q);
        assert (!`FV_E.spill_valid_q);
      end
      if (busy_exp && `FV_E.out_end_q) begin
        assert (body_over && !`FV_E.s1_valid_q && !`FV_E.c_valid_q);
        assert (!`FV_E.spill_valid_q && !`FV_E.out_valid_q);
      end
      if (`FV_E.s1_valid_q) assert (`FV_E.s1_edited_q == `FV_E.edited);
      if (`FV_E.c_valid_q) assert (`FV_E.c_edited_q == `FV_E.edited);
      if (exp_prev) begin
        assert (`FV_E.out_valid_q && `FV_E.out_beat_q.last && !`FV_E.spill_valid_q);
      end

      // A side that is idle or down to its last beat can take a start
      if (!busy_exp || u_adapter.tail[SIDE_EXP]) begin
        assert (!`FV_F.active_q && !`FV_F.cur_valid_q && !`FV_F.next_valid_q);
        assert (!`FV_F.pend_q && !pending);
        assert (!`FV_E.s1_valid_q && !`FV_E.c_valid_q && !`FV_E.spill_valid_q);
      end
      if (!busy_exp) assert (!`FV_E.out_valid_q);
    end
  end

  // Frame reads of the express reader, in cell order: the flight stages
  // (oldest last), the request flop and the known addresses. Its cell FIFO
  // holds the rows from the fetcher's next cell on.
  logic [RD_LAT-1:0] frame_flight;
  logic [FRAME_CELLS_W-1:0] rd_index;
  logic [FRAME_CELLS_W-1:0] fifo_head;
  logic [FRAME_CELLS_W-1:0] reads_ahead;
  logic [1:0] cell_count;
  logic [1:0] ram_count;
  logic [1:0] ram_read_ptr;

  for (genvar i = 0; i < RD_LAT; i++) begin : g_frame_flight
    assign frame_flight[i] = `FV_R.flight_q[i].valid && !`FV_R.flight_q[i].stage;
  end

  assign rd_index = `FV_R.return_index_q;
  assign cell_count = `FV_R.u_cell_fifo.count_q;
  assign ram_count = `FV_R.u_cell_fifo.ram_count_q;
  assign ram_read_ptr = `FV_R.u_cell_fifo.rd_ptr_q;
  assign fifo_head = rd_index - FRAME_CELLS_W'(cell_count);
  assign reads_ahead = cells_exp - rd_index < FRAME_CELLS_W'(2) ?
      cells_exp - rd_index : FRAME_CELLS_W'(2);

  always_comb begin
    logic [FRAME_CELLS_W-1:0] index;
    if (rst_ni) begin
      assert (32'(`FV_R.pend_q) == 32'(frame_flight[0]) + 32'(frame_flight[1])
              + 32'(frame_flight[2]) + 32'(`FV_R.slot_valid_q && !`FV_R.slot_stage_q));
      assert (`FV_R.u_cell_fifo.count_q == `FV_R.u_cell_fifo.ram_count_q
              + 2'(`FV_R.u_cell_fifo.out_valid_q));
      assert (`FV_R.u_cell_fifo.wr_ptr_q == ram_read_ptr + ram_count);
      assert (32'(cell_count) + 32'(`FV_R.pend_q) <= 3 && 32'(ram_count) <= 2);
      if (!`FV_R.u_cell_fifo.out_valid_q) assert (ram_count == '0);
      if (!busy_exp) begin
        assert (`FV_R.pend_q == '0 && `FV_R.addr_count_q == '0 && cell_count == '0);
      end else begin
        assert (`FV_R.cells_q == cells_exp);
        assert (rd_index <= cells_exp);
        assert (fifo_head == fetch_next);
        assert (FRAME_CELLS_W'(`FV_R.pend_q) + FRAME_CELLS_W'(`FV_R.addr_count_q) == reads_ahead);
        index = rd_index;
        for (int i = RD_LAT - 1; i >= 0; i--) begin
          if (frame_flight[i]) begin
            assert (pipe_addr[SIDE_EXP][i] == cell_of(cls_exp, index));
            index = index + 1'b1;
          end
        end
        if (`FV_R.slot_valid_q && !`FV_R.slot_stage_q) begin
          assert (`FV_R.slot_req_q.addr == cell_of(cls_exp, index));
          index = index + 1'b1;
        end
        if (`FV_R.addr_count_q != '0) assert (`FV_R.addr_q[0] == cell_of(cls_exp, index));
        if (`FV_R.addr_count_q > 2'd1) begin
          assert (`FV_R.addr_q[1] == cell_of(cls_exp, index + 1'b1));
        end
        if (`FV_R.u_cell_fifo.out_valid_q) begin
          assert (row_ok(`FV_R.u_cell_fifo.out_ram_q ? `FV_R.u_cell_fifo.u_ram.g_flops.rdata_q
                         : `FV_R.u_cell_fifo.out_q, len_exp, cells_exp, fifo_head));
        end
        for (int j = 0; j < 3; j++) begin
          if (j < 32'(ram_count)) begin
            assert (row_ok(`FV_R.u_cell_fifo.u_ram.g_flops.mem[2'(ram_read_ptr + 2'(j))],
                           len_exp, cells_exp, fifo_head + FRAME_CELLS_W'(j + 1)));
          end
        end
      end
    end
  end

  // Both readers: every stream answers its own handshakes, and the
  // cut-through reader stays idle
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_reader
    always_comb begin
      if (rst_ni) begin
        for (int i = 0; i < RD_LAT; i++) begin
          assert (pipe_valid[s][i] == u_adapter.g_side[s].u_reader.flight_q[i].valid);
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!u_adapter.g_ct.u_ct_reader.started_q && !u_adapter.g_ct.u_ct_reader.slot_valid_q);
      assert (!u_adapter.g_ct.u_ct_rdmux.owner_q);
      for (int i = 0; i < RD_LAT; i++) begin
        assert (!u_adapter.g_ct.u_ct_rdmux.flight_q[i].ct);
        assert (u_adapter.g_ct.u_ct_rdmux.flight_q[i].valid == pipe_valid[SIDE_EXP][i]);
      end
    end
  end

  // Staging: the reads of every entry in flight, in a reader or in a write
  // FIFO, and the rows and pointers staged so far
  localparam int TagW = TX_STAGE_TAG_W;
  localparam int IdxW = TX_CELL_IDX_W;
  localparam int FifoW = TagW + $bits(bj_cell_row_t);

  logic [NUM_CLASSES-1:0][1:0][2:0] flying;
  logic [NUM_SIDES-1:0][2:0] side_flying;
  logic [NUM_SIDES-1:0][1:0] fifo_count;
  logic [NUM_SIDES-1:0][1:0][TagW-1:0] fifo_tag;
  bj_cell_row_t [NUM_SIDES-1:0][1:0] fifo_row;
  logic [NUM_SIDES-1:0] slot_stage;
  logic [NUM_SIDES-1:0][TagW-1:0] slot_tag;
  bj_cell_t [NUM_SIDES-1:0] slot_addr;
  logic [NUM_SIDES-1:0] park;
  logic [NUM_SIDES-1:0][TagW-1:0] park_tag;
  bj_cell_t [NUM_SIDES-1:0] park_addr;
  logic [NUM_SIDES-1:0][RD_LAT-1:0] flight_stage;
  logic [NUM_SIDES-1:0][RD_LAT-1:0][TagW-1:0] flight_tag;

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_view
    logic read_ptr;
    assign read_ptr = `FV_S.g_write[s].u_write_fifo.rd_ptr_q;
    assign fifo_count[s] = `FV_S.g_write[s].u_write_fifo.count_q;
    assign fifo_tag[s][0] = `FV_S.g_write[s].u_write_fifo.slot_q[read_ptr][FifoW-1-:TagW];
    assign fifo_tag[s][1] = `FV_S.g_write[s].u_write_fifo.slot_q[!read_ptr][FifoW-1-:TagW];
    assign fifo_row[s][0] = `FV_S.g_write[s].u_write_fifo.slot_q[read_ptr][FifoW-TagW-1:0];
    assign fifo_row[s][1] = `FV_S.g_write[s].u_write_fifo.slot_q[!read_ptr][FifoW-TagW-1:0];
    assign slot_stage[s] = u_adapter.g_side[s].u_reader.slot_valid_q
        && u_adapter.g_side[s].u_reader.slot_stage_q;
    assign slot_tag[s] = u_adapter.g_side[s].u_reader.slot_tag_q;
    assign slot_addr[s] = u_adapter.g_side[s].u_reader.slot_req_q.addr;
    assign park[s] = u_adapter.g_side[s].u_reader.park_valid_q;
    assign park_tag[s] = u_adapter.g_side[s].u_reader.park_tag_q;
    assign park_addr[s] = u_adapter.g_side[s].u_reader.park_req_q.addr;
    for (genvar i = 0; i < RD_LAT; i++) begin : g_stage
      assign flight_stage[s][i] = u_adapter.g_side[s].u_reader.flight_q[i].valid
          && u_adapter.g_side[s].u_reader.flight_q[i].stage;
      assign flight_tag[s][i] = u_adapter.g_side[s].u_reader.flight_q[i].tag;
    end

    always_comb begin
      if (rst_ni) begin
        assert (`FV_S.g_write[s].u_write_fifo.wr_ptr_q
                == (read_ptr ^ `FV_S.g_write[s].u_write_fifo.count_q[0]));
      end
    end
  end

  function automatic logic tag_ok(logic [TagW-1:0] tag, logic [NUM_CLASSES-1:0] side_of,
                                  int side);
    return 32'(tag[TagW-1:IdxW+1]) < NUM_CLASSES && 32'(side_of[tag[IdxW+1]]) == side;
  endfunction

  function automatic bj_cell_t tag_cell(logic [TagW-1:0] tag);
    return {tag[IdxW+1], IndexW'(tag[IdxW-1:0])};
  endfunction

  always_comb begin
    flying = '0;
    side_flying = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (slot_stage[s]) begin
        flying[slot_tag[s][IdxW+1]][slot_tag[s][IdxW]] += 3'd1;
        side_flying[s] += 3'd1;
      end
      if (park[s]) begin
        flying[park_tag[s][IdxW+1]][park_tag[s][IdxW]] += 3'd1;
        side_flying[s] += 3'd1;
      end
      for (int i = 0; i < RD_LAT; i++) begin
        if (flight_stage[s][i]) begin
          flying[flight_tag[s][i][IdxW+1]][flight_tag[s][i][IdxW]] += 3'd1;
          side_flying[s] += 3'd1;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (32'(fifo_count[s]) > k) begin
          flying[fifo_tag[s][k][IdxW+1]][fifo_tag[s][k][IdxW]] += 3'd1;
          side_flying[s] += 3'd1;
        end
      end
    end
  end

  // The reads of one entry are in flight in row order: write FIFO, flight
  // stages, then the request flop or the parked read
  localparam int Order = 2 + RD_LAT + 2;

  always_comb begin
    logic [NUM_CLASSES-1:0][1:0][2:0] seen;
    logic [Order-1:0] order_valid;
    logic [Order-1:0][TagW-1:0] order_tag;
    logic [2:0] row;
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        seen = '0;
        for (int k = 0; k < 2; k++) begin
          order_valid[k] = 32'(fifo_count[s]) > k;
          order_tag[k] = fifo_tag[s][k];
        end
        for (int i = 0; i < RD_LAT; i++) begin
          order_valid[2+i] = flight_stage[s][RD_LAT-1-i];
          order_tag[2+i] = flight_tag[s][RD_LAT-1-i];
        end
        order_valid[2+RD_LAT] = slot_stage[s];
        order_tag[2+RD_LAT] = slot_tag[s];
        order_valid[3+RD_LAT] = park[s];
        order_tag[3+RD_LAT] = park_tag[s];
        for (int k = 0; k < Order; k++) begin
          if (order_valid[k]) begin
            row = 3'(`FV_S.written_q[order_tag[k][IdxW+1]][order_tag[k][IdxW]])
                + seen[order_tag[k][IdxW+1]][order_tag[k][IdxW]];
            assert (order_tag[k][IdxW-1:0] == row[IdxW-1:0]);
            seen[order_tag[k][IdxW+1]][order_tag[k][IdxW]] += 3'd1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        assert (3'(`FV_S.inflight_q[s]) == side_flying[s] && side_flying[s] <= 3'd2);
        assert (32'(fifo_count[s]) <= 2);
        if (slot_stage[s]) begin
          assert (tag_ok(slot_tag[s], preempt_q, s) && slot_addr[s] == tag_cell(slot_tag[s]));
          assert (!park[s]);
        end
        if (park[s]) begin
          assert (tag_ok(park_tag[s], preempt_q, s) && park_addr[s] == tag_cell(park_tag[s]));
        end
        for (int i = 0; i < RD_LAT; i++) begin
          if (flight_stage[s][i]) begin
            assert (tag_ok(flight_tag[s][i], preempt_q, s));
            assert (pipe_addr[s][i] == tag_cell(flight_tag[s][i]));
          end
        end
        for (int k = 0; k < 2; k++) begin
          if (32'(fifo_count[s]) > k) begin
            assert (tag_ok(fifo_tag[s][k], preempt_q, s));
            assert (row_ok(fifo_row[s][k], len_i[fifo_tag[s][k][IdxW+1]],
                           cells[fifo_tag[s][k][IdxW+1]],
                           FRAME_CELLS_W'(fifo_tag[s][k][IdxW-1:0])));
            assert (fifo_row[s][k].next2 == {fifo_tag[s][k][IdxW+1],
                                             IndexW'(fifo_tag[s][k][IdxW-1:0]) + IndexW'(2)});
          end
        end
      end

      for (int c = 0; c < NUM_CLASSES; c++) begin
        assert (!(`FV_S.valid_q[c][`FV_S.front_q[c]] == 1'b0
                  && `FV_S.valid_q[c][!`FV_S.front_q[c]]));
        for (int e = 0; e < 2; e++) begin
          assert (3'(`FV_S.issued_q[c][e]) == 3'(`FV_S.written_q[c][e]) + flying[c][e]);
          assert (!(`FV_S.lock_q[c][e] && `FV_S.valid_q[c][e]));
          if (`FV_S.valid_q[c][e]) begin
            assert (`FV_S.issued_q[c][e] <= `FV_S.need[c][e]);
            assert (`FV_S.desc_q[c][e].cells == cells[c] && `FV_S.desc_q[c][e].len == len_i[c]);
            assert (!`FV_S.desc_q[c][e].cut);
            for (int p = 0; p < 2; p++) begin
              assert (`FV_S.ahead_q[c][e][p] == cell_of(1'(c),
                  FRAME_CELLS_W'(`FV_S.written_q[c][e])
                  + FRAME_CELLS_W'(1'(p) ^ `FV_S.written_q[c][e][0])));
            end
          end else begin
            assert (flying[c][e] == '0);
          end
          if (`FV_S.valid_q[c][e] || `FV_S.lock_q[c][e]) begin
            for (int k = 0; k < 2; k++) begin
              if (k < 32'(`FV_S.written_q[c][e])) begin
                assert (row_ok(`FV_S.g_copy[0].u_ram.g_flops.mem[{1'(c), 1'(e), 1'(k)}],
                               len_i[c], cells[c], FRAME_CELLS_W'(k)));
              end
            end
          end

          // Express entries stay locked while the express side fetches them
          if (!preempt_q[c]) begin
            assert (`FV_S.lock_q[c][e] == (`FV_F.active_q && `FV_F.class_q == CLASS_W'(c)
                    && `FV_F.entry_q == 1'(e) && `FV_F.source_q < `FV_F.staged_q));
            if (`FV_S.lock_q[c][e]) begin
              assert (FRAME_CELLS_W'(`FV_S.written_q[c][e]) == `FV_F.staged_q);
            end
          end
        end
      end

      // Each fetcher fetches only from classes of its own side
      if (`FV_F.active_q || `FV_F.pend_q) assert (!preempt_q[`FV_F.class_q[0]]
                                                 && 32'(`FV_F.class_q) < NUM_CLASSES);
      if (u_adapter.g_side[SIDE_PRE].u_fetch.active_q) begin
        assert (preempt_q[u_adapter.g_side[SIDE_PRE].u_fetch.class_q[0]]);
        assert (32'(u_adapter.g_side[SIDE_PRE].u_fetch.class_q) < NUM_CLASSES);
      end
    end
  end

`undef FV_F
`undef FV_E
`undef FV_R
`undef FV_S
`else
  logic unused_env;
  assign unused_env = ^{len_i, rd_rsp_valid_i, rd_row_i, exp_eligible, exp_pending};
  assign rsp_valid = rd_rsp_valid_i;
  assign rsp_row = rd_row_i;
`endif

  logic unused;
  assign unused = ^{pop, tx_host, tx_first, held, front_desc, side_desc, ct_claimed,
                    ct_busy, rd_req, rd_valid};

endmodule
