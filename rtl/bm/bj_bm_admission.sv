// Admission counters and pools. Writes charge a cell to the writing context,
// its port and the frame's admission class, and every free credits it back to
// the stream and class the op names. Two pools are derived in a short pipeline:
// the admission pool behind adm_ok, and the fill pool that also counts
// cells held or waiting in pre-allocation FIFOs and gates the allocator. A
// frame taken from the shared pool also needs the fill pool to hold the
// headroom, so under overload frames are refused whole instead of cut.

`include "bj_assert.svh"

module bj_bm_admission
  import bj_pkg::*;
#(
    localparam int PreCntW = $clog2(PREALLOC_DEPTH + 1)
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  bj_cfg_t                                                       cfg_i,
    // Events
    input  logic       [NUM_STREAMS-1:0]                                  charge_valid_i,
    input  bj_class_t  [NUM_STREAMS-1:0]                                  charge_aclass_i,
    input  logic       [NUM_STREAMS-1:0]                                  alloc_pop_i,
    // Held cells given back unused, never charged
    input  logic       [NUM_STREAMS-1:0]                                  release_valid_i,
    input  logic       [  NUM_BANKS-1:0]                                  credit_valid_i,
    input  bj_stream_t [  NUM_BANKS-1:0]                                  credit_stream_i,
    input  bj_class_t  [  NUM_BANKS-1:0]                                  credit_aclass_i,
    // Free cells
    input  logic       [NUM_STREAMS-1:0][    PreCntW-1:0]                 pre_count_i,
    input  logic       [NUM_STREAMS-1:0]                                  fill_i,
    input  logic       [  NUM_BANKS-1:0][        ROW_W:0]                 bank_free_i,
    // Decisions
    output logic       [NUM_STREAMS-1:0][NUM_CLASSES-1:0]                 adm_ok_o,
    output logic       [NUM_STREAMS-1:0]                                  entitled_o,
    output logic       [NUM_STREAMS-1:0]                                  dry_o,
    // Status
    output logic       [ CELL_CNT_W-1:0]                                  free_cells_o,
    output logic       [NUM_STREAMS-1:0][ CELL_CNT_W-1:0]                 ctx_used_o,
    output logic       [  NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used_o
);

  typedef logic [CELL_CNT_W-1:0] count_t;
  localparam int SumW = CELL_CNT_W + 5;
  typedef logic [SumW-1:0] sum_t;
  localparam int EventW = 5;
  localparam int NumGroups = 3;
  localparam int GroupSize = NUM_STREAMS / NumGroups;

  // Over-reserve fills need this many spare cells in the fill pool. The pool
  // is six cycles old when it gates a fill and each bank fills once a cycle,
  // so up to 48 fills can be in flight unseen.
  localparam int FillMargin = 64;

  // Registered events
  logic [NUM_STREAMS-1:0] charge_q;
  bj_class_t [NUM_STREAMS-1:0] charge_aclass_q;
  logic [NUM_STREAMS-1:0] pop_q;
  logic [NUM_STREAMS-1:0] release_q;

  // Counters
  count_t [NUM_STREAMS-1:0] used_d, used_q;
  count_t [NUM_STREAMS-1:0] held_d, held_q;
  count_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_used_d, class_used_q;
  count_t [NUM_PORTS-1:0] port_used_d, port_used_q;

  // Pool pipeline
  count_t [NUM_STREAMS-1:0] reserve;
  count_t [NUM_STREAMS-1:0] adm_unused_q, fill_unused_q;
  logic [NUM_STREAMS-1:0] adm_under_q;
  logic [NUM_STREAMS-1:0] adm_under2_q;
  logic [NUM_STREAMS-1:0] adm_under3_q;
  logic [NUM_STREAMS-1:0] own_under;
  sum_t bank_free_sum_q, pre_sum_q;
  sum_t [NumGroups-1:0] adm_group_q, fill_group_q;
  sum_t free_total_q, bank_free2_q, free_total2_q, bank_free3_q;
  sum_t adm_unused_sum_q, fill_unused_sum_q;
  logic adm_pool_q, fill_pool_q, headroom_q;
  count_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_used2_q, class_used3_q;
  count_t [NUM_PORTS-1:0] port_used2_q, port_used3_q;
  logic [NUM_STREAMS-1:0][NUM_CLASSES-1:0] adm_ok_q;
  logic [NUM_STREAMS-1:0] entitled_q, dry_q;

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      reserve[s] = s % 2 == SIDE_EXP ? cfg_i.reserve_exp : cfg_i.reserve_pre;
    end
  end

  // Counter updates
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      logic [EventW-1:0] credits;
      credits = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (credit_valid_i[b] && 32'(credit_stream_i[b]) == s) credits = credits + 1'b1;
      end
      used_d[s] = used_q[s] + count_t'(charge_q[s]) - count_t'(credits);
      held_d[s] = held_q[s] + count_t'(pop_q[s]) - count_t'(charge_q[s]) - count_t'(release_q[s]);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [EventW-1:0] port_credits;
      logic [EventW-1:0] port_charges;
      port_credits = '0;
      port_charges = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        logic [EventW-1:0] credits;
        logic [EventW-1:0] charges;
        credits = '0;
        charges = '0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (credit_valid_i[b] && 32'(port_of(
                  credit_stream_i[b]
              )) == p && 32'(credit_aclass_i[b]) == c) begin
            credits = credits + 1'b1;
          end
        end
        for (int side = 0; side < NUM_SIDES; side++) begin
          if (charge_q[p*NUM_SIDES+side] && 32'(charge_aclass_q[p*NUM_SIDES+side]) == c) begin
            charges = charges + 1'b1;
          end
        end
        class_used_d[p][c] = class_used_q[p][c] + count_t'(charges) - count_t'(credits);
        port_credits = port_credits + credits;
        port_charges = port_charges + charges;
      end
      port_used_d[p] = port_used_q[p] + count_t'(port_charges) - count_t'(port_credits);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q        <= '0;
      charge_aclass_q <= '0;
      pop_q           <= '0;
      release_q       <= '0;
      used_q          <= '0;
      held_q          <= '0;
      class_used_q    <= '0;
      port_used_q     <= '0;
    end else begin
      charge_q        <= charge_valid_i;
      charge_aclass_q <= charge_aclass_i;
      pop_q           <= alloc_pop_i;
      release_q       <= release_valid_i;
      used_q          <= used_d;
      held_q          <= held_d;
      class_used_q    <= class_used_d;
      port_used_q     <= port_used_d;
    end
  end

  // Pools, stage 1: unused reserves and free sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_unused_q    <= '0;
      fill_unused_q   <= '0;
      adm_under_q     <= '0;
      bank_free_sum_q <= '0;
      pre_sum_q       <= '0;
      class_used2_q   <= '0;
      port_used2_q    <= '0;
    end else begin
      sum_t bank_sum;
      sum_t pre_sum;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        sum_t hand;
        hand = sum_t'(used_q[s]) + sum_t'(held_q[s]) + sum_t'(pre_count_i[s]);
        adm_under_q[s]   <= used_q[s] < reserve[s];
        adm_unused_q[s]  <= used_q[s] < reserve[s] ? reserve[s] - used_q[s] : '0;
        fill_unused_q[s] <= hand < sum_t'(reserve[s]) ? count_t'(sum_t'(reserve[s]) - hand) : '0;
      end
      bank_sum = '0;
      for (int b = 0; b < NUM_BANKS; b++) bank_sum = bank_sum + sum_t'(bank_free_i[b]);
      pre_sum = '0;
      for (int s = 0; s < NUM_STREAMS; s++) pre_sum = pre_sum + sum_t'(pre_count_i[s]);
      bank_free_sum_q <= bank_sum;
      pre_sum_q       <= pre_sum;
      class_used2_q   <= class_used_q;
      port_used2_q    <= port_used_q;
    end
  end

  // Stage 2: group sums
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_group_q   <= '0;
      fill_group_q  <= '0;
      free_total_q  <= '0;
      bank_free2_q  <= '0;
      adm_under2_q  <= '0;
      class_used3_q <= '0;
      port_used3_q  <= '0;
    end else begin
      for (int g = 0; g < NumGroups; g++) begin
        sum_t adm_sum;
        sum_t fill_sum;
        adm_sum  = '0;
        fill_sum = '0;
        for (int i = 0; i < GroupSize; i++) begin
          adm_sum  = adm_sum + sum_t'(adm_unused_q[g*GroupSize+i]);
          fill_sum = fill_sum + sum_t'(fill_unused_q[g*GroupSize+i]);
        end
        adm_group_q[g]  <= adm_sum;
        fill_group_q[g] <= fill_sum;
      end
      free_total_q  <= bank_free_sum_q + pre_sum_q;
      bank_free2_q  <= bank_free_sum_q;
      adm_under2_q  <= adm_under_q;
      class_used3_q <= class_used2_q;
      port_used3_q  <= port_used2_q;
    end
  end

  // Stage 3: pools
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_unused_sum_q  <= '0;
      fill_unused_sum_q <= '0;
      free_total2_q     <= '0;
      bank_free3_q      <= '0;
      adm_under3_q      <= '0;
    end else begin
      adm_unused_sum_q  <= adm_group_q[0] + adm_group_q[1] + adm_group_q[2];
      fill_unused_sum_q <= fill_group_q[0] + fill_group_q[1] + fill_group_q[2];
      free_total2_q     <= free_total_q;
      bank_free3_q      <= bank_free2_q;
      adm_under3_q      <= adm_under2_q;
    end
  end

  // A stream under its reserve is entitled from its own current hand, with
  // the pop not yet in held and the fill of this cycle. The pipelined pool
  // would let it overshoot by a fill per cycle of lag and take cells from the
  // unused reserves of other streams.
  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      sum_t hand;
      hand = sum_t'(used_q[s]) + sum_t'(held_q[s]) + sum_t'(pop_q[s]) + sum_t'(pre_count_i[s]);
      own_under[s] = fill_i[s] ? hand + 1'b1 < sum_t'(reserve[s]) : hand < sum_t'(reserve[s]);
    end
  end

  // Stage 4: decisions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      adm_pool_q  <= 1'b0;
      fill_pool_q <= 1'b0;
      headroom_q  <= 1'b0;
      adm_ok_q    <= '0;
      entitled_q  <= '0;
      dry_q       <= '0;
    end else begin
      adm_pool_q <= free_total2_q > adm_unused_sum_q;
      fill_pool_q <= bank_free3_q > fill_unused_sum_q + sum_t'(FillMargin);
      headroom_q <= bank_free3_q > fill_unused_sum_q + sum_t'(FillMargin) + sum_t'(cfg_i.adm_headroom);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        int p;
        p = s / NUM_SIDES;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          adm_ok_q[s][c] <= adm_under3_q[s] ||
              (port_used3_q[p] < cfg_i.port[p].adm_threshold &&
               class_used3_q[p][c] < cfg_i.class_threshold[c] && adm_pool_q && headroom_q);
        end
        entitled_q[s] <= own_under[s] || fill_pool_q;
        dry_q[s] <= !own_under[s] && !fill_pool_q;
      end
    end
  end

  // Queue thresholds and most port fields belong to other units
  logic unused_cfg;
  assign unused_cfg   = ^cfg_i;

  assign adm_ok_o     = adm_ok_q;
  assign entitled_o   = entitled_q;
  assign dry_o        = dry_q;
  assign free_cells_o = count_t'(free_total_q);
  assign ctx_used_o   = used_q;
  assign class_used_o = class_used_q;

  // Counters never go negative. The counters are one bit wider than a cell
  // count, so an underflow shows up as a value above NUM_CELLS.
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_stream_checks
    `BJ_ASSERT(AdmUsedNotNegative, 32'(used_d[s]) <= NUM_CELLS)
    `BJ_ASSERT(AdmHeldNotNegative, 32'(held_d[s]) <= NUM_CELLS)
  end
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_checks
    `BJ_ASSERT(AdmPortNotNegative, 32'(port_used_d[p]) <= NUM_CELLS)
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class_checks
      `BJ_ASSERT(AdmClassNotNegative, 32'(class_used_d[p][c]) <= NUM_CELLS)
    end
  end
  `BJ_ASSERT(AdmFreeInRange, 32'(free_total_q) <= NUM_CELLS)
  `BJ_ASSERT(AdmHeadroomInPool, headroom_q |-> fill_pool_q)

endmodule
