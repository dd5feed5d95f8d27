// Formal harness of transmission selection (bj_tx_select) with free inputs.
// Whatever the queues, gates, shaper and wire show, a side starts a frame
// only of a staged class mapped to it whose gate is open, the preemptable
// side never starts while hold is requested, and with preemption inactive
// the two sides never start together. The side mapping and the preemption
// status change freely, and a class never starts on one side while its frame
// is still on the other.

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
      .exp_eligible_o  (exp_eligible)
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
    end
  end

endmodule
