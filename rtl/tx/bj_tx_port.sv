// Transmit port: selection, shaping and the transmit adapter of one port

`include "bj_assert.svh"

module bj_tx_port
  import bj_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    input  bj_port_cfg_t                     cfg_i,
    // Gate state from the schedule, and the software hold
    input  bj_port_gate_t                    port_gate_i,
    input  logic                             hold_i,
    output logic                             hold_req_o,
    input  logic                             preempt_active_i,
    input  bj_time_t                         time_i,
    // Queue heads of this port
    input  logic           [NUM_CLASSES-1:0] head_valid_i,
    input  bj_desc_t       [NUM_CLASSES-1:0] head_desc_i,
    output logic           [NUM_CLASSES-1:0] pop_o,
    // Cell reads, one read stream per side
    output logic           [  NUM_SIDES-1:0] rd_valid_o,
    input  logic           [  NUM_SIDES-1:0] rd_ready_i,
    output bj_rd_req_t     [  NUM_SIDES-1:0] rd_req_o,
    input  logic           [  NUM_SIDES-1:0] rd_rsp_valid_i,
    input  bj_cell_row_t   [  NUM_SIDES-1:0] rd_rsp_row_i,
    // MAC service transmit, one per side (port 8: to bj_tx_gearbox)
    output logic           [  NUM_SIDES-1:0] tx_valid_o,
    input  logic           [  NUM_SIDES-1:0] tx_ready_i,
    output bj_beat_t       [  NUM_SIDES-1:0] tx_beat_o,
    output bj_host_tx_sb_t [  NUM_SIDES-1:0] tx_host_o,
    // Observation: an express frame is eligible and not yet started
    output logic                             exp_eligible_o,
    // Frames sent and egress timestamps
    output bj_tx_stat_t    [  NUM_SIDES-1:0] tx_stat_o,
    output bj_ts_evt_t                       ts_evt_o,
    // Cut-through claim, ingress progress and streams, and express side idle
    input  bj_ct_claim_t                     ct_claim_i,
    input  bj_ct_prog_t    [NUM_NET_PORTS-1:0] ct_prog_i,
    input  bj_ct_stream_t  [NUM_NET_PORTS-1:0] ct_stream_i,
    output logic                             ct_idle_o
);

  localparam int CostW = 36;
  localparam int CreditW = 40;

  logic [NUM_CLASSES-1:0] staged;
  logic [NUM_CLASSES-1:0] held;
  bj_desc_t [NUM_CLASSES-1:0] front_desc;
  logic [NUM_SIDES-1:0] busy;
  bj_class_t [NUM_SIDES-1:0] busy_class;
  logic [NUM_SIDES-1:0] flight;
  logic [NUM_SIDES-1:0] on_wire;
  bj_desc_t [NUM_SIDES-1:0] side_desc;
  logic [NUM_SIDES-1:0] open;
  logic [NUM_SIDES-1:0] prev;
  bj_class_t [NUM_SIDES-1:0] prev_class;
  logic [NUM_SIDES-1:0] start;
  bj_class_t [NUM_SIDES-1:0] start_class;
  logic [NUM_SIDES-1:0] tx_first;
  logic [NUM_SIDES-1:0] first_block;
  logic exp_eligible;
  logic exp_pending;
  logic exp_unsent;
  logic hold_req;
  logic ct_claimed;
  logic ct_busy;
  logic [NUM_CLASSES-1:0] select_staged;
  logic exp_waiting;
  logic ct_idle_q;

  logic [NUM_CLASSES-1:0] class_start;
  logic [NUM_CLASSES-1:0] class_flight;
  logic [NUM_CLASSES-1:0] waiting;
  logic [NUM_CLASSES-1:0] front_change;
  logic [NUM_CLASSES-1:0] fresh;
  logic [NUM_CLASSES-1:0] fit;
  logic [NUM_SIDES-1:0] side_fit;
  logic [NUM_CLASSES-1:0][CostW-1:0] cost;
  logic [NUM_CLASSES-1:0] credit_ok;
  logic [NUM_CLASSES-1:0][CreditW-1:0] credit;
  bj_ts_evt_t [NUM_SIDES-1:0] side_ts;
  bj_ts_t now;
  logic unused_cfg;

  assign unused_cfg = ^{cfg_i.enable, cfg_i.prio_map, cfg_i.default_pcp, cfg_i.pvid, cfg_i.accept,
                        cfg_i.ingress_filter, cfg_i.sw_hold, cfg_i.adm_threshold,
                        cfg_i.ct_enable, cfg_i.learn_enable, credit, time_i.frac};

  // While a claim is outstanding only the claimed frame starts on the express
  // side; it is the only cut-through descriptor the port can hold then. The
  // claim ends when its last beat is taken, but the side is not idle for
  // commit until the reader has also read the frame's last cells.
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      select_staged[c] = staged[c] && (cfg_i.preempt[c] || !ct_claimed || front_desc[c].cut);
    end
  end

  // Express side idle, registered
  assign exp_waiting = |((head_valid_i | held) & ~cfg_i.preempt);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ct_idle_q <= 1'b0;
    end else begin
      ct_idle_q <= init_done_i && !ct_busy && !ct_claim_i.valid && !busy[SIDE_EXP]
          && !exp_waiting;
    end
  end

  assign ct_idle_o = ct_idle_q;

  // Timestamps drop the fraction of a nanosecond
  assign now = {time_i.sec, time_i.ns};

  // Per-class views of the sides for the shaper
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_start[c]  = 1'b0;
      class_flight[c] = 1'b0;
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start[s] && start_class[s] == CLASS_W'(c)) class_start[c] = 1'b1;
        if (flight[s] && busy_class[s] == CLASS_W'(c)) class_flight[c] = 1'b1;
        if (prev[s] && prev_class[s] == CLASS_W'(c)) class_flight[c] = 1'b1;
      end
      waiting[c] = head_valid_i[c] || held[c];
      front_change[c] = class_start[c] || (pop_o[c] && !held[c]);
    end
  end

  bj_tx_lag u_lag (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .speed_i       (cfg_i.speed),
      .front_desc_i  (front_desc),
      .front_change_i(front_change),
      .front_valid_i (held),
      .ttc_i         (port_gate_i.ttc),
      .fresh_o       (fresh),
      .fit_o         (fit),
      .cost_o        (cost),
      .side_desc_i   (side_desc),
      .side_class_i  (busy_class),
      .side_fit_o    (side_fit)
  );

  bj_tx_cbs u_cbs (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (cfg_i.cbs_enable),
      .idle_slope_i(cfg_i.idle_slope),
      .gate_open_i (port_gate_i.open),
      .waiting_i   (waiting),
      .flight_i    (class_flight),
      .start_i     (class_start),
      .cost_i      (cost),
      .credit_ok_o (credit_ok),
      .credit_o    (credit)
  );

  bj_tx_select u_select (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done_i),
      .preempt_i       (cfg_i.preempt),
      .preempt_active_i(preempt_active_i),
      .gate_open_i     (port_gate_i.open),
      .fresh_i         (fresh),
      .fit_i           (fit),
      .side_fit_i      (side_fit),
      .credit_ok_i     (credit_ok),
      .sw_hold_i       (hold_i),
      .sched_hold_i    (port_gate_i.hold),
      .hold_req_o      (hold_req),
      .staged_i        (select_staged),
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
      .PORT(PORT)
  ) u_adapter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .preempt_i     (cfg_i.preempt),
      .first_block_i (first_block),
      .speed_i       (cfg_i.speed),
      .ct_claim_i    (ct_claim_i),
      .ct_prog_i     (ct_prog_i),
      .ct_stream_i   (ct_stream_i),
      .ct_claimed_o  (ct_claimed),
      .ct_busy_o     (ct_busy),
      .head_valid_i  (head_valid_i),
      .head_desc_i   (head_desc_i),
      .pop_o         (pop_o),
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
      .rd_valid_o    (rd_valid_o),
      .rd_ready_i    (rd_ready_i),
      .rd_req_o      (rd_req_o),
      .rd_rsp_valid_i(rd_rsp_valid_i),
      .rd_rsp_row_i  (rd_rsp_row_i),
      .tx_valid_o    (tx_valid_o),
      .tx_ready_i    (tx_ready_i),
      .tx_beat_o     (tx_beat_o),
      .tx_host_o     (tx_host_o),
      .tx_first_o    (tx_first)
  );

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_monitor
    bj_tx_monitor u_monitor (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .tx_valid_i(tx_valid_o[s]),
        .tx_ready_i(tx_ready_i[s]),
        .tx_beat_i (tx_beat_o[s]),
        .first_i   (tx_first[s]),
        .tclass_i  (busy_class[s]),
        .ts_req_i  (side_desc[s].ts_req),
        .ts_tag_i  (side_desc[s].ts_tag),
        .time_i    (now),
        .stat_o    (tx_stat_o[s]),
        .ts_evt_o  (side_ts[s])
    );
  end

  // Egress timestamps, express first. A side starts at most one frame in
  // four cycles, so one waiting preemptable event is all that can pile up.
  if (PORT == MGMT_PORT) begin : g_no_ts
    logic unused_ts;
    assign unused_ts = ^side_ts;
    assign ts_evt_o  = '0;
  end else begin : g_ts
    bj_ts_evt_t wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q <= '0;
      end else if (side_ts[SIDE_EXP].valid && (side_ts[SIDE_PRE].valid || wait_q.valid)) begin
        wait_q <= side_ts[SIDE_PRE].valid ? side_ts[SIDE_PRE] : wait_q;
      end else begin
        wait_q <= '0;
      end
    end

    always_comb begin
      if (side_ts[SIDE_EXP].valid) ts_evt_o = side_ts[SIDE_EXP];
      else if (wait_q.valid) ts_evt_o = wait_q;
      else ts_evt_o = side_ts[SIDE_PRE];
    end

    `BJ_ASSERT(PortTsNoLoss, !(wait_q.valid && side_ts[SIDE_PRE].valid))
    `BJ_ASSERT(PortTsOneWaiting,
               !(side_ts[SIDE_EXP].valid && side_ts[SIDE_PRE].valid && wait_q.valid))
  end

  assign hold_req_o = hold_req;
  assign exp_eligible_o = exp_eligible || exp_pending;

  `BJ_ASSERT(PortNoValidBeforeInit, !init_done_i |-> tx_valid_o == '0 && rd_valid_o == '0)
  `BJ_ASSERT(PortNoPreStartUnderHold, tx_first[SIDE_PRE] |-> !hold_req_o)
  `BJ_ASSERT(PortHoldFromSources, ##1 hold_req_o == ($past(hold_i) || port_gate_i.hold))
  `BJ_ASSERT_KNOWN(PortPopKnown, pop_o)
  `BJ_ASSERT_KNOWN(PortTxValidKnown, tx_valid_o)
  `BJ_ASSERT_KNOWN(PortRdValidKnown, rd_valid_o)
  `BJ_ASSERT(PortClaimOnIdle, ct_claim_i.valid |-> !ct_busy)
  `BJ_ASSERT(PortNoStoredStartClaimed,
             start[SIDE_EXP] && ct_claimed |-> front_desc[start_class[SIDE_EXP]].cut)

endmodule
