// Offset steps and the calculator shared by every list

`include "bj_assert.svh"

// Config change jobs come from the list controller (bj_gate_params) one at a
// time. A time step while any list is active is armed instead of passed on.
// We convert it to nanoseconds, read every active list's schedule from the
// parameter RAMs and find its new cycle start in the new time base one list at
// a time, then hand the step to the counter. While one list runs on the
// calculator we look ahead for the next active list and read its schedule. The lists keep their
// times in schedule time, which the step does not move, and take their
// restarts in the cycle the counter moves.
module bj_gate_step
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  bj_time_ctl_t                   ctl_i,
    output bj_time_ctl_t                   ctl_o,
    output logic                           lin_follow_o,
    output bj_lin_t                        lin_step_o,
    input  bj_lin_t                        lin_i,
    input  logic                           lin_valid_i,
    input  bj_lin_t                        sched_time_i,
    input  logic           [         31:0] lead_i,
    input  logic                           job_req_i,
    input  bj_math_req_t                   job_i,
    output logic                           job_gnt_o,
    output logic                           job_done_o,
    output logic           [NUM_LISTS-1:0] step_done_o,
    output logic                           scan_done_o,
    output logic           [   LIST_W-1:0] scan_list_o,
    output bj_math_rsp_t                   math_rsp_o,
    input  logic           [NUM_LISTS-1:0] active_i,
    input  logic           [NUM_LISTS-1:0] pending_i,
    output logic                           sched_req_o,
    output logic           [   LIST_W-1:0] sched_list_o,
    input  logic                           sched_valid_i,
    input  bj_list_sched_t                 sched_i,
    output logic                           shift_o,
    output logic                           set_stop_o,
    output logic                           armed_o,
    output logic                           step_err_o
);

  typedef enum logic [3:0] {
    StepIdle,
    StepWaitMath,
    StepConv,
    StepScan,
    StepFetch,
    StepIssue,
    StepRun,
    StepApply,
    StepShift
  } step_state_e;

  typedef enum logic [1:0] {
    LookSearch,
    LookWait,
    LookHave
  } look_state_e;

  step_state_e state_q;
  look_state_e look_q;
  logic [LIST_W:0] next_q;
  logic step_neg_q;
  logic [SEC_W-1:0] step_sec_q;
  logic [NS_W-1:0] step_ns_q;
  bj_lin_t delta_q;
  bj_lin_t arm_lin_q;
  logic [LIST_W:0] scan_q;
  logic owner_step_q;
  logic step_err_q;
  bj_list_sched_t sched_q;
  bj_lin_t sched_off_q;

  logic any_active;
  logic arm;
  logic math_valid;
  logic math_ready;
  bj_math_req_t math_req;
  logic math_done;
  bj_math_rsp_t math_rsp;
  logic list_take;
  logic [2**LIST_W-1:0] active_all;
  logic scan_active;
  logic next_active;
  logic look_req;

  assign any_active = active_i != '0;
  assign arm = state_q == StepIdle && ctl_i.step && !ctl_i.set && any_active;
  assign active_all = (2 ** LIST_W)'(active_i);
  assign scan_active = scan_q < (LIST_W + 1)'(NUM_LISTS) && active_all[scan_q[LIST_W-1:0]];
  assign next_active = next_q < (LIST_W + 1)'(NUM_LISTS) && active_all[next_q[LIST_W-1:0]];

  // Counter control: armed steps are held back and sent at the end
  always_comb begin
    ctl_o = ctl_i;
    lin_follow_o = 1'b0;
    lin_step_o = delta_q;
    if (arm || state_q != StepIdle) ctl_o.step = 1'b0;
    if (state_q == StepApply && !ctl_i.set) begin
      ctl_o.step     = 1'b1;
      ctl_o.step_neg = step_neg_q;
      ctl_o.step_sec = step_sec_q;
      ctl_o.step_ns  = step_ns_q;
      lin_follow_o   = 1'b1;
    end
  end

  // Config change jobs wait while a step is armed
  assign list_take = job_req_i && math_ready && state_q == StepIdle && !arm;
  assign job_gnt_o = list_take;

  always_comb begin
    math_valid = 1'b0;
    math_req   = '0;
    if (state_q == StepWaitMath && math_ready) begin
      math_valid        = 1'b1;
      math_req.conv     = 1'b1;
      math_req.base_sec = step_sec_q;
      math_req.base_ns  = step_ns_q;
    end else if (state_q == StepIssue && math_ready && scan_active) begin
      math_valid        = 1'b1;
      math_req.roll     = 1'b1;
      math_req.secns    = pending_i[scan_q[LIST_W-1:0]];
      math_req.base_sec = sched_q.base_sec;
      math_req.base_ns  = sched_q.base_ns;
      math_req.base_lin = sched_q.base_lin;
      math_req.cycle    = sched_q.cycle;
      math_req.ref_lin  = arm_lin_q + delta_q;
      math_req.offset   = STEP_MARGIN_NS + bj_lin_t'(lead_i) + bj_lin_t'(sched_q.advance);
    end else if (list_take) begin
      math_valid = 1'b1;
      math_req   = job_i;
    end
  end

  bj_gate_math u_math (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .lin_i      (lin_i),
      .lin_valid_i(lin_valid_i),
      .req_valid_i(math_valid),
      .req_ready_o(math_ready),
      .req_i      (math_req),
      .done_o     (math_done),
      .rsp_o      (math_rsp)
  );

  assign job_done_o  = math_done && !owner_step_q;
  assign scan_done_o = math_done && state_q == StepRun;
  assign scan_list_o = scan_q[LIST_W-1:0];
  assign look_req = state_q == StepRun && look_q == LookSearch && next_active && !math_done;
  assign sched_req_o = state_q == StepScan && scan_active || look_req;
  assign sched_list_o = state_q == StepRun ? next_q[LIST_W-1:0] : scan_q[LIST_W-1:0];

  always_comb begin
    step_done_o = '0;
    step_done_o[scan_q[LIST_W-1:0]] = scan_done_o;
  end

  // Change times go to the lists in schedule time, which a step does not move.
  // A restart is found in the time base after the step, so it also loses
  // the step itself.
  always_comb begin
    math_rsp_o = math_rsp;
    math_rsp_o.start_sched = math_rsp.start_lin - sched_off_q -
        (state_q == StepRun ? delta_q : '0);
  end

  // Step sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= StepIdle;
      step_neg_q   <= 1'b0;
      step_sec_q   <= '0;
      step_ns_q    <= '0;
      delta_q      <= '0;
      arm_lin_q    <= '0;
      scan_q       <= '0;
      look_q       <= LookSearch;
      next_q       <= '0;
      owner_step_q <= 1'b0;
      step_err_q   <= 1'b0;
      sched_q      <= '0;
      sched_off_q  <= '0;
    end else begin
      sched_off_q <= lin_i - sched_time_i;
      step_err_q <= state_q != StepIdle && ctl_i.step && !ctl_i.set;
      if (list_take) begin
        owner_step_q <= 1'b0;
      end else if (math_valid) begin
        owner_step_q <= 1'b1;
      end

      unique case (state_q)
        StepIdle: begin
          if (arm) begin
            step_neg_q <= ctl_i.step_neg;
            step_sec_q <= ctl_i.step_sec;
            step_ns_q  <= ctl_i.step_ns;
            arm_lin_q  <= lin_i;
            state_q    <= StepWaitMath;
          end
        end
        StepWaitMath: if (math_ready) state_q <= StepConv;
        StepConv: begin
          if (math_done) begin
            delta_q <= step_neg_q ? -math_rsp.base_lin : math_rsp.base_lin;
            scan_q  <= '0;
            state_q <= StepScan;
          end
        end
        StepScan: begin
          if (scan_q == (LIST_W + 1)'(NUM_LISTS)) begin
            state_q <= StepApply;
          end else if (!scan_active) begin
            scan_q <= scan_q + 1'b1;
          end else begin
            state_q <= StepFetch;
          end
        end
        StepFetch: begin
          if (sched_valid_i) begin
            sched_q <= sched_i;
            state_q <= StepIssue;
          end
        end
        StepIssue: begin
          if (!scan_active) begin
            scan_q  <= scan_q + 1'b1;
            state_q <= StepScan;
          end else if (math_ready) begin
            state_q <= StepRun;
            look_q  <= LookSearch;
            next_q  <= scan_q + 1'b1;
          end
        end
        StepRun: begin
          unique case (look_q)
            LookSearch: begin
              if (next_q == (LIST_W + 1)'(NUM_LISTS)) look_q <= LookHave;
              else if (!next_active) next_q <= next_q + 1'b1;
              else if (look_req) look_q <= LookWait;
            end
            LookWait: begin
              if (sched_valid_i) begin
                sched_q <= sched_i;
                look_q  <= LookHave;
              end
            end
            default: ;
          endcase
          // The next list goes to the calculator as soon as its schedule is in
          if (math_done) begin
            scan_q <= next_q;
            unique case (look_q)
              LookHave: begin
                state_q <= next_q == (LIST_W + 1)'(NUM_LISTS) ? StepScan : StepIssue;
              end
              LookWait: state_q <= sched_valid_i ? StepIssue : StepFetch;
              default:  state_q <= StepScan;
            endcase
          end
        end
        StepApply: state_q <= StepShift;
        StepShift: state_q <= StepIdle;
        default: state_q <= StepIdle;
      endcase

      // A set drops an armed step
      if (ctl_i.set) state_q <= StepIdle;
    end
  end

  assign shift_o     = state_q == StepShift;
  assign set_stop_o  = ctl_i.set && any_active;
  assign armed_o     = state_q != StepIdle;
  assign step_err_o  = step_err_q;

  // Assertions
  `BJ_ASSERT(grant_needs_request, job_gnt_o |-> job_req_i)
  `BJ_ASSERT(lin_valid_while_armed, state_q != StepIdle |-> lin_valid_i)
  `BJ_ASSERT(shift_follows_apply, state_q == StepApply && !ctl_i.set |=> shift_o)
  `BJ_ASSERT_KNOWN(state_known, state_q)

endmodule
