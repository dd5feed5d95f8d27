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
  localparam int GateHeld = Bound + 1;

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
  logic [NUM_SIDES-1:0] flight;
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
      .credit_ok_i     (credit_ok_i),
      .sw_hold_i       (sw_hold_i),
      .sched_hold_i    (sched_hold_i),
      .hold_req_o      (hold_req),
      .staged_i        (staged),
      .busy_i          (busy),
      .busy_class_i    (busy_class),
      .flight_i        (flight),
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
      .flight_o      (flight),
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

  // What selection saw of each side's last frame
  bj_class_t [NUM_SIDES-1:0] class_q;
  logic [NUM_SIDES-1:0] fit_q;
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_q <= '0;
      fit_q <= '0;
      active_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start[s]) begin
          class_q[s] <= start_class[s];
          fit_q[s] <= fit_i[start_class[s]];
        end
      end
      active_q <= preempt_active_i;
    end
  end

  // The harness's records agree with the units' own
  always_comb begin
    if (rst_ni) begin
      assert (open_frame_q == u_adapter.mac_open_q);
      assert (shown_q == u_adapter.mac_shown_q);
      assert (class_q == u_adapter.class_q);
      assert (fit_q == u_select.fit_q);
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
      if (first_new[SIDE_EXP]) assert (fit_q[SIDE_EXP]);
      if (first_new[SIDE_PRE] && !active_q) assert (fit_q[SIDE_PRE]);
    end
  end
`endif

`ifdef BJ_FV_EXPRESS
  // Settings held from reset, stored frames of one length per class, and no
  // cut-through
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

  // Read model: every stream answers RD_LAT cycles after the handshake, with
  // the row of the frame that the address names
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

  // A gate that passes a frame under length-aware gating stays open for at
  // least GateHeld cycles. The fit keeps 32 ns and a minimum frame's wire
  // time in hand, which is well over GateHeld cycles of 3.125 ns.
  logic [NUM_CLASSES-1:0][GateHeld-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        passed_q[c] <= {passed_q[c][GateHeld-2:0], gate_open_i[c] && fresh_i[c] && fit_i[c]};
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (rst_ni && passed_q[c] != '0) assume (gate_open_i[c]);
    end
  end

  // Wait count as bj_tx_assert_express counts it, from the port's
  // exp_eligible_o
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;

  assign wait_active = wait_active_q || exp_eligible || exp_pending;
  assign wait_cycles = wait_active_q ? wait_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_active_q <= 1'b0;
      wait_q <= '0;
    end else begin
      wait_active_q <= wait_active && !first_new[SIDE_EXP];
      wait_q <= wait_cycles == '1 ? wait_cycles : wait_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (!(wait_active && !first_new[SIDE_EXP]) || wait_cycles < WaitW'(Bound));
      assert (!first_new[SIDE_EXP] || wait_active_q);
    end
  end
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
