// Formal harness of one stream gate list (bj_gate_list) on its own next-change
// calculator (bj_gate_calc) with BJ_FORMAL (4 entries). The walker and the
// calculator keep their times modulo the slot width.
//
// Register and table accesses, the admin parameters, the change times from
// the schedule calculator, steps, sets and the time itself are free, within
// the handshakes of bj_gate_params and the time counter. The rule checked is
// bj_gate_assert_cycle, bound into the walker.

module bj_fv_gate_cycle
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic [INC_W-1:0] inc_i,
    input bj_list_reg_req_t reg_req_i,
    input bj_list_tbl_req_t tbl_req_i,
    input bj_gate_admin_t   copy_i,
    input logic             cycle_we_i,
    input logic             cycle_zero_i,
    input logic             math_gnt_i,
    input logic             math_done_i,
    input logic             step_done_i,
    input bj_math_rsp_t     math_rsp_i,
    input bj_laps_t         math_laps_i,
    input logic             shift_i,
    input logic             set_stop_i,
    input bj_lin_t          sched_init_i
);

  localparam int LenW = $clog2(SGCL_ENTRIES) + 1;

  logic copy_req;
  logic math_req;
  logic calc_req;
  logic calc_urgent;
  bj_calc_job_t calc_job;
  logic calc_gnt;
  logic calc_rsp_valid;
  logic calc_client;
  bj_calc_rsp_t calc_rsp;
  bj_lin_t ahead;
  logic copy_done_q;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Schedule time, which moves by the increment every cycle
  bj_lin_t sched_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sched_q <= sched_init_i;
    else sched_q <= ahead;
  end
  assign ahead = sched_q + bj_lin_t'(inc_i);

  bj_gate_list #(
      .PORT  (1'b0),
      .SHARED(1'b0)
  ) u_list (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ahead_i         (ahead[SLOT_W-1:0]),
      .reg_req_i       (reg_req_i),
      .reg_rdata_o     (),
      .reg_err_o       (),
      .tbl_req_i       (tbl_req_i),
      .tbl_done_o      (),
      .tbl_err_o       (),
      .tbl_rdata_o     (),
      .oper_sel_o      (),
      .change_sel_o    (),
      .copy_req_o      (copy_req),
      .copy_done_i     (copy_done_q),
      .copy_i          (copy_i),
      .cycle_we_i      (cycle_we_i),
      .cycle_zero_i    (cycle_zero_i),
      .math_req_o      (math_req),
      .math_gnt_i      (math_gnt_i),
      .math_done_i     (math_done_i),
      .step_done_i     (step_done_i),
      .math_rsp_i      (math_rsp_i),
      .math_laps_i     (math_laps_i),
      .active_o        (),
      .pending_o       (),
      .calc_req_o      (calc_req),
      .calc_urgent_o   (calc_urgent),
      .calc_job_o      (calc_job),
      .calc_gnt_i      (calc_gnt),
      .calc_rsp_valid_i(calc_rsp_valid),
      .calc_rsp_i      (calc_rsp),
      .shift_i         (shift_i),
      .set_stop_i      (set_stop_i),
      .state_o         (),
      .hold_o          (),
      .ttc_o           (),
      .tick_o          (),
      .change_done_o   (),
      .config_err_o    (),
      .init_done_o     (),
      .ext_rd_req_o    (),
      .ext_rd_urgent_o (),
      .ext_rd_addr_o   (),
      .ext_rd_gnt_i    (1'b0),
      .ext_rdata_i     ('0),
      .ext_wr_req_o    (),
      .ext_wr_addr_o   (),
      .ext_wr_data_o   (),
      .ext_wr_gnt_i    (1'b0),
      .ext_init_done_i (1'b0)
  );

  bj_gate_calc #(
      .CLIENTS(1)
  ) u_calc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .req_i       (calc_req),
      .urgent_i    (calc_urgent),
      .job_i       (calc_job),
      .gnt_o       (calc_gnt),
      .rsp_valid_o (calc_rsp_valid),
      .rsp_client_o(calc_client),
      .rsp_o       (calc_rsp)
  );

  // Handshakes of the parameter store
  logic math_busy_q;
  logic [1:0] reg_gap_q;
  logic [2:0] tbl_gap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_done_q <= 1'b0;
      math_busy_q <= 1'b0;
      reg_gap_q   <= '0;
      tbl_gap_q   <= '0;
    end else begin
      copy_done_q <= copy_req;
      if (math_gnt_i) math_busy_q <= 1'b1;
      if (math_done_i) math_busy_q <= 1'b0;
      reg_gap_q <= {reg_gap_q[0], reg_req_i.wr || reg_req_i.rd};
      tbl_gap_q <= {tbl_gap_q[1:0], tbl_req_i.valid};
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (!(reg_req_i.wr && reg_req_i.rd));
    if (reg_req_i.wr || reg_req_i.rd) assume (reg_gap_q == '0);
    if (tbl_req_i.valid) assume (tbl_gap_q == '0 && !(tbl_req_i.write && tbl_req_i.oper));
    if (math_gnt_i) assume (math_req && !math_busy_q);
    if (math_done_i) assume (math_busy_q && !math_gnt_i);
    assume (!(math_done_i && step_done_i));
  end

  // Invariants for the induction. A job is current when it was asked for
  // after the last change of the walker, and its change time is current
  // when no new change time has reached the walker since.
  logic job_current;
  logic cct_current;
  logic [3:0] stages;

  assign job_current = u_list.u_main.job_busy_q && !u_list.u_main.job_want_q &&
      u_list.u_main.running_q;
  assign cct_current = job_current && !u_list.u_main.job_redo_q && u_list.resched_q == '0;
  assign stages = {u_calc.job_valid_q, u_calc.sum_valid_q, u_calc.cmp_valid_q, u_calc.rsp_valid_q};

  always_comb begin
    if (rst_ni) begin
      // Walker against the record of the cycle
      assert (u_list.u_main.u_gate_assert_cycle.known_q == u_list.u_main.running_q);
      if (u_list.u_main.running_q) begin
        assert (u_list.u_main.bank_q == u_list.oper_sel_q);
        assert (u_list.u_main.u_gate_assert_cycle.cycle_q ==
                u_list.bank_cycle_q[u_list.u_main.bank_q]);
        if (u_list.u_main.new_cycle_q) begin
          assert (u_list.u_main.next_q == 3'd0);
          assert (u_list.u_main.next_time_q == u_list.u_main.u_gate_assert_cycle.start_q);
        end else begin
          assert (u_list.u_main.own_end_q == u_list.u_main.u_gate_assert_cycle.cycle_end);
        end
      end

      // Fetch of the next entry
      assert (u_list.u_main.next_q <= 3'd4);
      if (u_list.u_main.running_q) begin
        assert (u_list.u_main.cur_idx_q == '0 ||
                LenW'(u_list.u_main.cur_idx_q) < u_list.bank_len_q[u_list.u_main.bank_q]);
      end
      if (u_list.u_main.next_q >= 3'd2) begin
        assert (u_list.u_main.running_q && !u_list.u_main.last);
      end

      // Cycle slot
      if (u_list.u_main.slot_valid_q && !u_list.u_main.slot_swap_q) begin
        assert (u_list.u_main.running_q);
        assert (u_list.u_main.slot_time_q == u_list.u_main.u_gate_assert_cycle.cycle_end);
      end
      if (u_list.u_main.slot_valid_q && u_list.u_main.slot_follow_q) begin
        assert (!u_list.u_main.slot_swap_q);
        if (u_list.resched_q == '0) begin
          assert (u_list.u_main.slot_time_q + bj_slot_t'(u_list.u_main.slot_gap_q) == u_list.cct_slot);
        end
      end
      if (u_list.u_main.slot_valid_q && u_list.u_main.slot_swap_q && u_list.resched_q == '0) begin
        assert (u_list.u_main.slot_time_q == u_list.cct_slot);
      end
      if (u_list.swap_valid_q) assert (u_list.resched_q == '0 && !u_list.swap_rd_q);
      assert (u_list.phase_q <= 3'd5);

      // One job in flight
      assert ((stages & (stages - 1'b1)) == '0);
      assert (u_list.u_main.job_busy_q == (stages != '0));
      if (u_list.u_main.job_redo_q) assert (u_list.u_main.job_busy_q);

      // The job in the calculator
      if (u_calc.job_valid_q && job_current) begin
        assert (u_calc.job_q.new_cycle == u_list.u_main.new_cycle_q);
        if (u_list.u_main.new_cycle_q) begin
          assert (u_calc.job_q.start == u_list.u_main.next_time_q);
          assert (u_calc.job_q.cycle == u_list.u_main.u_gate_assert_cycle.cycle_q);
        end else begin
          assert (u_calc.job_q.own_end == u_list.u_main.own_end_q);
        end
        if (cct_current) assert (u_calc.job_q.cct == u_list.cct_slot);
        assert (u_calc.job_q.last == u_list.u_main.last);
      end
      if (u_calc.sum_valid_q && job_current) begin
        assert (u_calc.sum_own_end_q == u_list.u_main.u_gate_assert_cycle.cycle_end);
        if (cct_current) assert (u_calc.sum_cct_q == u_list.cct_slot);
        assert (u_calc.sum_last_q == u_list.u_main.last);
      end
      if (u_calc.cmp_valid_q) begin
        assert (u_calc.cmp_gap_q == u_calc.cmp_cct_q - u_calc.cmp_own_end_q);
        if (job_current) begin
          assert (u_calc.cmp_own_end_q == u_list.u_main.u_gate_assert_cycle.cycle_end);
          assert (u_calc.cmp_last_q == u_list.u_main.last);
        end
        if (cct_current) assert (u_calc.cmp_cct_q == u_list.cct_slot);
      end
      if (u_calc.rsp_valid_q) begin
        if (!u_calc.rsp_q.cut) assert (u_calc.rsp_q.cycle_end == u_calc.rsp_q.own_end);
        if (u_calc.rsp_q.follow) assert (!u_calc.rsp_q.cut);
        if (job_current) begin
          assert (u_calc.rsp_q.own_end == u_list.u_main.u_gate_assert_cycle.cycle_end);
          if (u_calc.rsp_q.next) assert (!u_list.u_main.last);
        end
        if (cct_current && u_calc.rsp_q.cut) assert (u_calc.rsp_q.cycle_end == u_list.cct_slot);
        if (cct_current && u_calc.rsp_q.follow) begin
          assert (u_calc.rsp_q.own_end + bj_slot_t'(u_calc.rsp_q.gap) == u_list.cct_slot);
        end
      end
    end
  end

endmodule
