// Hold and release of one port list

`include "bj_assert.svh"

// A second walker runs the list the hold advance ahead of the main walker and
// raises hold at every Set-And-Hold entry it passes. The main walker drops it
// at a Set-And-Release entry. Each bank counts the hold entries passed ahead
// and not yet reached by the main walker, and a release is ignored while any
// count is above zero. The advance walker has its own bank select, so a hold
// raised by an old list is cleared by the main walker's swap.
module bj_gate_hold
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter int ENTRIES = GCL_ENTRIES,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int LenW = IdxW + 1
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  bj_slot_t                               ahead_i,
    input  logic                                   stop_i,
    input  logic                                   resched_i,
    input  logic                                   pend_i,
    input  bj_slot_t                               cct_i,
    input  logic                                   pend_bank_i,
    input  bj_port_entry_t                         swap_row_i,
    input  logic                                   swap_row_valid_i,
    input  logic           [      1:0][  LenW-1:0] len_i,
    input  logic           [      1:0][      31:0] cycle_i,
    input  logic           [      1:0][      31:0] ext_i,
    output logic                                   rd_req_o,
    output logic                                   rd_bank_o,
    output logic           [ IdxW-1:0]             rd_idx_o,
    input  logic                                   rd_gnt_i,
    input  bj_port_entry_t [      1:0]             rdata_i,
    output logic                                   calc_req_o,
    output logic                                   calc_urgent_o,
    output bj_calc_job_t                           calc_job_o,
    input  logic                                   calc_gnt_i,
    input  logic                                   calc_rsp_valid_i,
    input  bj_calc_rsp_t                           calc_rsp_i,
    // Main walker
    input  logic                                   main_fire_i,
    input  logic                                   main_swap_i,
    input  logic                                   main_skip_i,
    input  logic                                   main_bank_i,
    input  logic                                   main_load_bank_i,
    input  bj_port_entry_t                         main_load_row_i,
    input  bj_port_entry_t                         main_next_row_i,
    output logic                                   running_o,
    output logic                                   fire_swap_o,
    output logic                                   hold_o
);

  localparam int EntryW = $bits(bj_advance_row_t);

  logic advance_bank;
  logic [IdxW-1:0] advance_idx;
  logic advance_fire;
  logic advance_start;
  logic advance_fetch;
  logic [EntryW-1:0] advance_load_row;
  logic advance_load_bank;
  logic [EntryW-1:0] advance_nxt_row;
  bj_slot_t advance_start_time;
  bj_advance_row_t advance_next;
  bj_advance_row_t advance_ready;
  bj_advance_row_t advance_swap_row;
  bj_advance_row_t [1:0] advance_rdata;
  logic [1:0][LenW:0] in_flight_q;
  logic [1:0][LenW:0] in_flight_d;
  logic advance_skip;
  logic hold_q;
  logic hold_skipped;
  logic hold_passed;
  logic hold_d;
  logic hold_up;
  logic hold_down;
  logic advance_bank_d;
  logic main_bank_d;

  assign advance_next = bj_advance_row_t'(advance_load_row);
  assign advance_ready = bj_advance_row_t'(advance_nxt_row);

  // The advance walker keeps only the operation and the interval
  assign advance_swap_row = '{op: swap_row_i.op, interval: swap_row_i.interval};
  assign advance_rdata[0] = '{op: rdata_i[0].op, interval: rdata_i[0].interval};
  assign advance_rdata[1] = '{op: rdata_i[1].op, interval: rdata_i[1].interval};

  bj_gate_walker #(
      .ENTRIES(ENTRIES),
      .WIDTH  (EntryW)
  ) u_advance (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ahead_i         (ahead_i),
      .stop_i          (stop_i),
      .resched_i       (resched_i),
      .pend_i          (pend_i),
      .cct_i           (cct_i),
      .pend_bank_i     (pend_bank_i),
      .swap_row_i      (advance_swap_row),
      .swap_row_valid_i(swap_row_valid_i),
      .len_i           (len_i),
      .cycle_i         (cycle_i),
      .ext_i           (ext_i),
      .rd_req_o        (rd_req_o),
      .rd_bank_o       (rd_bank_o),
      .rd_idx_o        (rd_idx_o),
      .rd_gnt_i        (rd_gnt_i),
      .rdata_i         (advance_rdata),
      .calc_req_o      (calc_req_o),
      .calc_urgent_o   (calc_urgent_o),
      .calc_job_o      (calc_job_o),
      .calc_gnt_i      (calc_gnt_i),
      .calc_rsp_valid_i(calc_rsp_valid_i),
      .calc_rsp_i      (calc_rsp_i),
      .running_o       (running_o),
      .bank_o          (advance_bank),
      .cur_idx_o       (advance_idx),
      .fire_o          (advance_fire),
      .fire_start_o    (advance_start),
      .fire_swap_o     (fire_swap_o),
      .skip_next_o     (advance_skip),
      .load_row_o      (advance_load_row),
      .load_bank_o     (advance_load_bank),
      .start_o         (advance_start_time),
      .nxt_row_o       (advance_nxt_row),
      .fetch_o         (advance_fetch)
  );

  // Entries raised and reached
  assign advance_bank_d = advance_fire ? advance_load_bank : advance_bank;
  assign main_bank_d = main_fire_i ? main_load_bank_i : main_bank_i;
  assign hold_up = advance_fire && advance_next.op == GATE_OP_HOLD;

  // An old entry due in the same cycle as the look-ahead swap is passed
  // over by the walker, but it still started before the swap, so its hold
  // is raised and counted against the old bank.
  assign hold_skipped = advance_skip && advance_ready.op == GATE_OP_HOLD;
  assign hold_passed = main_skip_i && main_next_row_i.op == GATE_OP_HOLD;
  assign hold_down = main_fire_i && main_load_row_i.op == GATE_OP_HOLD;

  always_comb begin
    in_flight_d = in_flight_q;
    if (hold_skipped) in_flight_d[advance_bank] = in_flight_d[advance_bank] + 1'b1;
    if (hold_passed && in_flight_d[main_bank_i] != '0) begin
      in_flight_d[main_bank_i] = in_flight_d[main_bank_i] - 1'b1;
    end
    if (main_swap_i) in_flight_d[!main_bank_d] = '0;
    if (hold_up) in_flight_d[advance_bank_d] = in_flight_d[advance_bank_d] + 1'b1;
    if (hold_down && in_flight_d[main_bank_d] != '0) begin
      in_flight_d[main_bank_d] = in_flight_d[main_bank_d] - 1'b1;
    end

    hold_d = hold_q;
    if (stop_i) begin
      hold_d = 1'b0;
      in_flight_d = '0;
    end else if (main_swap_i) begin
      hold_d = main_load_row_i.op == GATE_OP_HOLD || in_flight_d[main_bank_d] != '0;
    end else if (hold_up || hold_skipped) begin
      hold_d = 1'b1;
    end else if (main_fire_i && main_load_row_i.op == GATE_OP_RELEASE && in_flight_d == '0) begin
      hold_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      hold_q      <= 1'b0;
    end else begin
      in_flight_q <= in_flight_d;
      hold_q      <= hold_d;
    end
  end

  assign hold_o = hold_q;

  `BJ_ASSERT(HoldInFlightBounded, 32'(in_flight_q[0]) <= ENTRIES && 32'(in_flight_q[1]) <= ENTRIES)
  `BJ_ASSERT_KNOWN(HoldKnown, hold_q)

endmodule
