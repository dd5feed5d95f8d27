// Counter RAM of one statistics group

`include "bj_assert.svh"

// Each operation reads a row, adds its increments to every counter of the row
// and writes the row back three cycles later, so one operation per cycle is
// taken. The sum is formed from the newest in-flight write of the same row
// when there is one. A register read is an operation with zero increments
// whose sum comes out on rd_value_o. Clearing marks every row stale in one
// cycle, and operations in flight at the clear neither write nor forward. An
// operation on a stale row starts from zero unless it takes a newer sum of
// its row from the pipeline.
module bj_mgmt_stat_ram
  import bj_pkg::*;
  import bj_mgmt_pkg::*;
#(
    parameter  int                ROWS   = 16,
    parameter  int                FIELDS = 4,
    // Fields that add octets and take the whole increment width
    parameter  logic [FIELDS-1:0] WIDE   = '0,
    localparam int                RowW   = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              clear_i,
    input  logic                              op_valid_i,
    input  logic                              op_read_i,
    input  logic [  RowW-1:0]                 op_row_i,
    input  logic [FIELDS-1:0][STAT_INC_W-1:0] op_incr_i,
    output logic                              rd_valid_o,
    output logic [FIELDS-1:0][    STAT_W-1:0] rd_value_o
);

  typedef logic [FIELDS-1:0][STAT_W-1:0] row_t;
  typedef logic [FIELDS-1:0][STAT_INC_W-1:0] incr_t;
  typedef logic [RowW-1:0] row_idx_t;

  logic [ROWS-1:0] stale_q;

  // Stage 1: RAM read under way
  logic s1_valid_q;
  logic s1_live_q;
  logic s1_read_q;
  logic s1_zero_q;
  row_idx_t s1_row_q;
  incr_t s1_incr_q;

  // Stage 2: RAM data registered
  logic s2_valid_q;
  logic s2_live_q;
  logic s2_read_q;
  logic s2_zero_q;
  row_idx_t s2_row_q;
  incr_t s2_incr_q;
  row_t s2_data_q;
  logic [2:0] s2_hit_q;

  // Stage 3: sum, written to the RAM in this cycle
  logic s3_valid_q;
  logic s3_live_q;
  logic s3_read_q;
  row_idx_t s3_row_q;
  row_t s3_sum_q;

  // Stages 4 and 5: rows written in the last two cycles, not yet readable.
  // Stage 5 needs no row, because its match is taken while it is stage 4.
  logic s4_live_q;
  row_idx_t s4_row_q;
  row_t s4_sum_q;
  row_t s5_sum_q;

  row_t ram_rdata;
  row_t old_value;
  row_t sum;
  logic [2:0] s1_hit;

  bj_ram_tp #(
      .DEPTH(ROWS),
      .WIDTH(FIELDS * STAT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (s3_valid_q && s3_live_q),
      .waddr_i(s3_row_q),
      .wdata_i(s3_sum_q),
      .re_i   (op_valid_i),
      .raddr_i(op_row_i),
      .rdata_o(ram_rdata)
  );

  // Stale rows. A row is no longer stale once a live operation writes it
  // back. Clearing the bit when the operation enters would let a clear that
  // kills the operation leave the row's count from before an earlier clear
  // readable.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '1;
    end else if (clear_i) begin
      stale_q <= '1;
    end else if (s3_valid_q && s3_live_q) begin
      stale_q[s3_row_q] <= 1'b0;
    end
  end

  // Forwarding matches, one cycle ahead of their use
  assign s1_hit[0] = s2_valid_q && s2_live_q && s2_row_q == s1_row_q;
  assign s1_hit[1] = s3_valid_q && s3_live_q && s3_row_q == s1_row_q;
  assign s1_hit[2] = s4_live_q && s4_row_q == s1_row_q;

  // Add. A row stays stale until its first write lands, so forwarding
  // comes ahead of the zero.
  always_comb begin
    if (s2_hit_q[0]) old_value = s3_sum_q;
    else if (s2_hit_q[1]) old_value = s4_sum_q;
    else if (s2_hit_q[2]) old_value = s5_sum_q;
    else if (s2_zero_q) old_value = '0;
    else old_value = s2_data_q;
    for (int f = 0; f < FIELDS; f++) sum[f] = count_add(old_value[f], s2_incr_q[f]);
  end

  // Pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_live_q  <= 1'b0;
      s2_valid_q <= 1'b0;
      s2_live_q  <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_live_q  <= 1'b0;
      s4_live_q  <= 1'b0;
    end else begin
      s1_valid_q <= op_valid_i;
      s1_live_q  <= op_valid_i && !clear_i;
      s2_valid_q <= s1_valid_q;
      s2_live_q  <= s1_live_q && !clear_i;
      s3_valid_q <= s2_valid_q;
      s3_live_q  <= s2_live_q && !clear_i;
      s4_live_q  <= s3_valid_q && s3_live_q && !clear_i;
    end
  end

  // Increments of narrow fields never need more than the accumulator width
  localparam logic [STAT_INC_W-1:0] NarrowMask = STAT_INC_W'((1 << STAT_COUNT_ACC_W) - 1);

  incr_t op_incr;

  always_comb begin
    for (int f = 0; f < FIELDS; f++) op_incr[f] = op_incr_i[f] & (WIDE[f] ? '1 : NarrowMask);
  end

  // Pipeline data, qualified by the valid and live flags above
  always_ff @(posedge clk_i) begin
    s1_read_q <= op_read_i;
    s1_zero_q <= stale_q[op_row_i];
    s1_row_q  <= op_row_i;
    s1_incr_q <= op_incr;

    s2_read_q <= s1_read_q;
    s2_zero_q <= s1_zero_q;
    s2_row_q  <= s1_row_q;
    s2_incr_q <= s1_incr_q;
    s2_data_q <= ram_rdata;
    s2_hit_q  <= s1_hit;

    s3_read_q <= s2_read_q;
    s3_row_q  <= s2_row_q;
    s3_sum_q  <= sum;

    s4_row_q  <= s3_row_q;
    s4_sum_q  <= s3_sum_q;
    s5_sum_q  <= s4_sum_q;
  end

  assign rd_valid_o = s3_valid_q && s3_read_q;
  assign rd_value_o = s3_sum_q;

  // Counter add. The increment bits take a ripple-carry adder and the upper
  // bits an incrementer in blocks of CarryBlock, because a prefix adder over
  // all 64 bits of every field was most of the group's cells. We expect the
  // ripple to take about a third of the cycle.
  localparam int CarryBlock = 11;

  if ((STAT_W - STAT_INC_W) % CarryBlock != 0) begin : g_block_check
    $error("counter bits above the increment must split into whole carry blocks");
  end

  function automatic logic [STAT_W-1:0] count_add(input logic [STAT_W-1:0] count,
                                                  input logic [STAT_INC_W-1:0] incr);
    logic [STAT_W-1:0] result;
    logic carry;
    logic block_carry;

    carry = 1'b0;
    for (int b = 0; b < STAT_INC_W; b++) begin
      result[b] = count[b] ^ incr[b] ^ carry;
      carry = (count[b] & incr[b]) | (carry & (count[b] ^ incr[b]));
    end

    block_carry = carry;
    for (int b = STAT_INC_W; b < STAT_W; b++) begin
      if ((b - STAT_INC_W) % CarryBlock == 0) begin
        carry = block_carry;
        block_carry = block_carry & (&count[b+:CarryBlock]);
      end
      result[b] = count[b] ^ carry;
      carry = carry & count[b];
    end
    return result;
  endfunction

  // Assertions
  `BJ_ASSERT(op_row_in_range, op_valid_i |-> 32'(op_row_i) < ROWS)
  `BJ_ASSERT(read_has_no_increment, op_valid_i && op_read_i |-> op_incr_i == '0)
  `BJ_ASSERT(narrow_increment_fits, op_valid_i |-> op_incr == op_incr_i)
  `BJ_ASSERT(read_returns, op_valid_i && op_read_i |-> ##3 rd_valid_o)
  `BJ_ASSERT_KNOWN(op_valid_known, op_valid_i)
  `BJ_ASSERT_KNOWN(clear_known, clear_i)

endmodule
