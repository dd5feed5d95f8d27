// Per-row event accumulators in front of a counter RAM

`include "bj_assert.svh"

// Every row has an accumulator that adds up the increments of its events
// until a round-robin arbiter sends it to the RAM pipeline and restarts it
// from the events of that cycle. A register read takes the pipeline first and
// the accumulators wait. The arbiter serves a waiting row within ROWS
// grants, so the accumulators are sized for the events of about 32 cycles.
module bj_mgmt_stat_merge
  import bj_pkg::*;
  import bj_mgmt_pkg::*;
#(
    parameter int ROWS = 9,
    parameter int FIELDS = 4,
    // Fields that add octets and need the whole increment width
    parameter logic [FIELDS-1:0] WIDE = '0,
    localparam int RowW = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              clear_i,
    input  logic [  ROWS-1:0][    FIELDS-1:0][STAT_INC_W-1:0] event_i,
    input  logic                                              hold_i,
    output logic                                              upd_valid_o,
    output logic [  RowW-1:0]                                 upd_row_o,
    output logic [FIELDS-1:0][STAT_INC_W-1:0]                 upd_incr_o
);

  typedef logic [FIELDS-1:0][STAT_INC_W-1:0] incr_t;

  // Narrow fields keep their upper bits at zero, which synthesis removes
  logic [FIELDS-1:0][STAT_INC_W-1:0] field_mask;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) begin
      field_mask[f] = WIDE[f] ? '1 : STAT_INC_W'((1 << STAT_COUNT_ACC_W) - 1);
    end
  end

  incr_t [ROWS-1:0] acc_q;
  logic [ROWS-1:0] pending;
  logic [ROWS-1:0] grant;
  logic [RowW-1:0] grant_row;
  logic any_pending;
  logic take;
  logic [ROWS-1:0][FIELDS-1:0][STAT_INC_W:0] acc_sum;

  always_comb begin
    for (int r = 0; r < ROWS; r++) pending[r] = acc_q[r] != '0;
  end

  bj_rr_arb #(
      .N(ROWS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (pending),
      .take_i (take),
      .gnt_o  (grant),
      .idx_o  (grant_row),
      .valid_o(any_pending)
  );

  assign take = any_pending && !hold_i;

  // Accumulate. A narrow field takes only the low bits of its event, so
  // that its adder is as narrow as its accumulator.
  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      for (int f = 0; f < FIELDS; f++) begin
        acc_sum[r][f] = (take && grant[r] ? '0 : {1'b0, acc_q[r][f]}) +
            {1'b0, event_i[r][f] & field_mask[f]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        for (int f = 0; f < FIELDS; f++) begin
          acc_q[r][f] <= clear_i ? '0 : acc_sum[r][f][STAT_INC_W-1:0] & field_mask[f];
        end
      end
    end
  end

  assign upd_valid_o = take;
  assign upd_row_o   = grant_row;
  assign upd_incr_o  = acc_q[grant_row];

  // An accumulator that overflowed, or an event too wide for its field,
  // would lose events
  logic overflow;

  always_comb begin
    overflow = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      for (int f = 0; f < FIELDS; f++) begin
        if ((acc_sum[r][f] & ~{1'b0, field_mask[f]}) != '0) overflow = 1'b1;
        if ((event_i[r][f] & ~field_mask[f]) != '0) overflow = 1'b1;
      end
    end
  end

  `BJ_ASSERT(no_accumulator_overflow, !overflow)
  `BJ_ASSERT(grant_is_pending, upd_valid_o |-> pending[upd_row_o])
  `BJ_ASSERT_KNOWN(upd_valid_known, upd_valid_o)

endmodule
