// Bank wheel at the formal size (8 lanes, 2 ports): the position flop, the
// owner lanes of the eight banks and their grants, with free requests. We
// show that every bank serves the lane the wheel formula names, every lane
// visits every bank exactly once per turn and in bank order, and every bank grants at most one
// access, only to a requester at that bank, to the owner's access when the
// owner has one, and to some requester whenever one waits.

module bj_fv_bank_wheel
  import bj_pkg::*;
(
    input logic                                         clk_i,
    input logic                                         rst_ni,
    input logic       [   NUM_STREAMS-1:0]              wr_valid_i,
    input logic       [   NUM_STREAMS-1:0][BANK_W-1:0]  wr_bank_i,
    input logic       [   NUM_STREAMS-1:0]              rd_valid_i,
    input logic       [   NUM_STREAMS-1:0][BANK_W-1:0]  rd_bank_i,
    input logic       [NUM_DISC_LANES-1:0]              disc_valid_i,
    input logic       [NUM_DISC_LANES-1:0][BANK_W-1:0]  disc_bank_i
);

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    assume (rst_ni == started_q);
  end

  logic [NUM_BANKS-1:0][LANE_W-1:0] lane;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] wr_here, rd_here, wr_gnt, rd_gnt;
  logic [NUM_BANKS-1:0][NUM_DISC_LANES-1:0] disc_here, disc_gnt;
  logic [NUM_BANKS-1:0] spare;

  bj_bm_wheel u_wheel (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_o(lane)
  );

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    always_comb begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        wr_here[b][s] = wr_valid_i[s] && 32'(wr_bank_i[s]) == b;
        rd_here[b][s] = rd_valid_i[s] && 32'(rd_bank_i[s]) == b;
      end
      for (int d = 0; d < NUM_DISC_LANES; d++) begin
        disc_here[b][d] = disc_valid_i[d] && 32'(disc_bank_i[d]) == b;
      end
    end

    bj_bm_wheel_grant u_grant (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .lane_i     (lane[b]),
        .wr_here_i  (wr_here[b]),
        .rd_here_i  (rd_here[b]),
        .disc_here_i(disc_here[b]),
        .wr_gnt_o   (wr_gnt[b]),
        .rd_gnt_o   (rd_gnt[b]),
        .disc_gnt_o (disc_gnt[b]),
        .spare_o    (spare[b])
    );
  end

  // Reference time on the wheel, 0 after reset
  int unsigned time_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) time_q <= 0;
    else time_q <= time_q == WHEEL_LEN - 1 ? 0 : time_q + 1;
  end

  // Lanes seen at each bank so far in this turn
  logic [WHEEL_LEN-1:0][NUM_BANKS-1:0] seen_q, visit;

  always_comb begin
    visit = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int l = 0; l < WHEEL_LEN; l++) visit[l][b] = 32'(lane[b]) == l;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) seen_q <= '0;
    else seen_q <= time_q == WHEEL_LEN - 1 ? '0 : seen_q | visit;
  end

  // Owner lanes of the last three cycles, for the bank order
  logic [2:0][NUM_BANKS-1:0][LANE_W-1:0] lane_q;
  logic [1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_q   <= '0;
      cycles_q <= '0;
    end else begin
      lane_q   <= {lane_q[1:0], lane};
      cycles_q <= cycles_q == 2'd3 ? cycles_q : cycles_q + 1'b1;
    end
  end

  // Owner access from the contract: express side first, then preemptable
  function automatic logic [2*NUM_STREAMS+NUM_DISC_LANES-1:0] owner_access(
      int owner, logic [NUM_STREAMS-1:0] wr, logic [NUM_STREAMS-1:0] rd,
      logic [NUM_DISC_LANES-1:0] disc);
    logic [NUM_STREAMS-1:0] own_wr, own_rd;
    logic [NUM_DISC_LANES-1:0] own_disc;
    own_wr = '0;
    own_rd = '0;
    own_disc = '0;
    if (owner < NUM_PORTS) begin
      if (wr[2*owner]) own_wr[2*owner] = 1'b1;
      else if (wr[2*owner+1]) own_wr[2*owner+1] = 1'b1;
    end else if (owner < 2 * NUM_PORTS) begin
      if (rd[2*(owner-NUM_PORTS)]) own_rd[2*(owner-NUM_PORTS)] = 1'b1;
      else if (rd[2*(owner-NUM_PORTS)+1]) own_rd[2*(owner-NUM_PORTS)+1] = 1'b1;
    end else begin
      if (disc[owner-2*NUM_PORTS]) own_disc[owner-2*NUM_PORTS] = 1'b1;
    end
    return {own_disc, own_rd, own_wr};
  endfunction

  // All checks of one cycle form one property
  logic wheel_ok;

  always_comb begin
    wheel_ok = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      int owner;
      logic [2*NUM_STREAMS+NUM_DISC_LANES-1:0] req, gnt, own;
      owner = int'((time_q + WHEEL_LEN - 32'(WHEEL_OFFSET[b])) % WHEEL_LEN);
      req = {disc_here[b], rd_here[b], wr_here[b]};
      gnt = {disc_gnt[b], rd_gnt[b], wr_gnt[b]};
      own = owner_access(owner, wr_here[b], rd_here[b], disc_here[b]);

      // One lane per bank, the one the wheel names
      if (32'(lane[b]) != owner) wheel_ok = 1'b0;

      // Grants
      if ((gnt & (gnt - 1'b1)) != '0) wheel_ok = 1'b0;
      if ((gnt & ~req) != '0) wheel_ok = 1'b0;
      if (own != '0 && gnt != own) wheel_ok = 1'b0;
      if (req != '0 && gnt == '0) wheel_ok = 1'b0;
      if (spare[b] != (own == '0 && req != '0)) wheel_ok = 1'b0;
    end

    // Every bank serves exactly one lane, and no lane visits a bank twice in
    // a turn or misses one by its end
    for (int b = 0; b < NUM_BANKS; b++) begin
      int lanes;
      lanes = 0;
      for (int l = 0; l < WHEEL_LEN; l++) lanes += int'(visit[l][b]);
      if (lanes != 1) wheel_ok = 1'b0;
    end
    if ((seen_q & visit) != '0) wheel_ok = 1'b0;

    // A lane reaches bank b + 1 one to three cycles after bank b
    if (cycles_q == 2'd3) begin
      for (int b = 0; b + 1 < NUM_BANKS; b++) begin
        if (lane[b+1] != lane_q[0][b] && lane[b+1] != lane_q[1][b] && lane[b+1] != lane_q[2][b]) begin
          wheel_ok = 1'b0;
        end
      end
    end
    if (time_q == WHEEL_LEN - 1 && (seen_q | visit) != '1) wheel_ok = 1'b0;
  end

  always_comb begin
    if (rst_ni) assert (wheel_ok);
  end

endmodule
