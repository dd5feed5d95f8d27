// Time to close of the eight classes of one port

`include "bj_assert.svh"

// Each class keeps the schedule time of its next close, set when an entry
// starts to the entry start plus its close offset. The offsets stay in the
// list RAM. We take those of the next entry as the walker fetches it, at
// least 32 cycles ahead, and keep those of entry 0 of the running list for
// its cycle starts. A pending swap gives a second close time, the change time
// plus the new list's offset at entry 0, and the earlier of the two is shown
// as its distance from the schedule time. Schedule time skips an armed step,
// so a step moves no close time.
module bj_gate_ttc
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  bj_slot_t                                       ahead_i,
    input  logic                                           enable_i,
    input  logic                                           clear_i,
    input  logic                                           fire_i,
    input  logic                                           fire_start_i,
    input  logic                                           fire_new_i,
    input  bj_slot_t                                       start_i,
    input  logic                                           fetch_i,
    input  bj_close_row_t                                  fetch_row_i,
    input  logic                                           swap_valid_i,
    input  logic                                           swap_near_i,
    input  bj_slot_t                                       cct_i,
    input  logic         [NUM_CLASSES-1:0]                 swap_never_i,
    input  logic         [NUM_CLASSES-1:0][INTERVAL_W-1:0] swap_close_i,
    input  logic         [NUM_CLASSES-1:0]                 open_d_i,
    output logic         [NUM_CLASSES-1:0][     TTC_W-1:0] ttc_o
);

  localparam logic [TTC_W-1:0] TtcMax = TTC_NEVER - 1'b1;

  // distant marks a close at least 2^NEAR_W ns out, which shows as TtcMax
  typedef struct packed {
    logic     never;
    logic     distant;
    bj_slot_t at;
  } close_t;

  function automatic close_t earlier(input close_t a, input close_t b);
    bj_slot_t diff;
    diff = a.at - b.at;
    if (a.never) return b;
    if (b.never) return a;
    if (a.distant) return b;
    if (b.distant) return a;
    return diff[SLOT_W-1] ? a : b;
  endfunction

  function automatic logic [TTC_W-1:0] shown(input close_t f, input bj_slot_t now);
    bj_slot_t left;
    left = f.at - now;
    if (f.never) return TTC_NEVER;
    if (f.distant) return TtcMax;
    if (left[SLOT_W-1]) return '0;
    if (left[SLOT_W-2:TTC_W] != '0 || left[TTC_W-1:0] > TtcMax) return TtcMax;
    return left[TTC_W-1:0];
  endfunction

  bj_close_row_t next_q;
  bj_close_row_t start_q;
  bj_close_row_t swap_row;
  bj_close_row_t load;
  close_t [NUM_CLASSES-1:0] swap_q;
  close_t [NUM_CLASSES-1:0] run_q;
  close_t [NUM_CLASSES-1:0] run_d;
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

  // Closes of the pending list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLASSES; c++) swap_q[c] <= '{never: 1'b1, distant: 1'b0, at: '0};
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        swap_q[c].never   <= !swap_valid_i || swap_never_i[c];
        swap_q[c].distant <= !swap_near_i;
        swap_q[c].at      <= cct_i + bj_slot_t'(swap_close_i[c]);
      end
    end
  end

  // Running list
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (clear_i) begin
        run_d[c] = '{never: 1'b1, distant: 1'b0, at: '0};
      end else if (fire_i) begin
        run_d[c].never   = load.never[c];
        run_d[c].distant = 1'b0;
        run_d[c].at      = start_i + bj_slot_t'(load.close[c]);
      end else begin
        run_d[c] = run_q[c];
      end
      ttc_d[c] = !enable_i ? TTC_NEVER : !open_d_i[c] ? '0 : shown(earlier(run_d[c], swap_q[c]), ahead_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        run_q[c] <= '{never: 1'b1, distant: 1'b0, at: '0};
        ttc_q[c] <= TTC_NEVER;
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
