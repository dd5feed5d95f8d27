// Formal harness of a transmit port (bj_tx_port, network port 0) with
// BJ_FORMAL (2 classes, 32 cells), seen from the MAC at its two stream
// outputs. Queue heads, gate state, hold, preemption status, read answers and
// MAC ready are the environment. Each class sends frames of one length, free
// from 64 to 1,024 octets and held from reset, with every edit. A cell's
// address names its class and its index in the frame, so the read model can
// answer any read with a row that fits the frame. Cut-through is off.
//
// BJ_FV_HOLD: no new preemptable frame offers its first beat while hold is
// requested.
// BJ_FV_GATE: a new frame offers its first beat only while the gate of its
// class is open, for frames under length-aware gating that no hold kept back.
// BJ_FV_EXPRESS: the first beat of an express frame is offered within 8
// cycles of the first cycle of exp_eligible_o, and never without one.
// BJ_FV_SHORT: frames of at most 128 octets.

module bj_fv_tx_port
  import bj_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       init_done_i,
    input bj_speed_e                                  speed_i,
    input logic          [NUM_CLASSES-1:0]            preempt_i,
    input logic          [NUM_CLASSES-1:0][LEN_W-1:0] len_i,
    input bj_port_gate_t                              port_gate_i,
    input logic                                       hold_i,
    input logic                                       preempt_active_i,
    input logic          [NUM_CLASSES-1:0]            head_valid_i,
    input bj_desc_t      [NUM_CLASSES-1:0]            head_desc_i,
    input logic          [  NUM_SIDES-1:0]            rd_ready_i,
    input bj_cell_row_t  [  NUM_SIDES-1:0]            rd_row_i,
    input logic          [  NUM_SIDES-1:0]            tx_ready_i
);

  localparam int IndexW = CELL_W - 1;
  localparam int Bound = 8;
  localparam int WaitW = 4;
  localparam int ReadyGap = 3;
  localparam int Recent = 12;
`ifdef BJ_FV_SHORT
  localparam logic [LEN_W-1:0] LongestLen = LEN_W'(128);
`else
  localparam logic [LEN_W-1:0] LongestLen = LEN_W'(1024);
`endif

  bj_port_cfg_t cfg;
  logic hold_req;
  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_SIDES-1:0] rd_valid;
  bj_rd_req_t [NUM_SIDES-1:0] rd_req;
  logic [NUM_SIDES-1:0] rd_urgent;
  logic [NUM_SIDES-1:0] rsp_valid;
  bj_cell_row_t [NUM_SIDES-1:0] rsp_row;
  logic [NUM_SIDES-1:0] tx_valid;
  bj_beat_t [NUM_SIDES-1:0] tx_beat;
  bj_host_tx_sb_t [NUM_SIDES-1:0] tx_host;
  logic exp_eligible;
  bj_tx_stat_t [NUM_SIDES-1:0] tx_stat;
  bj_ts_evt_t ts_evt;
  logic ct_idle;
  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] cells;

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.speed = speed_i;
    cfg.preempt = preempt_i;
  end

  bj_tx_port #(
      .PORT(0)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .cfg_i           (cfg),
      .port_gate_i     (port_gate_i),
      .hold_i          (hold_i),
      .hold_req_o      (hold_req),
      .preempt_active_i(preempt_active_i),
      .time_i          ('0),
      .head_valid_i    (head_valid_i),
      .head_desc_i     (head_desc_i),
      .pop_o           (pop),
      .rd_valid_o      (rd_valid),
      .rd_ready_i      (rd_ready_i),
      .rd_req_o        (rd_req),
      .rd_urgent_o     (rd_urgent),
      .rd_rsp_valid_i  (rsp_valid),
      .rd_rsp_row_i    (rsp_row),
      .tx_valid_o      (tx_valid),
      .tx_ready_i      (tx_ready_i),
      .tx_beat_o       (tx_beat),
      .tx_host_o       (tx_host),
      .exp_eligible_o  (exp_eligible),
      .tx_stat_o       (tx_stat),
      .ts_evt_o        (ts_evt),
      .ct_claim_i      ('0),
      .ct_prog_i       ('0),
      .ct_stream_i     ('0),
      .ct_idle_o       (ct_idle)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Settings held from reset
  bj_speed_e speed_q;
  logic [NUM_CLASSES-1:0] preempt_q;
  logic [NUM_CLASSES-1:0][LEN_W-1:0] len_q;
  logic init_done_q;

  always_ff @(posedge clk_i) begin
    speed_q <= speed_i;
    preempt_q <= preempt_i;
    len_q <= len_i;
    init_done_q <= init_done_i;
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cells
    assign cells[c] = FRAME_CELLS_W'((len_i[c] + LEN_W'(CELL_OCTETS - 1)) >> 6);
  end

  // Queue heads: the cells of a frame are numbered from its class
  always_comb begin
    assume (rst_ni == started_q);
    if (rst_ni) begin
      assume (speed_i == speed_q && preempt_i == preempt_q && len_i == len_q);
      assume (init_done_i || !init_done_q);
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      assume (len_i[c] >= LEN_W'(MIN_FRAME_OCTETS) && len_i[c] <= LongestLen);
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

`ifdef BJ_FV_HOLD
  always_comb begin
    if (rst_ni) assert (!(first_new[SIDE_PRE] && hold_req));
  end
