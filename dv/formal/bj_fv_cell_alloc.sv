// Cell ownership on the allocation side: the eight bank free lists and the
// allocator at 32 cells. We keep the place of every cell in a map (in its
// bank's free list, in a pre-allocation FIFO, or out with a context or a
// frame) and show that a cell is only ever handed on from where the map puts
// it. The frees come in from the harness, only for cells that are out, which
// the cell_free job proves of the banks.

module bj_fv_cell_alloc
  import bj_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [  NUM_BANKS-1:0]               push_i,
    input logic [  NUM_BANKS-1:0][   ROW_W-1:0] push_row_i,
    input logic [NUM_STREAMS-1:0]               entitled_i,
    input logic [NUM_STREAMS-1:0]               alloc_ready_i
);

  localparam int PreCntW = $clog2(PREALLOC_DEPTH + 1);

  typedef enum logic [1:0] {
    CELL_BANK = 2'd0,
    CELL_FIFO = 2'd1,
    CELL_OUT  = 2'd2
  } place_e;

  logic [NUM_BANKS-1:0] avail_valid;
  logic [NUM_BANKS-1:0][ROW_W-1:0] avail_row;
  logic [NUM_BANKS-1:0] avail_ready;
  logic [NUM_BANKS-1:0][ROW_W:0] bank_count;
  logic [NUM_STREAMS-1:0] alloc_valid;
  bj_cell_t [NUM_STREAMS-1:0] alloc_cell;
  logic [NUM_STREAMS-1:0][PreCntW-1:0] pre_count;
  logic [NUM_STREAMS-1:0] fill;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    bj_bm_free_list u_free_list (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push_i[b]),
        .push_row_i (push_row_i[b]),
        .out_valid_o(avail_valid[b]),
        .out_row_o  (avail_row[b]),
        .out_ready_i(avail_ready[b]),
        .count_o    (bank_count[b])
    );
  end

  bj_bm_allocator u_allocator (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .avail_valid_i(avail_valid),
      .avail_row_i  (avail_row),
      .avail_ready_o(avail_ready),
      .entitled_i   (entitled_i),
      .alloc_valid_o(alloc_valid),
      .alloc_cell_o (alloc_cell),
      .alloc_ready_i(alloc_ready_i),
      .pre_count_o  (pre_count),
      .fill_o       (fill)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Place of every cell
  place_e [NUM_CELLS-1:0] place_d, place_q;
  logic [NUM_STREAMS-1:0] pop;

  always_comb begin
    place_d = place_q;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (push_i[b]) place_d[{push_row_i[b], BANK_W'(b)}] = CELL_BANK;
      if (avail_valid[b] && avail_ready[b]) place_d[{avail_row[b], BANK_W'(b)}] = CELL_FIFO;
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      pop[s] = alloc_valid[s] && alloc_ready_i[s];
      if (pop[s]) place_d[alloc_cell[s]] = CELL_OUT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) place_q <= '{default: CELL_BANK};
    else place_q <= place_d;
  end

  // Frees only of cells that are out
  always_comb begin
    assume (rst_ni == started_q);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (push_i[b]) assume (place_q[{push_row_i[b], BANK_W'(b)}] == CELL_OUT);
    end
  end

  // Where the units keep the cells. Every entry of a free list or a
  // pre-allocation FIFO must hold a cell the map puts there, no two entries
  // may hold the same cell, and every such cell must sit in an entry. These
  // make the property inductive. We compare entries pairwise rather than
  // count them, because counting cells makes the solver do pigeonhole
  // proofs.
  localparam int SkidDepth = 4;
  localparam int ListEntries = 2 * BANK_ROWS + 1 + SkidDepth;
  localparam int FifoEntries = NUM_STREAMS * PREALLOC_DEPTH;

  logic [NUM_BANKS-1:0] bank_ok;
  logic fifo_ok;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_inv
    logic [ListEntries-1:0] valid;
    logic [ListEntries-1:0][ROW_W-1:0] row;

    always_comb begin
      // Rows never handed out, freed rows in the RAM, the row being
      // fetched and the skid buffer
      for (int r = 0; r < BANK_ROWS; r++) begin
        valid[r] = 32'(g_bank[b].u_free_list.bump_q) <= r;
        row[r] = ROW_W'(r);
      end
      for (int i = 0; i < BANK_ROWS; i++) begin
        valid[BANK_ROWS+i] = 32'(g_bank[b].u_free_list.ram_cnt_q) > i;
        row[BANK_ROWS+i] =
            g_bank[b].u_free_list.u_ram.g_flops.mem[ROW_W'(32'(g_bank[b].u_free_list.rd_ptr_q) + i)];
      end
      valid[2*BANK_ROWS] = g_bank[b].u_free_list.fetch_q;
      row[2*BANK_ROWS] = g_bank[b].u_free_list.from_bump_q ? g_bank[b].u_free_list.bump_row_q :
          g_bank[b].u_free_list.u_ram.g_flops.rdata_q;
      for (int i = 0; i < SkidDepth; i++) begin
        valid[2*BANK_ROWS+1+i] = 32'(g_bank[b].u_free_list.u_skid.count_q) > i;
        row[2*BANK_ROWS+1+i] =
            g_bank[b].u_free_list.u_skid.slot_q[2'(32'(g_bank[b].u_free_list.u_skid.rd_ptr_q) + i)];
      end

      bank_ok[b] = 1'b1;
      for (int i = 0; i < ListEntries; i++) begin
        if (valid[i] && place_q[{row[i], BANK_W'(b)}] != CELL_BANK) bank_ok[b] = 1'b0;
        for (int j = i + 1; j < ListEntries; j++) begin
          if (valid[i] && valid[j] && row[i] == row[j]) bank_ok[b] = 1'b0;
        end
      end
      for (int r = 0; r < BANK_ROWS; r++) begin
        logic found;
        found = 1'b0;
        for (int i = 0; i < ListEntries; i++) begin
          if (valid[i] && 32'(row[i]) == r) found = 1'b1;
        end
        if (place_q[{ROW_W'(r), BANK_W'(b)}] == CELL_BANK && !found) bank_ok[b] = 1'b0;
      end

      // Pointers and counts of the free list
      if (32'(g_bank[b].u_free_list.bump_q) > BANK_ROWS) bank_ok[b] = 1'b0;
      if (32'(g_bank[b].u_free_list.ram_cnt_q) > BANK_ROWS) bank_ok[b] = 1'b0;
      if (32'(g_bank[b].u_free_list.u_skid.count_q) + 32'(g_bank[b].u_free_list.fetch_q) > SkidDepth) begin
        bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_free_list.wr_ptr_q !=
          ROW_W'(32'(g_bank[b].u_free_list.rd_ptr_q) + 32'(g_bank[b].u_free_list.ram_cnt_q))) begin
        bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_free_list.u_skid.wr_ptr_q !=
          2'(32'(g_bank[b].u_free_list.u_skid.rd_ptr_q) + 32'(g_bank[b].u_free_list.u_skid.count_q))) begin
        bank_ok[b] = 1'b0;
      end
      if (g_bank[b].u_free_list.fetch_q && g_bank[b].u_free_list.from_bump_q &&
          32'(g_bank[b].u_free_list.bump_row_q) + 1 != 32'(g_bank[b].u_free_list.bump_q)) begin
        bank_ok[b] = 1'b0;
      end
    end
  end

  logic [FifoEntries-1:0] fifo_valid;
  bj_cell_t [FifoEntries-1:0] fifo_cell;
  logic [NUM_STREAMS-1:0] fifo_ptr_ok;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_fifo_inv
    always_comb begin
      for (int i = 0; i < PREALLOC_DEPTH; i++) begin
        fifo_valid[s*PREALLOC_DEPTH+i] = 32'(u_allocator.g_stream[s].u_prealloc.count_q) > i;
        fifo_cell[s*PREALLOC_DEPTH+i] = u_allocator.g_stream[s].u_prealloc.slot_q[
            2'(32'(u_allocator.g_stream[s].u_prealloc.rd_ptr_q) + i)];
      end
      fifo_ptr_ok[s] = 32'(pre_count[s]) <= PREALLOC_DEPTH &&
          u_allocator.g_stream[s].u_prealloc.wr_ptr_q ==
          2'(32'(u_allocator.g_stream[s].u_prealloc.rd_ptr_q) + 32'(pre_count[s]));
    end
  end

  always_comb begin
    fifo_ok = fifo_ptr_ok == '1;
    for (int i = 0; i < FifoEntries; i++) begin
      if (fifo_valid[i] && place_q[fifo_cell[i]] != CELL_FIFO) fifo_ok = 1'b0;
      for (int j = i + 1; j < FifoEntries; j++) begin
        if (fifo_valid[i] && fifo_valid[j] && fifo_cell[i] == fifo_cell[j]) fifo_ok = 1'b0;
      end
    end
    for (int c = 0; c < NUM_CELLS; c++) begin
      logic found;
      found = 1'b0;
      for (int i = 0; i < FifoEntries; i++) begin
        if (fifo_valid[i] && 32'(fifo_cell[i]) == c) found = 1'b1;
      end
      if (place_q[c] == CELL_FIFO && !found) fifo_ok = 1'b0;
    end
  end

  // Hand-offs. All checks form one property, so each strengthens the others
  // in the proof.
  logic owner_ok;

  always_comb begin
    owner_ok = bank_ok == '1 && fifo_ok;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (avail_valid[b] && avail_ready[b] && place_q[{avail_row[b], BANK_W'(b)}] != CELL_BANK) begin
        owner_ok = 1'b0;
      end
    end
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (pop[s] && place_q[alloc_cell[s]] != CELL_FIFO) owner_ok = 1'b0;
      for (int t = s + 1; t < NUM_STREAMS; t++) begin
        if (pop[s] && pop[t] && alloc_cell[s] == alloc_cell[t]) owner_ok = 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_ni) assert (owner_ok);
  end

  logic unused;
  assign unused = ^{fill, bank_count};

endmodule
