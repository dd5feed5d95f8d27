// Next-change calculator shared by a group of list walkers

`include "bj_assert.svh"

// Walkers ask for a job after every change and when a change time is set or
// moved. We take one job a cycle, round robin with the jobs after a change
// first, so that a burst of new change times (every list after a step) does
// not hold back the next entries of the lists, and answer four cycles later
// with the end of the running cycle, whether a pending change cuts it or
// follows it within one increment, and the start of the next entry when it
// falls inside the cycle. The answer is
// sent to every client together with the index of the one that asked.
module bj_gate_calc
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter int CLIENTS = 16,
    localparam int ClientW = CLIENTS > 1 ? $clog2(CLIENTS) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic         [CLIENTS-1:0]         req_i,
    input  logic         [CLIENTS-1:0]         urgent_i,
    input  bj_calc_job_t [CLIENTS-1:0]         job_i,
    output logic         [CLIENTS-1:0]         gnt_o,
    output logic                               rsp_valid_o,
    output logic         [ClientW-1:0]         rsp_client_o,
    output bj_calc_rsp_t                       rsp_o
);

  logic [ClientW-1:0] pick;
  logic any;
  logic [CLIENTS-1:0] urgent;
  logic [CLIENTS-1:0] offer;

  // Stage 1: the job taken
  logic job_valid_q;
  logic [ClientW-1:0] job_client_q;
  bj_calc_job_t job_q;

  // Stage 2: ends of the entry and of the cycle
  logic sum_valid_q;
  logic [ClientW-1:0] sum_client_q;
  logic sum_pend_q;
  logic sum_last_q;
  bj_slot_t sum_cct_q;
  bj_slot_t sum_own_end_q;
  bj_slot_t sum_entry_end_q;
  logic [31:0] sum_ext_q;

  // Stage 3: comparisons
  logic cmp_valid_q;
  logic [ClientW-1:0] cmp_client_q;
  logic cmp_pend_q;
  logic cmp_last_q;
  bj_slot_t cmp_cct_q;
  bj_slot_t cmp_own_end_q;
  bj_slot_t cmp_entry_end_q;
  bj_slot_t cmp_ext_end_q;
  logic cmp_past_own_q;
  logic cmp_past_cct_q;
  bj_slot_t cmp_gap_q;

  // Answer
  logic rsp_valid_q;
  logic [ClientW-1:0] rsp_client_q;
  bj_calc_rsp_t rsp_q;
  logic cut;

  assign urgent = req_i & urgent_i;
  assign offer = urgent != '0 ? urgent : req_i;

  bj_rr_arb #(
      .N(CLIENTS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (offer),
      .take_i (any),
      .gnt_o  (gnt_o),
      .idx_o  (pick),
      .valid_o(any)
  );

  // A change right at the cycle end also counts as a cut, so that it loads
  // the new list there rather than wrapping the old one
  assign cut = cmp_pend_q && (!slot_ge(cmp_cct_q, cmp_ext_end_q) || cmp_gap_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q     <= 1'b0;
      job_client_q    <= '0;
      job_q           <= '0;
      sum_valid_q     <= 1'b0;
      sum_client_q    <= '0;
      sum_pend_q      <= 1'b0;
      sum_last_q      <= 1'b0;
      sum_cct_q       <= '0;
      sum_own_end_q   <= '0;
      sum_entry_end_q <= '0;
      sum_ext_q       <= '0;
      cmp_valid_q     <= 1'b0;
      cmp_client_q    <= '0;
      cmp_pend_q      <= 1'b0;
      cmp_last_q      <= 1'b0;
      cmp_cct_q       <= '0;
      cmp_own_end_q   <= '0;
      cmp_entry_end_q <= '0;
      cmp_ext_end_q   <= '0;
      cmp_past_own_q  <= 1'b0;
      cmp_past_cct_q  <= 1'b0;
      cmp_gap_q       <= '0;
      rsp_valid_q     <= 1'b0;
      rsp_client_q    <= '0;
      rsp_q           <= '0;
    end else begin
      // Take a job
      job_valid_q <= any;
      if (any) begin
        job_client_q <= pick;
        job_q        <= job_i[pick];
      end

      // Entry end and the natural end of the cycle
      sum_valid_q <= job_valid_q;
      if (job_valid_q) begin
        sum_client_q    <= job_client_q;
        sum_pend_q      <= job_q.pend;
        sum_last_q      <= job_q.last;
        sum_cct_q       <= job_q.cct;
        sum_ext_q       <= job_q.ext;
        sum_entry_end_q <= job_q.start + bj_slot_t'(job_q.interval);
        sum_own_end_q   <= job_q.new_cycle ? job_q.start + bj_slot_t'(job_q.cycle) : job_q.own_end;
      end

      // Extension and where the entry ends against both cycle ends
      cmp_valid_q <= sum_valid_q;
      if (sum_valid_q) begin
        cmp_client_q    <= sum_client_q;
        cmp_pend_q      <= sum_pend_q;
        cmp_last_q      <= sum_last_q;
        cmp_cct_q       <= sum_cct_q;
        cmp_own_end_q   <= sum_own_end_q;
        cmp_entry_end_q <= sum_entry_end_q;
        cmp_ext_end_q   <= sum_own_end_q + bj_slot_t'(sum_ext_q);
        cmp_past_own_q  <= slot_ge(sum_entry_end_q, sum_own_end_q);
        cmp_past_cct_q  <= slot_ge(sum_entry_end_q, sum_cct_q);
        cmp_gap_q       <= sum_cct_q - sum_own_end_q;
      end

      // Cycle end and the next entry
      rsp_valid_q <= cmp_valid_q;
      if (cmp_valid_q) begin
        rsp_client_q      <= cmp_client_q;
        rsp_q.own_end     <= cmp_own_end_q;
        rsp_q.cut         <= cut;
        rsp_q.follow      <= cmp_pend_q && !cut && cmp_gap_q[SLOT_W-1:INC_W] == '0;
        rsp_q.gap         <= cmp_gap_q[INC_W-1:0];
        rsp_q.cycle_end   <= cut ? cmp_cct_q : cmp_own_end_q;
        rsp_q.next_time   <= cmp_entry_end_q;
        rsp_q.next        <= !cmp_last_q && !(cut ? cmp_past_cct_q : cmp_past_own_q);
      end
    end
  end

  assign rsp_valid_o  = rsp_valid_q;
  assign rsp_client_o = rsp_client_q;
  assign rsp_o        = rsp_q;

  // Assertions
  `BJ_ASSERT(CalcOneGrant, $onehot0(gnt_o))
  `BJ_ASSERT(CalcGrantNeedsRequest, (gnt_o & ~req_i) == '0)
  `BJ_ASSERT(CalcAnswerInFour, any |-> ##4 rsp_valid_q)
  `BJ_ASSERT_KNOWN(CalcValidKnown, rsp_valid_q)

endmodule