`endif

`ifdef BJ_FV_GATE
  // Time to close falls by at most 4 ns a cycle (3.125 ns rounded up), and
  // a gate is open exactly while its time to close is above 0
  logic [NUM_CLASSES-1:0] gate_open_q;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_q;
  logic [NUM_SIDES-1:0][1:0] low_q;
  logic [Recent-1:0] active_past_q;
  logic [Recent-1:0] hold_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_open_q <= '0;
      ttc_q <= '0;
      low_q <= '0;
      active_past_q <= '0;
      hold_past_q <= '0;
    end else begin
      gate_open_q <= port_gate_i.open;
      ttc_q <= port_gate_i.ttc;
      for (int s = 0; s < NUM_SIDES; s++) begin
        low_q[s] <= tx_valid[s] && !tx_ready_i[s] ? low_q[s] + 2'd1 : 2'd0;
      end
      active_past_q <= {active_past_q[Recent-2:0], preempt_active_i};
      hold_past_q   <= {hold_past_q[Recent-2:0], hold_req};
    end
  end

  // The MAC takes every offered beat within ReadyGap cycles, and each side
  // carries one class
  always_comb begin
    if (rst_ni) begin
      assume (preempt_i[0] != preempt_i[1]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        assume (port_gate_i.open[c] == (port_gate_i.ttc[c] != '0));
        if (gate_open_q[c]) assume ({1'b0, ttc_q[c]} <= {1'b0, port_gate_i.ttc[c]} + 33'd4);
      end
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (low_q[s] == 2'(ReadyGap)) assume (tx_ready_i[s] || !tx_valid[s]);
      end
    end
  end

  // A preemptable frame is under length-aware gating when preemption was
  // inactive at its selection, and a hold keeps its first beat back past
  // its time
  logic [NUM_SIDES-1:0] side_class;
  assign side_class[SIDE_EXP] = preempt_i[0];
  assign side_class[SIDE_PRE] = !preempt_i[0];

  always_comb begin
    if (rst_ni) begin
      if (first_new[SIDE_EXP]) assert (port_gate_i.open[side_class[SIDE_EXP]]);
      if (first_new[SIDE_PRE] && active_past_q == '0 && !preempt_active_i && !hold_past_q[0]) begin
        assert (port_gate_i.open[side_class[SIDE_PRE]]);
      end
    end
  end
`endif

`ifdef BJ_FV_EXPRESS
  // Wait count as bj_tx_assert_express counts it
  logic wait_active_q;
  logic [WaitW-1:0] wait_q;
  logic wait_active;
  logic [WaitW-1:0] wait_cycles;

  assign wait_active = wait_active_q || exp_eligible;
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
`endif

  logic unused;
  assign unused = ^{pop, rd_urgent, tx_host, tx_stat, ts_evt, ct_idle};

endmodule
