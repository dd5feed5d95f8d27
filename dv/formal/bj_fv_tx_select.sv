// Formal harness of transmission selection (bj_tx_select) with free inputs.
// Whatever the queues, gates, shaper and wire show, a side starts a frame
// only of a staged class mapped to it whose gate is open, the preemptable
// side never starts while hold is requested, and with preemption inactive
// the two sides never start together. The side mapping and the preemption
// status change freely, and a class never starts on one side while its frame
// is still on the other. With preemption inactive the port is one
// transmitter: no first beat goes while the other side is on the wire, the
// preemptable side yields to express frames that can go, and a side that
// the other side does not hold up selects and sends as its own checks allow.

module bj_fv_tx_select
  import bj_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        init_done_i,
    input logic      [NUM_CLASSES-1:0] preempt_i,
    input logic                        preempt_active_i,
    input logic      [NUM_CLASSES-1:0] gate_open_i,
    input logic      [NUM_CLASSES-1:0] fresh_i,
    input logic      [NUM_CLASSES-1:0] fit_i,
    input logic      [  NUM_SIDES-1:0] side_fit_i,
    input logic      [NUM_CLASSES-1:0] credit_ok_i,
    input logic                        sw_hold_i,
    input logic                        sched_hold_i,
    input logic      [NUM_CLASSES-1:0] staged_i,
    input logic      [  NUM_SIDES-1:0] busy_i,
    input bj_class_t [  NUM_SIDES-1:0] busy_class_i,
    input logic      [  NUM_SIDES-1:0] wire_i,
    input logic                        exp_unsent_i,
    input logic      [  NUM_SIDES-1:0] open_i,
    input logic      [  NUM_SIDES-1:0] prev_i,
    input bj_class_t [  NUM_SIDES-1:0] prev_class_i
);

  logic hold_req;
  logic [NUM_SIDES-1:0] start;
  bj_class_t [NUM_SIDES-1:0] start_class;
  logic exp_eligible;
  logic [NUM_SIDES-1:0] first_block;

  bj_tx_select u_dut (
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
      .staged_i        (staged_i),
      .busy_i          (busy_i),
      .busy_class_i    (busy_class_i),
      .wire_i          (wire_i),
      .exp_unsent_i    (exp_unsent_i),
      .open_i          (open_i),
      .prev_i          (prev_i),
      .prev_class_i    (prev_class_i),
      .start_o         (start),
      .start_class_o   (start_class),
      .exp_eligible_o  (exp_eligible),
      .first_block_o   (first_block)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // What the selection registers: software hold and preemption status
  logic sw_hold_q;
  logic active_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sw_hold_q <= 1'b0;
      active_q <= 1'b0;
    end else begin
      sw_hold_q <= sw_hold_i;
      active_q <= preempt_active_i;
    end
  end

  always_comb assume (rst_ni == started_q);

  // What the adapter shows. An idle side is open, and a busy side is open for
  // the next selection only on its last beat, so its frame is then on the
  // wire (the tx_gate job proves this for the adapter of a network port). An
  // express frame not yet offered keeps its side busy.
  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      assume (busy_i[s] || open_i[s]);
      assume (!(busy_i[s] && open_i[s]) || wire_i[s]);
    end
    assume (!exp_unsent_i || busy_i[SIDE_EXP]);
  end

  // Selection's fit of each side's frame, and from the fifth cycle after
  // selection the side's own check
  logic [NUM_SIDES-1:0] fit_q;
  logic [NUM_SIDES-1:0][2:0] age_q;
  logic [NUM_SIDES-1:0] fits;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fit_q <= '0;
      age_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start[s]) begin
          fit_q[s] <= fit_i[start_class[s]];
          age_q[s] <= 3'd1;
        end else if (age_q[s] < 3'd5) begin
          age_q[s] <= age_q[s] + 3'd1;
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_fits
    assign fits[s] = age_q[s] >= 3'd5 ? side_fit_i[s] : fit_q[s];
  end

  // First beat checks of each side on its own: gate, fit and, on the
  // preemptable side, hold
  logic hold;
  logic stop_exp;
  logic stop_pre;

  assign hold = sw_hold_q || sched_hold_i;
  assign stop_exp = !gate_open_i[busy_class_i[SIDE_EXP]] || !fits[SIDE_EXP];
  assign stop_pre = hold || !gate_open_i[busy_class_i[SIDE_PRE]]
      || !(fits[SIDE_PRE] || active_q);

  // Classes a side could start if the other side were not on the wire, and
  // the highest of them
  logic [NUM_SIDES-1:0][NUM_CLASSES-1:0] can_start;
  logic [NUM_SIDES-1:0] any_start;
  bj_class_t [NUM_SIDES-1:0] top_class;

  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
      top_class[s] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        can_start[s][c] = init_done_i && staged_i[c] && gate_open_i[c] && fresh_i[c]
            && credit_ok_i[c] && (fit_i[c] || (s == SIDE_PRE && active_q))
            && 32'(preempt_i[c]) == s
            && !(busy_i[1-s] && busy_class_i[1-s] == CLASS_W'(c))
            && !(prev_i[1-s] && prev_class_i[1-s] == CLASS_W'(c));
        if (can_start[s][c]) top_class[s] = CLASS_W'(c);
      end
      any_start[s] = |can_start[s];
    end
  end

  // Express can go: an idle side with a class to start, or a selected frame
  // not yet offered that its own checks let go
  logic exp_idle_wants;
  logic exp_sel_goes;
  logic exp_held_up;

  assign exp_idle_wants = !busy_i[SIDE_EXP] && any_start[SIDE_EXP];
  assign exp_sel_goes = exp_unsent_i && !stop_exp;
  assign exp_held_up = busy_i[SIDE_EXP] ? !exp_sel_goes : !any_start[SIDE_EXP];

  always_comb begin
    if (rst_ni) begin
      assert (hold_req == (sw_hold_q || sched_hold_i));
      assert (!(start[SIDE_PRE] && hold_req));
      assert (!(start[SIDE_EXP] && start[SIDE_PRE] && !active_q));
      assert (!(start[SIDE_EXP] && start[SIDE_PRE] && start_class[SIDE_EXP] ==
                start_class[SIDE_PRE]));
      assert (!(exp_eligible && busy_i[SIDE_EXP]));
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start[s]) begin
          assert (init_done_i && open_i[s]);
          assert (staged_i[start_class[s]] && gate_open_i[start_class[s]]);
          assert (credit_ok_i[start_class[s]] && fresh_i[start_class[s]]);
          assert (32'(preempt_i[start_class[s]]) == s);
          assert (fit_i[start_class[s]] || (s == SIDE_PRE && active_q));
          assert (active_q || !wire_i[1-s]);
          assert (!(busy_i[1-s] && busy_class_i[1-s] == start_class[s]));
          assert (!(prev_i[1-s] && prev_class_i[1-s] == start_class[s]));
        end
      end

      // One transmitter while preemption is inactive
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (!active_q && wire_i[1-s]) assert (first_block[s]);
      end
      if (!active_q && (start[SIDE_EXP] || exp_sel_goes)) assert (first_block[SIDE_PRE]);
      if (!active_q && start[SIDE_PRE]) assert (!exp_idle_wants && !exp_sel_goes);

      // Each side's own checks always block its first beat
      if (stop_exp) assert (first_block[SIDE_EXP]);
      if (stop_pre) assert (first_block[SIDE_PRE]);

      // Express starts its highest class, and its first beat waits only for
      // its own checks and a preemptable frame on the wire, whatever the
      // preemptable side's selected frame is doing
      if (open_i[SIDE_EXP] && any_start[SIDE_EXP] && (active_q || !wire_i[SIDE_PRE])) begin
        assert (start[SIDE_EXP] && start_class[SIDE_EXP] == top_class[SIDE_EXP]);
      end
      assert (first_block[SIDE_EXP] == (stop_exp || (!active_q && wire_i[SIDE_PRE])));

      // The preemptable side starts its highest class, and then sends its
      // first beat as its own checks allow, when express is held up and off
      // the wire or preemption is active
      if (active_q || (!wire_i[SIDE_EXP] && exp_held_up)) begin
        if (open_i[SIDE_PRE] && !hold && any_start[SIDE_PRE]) begin
          assert (start[SIDE_PRE] && start_class[SIDE_PRE] == top_class[SIDE_PRE]);
        end
        assert (first_block[SIDE_PRE] == stop_pre);
      end
    end
  end

endmodule
