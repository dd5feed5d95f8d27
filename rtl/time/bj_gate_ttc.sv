// Time to close of the eight classes of one port

`include "bj_assert.svh"

// Each class counts down the time to its next close, loaded from the close
// offset of every entry that starts and reduced by the increment each cycle.
// The offsets stay in the list RAM. We take those of the next entry as the
// walker fetches it, at least 32 cycles ahead, and keep those of entry 0 of
// the running list for its cycle starts.
// A pending swap gives a second figure, the time to the change plus the new
// list's close offset at its entry 0, and the output takes the smaller one.
// Both figures are relative to the counter, so a time step moves neither.
module bj_gate_ttc
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  bj_lin_t                                        ahead_i,
    input  logic         [      INC_W-1:0]                 inc_i,
    input  logic                                           enable_i,
    input  logic                                           clear_i,
    input  logic                                           fire_i,
    input  logic                                           fire_start_i,
    input  logic                                           fire_new_i,
    input  logic         [ INTERVAL_W+1:0]                 late_i,
    input  logic                                           fetch_i,
    input  bj_close_row_t                                  fetch_row_i,
    input  logic                                           swap_valid_i,
    input  bj_lin_t                                        cct_i,
    input  logic         [NUM_CLASSES-1:0]                 swap_never_i,
    input  logic         [NUM_CLASSES-1:0][INTERVAL_W-1:0] swap_close_i,
    input  logic         [NUM_CLASSES-1:0]                 open_d_i,
    output logic         [NUM_CLASSES-1:0][     TTC_W-1:0] ttc_o
);

  // Figures saturate at 2^34 ns, well past what the output can show
  localparam int FigW = INTERVAL_W + 3;
  localparam logic [FigW-1:0] FigFar = FigW'(1) << (INTERVAL_W + 2);
  localparam logic [TTC_W-1:0] TtcMax = TTC_NEVER - 1'b1;

  typedef struct packed {
    logic            never;
    logic [FigW-1:0] left;
  } figure_t;

  function automatic logic [FigW-1:0] less(input logic [FigW-1:0] a, input logic [FigW-1:0] b);
    return a > b ? a - b : '0;
  endfunction

  function automatic figure_t smaller(input figure_t a, input figure_t b);
    if (a.never) return b;
    if (b.never) return a;
    return a.left > b.left ? b : a;
  endfunction

  function automatic logic [TTC_W-1:0] shown(input figure_t f);
    if (f.never) return TTC_NEVER;
    if (f.left > FigW'(TtcMax)) return TtcMax;
    return f.left[TTC_W-1:0];
  endfunction

  bj_close_row_t next_q;
  bj_close_row_t start_q;
  bj_close_row_t swap_row;
  bj_close_row_t load;
  bj_lin_t to_cct;
  logic [FigW-1:0] to_cct_q;
  figure_t [NUM_CLASSES-1:0] swap_q;
  figure_t [NUM_CLASSES-1:0] run_q;
  figure_t [NUM_CLASSES-1:0] run_d;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_q;
  logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc_d;

  // Offsets of the entry that starts
  assign swap_row = '{never: swap_never_i, close: swap_close_i};
  assign load = !fire_start_i ? next_q : fire_new_i ? swap_row : start_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q  <= '0;
      start_q <= '0;
    end else begin
      if (fetch_i) next_q <= fetch_row_i;
      if (fire_i && fire_start_i && fire_new_i) start_q <= swap_row;
    end
  end

  // Time from the next cycle to the change
  assign to_cct = cct_i - ahead_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      to_cct_q <= '0;
      swap_q   <= '0;
    end else begin
      if (to_cct[LIN_W-1]) to_cct_q <= '0;
      else if (to_cct[LIN_W-2:FigW-1] != '0) to_cct_q <= FigFar;
      else to_cct_q <= to_cct[FigW-1:0];

      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_q[c].never <= !swap_valid_i || swap_never_i[c];
        swap_q[c].left  <= less(to_cct_q, FigW'(inc_i)) + FigW'(swap_close_i[c]);
      end
    end
  end

  // Running list
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (clear_i) begin
        run_d[c] = '{never: 1'b1, left: '0};
      end else if (fire_i) begin
        run_d[c].never = load.never[c];
        run_d[c].left  = less(FigW'(load.close[c]), FigW'(late_i));
      end else begin
        run_d[c].never = run_q[c].never;
        run_d[c].left  = less(run_q[c].left, FigW'(inc_i));
      end
      ttc_d[c] = !enable_i ? TTC_NEVER :
          !open_d_i[c] ? '0 : shown(smaller(run_d[c], '{never: swap_q[c].never,
                                                          left: less(swap_q[c].left, FigW'(inc_i))}));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_q[c].never <= 1'b1;
        run_q[c].left  <= '0;
        ttc_q[c]       <= TTC_NEVER;
      end
    end else begin
      run_q <= run_d;
      ttc_q <= ttc_d;
    end
  end

  assign ttc_o = ttc_q;

  // Assertions
  `BJ_ASSERT(TtcDisabledReadsNever, !enable_i |=> &ttc_q)
  `BJ_ASSERT_KNOWN(TtcKnown, ttc_q)

endmodule
