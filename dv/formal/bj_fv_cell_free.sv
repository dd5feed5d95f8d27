// Cell ownership on the free side: the eight banks at 32 cells on the bank
// wheel, with their grants, read counts and free pushes. The harness plays the
// contexts, commit, the transmit sides and the discard lanes, and keeps the
// state of every cell in a map. We show that a bank frees a cell exactly two
// cycles after the grant of its last read, of its discard op or of its unused
// cell write, and at no other time, so a cell goes back exactly once. Cells are taken
// only while free, which the cell_alloc job proves of the allocator.

module bj_fv_cell_free
  import bj_pkg::*;
#(
    localparam int NumLanes = NUM_DISC_LANES
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    // Contexts take free cells, write them, and commit decides
    input logic       [NUM_STREAMS-1:0]             take_i,
    input bj_cell_t   [NUM_STREAMS-1:0]             take_cell_i,
    input logic       [NUM_STREAMS-1:0]             wr_valid_i,
    input bj_cell_t   [NUM_STREAMS-1:0]             wr_addr_i,
    input logic       [NUM_STREAMS-1:0]             wr_unused_i,
    input logic       [NUM_STREAMS-1:0]             decide_i,
    input logic       [NUM_STREAMS-1:0]             discard_i,
    input logic       [NUM_STREAMS-1:0][       1:0] fanout_i,
    // Transmit reads
    input logic       [NUM_STREAMS-1:0]             rd_valid_i,
    input bj_cell_t   [NUM_STREAMS-1:0]             rd_addr_i,
    input bj_stream_t [NUM_STREAMS-1:0]             rd_stream_i,
    input bj_class_t  [NUM_STREAMS-1:0]             rd_aclass_i,
    // Discard lanes
    input logic       [   NumLanes-1:0]             disc_valid_i,
    input bj_cell_t   [   NumLanes-1:0]             disc_cell_i,
    input logic       [   NumLanes-1:0]             disc_read_i,
    // Free list side, unused by the property
    input logic       [   NUM_BANKS-1:0]            avail_ready_i
);

  localparam int LaneW = $clog2(NumLanes);
  localparam int OwnerW = $clog2(NUM_STREAMS);
  localparam int ReadersW = $clog2(NUM_STREAMS + 1);

  typedef enum logic [2:0] {
    CELL_FREE     = 3'd0,
    CELL_HELD     = 3'd1,
    CELL_WRITTEN  = 3'd2,
    CELL_STORED   = 3'd3,
    CELL_DISC     = 3'd4,
    CELL_LAST     = 3'd5,
    CELL_FREEING  = 3'd6
  } state_e;

  // Bank op kinds, encoded as in bj_bm_bank
  localparam logic [1:0] OpNone = 2'd0;
  localparam logic [1:0] OpWrite = 2'd1;
  localparam logic [1:0] OpRead = 2'd2;
  localparam logic [1:0] OpDisc = 2'd3;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Requests
  bj_wr_req_t [NUM_STREAMS-1:0] wr_req;
  bj_rd_req_t [NUM_STREAMS-1:0] rd_req;
  logic [NUM_STREAMS-1:0][NUM_STREAMS-1:0] rd_same;
  bj_stream_t [NumLanes-1:0] disc_stream;
  bj_class_t [NumLanes-1:0] disc_aclass;
  logic [1:0] fanout_q[NUM_CELLS];

  always_comb begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      wr_req[s] = '0;
      wr_req[s].addr = wr_addr_i[s];
      wr_req[s].unused = wr_unused_i[s];
      rd_req[s] = '0;
      rd_req[s].addr = rd_addr_i[s];
      rd_req[s].fanout = FANOUT_W'(fanout_q[rd_addr_i[s]]);
      rd_req[s].stream = rd_stream_i[s];
      rd_req[s].aclass = rd_aclass_i[s];
    end
    for (int i = 0; i < NUM_STREAMS; i++) begin
      for (int j = 0; j < NUM_STREAMS; j++) begin
        rd_same[i][j] = rd_valid_i[i] && rd_valid_i[j] && rd_addr_i[i] == rd_addr_i[j];
      end
    end
    disc_stream = '0;
    disc_aclass = '0;
  end

  // Wheel and banks, wired as in bj_buffer_manager
  logic [NUM_BANKS-1:0][LANE_W-1:0] bank_lane;

  bj_bm_wheel u_wheel (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .lane_o(bank_lane)
  );

  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_wr_gnt;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_rd_gnt;
  logic [NUM_BANKS-1:0][NumLanes-1:0] bank_disc_gnt;
  logic [NUM_BANKS-1:0][NUM_STREAMS-1:0] bank_rsp_mask;
  logic [NUM_BANKS-1:0] bank_ret_valid;
  logic [NUM_BANKS-1:0][LaneW-1:0] bank_ret_lane;
  bj_cell_row_t [NUM_BANKS-1:0] bank_row;
  logic [NUM_BANKS-1:0] free_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] free_row;
  logic [NUM_BANKS-1:0] credit_valid;
  bj_stream_t [NUM_BANKS-1:0] credit_stream;
  bj_class_t [NUM_BANKS-1:0] credit_aclass;
  logic [NUM_BANKS-1:0] avail_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] avail_row;
  logic [NUM_BANKS-1:0][ROW_W:0] bank_free_count;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bj_bm_bank #(
        .BANK     (b),
        .NUM_LANES(NumLanes)
    ) u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .lane_i         (bank_lane[b]),
        .wr_valid_i     (wr_valid_i),
        .wr_req_i       (wr_req),
        .wr_gnt_o       (bank_wr_gnt[b]),
        .rd_valid_i     (rd_valid_i),
        .rd_req_i       (rd_req),
        .rd_same_i      (rd_same),
        .rd_gnt_o       (bank_rd_gnt[b]),
        .disc_valid_i   (disc_valid_i),
        .disc_cell_i    (disc_cell_i),
        .disc_read_i    (disc_read_i),
        .disc_stream_i  (disc_stream),
        .disc_aclass_i  (disc_aclass),
        .disc_gnt_o     (bank_disc_gnt[b]),
        .rsp_mask_o     (bank_rsp_mask[b]),
        .ret_valid_o    (bank_ret_valid[b]),
        .ret_lane_o     (bank_ret_lane[b]),
        .row_o          (bank_row[b]),
        .free_valid_o   (free_valid[b]),
        .free_row_o     (free_row[b]),
        .credit_valid_o (credit_valid[b]),
        .credit_stream_o(credit_stream[b]),
        .credit_aclass_o(credit_aclass[b]),
        .avail_valid_o  (avail_valid[b]),
        .avail_row_o    (avail_row[b]),
        .avail_ready_i  (avail_ready_i[b]),
        .free_count_o   (bank_free_count[b])
    );
  end

  logic [NUM_STREAMS-1:0] wr_ready;
  logic [NUM_STREAMS-1:0] rd_ready;
  logic [NumLanes-1:0] disc_gnt;

  always_comb begin
    wr_ready = '0;
    rd_ready = '0;
    disc_gnt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      wr_ready = wr_ready | bank_wr_gnt[b];
      rd_ready = rd_ready | bank_rd_gnt[b];
      disc_gnt = disc_gnt | bank_disc_gnt[b];
    end
  end

  // Cell map
  state_e state_d[NUM_CELLS];
  state_e state_q[NUM_CELLS];
  logic [OwnerW-1:0] owner_d[NUM_CELLS];
  logic [OwnerW-1:0] owner_q[NUM_CELLS];
  logic [1:0] fanout_d[NUM_CELLS];
  logic [1:0] left_d[NUM_CELLS];
  logic [1:0] left_q[NUM_CELLS];

  // Ops granted in each bank, seen at the ports, and the same ops one and two
  // cycles later in stage 1 and stage 2. The free of a cell is due in stage 2.
  logic [NUM_BANKS-1:0][1:0] grant_kind;
  logic [NUM_BANKS-1:0][ROW_W-1:0] grant_row;
  logic [NUM_BANKS-1:0][ReadersW-1:0] grant_readers;
  logic [NUM_BANKS-1:0] grant_last;
  logic [NUM_BANKS-1:0] grant_unused;
  logic [NUM_BANKS-1:0] unused1_q, unused2_q;
  logic [NUM_BANKS-1:0] grant_ok;
  logic [NUM_BANKS-1:0][1:0] kind1_q, kind2_q;
  logic [NUM_BANKS-1:0][ROW_W-1:0] row1_q, row2_q;
  logic [NUM_BANKS-1:0][ReadersW-1:0] readers1_q, readers2_q;
  logic [NUM_BANKS-1:0] last1_q, last2_q;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int ops;
      bj_cell_t read_cell;
      grant_kind[b] = OpNone;
      grant_row[b] = '0;
      grant_readers[b] = '0;
      grant_ok[b] = 1'b1;
      grant_unused[b] = 1'b0;
      read_cell = '0;
      ops = 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (wr_ready[s] && 32'(wr_addr_i[s][BANK_W-1:0]) == b) begin
          grant_kind[b] = OpWrite;
          grant_row[b] = wr_addr_i[s][CELL_W-1:BANK_W];
          grant_unused[b] = wr_unused_i[s];
          ops++;
        end
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (disc_gnt[l] && 32'(disc_cell_i[l][BANK_W-1:0]) == b) begin
          grant_kind[b] = OpDisc;
          grant_row[b] = disc_cell_i[l][CELL_W-1:BANK_W];
          ops++;
        end
      end
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (rd_ready[s] && 32'(rd_addr_i[s][BANK_W-1:0]) == b) begin
          if (grant_readers[b] == '0) begin
            read_cell = rd_addr_i[s];
            ops++;
          end else if (rd_addr_i[s] != read_cell) begin
            grant_ok[b] = 1'b0;
          end
          grant_kind[b] = OpRead;
          grant_row[b] = rd_addr_i[s][CELL_W-1:BANK_W];
          grant_readers[b] += 1'b1;
        end
      end
      if (ops > 1) grant_ok[b] = 1'b0;
      grant_last[b] = grant_kind[b] == OpRead &&
          32'(left_q[{grant_row[b], BANK_W'(b)}]) == 32'(grant_readers[b]);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CELLS; c++) begin
      state_d[c] = state_q[c];
      owner_d[c] = owner_q[c];
      fanout_d[c] = fanout_q[c];
      left_d[c] = left_q[c];
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (free_valid[b]) state_d[{free_row[b], BANK_W'(b)}] = CELL_FREE;
    end

    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (take_i[s]) begin
        state_d[take_cell_i[s]] = CELL_HELD;
        owner_d[take_cell_i[s]] = OwnerW'(s);
      end
      if (wr_valid_i[s] && wr_ready[s]) begin
        state_d[wr_addr_i[s]] = wr_unused_i[s] ? CELL_FREEING : CELL_WRITTEN;
      end
    end

    // Commit stores or discards every written cell of the stream
    for (int c = 0; c < NUM_CELLS; c++) begin
      if (state_q[c] == CELL_WRITTEN && decide_i[owner_q[c]]) begin
        if (discard_i[owner_q[c]]) begin
          state_d[c] = CELL_DISC;
        end else begin
          state_d[c] = CELL_STORED;
          fanout_d[c] = fanout_i[owner_q[c]];
          left_d[c] = fanout_i[owner_q[c]];
        end
      end
    end

    for (int b = 0; b < NUM_BANKS; b++) begin
      if (grant_kind[b] == OpRead) begin
        left_d[{grant_row[b], BANK_W'(b)}] =
            left_q[{grant_row[b], BANK_W'(b)}] - 2'(grant_readers[b]);
        if (grant_last[b]) state_d[{grant_row[b], BANK_W'(b)}] = CELL_LAST;
      end
      if (grant_kind[b] == OpDisc) state_d[{grant_row[b], BANK_W'(b)}] = CELL_FREEING;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        state_q[c] <= CELL_FREE;
        owner_q[c] <= '0;
        fanout_q[c] <= '0;
        left_q[c] <= '0;
      end
      kind1_q <= '0;
      row1_q <= '0;
      readers1_q <= '0;
      last1_q <= '0;
      unused1_q <= '0;
      unused2_q <= '0;
      kind2_q <= '0;
      row2_q <= '0;
      readers2_q <= '0;
      last2_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        state_q[c] <= state_d[c];
        owner_q[c] <= owner_d[c];
        fanout_q[c] <= fanout_d[c];
        left_q[c] <= left_d[c];
      end
      kind1_q <= grant_kind;
      row1_q <= grant_row;
      readers1_q <= grant_readers;
      last1_q <= grant_last;
      unused1_q <= grant_unused;
      unused2_q <= unused1_q;
      kind2_q <= kind1_q;
      row2_q <= row1_q;
      readers2_q <= readers1_q;
      last2_q <= last1_q;
    end
  end

  // Contexts take free cells and write their own, commit decides with a
  // fanout of 1 to 3, readers and discard lanes name cells in their state,
  // and no cell gets more readers than it has reads left
  always_comb begin
    assume (rst_ni == started_q);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (take_i[s]) assume (state_q[take_cell_i[s]] == CELL_FREE);
      for (int t = s + 1; t < NUM_STREAMS; t++) begin
        if (take_i[s] && take_i[t]) assume (take_cell_i[s] != take_cell_i[t]);
      end
      if (wr_valid_i[s]) begin
        assume (state_q[wr_addr_i[s]] == CELL_HELD);
        assume (32'(owner_q[wr_addr_i[s]]) == s);
      end
      if (decide_i[s] && !discard_i[s]) assume (fanout_i[s] != '0);
      if (rd_valid_i[s]) assume (state_q[rd_addr_i[s]] == CELL_STORED);
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      int askers;
      askers = 0;
      for (int s = 0; s < NUM_STREAMS; s++) begin
        if (rd_valid_i[s] && 32'(rd_addr_i[s]) == c) askers++;
      end
      assume (askers <= 32'(left_q[c]));
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (disc_valid_i[l]) assume (state_q[disc_cell_i[l]] == CELL_DISC);
      for (int m = l + 1; m < NumLanes; m++) begin
        if (disc_valid_i[l] && disc_valid_i[m]) assume (disc_cell_i[l] != disc_cell_i[m]);
      end
    end
  end

  // Bank invariants. Stage 1 and stage 2 of every bank hold the ops the
  // ports granted, the count an op sees in stage 2 is the RAM content, and
  // the count of a stored cell plus its reads in flight and its reads left
  // make up its fanout. Frees in flight are exactly the cells in LAST or
  // FREEING.
  logic [NUM_BANKS-1:0] bank_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_inv
    logic [BANK_ROWS-1:0][READ_COUNT_W-1:0] count;

    always_comb begin
      for (int r = 0; r < BANK_ROWS; r++) count[r] = g_bank[b].u_bank.u_read_count.u_ram.g_flops.mem[r];
      bank_ok[b] = 1'b1;

      // Pipeline registers against the ops granted
      if (2'(g_bank[b].u_bank.op_q) != kind1_q[b]) bank_ok[b] = 1'b0;
      if (2'(g_bank[b].u_bank.op2_q) != kind2_q[b]) bank_ok[b] = 1'b0;
      if (kind1_q[b] != OpNone && g_bank[b].u_bank.row_q != row1_q[b]) bank_ok[b] = 1'b0;
      if (kind2_q[b] != OpNone && g_bank[b].u_bank.row2_q != row2_q[b]) bank_ok[b] = 1'b0;
      if (kind1_q[b] == OpRead) begin
        if (32'(g_bank[b].u_bank.reads_q) != 32'(readers1_q[b])) bank_ok[b] = 1'b0;
        if (32'(g_bank[b].u_bank.fanout_q) != 32'(fanout_q[{row1_q[b], BANK_W'(b)}])) bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_bank.u_read_count.read_q != (kind2_q[b] == OpRead)) bank_ok[b] = 1'b0;
      if (kind1_q[b] == OpWrite && g_bank[b].u_bank.unused_q != unused1_q[b]) bank_ok[b] = 1'b0;
      if (kind2_q[b] == OpWrite && g_bank[b].u_bank.unused2_q != unused2_q[b]) bank_ok[b] = 1'b0;
      if (g_bank[b].u_bank.u_read_count.clear_q != (kind2_q[b] == OpWrite && !unused2_q[b])) begin
        bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_bank.u_read_count.row_q != g_bank[b].u_bank.row2_q) bank_ok[b] = 1'b0;
      if (kind2_q[b] == OpRead) begin
        if (32'(g_bank[b].u_bank.u_read_count.reads_q) != 32'(readers2_q[b])) bank_ok[b] = 1'b0;
        if (32'(g_bank[b].u_bank.u_read_count.fanout_q) != 32'(fanout_q[{row2_q[b], BANK_W'(b)}])) begin
          bank_ok[b] = 1'b0;
        end
      end

      // Count RAM, its forward register and the stage 2 read
      if (g_bank[b].u_bank.u_read_count.fwd_valid_q &&
          count[g_bank[b].u_bank.u_read_count.fwd_row_q] != g_bank[b].u_bank.u_read_count.fwd_count_q) begin
        bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_bank.u_read_count.read_q &&
          !(g_bank[b].u_bank.u_read_count.fwd_valid_q &&
            g_bank[b].u_bank.u_read_count.fwd_row_q == g_bank[b].u_bank.u_read_count.row_q) &&
          g_bank[b].u_bank.u_read_count.u_ram.g_flops.rdata_q != count[g_bank[b].u_bank.u_read_count.row_q]) begin
        bank_ok[b] = 1'b0;
      end

      // Ops in flight against the cell map
      if (kind1_q[b] == OpRead && !(state_q[{row1_q[b], BANK_W'(b)}] inside {CELL_STORED, CELL_LAST})) begin
        bank_ok[b] = 1'b0;
      end
      if (kind2_q[b] == OpRead && !(state_q[{row2_q[b], BANK_W'(b)}] inside {CELL_STORED, CELL_LAST})) begin
        bank_ok[b] = 1'b0;
      end
      if (kind1_q[b] == OpRead && readers1_q[b] == '0) bank_ok[b] = 1'b0;
      if (kind2_q[b] == OpRead && readers2_q[b] == '0) bank_ok[b] = 1'b0;
      if (last1_q[b] && kind1_q[b] != OpRead) bank_ok[b] = 1'b0;
      if (last2_q[b] && kind2_q[b] != OpRead) bank_ok[b] = 1'b0;
      if (unused1_q[b] && kind1_q[b] != OpWrite) bank_ok[b] = 1'b0;
      if (unused2_q[b] && kind2_q[b] != OpWrite) bank_ok[b] = 1'b0;

      for (int r = 0; r < BANK_ROWS; r++) begin
        logic in1, in2, fresh, drop1, drop2;
        logic [ReadersW:0] flight;
        logic [ReadersW:0] total;
        logic [1:0] freeing;
        in1 = kind1_q[b] != OpNone && 32'(row1_q[b]) == r;
        in2 = kind2_q[b] != OpNone && 32'(row2_q[b]) == r;
        drop1 = in1 && kind1_q[b] == OpWrite && unused1_q[b];
        drop2 = in2 && kind2_q[b] == OpWrite && unused2_q[b];
        fresh = (in1 && kind1_q[b] == OpWrite && !unused1_q[b]) ||
            (in2 && kind2_q[b] == OpWrite && !unused2_q[b]);
        flight = '0;
        if (in1 && kind1_q[b] == OpRead) flight += (ReadersW + 1)'(readers1_q[b]);
        if (in2 && kind2_q[b] == OpRead) flight += (ReadersW + 1)'(readers2_q[b]);
        total = flight + (ReadersW + 1)'(left_q[{ROW_W'(r), BANK_W'(b)}]) +
            (fresh ? '0 : (ReadersW + 1)'(count[r]));
        freeing = 2'(in1 && (last1_q[b] || kind1_q[b] == OpDisc) || drop1) +
            2'(in2 && (last2_q[b] || kind2_q[b] == OpDisc) || drop2);

        case (state_q[{ROW_W'(r), BANK_W'(b)}])
          CELL_WRITTEN: begin
            if (!fresh && count[r] != '0) bank_ok[b] = 1'b0;
            if (freeing != '0) bank_ok[b] = 1'b0;
          end
          CELL_STORED: begin
            if (32'(total) != 32'(fanout_q[{ROW_W'(r), BANK_W'(b)}])) bank_ok[b] = 1'b0;
            if (left_q[{ROW_W'(r), BANK_W'(b)}] == '0) bank_ok[b] = 1'b0;
            if (freeing != '0) bank_ok[b] = 1'b0;
          end
          CELL_LAST: begin
            if (32'(total) != 32'(fanout_q[{ROW_W'(r), BANK_W'(b)}])) bank_ok[b] = 1'b0;
            if (left_q[{ROW_W'(r), BANK_W'(b)}] != '0) bank_ok[b] = 1'b0;
            if (freeing != 2'd1) bank_ok[b] = 1'b0;
            if (in1 && kind1_q[b] == OpRead && !last1_q[b]) bank_ok[b] = 1'b0;
          end
          CELL_FREEING: begin
            if (freeing != 2'd1) bank_ok[b] = 1'b0;
            if (!(in1 && kind1_q[b] == OpDisc) && !(in2 && kind2_q[b] == OpDisc) && !drop1 && !drop2) begin
              bank_ok[b] = 1'b0;
            end
          end
          CELL_FREE, CELL_HELD, CELL_DISC: begin
            if (freeing != '0) bank_ok[b] = 1'b0;
          end
          default: bank_ok[b] = 1'b0;
        endcase
      end
    end
  end

  // Frees. All checks form one property, so each strengthens the others in
  // the proof.
  logic owner_ok;

  always_comb begin
    owner_ok = bank_ok == '1 && grant_ok == '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (free_valid[b] != (kind2_q[b] == OpDisc || last2_q[b] || (kind2_q[b] == OpWrite && unused2_q[b]))) begin
        owner_ok = 1'b0;
      end
      if (free_valid[b] && free_row[b] != row2_q[b]) owner_ok = 1'b0;
      if (free_valid[b] && !(state_q[{free_row[b], BANK_W'(b)}] inside {CELL_LAST, CELL_FREEING})) begin
        owner_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) assert (owner_ok);
  end

  logic unused;
  assign unused = ^{bank_rsp_mask, bank_ret_valid, bank_ret_lane, bank_row, credit_valid,
                    credit_stream, credit_aclass, avail_valid, avail_row, bank_free_count};

endmodule
