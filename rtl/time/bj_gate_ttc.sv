// Time to close of the eight classes of one port

`include "bj_assert.svh"

// We keep the absolute close time of each class for the running entry and
// for the next one, each already limited by the close that a pending swap
// brings. The output register is loaded with the close time less the counter
// of the next cycle, taking the next entry's close time when the walker
// changes entry in this cycle, so ttc_o is exact in every cycle. With no list
// running the running close is never, so a pending swap alone sets it.
module bj_gate_ttc
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  bj_lin_t                                        lin_i,
    input  logic         [      INC_W-1:0]                 inc_i,
    input  logic                                           shift_i,
    input  bj_lin_t                                        shift_lin_i,
    input  logic                                           enable_i,
    input  logic                                           clear_i,
    input  logic                                           fire_i,
    input  logic                                           fire_swap_i,
    input  bj_lin_t                                        nxt_time_i,
    input  bj_port_row_t                                   nxt_row_i,
    input  logic                                           swap_valid_i,
    input  bj_lin_t                                        cct_i,
    input  logic         [NUM_CLASSES-1:0]                 swap_never_i,
    input  logic         [NUM_CLASSES-1:0][INTERVAL_W-1:0] swap_close_i,
    input  logic         [NUM_CLASSES-1:0]                 open_d_i,
    output logic         [NUM_CLASSES-1:0][     TTC_W-1:0] ttc_o
);

  localparam logic [TTC_W-1:0] TtcMax = TTC_NEVER - 1'b1;

  typedef struct packed {
    logic    never;
    bj_lin_t at;
  } close_t;

  close_t [NUM_CLASSES-1:0] swap_q;
  close_t [NUM_CLASSES-1:0] next_q;
  close_t [NUM_CLASSES-1:0] next_eff_q;
  close_t [NUM_CLASSES-1:0] next_eff_d;
  close_t [NUM_CLASSES-1:0] cur_q;
  close_t [NUM_CLASSES-1:0] cur_d;
  close_t [NUM_CLASSES-1:0] pick;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_q;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_d;
  bj_lin_t shift;

  assign shift = shift_i ? shift_lin_i : '0;

  function automatic close_t earlier(input close_t a, input close_t b);
    if (a.never) return b;
    if (b.never) return a;
    return lin_ge(a.at, b.at) ? b : a;
  endfunction

  function automatic logic [TTC_W-1:0] remaining(input close_t c, input bj_lin_t ahead);
    bj_lin_t diff;
    diff = c.at - ahead;
    if (c.never) return TTC_NEVER;
    if (diff[LIN_W-1]) return '0;
    if (diff[LIN_W-2:TTC_W] != '0 || diff[TTC_W-1:0] == TTC_NEVER) return TtcMax;
    return diff[TTC_W-1:0];
  endfunction

  // Close times from the swap and from the next entry
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) next_eff_d[c] = earlier(next_q[c], swap_q[c]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_q     <= '0;
      next_q     <= '0;
      next_eff_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_q[c].never <= !swap_valid_i || swap_never_i[c];
        swap_q[c].at    <= cct_i + bj_lin_t'(swap_close_i[c]) + shift;
        next_q[c].never <= nxt_row_i.never[c];
        next_q[c].at    <= nxt_time_i + bj_lin_t'(nxt_row_i.close[c]) + shift;
        next_eff_q[c].never <= next_eff_d[c].never;
        next_eff_q[c].at    <= next_eff_d[c].at + shift;
      end
    end
  end

  // Close times of the running entry
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (clear_i) begin
        cur_d[c] = '{never: 1'b1, at: '0};
      end else if (fire_swap_i) begin
        cur_d[c] = swap_q[c];
      end else if (fire_i) begin
        cur_d[c] = next_eff_q[c];
      end else begin
        cur_d[c] = earlier(cur_q[c], swap_q[c]);
      end
      pick[c] = fire_swap_i ? swap_q[c] : fire_i ? next_eff_q[c] : cur_q[c];
      ttc_d[c] = !enable_i ? TTC_NEVER :
          !open_d_i[c] ? '0 : remaining(pick[c], lin_i + bj_lin_t'(inc_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cur_q[c].never <= 1'b1;
        cur_q[c].at    <= '0;
        ttc_q[c]       <= TTC_NEVER;
      end
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        cur_q[c].never <= cur_d[c].never;
        cur_q[c].at    <= cur_d[c].at + shift;
      end
      ttc_q <= ttc_d;
    end
  end

  assign ttc_o = ttc_q;

  // Assertions
  `BJ_ASSERT(disabled_reads_never, !enable_i |=> &ttc_q)
  `BJ_ASSERT_KNOWN(ttc_known, ttc_q)

endmodule
