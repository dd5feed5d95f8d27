// Wildcard stream filters. Each filter's WILDCARD and ENABLE bits and its
// priority are kept in flops beside the filter table. A header's PCP is
// compared with all 256 at once and the lowest matching filter wins, in the
// same four stages as stream identification, so the caller can pick between
// the two results in one cycle.

`include "bj_assert.svh"

module bj_psfp_wildcard
  import bj_pkg::*;
  import bj_psfp_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // Lookup, result four cycles later
    input  logic                look_valid_i,
    input  logic [   PCP_W-1:0] look_pcp_i,
    output logic                hit_o,
    output logic [FILTER_W-1:0] filter_o,
    // Filter table writes
    input  logic                write_i,
    input  logic [FILTER_W-1:0] index_i,
    input  logic                enable_i,
    input  logic                wildcard_i,
    input  logic [   PCP_W-1:0] pcp_i
);

  localparam int Group = 16;
  localparam int Groups = NUM_FILTERS / Group;
  localparam int GroupW = $clog2(Group);

  // Filters in use as wildcards, and their priorities
  logic [NUM_FILTERS-1:0] armed_q;
  logic [NUM_FILTERS-1:0][PCP_W-1:0] pcp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      pcp_q   <= '0;
    end else if (write_i) begin
      armed_q[index_i] <= enable_i && wildcard_i;
      pcp_q[index_i]   <= pcp_i;
    end
  end

  // Compare
  logic key_valid_q;
  logic [PCP_W-1:0] key_q;
  logic [NUM_FILTERS-1:0] match;
  logic [NUM_FILTERS-1:0] match_q;

  always_ff @(posedge clk_i) begin
    key_q <= look_pcp_i;
  end

  always_comb begin
    for (int i = 0; i < NUM_FILTERS; i++) begin
      match[i] = key_valid_q && armed_q[i] && pcp_q[i] == key_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) match_q <= '0;
    else match_q <= match;
  end

  // First hit of each group
  logic [Groups-1:0] group_hit;
  logic [Groups-1:0][GroupW-1:0] group_first;
  logic [Groups-1:0] group_hit_q;
  logic [Groups-1:0][GroupW-1:0] group_first_q;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_hit[g]   = |match_q[g*Group+:Group];
      group_first[g] = '0;
      for (int k = Group - 1; k >= 0; k--) begin
        if (match_q[g*Group+k]) group_first[g] = GroupW'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) group_hit_q <= '0;
    else group_hit_q <= group_hit;
  end

  always_ff @(posedge clk_i) begin
    group_first_q <= group_first;
  end

  // First group
  logic hit;
  logic [FILTER_W-1:0] filter;
  logic hit_q;
  logic [FILTER_W-1:0] filter_q;

  always_comb begin
    hit = |group_hit_q;
    filter = '0;
    for (int g = Groups - 1; g >= 0; g--) begin
      if (group_hit_q[g]) filter = {(FILTER_W - GroupW)'(g), group_first_q[g]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hit_q <= 1'b0;
    else hit_q <= hit;
  end

  always_ff @(posedge clk_i) begin
    filter_q <= filter;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) key_valid_q <= 1'b0;
    else key_valid_q <= look_valid_i;
  end

  assign hit_o = hit_q;
  assign filter_o = filter_q;

  `BJ_ASSERT_KNOWN(WildcardHitKnown, hit_o)
  `BJ_ASSERT(WildcardFilterKnown, hit_o |-> !$isunknown(filter_o))
  `BJ_ASSERT(WildcardHitArmed, hit_o |-> armed_q[filter_o] || $past(write_i, 1) || $past
                               (write_i, 2) || $past(write_i, 3))

endmodule
