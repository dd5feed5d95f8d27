// Formal harness of transmission selection (bj_tx_select) for the express
// bound. With every input free, the first cycle of express eligibility is
// also the cycle in which the express side starts the frame, from an idle
// side and a staged front entry. The preemptable side, the hold and the
// preemption status can do what they like, and none of them delays the start.

module bj_fv_tx_express_select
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
    input logic      [NUM_CLASSES-1:0] credit_ok_i,
    input logic                        sw_hold_i,
    input logic                        sched_hold_i,
    input logic      [NUM_CLASSES-1:0] staged_i,
    input logic      [  NUM_SIDES-1:0] busy_i,
    input bj_class_t [  NUM_SIDES-1:0] busy_class_i,
    input logic      [  NUM_SIDES-1:0] flight_i,
    input logic      [  NUM_SIDES-1:0] prev_i,
    input bj_class_t [  NUM_SIDES-1:0] prev_class_i,
    input logic      [  NUM_SIDES-1:0] tail_i
);

  logic hold_req;
  logic [NUM_SIDES-1:0] open;
  logic [NUM_SIDES-1:0] start;
  bj_class_t [NUM_SIDES-1:0] start_class;
  logic exp_eligible;

  // A side is open when idle or down to its last beat, which covers every
  // port of bj_tx_adapter
  assign open = ~busy_i | tail_i;

  bj_tx_select u_dut (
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
      .staged_i        (staged_i),
      .busy_i          (busy_i),
      .busy_class_i    (busy_class_i),
      .flight_i        (flight_i),
      .open_i          (open),
      .prev_i          (prev_i),
      .prev_class_i    (prev_class_i),
      .start_o         (start),
      .start_class_o   (start_class),
      .exp_eligible_o  (exp_eligible)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  // Eligibility means a start from an idle side in the same cycle, and the
  // other way round
  always_comb begin
    if (rst_ni) begin
      assert (exp_eligible == (start[SIDE_EXP] && !busy_i[SIDE_EXP]));
      if (start[SIDE_EXP]) begin
        assert (staged_i[start_class[SIDE_EXP]] && !preempt_i[start_class[SIDE_EXP]]);
        assert (open[SIDE_EXP]);
      end
    end
  end

endmodule
