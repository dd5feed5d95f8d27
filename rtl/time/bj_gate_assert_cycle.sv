// Cycle-boundary rule of a gate list walker, bound into bj_gate_walker by
// testbenches and by the formal harness bj_fv_gate_cycle.

// We keep our own record of the running cycle: its start and cycle time,
// taken when the walker starts it. Entry 0 may be loaded only once the time
// of the next cycle has reached either the end of that cycle (start plus
// cycle time) or, for a swap or a restart after a step, the change time of
// the list. Entries advance one at a time and never past the last one.
module bj_gate_assert_cycle
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter int IDX_W = 8
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input bj_slot_t                    ahead_i,
    input logic                       stop_i,
    input logic                       fire_slot_i,
    input logic                       fire_next_i,
    input logic                       swap_now_i,
    input logic                       pend_i,
    input bj_slot_t                    cct_i,
    input logic                       slot_bank_i,
    input logic                       bank_i,
    input logic                       running_i,
    input logic [IDX_W-1:0]           idx_i,
    input logic [1:0][IDX_W:0]        len_i,
    input logic [1:0][31:0]           cycle_i
);

  logic known_q;
  bj_slot_t start_q;
  logic [31:0] cycle_q;
  bj_slot_t cycle_end;

  assign cycle_end = start_q + bj_slot_t'(cycle_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= 1'b0;
      start_q <= '0;
      cycle_q <= '0;
    end else if (stop_i) begin
      known_q <= 1'b0;
    end else if (fire_slot_i) begin
      known_q <= 1'b1;
      start_q <= swap_now_i ? cct_i : cycle_end;
      cycle_q <= cycle_i[slot_bank_i];
    end
  end

  // Cycle starts
  always_comb begin
    if (rst_ni && fire_slot_i) begin
      CycleStartOnBoundary: assert (swap_now_i ? pend_i && slot_ge(ahead_i, cct_i) :
                                                 known_q && slot_ge(ahead_i, cycle_end));
    end
  end

  // Entries inside a cycle
  always_comb begin
    if (rst_ni && fire_next_i && !fire_slot_i) begin
      CycleNextInList: assert (running_i && (IDX_W + 1)'(idx_i) + 1'b1 < len_i[bank_i]);
    end
  end

endmodule

bind bj_gate_walker bj_gate_assert_cycle #(
    .IDX_W(IdxW)
) u_gate_assert_cycle (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .ahead_i    (ahead_i),
    .stop_i     (stop_i),
    .fire_slot_i(fire_slot),
    .fire_next_i(fire_next),
    .swap_now_i (swap_now),
    .pend_i     (pend_i),
    .cct_i      (cct_i),
    .slot_bank_i(slot_bank),
    .bank_i     (bank_q),
    .running_i  (running_q),
    .idx_i      (cur_idx_q),
    .len_i      (len_i),
    .cycle_i    (cycle_i)
);
