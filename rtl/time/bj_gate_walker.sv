// Gate list walker: the slots that land the next changes of one list

`include "bj_assert.svh"

// The walker keeps the running entry and two slots, each with its own
// comparator against the time of the next cycle. The next slot holds the
// following entry of the running cycle. The cycle slot holds the next cycle
// start, which is the end of the running cycle, a pending swap or the restart
// after a step, with the row to load then. After every change the arithmetic
// goes to a shared calculator, and the next entry is read when the answer
// comes back.
module bj_gate_walker
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter int ENTRIES = GCL_ENTRIES,
    parameter int WIDTH = PORT_ENTRY_W,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int LenW = IdxW + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  bj_slot_t                             ahead_i,
    input  logic                                stop_i,
    input  logic                                resched_i,
    input  logic                                pend_i,
    input  bj_slot_t                             cct_i,
    input  logic                                pend_bank_i,
    input  logic         [WIDTH-1:0]            swap_row_i,
    input  logic                                swap_row_valid_i,
    input  logic         [      1:0][ LenW-1:0] len_i,
    input  logic         [      1:0][     31:0] cycle_i,
    input  logic         [      1:0][     31:0] ext_i,
    output logic                                rd_req_o,
    output logic                                rd_bank_o,
    output logic         [ IdxW-1:0]            rd_idx_o,
    input  logic                                rd_gnt_i,
    input  logic         [      1:0][WIDTH-1:0] rdata_i,
    output logic                                calc_req_o,
    output logic                                calc_urgent_o,
    output bj_calc_job_t                        calc_job_o,
    input  logic                                calc_gnt_i,
    input  logic                                calc_rsp_valid_i,
    input  bj_calc_rsp_t                        calc_rsp_i,
    output logic                                running_o,
    output logic                                bank_o,
    output logic         [ IdxW-1:0]            cur_idx_o,
    output logic                                fire_o,
    output logic                                fire_start_o,
    output logic                                fire_swap_o,
    output logic                                skip_next_o,
    output logic         [WIDTH-1:0]            load_row_o,
    output logic                                load_bank_o,
    output bj_slot_t                            start_o,
    output logic         [WIDTH-1:0]            nxt_row_o,
    output logic                                fetch_o
);

  // next_time_q is the start of the running entry in NextNone and the start
  // of the following one in every other state
  typedef enum logic [2:0] {
    NextNone,
    NextEnd,
    NextRead,
    NextData,
    NextValid
  } next_state_e;

  // Running entry
  logic running_q;
  logic bank_q;
  logic [IdxW-1:0] cur_idx_q;
  logic [INTERVAL_W-1:0] cur_interval_q;
  bj_slot_t own_end_q;
  logic new_cycle_q;

  // Next slot
  next_state_e next_q;
  bj_slot_t next_time_q;
  logic [WIDTH-1:0] next_row_q;

  // Cycle slot
  logic slot_valid_q;
  logic slot_swap_q;
  logic slot_follow_q;
  logic [INC_W-1:0] slot_gap_q;
  bj_slot_t slot_time_q;
  logic [WIDTH-1:0] row0_q;

  // Calculator
  logic job_want_q;
  logic job_urgent_q;
  logic job_busy_q;
  logic job_redo_q;

  bj_slot_t next_diff;
  bj_slot_t slot_diff;
  logic fire_next;
  logic fire_slot;
  logic fire;
  logic follow_due;
  logic swap_now;
  bj_slot_t slot_start;
  logic [WIDTH-1:0] slot_row;
  logic slot_bank;
  logic last;
  logic answer;
  logic answer_slot;

  assign next_diff = ahead_i - next_time_q;
  assign slot_diff = ahead_i - slot_time_q;
  assign fire_next = next_q == NextValid && !next_diff[SLOT_W-1] && !stop_i;
  assign fire_slot = slot_valid_q && !slot_diff[SLOT_W-1] && !stop_i &&
      (!slot_swap_q || (pend_i && swap_row_valid_i));
  assign fire = fire_next || fire_slot;

  // A change that follows the cycle end within one increment can land in the
  // same clock as the wrap. It then replaces the wrap, since the old list's
  // new cycle would show for no clock at all.
  assign follow_due = slot_follow_q && pend_i && swap_row_valid_i &&
      (slot_diff[SLOT_W-1:INC_W] != '0 || slot_diff[INC_W-1:0] >= slot_gap_q);
  assign swap_now = slot_swap_q || follow_due;
  assign slot_start = follow_due ? cct_i : slot_time_q;
  assign slot_row = swap_now ? swap_row_i : row0_q;
  assign slot_bank = swap_now ? pend_bank_i : bank_q;
  assign last = LenW'(cur_idx_q) + 1'b1 >= len_i[bank_q];
  // An answer is dropped after a change, since it started from the entry
  // before. After a new change time only its slot part is stale. We keep the
  // rest, so a step does not delay the next entry of every list.
  assign answer = calc_rsp_valid_i && job_busy_q && !job_want_q && running_q && !fire;
  assign answer_slot = !job_redo_q && !resched_i;


  always_comb begin
    calc_job_o           = '0;
    calc_job_o.new_cycle = new_cycle_q;
    calc_job_o.pend      = pend_i;
    calc_job_o.start     = next_time_q;
    calc_job_o.own_end   = own_end_q;
    calc_job_o.cct       = cct_i;
    calc_job_o.interval  = next_q == NextNone ? cur_interval_q : '0;
    calc_job_o.cycle     = cycle_i[bank_q];
    calc_job_o.ext       = ext_i[bank_q];
    calc_job_o.last      = last;
  end

  // A job after a change is urgent, since the next entry may start 32 cycles
  // later
  assign calc_req_o    = job_want_q && !job_busy_q && running_q && !stop_i;
  assign calc_urgent_o = job_urgent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q      <= 1'b0;
      bank_q         <= 1'b0;
      cur_idx_q      <= '0;
      cur_interval_q <= '0;
      own_end_q      <= '0;
      new_cycle_q    <= 1'b0;
      next_q         <= NextNone;
      next_time_q    <= '0;
      next_row_q     <= '0;
      slot_valid_q   <= 1'b0;
      slot_swap_q    <= 1'b0;
      slot_follow_q  <= 1'b0;
      slot_gap_q     <= '0;
      slot_time_q    <= '0;
      row0_q         <= '0;
      job_want_q     <= 1'b0;
      job_urgent_q   <= 1'b0;
      job_busy_q     <= 1'b0;
      job_redo_q     <= 1'b0;
    end else begin
      if (calc_gnt_i) begin
        job_want_q   <= 1'b0;
        job_urgent_q <= 1'b0;
        job_busy_q   <= 1'b1;
      end
      if (calc_rsp_valid_i) job_busy_q <= 1'b0;

      // Fetch of the next entry
      if (next_q == NextRead && rd_gnt_i) next_q <= NextData;
      if (next_q == NextData) begin
        next_row_q <= rdata_i[bank_q];
        next_q     <= NextValid;
      end

      // Answer from the calculator
      if (answer) begin
        own_end_q     <= calc_rsp_i.own_end;
        new_cycle_q   <= 1'b0;
        next_time_q   <= calc_rsp_i.next_time;
        slot_valid_q  <= 1'b1;
        slot_swap_q   <= answer_slot && calc_rsp_i.cut;
        slot_follow_q <= answer_slot && calc_rsp_i.follow;
        slot_gap_q    <= calc_rsp_i.gap;
        slot_time_q   <= answer_slot ? calc_rsp_i.cycle_end : calc_rsp_i.own_end;
        if (!calc_rsp_i.next) next_q <= NextEnd;
        else if (next_q == NextNone || next_q == NextEnd) next_q <= NextRead;
        if (!answer_slot) job_want_q <= 1'b1;
      end
      if (calc_rsp_valid_i) job_redo_q <= 1'b0;

      if (stop_i) begin
        running_q    <= 1'b0;
        next_q       <= NextNone;
        slot_valid_q <= 1'b0;
        job_want_q   <= 1'b0;
        job_urgent_q <= 1'b0;
        job_redo_q   <= 1'b0;
      end else if (fire_slot) begin
        // A cycle start wins over a next entry due in the same cycle
        running_q      <= 1'b1;
        bank_q         <= slot_bank;
        cur_idx_q      <= '0;
        cur_interval_q <= slot_row[INTERVAL_W-1:0];
        row0_q         <= slot_row;
        new_cycle_q    <= 1'b1;
        next_q         <= NextNone;
        next_time_q    <= slot_start;
        job_want_q     <= 1'b1;
        job_urgent_q   <= 1'b1;
        job_redo_q     <= 1'b0;
        // A change due soon after this cycle start is armed at once, and the
        // calculator moves it back to the cycle end when it comes later
        slot_valid_q   <= !swap_now && pend_i;
        slot_swap_q    <= 1'b1;
        slot_follow_q  <= 1'b0;
        slot_time_q    <= cct_i;
      end else if (fire_next) begin
        cur_idx_q      <= cur_idx_q + 1'b1;
        cur_interval_q <= next_row_q[INTERVAL_W-1:0];
        next_q         <= NextNone;
        job_want_q     <= 1'b1;
        job_urgent_q   <= 1'b1;
        job_redo_q     <= 1'b0;
      end else if (resched_i) begin
        // The cycle end stays armed until the calculator has placed the new
        // change time
        if (running_q) begin
          // A job granted in this cycle is in flight too, and its entry part
          // must be kept
          if ((job_busy_q || calc_gnt_i) && !calc_rsp_valid_i) job_redo_q <= 1'b1;
          else job_want_q <= 1'b1;
          slot_valid_q  <= answer || !new_cycle_q;
          slot_swap_q   <= 1'b0;
          slot_follow_q <= 1'b0;
          slot_time_q   <= answer ? calc_rsp_i.own_end : own_end_q;
        end else begin
          slot_valid_q  <= pend_i;
          slot_swap_q   <= 1'b1;
          slot_follow_q <= 1'b0;
          slot_time_q   <= cct_i;
        end
      end
    end
  end

  assign rd_req_o    = next_q == NextRead && !stop_i && !fire;
  assign rd_bank_o   = bank_q;
  assign rd_idx_o    = cur_idx_q + 1'b1;
  assign running_o   = running_q;
  assign bank_o      = bank_q;
  assign cur_idx_o   = cur_idx_q;
  assign fire_o      = fire;
  assign fire_start_o = fire_slot;
  assign fire_swap_o = fire_slot && swap_now;
  assign skip_next_o = fire_slot && fire_next;
  assign load_row_o  = fire_slot ? slot_row : next_row_q;
  assign load_bank_o = fire_slot ? slot_bank : bank_q;
  assign start_o     = fire_slot ? slot_start : next_time_q;
  assign nxt_row_o   = next_row_q;
  assign fetch_o     = next_q == NextData;

  // Assertions
  `BJ_ASSERT(WalkerFirstFireSwaps, fire && !running_q |-> fire_slot && slot_swap_q)
  `BJ_ASSERT(WalkerGrantWhenAsked, rd_gnt_i |-> rd_req_o)
  `BJ_ASSERT(WalkerCalcGrantWhenAsked, calc_gnt_i |-> calc_req_o)
  `BJ_ASSERT(WalkerOneJob, calc_rsp_valid_i |-> job_busy_q)
  `BJ_ASSERT(WalkerIndexInList,
             running_q |-> LenW'(cur_idx_q) < len_i[bank_q] || cur_idx_q == '0)
  `BJ_ASSERT_KNOWN(WalkerNextKnown, next_q)
  `BJ_ASSERT_KNOWN(WalkerFireKnown, fire)

endmodule
