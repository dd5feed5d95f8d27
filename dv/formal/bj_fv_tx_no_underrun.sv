// Formal harness of one transmit side (bj_tx_reader and bj_tx_fetch) with
// BJ_FORMAL, fed by a model of the bank wheel and drained at 25 Gb/s. One
// frame of free length and head bank starts at a free cycle with its staged
// rows in place. Reads are granted only at the visits of the port's read lane
// to their bank, rows come back RD_LAT cycles later, and the MAC takes a beat
// whenever its 25 Gb/s credit allows. Once the first beat is taken, a beat must
// be ready at every later slot until the last one.

module bj_fv_tx_no_underrun
  import bj_pkg::*;
#(
    parameter int STAGE_LESS = 0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      stage_valid_i,
    input bj_cell_t                  stage_addr_i,
    input logic [TX_STAGE_TAG_W-1:0] stage_tag_i,
    // Frame shape and MAC phase, taken in the reset cycle
    input logic [BANK_W-1:0]         head_bank_i,
    input logic [FRAME_CELLS_W-1:0]  cells_i,
    input logic [CELL_COUNT_W-1:0]   last_count_i,
    input logic [17:0]               acc_i
);

  localparam int TagW = TX_STAGE_TAG_W;
  localparam int Port = 0;
  localparam int Lane = LANE_READ0 + Port;
  localparam int MaxCells = NUM_CELLS;
  localparam int BitsPerCycle = 78125;
  localparam int BeatBits = 128000;
  localparam int AccW = 18;
  localparam int Staged = TX_STAGE_25G - STAGE_LESS;

  // Frame shape, free but fixed
  logic [BANK_W-1:0] head_bank_q;
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [CELL_COUNT_W-1:0] last_count_q;
  logic [AccW-1:0] acc_q;

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  always_ff @(posedge clk_i) begin
    if (!started_q) begin
      head_bank_q  <= head_bank_i;
      cells_q      <= cells_i;
      last_count_q <= last_count_i;
    end
  end

  always_comb begin
    if (!started_q) begin
      assume (cells_i != '0 && 32'(cells_i) <= MaxCells);
      assume (last_count_i != '0 && 32'(last_count_i) <= CELL_OCTETS);
      assume (32'(acc_i) < BeatBits);
    end
  end

  // Cell k sits in bank head + k, row k / 8
  function automatic bj_cell_t addr_of(input logic [BANK_W-1:0] head, input logic [7:0] k);
    logic [CELL_W-1:0] a;
    a[BANK_W-1:0] = head + k[BANK_W-1:0];
    a[CELL_W-1:BANK_W] = k[BANK_W+:ROW_W];
    return bj_cell_t'(a);
  endfunction

  function automatic logic [7:0] index_of(input logic [BANK_W-1:0] head, input bj_cell_t addr);
    logic [BANK_W-1:0] step;
    step = addr[BANK_W-1:0] - head;
    return {(8 - CELL_W)'(0), addr[CELL_W-1:BANK_W], step};
  endfunction

  function automatic bj_cell_row_t row_of(input logic [BANK_W-1:0] head, input logic [7:0] k,
                                          input logic [7:0] cells,
                                          input logic [CELL_COUNT_W-1:0] last_count);
    bj_cell_row_t row;
    row = '0;
    row.next1 = addr_of(head, k + 8'd1);
    row.next2 = addr_of(head, k + 8'd2);
    row.first = k == 8'd0;
    row.last = k + 8'd1 == cells;
    row.count = row.last ? last_count : CELL_COUNT_W'(CELL_OCTETS);
    return row;
  endfunction

  // Wheel
  logic [WHEEL_W-1:0] wheel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) wheel_q <= '0;
    else wheel_q <= wheel_q == WHEEL_W'(WHEEL_LEN - 1) ? '0 : wheel_q + 1'b1;
  end

  // Frame start, once
  logic begun_q;
  logic start;
  bj_desc_t start_desc;
  logic [FRAME_CELLS_W-1:0] first;
  bj_cell_t next1;
  bj_cell_t next2;

  assign start = start_i && !begun_q && rst_ni;
  assign next1 = addr_of(head_bank_q, first);
  assign next2 = addr_of(head_bank_q, first + 8'd1);
  assign first = 32'(cells_q) < Staged ? cells_q : FRAME_CELLS_W'(Staged);

  always_comb begin
    start_desc = '0;
    start_desc.head = addr_of(head_bank_q, 8'd0);
    start_desc.second = addr_of(head_bank_q, 8'd1);
    start_desc.cells = cells_q;
    start_desc.fanout = FANOUT_W'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      begun_q <= 1'b0;
    end else if (start) begin
      begun_q <= 1'b1;
    end
  end

  // Bank reads at the lane's visits only
  logic rd_valid;
  logic rd_ready;
  bj_rd_req_t rd_req;
  logic [RD_LAT-1:0] pipe_valid_q;
  bj_cell_t [RD_LAT-1:0] pipe_addr_q;
  logic rd_rsp_valid;
  bj_cell_row_t rd_rsp_row;
  bj_rd_req_t stage_req;

  assign rd_ready = rd_valid && wheel_lane(wheel_q, int'(rd_req.addr[BANK_W-1:0])) == LANE_W'(Lane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      pipe_addr_q  <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[RD_LAT-2:0], rd_valid && rd_ready};
      pipe_addr_q  <= {pipe_addr_q[RD_LAT-2:0], rd_req.addr};
    end
  end

  assign rd_rsp_valid = pipe_valid_q[RD_LAT-1];
  assign rd_rsp_row = row_of(head_bank_q, index_of(head_bank_q, pipe_addr_q[RD_LAT-1]), cells_q,
                             last_count_q);

  // Other staging reads of the side share its request flop
  always_comb begin
    stage_req = '0;
    stage_req.addr = stage_addr_i;
  end

  // Staged rows, one cycle from the staging RAM
  logic stage_fetch;
  logic [TagW-1:0] stage_fetch_tag;
  logic [TX_CELL_IDX_W-1:0] stage_index_q;
  logic unused_fetch;
  bj_cell_row_t stage_row;

  always_ff @(posedge clk_i) stage_index_q <= stage_fetch_tag[TX_CELL_IDX_W-1:0];
  assign stage_row = row_of(head_bank_q, 8'(stage_index_q), cells_q, last_count_q);

  // MAC at 25 Gb/s
  logic slot;
  logic [AccW-1:0] acc_sum;
  logic beat_valid;
  bj_beat_t beat;
  logic beat_first;
  logic in_frame_q;

  assign acc_sum = acc_q + AccW'(BitsPerCycle);
  assign slot = acc_sum >= AccW'(BeatBits);

  always_ff @(posedge clk_i) begin
    if (!started_q) acc_q <= acc_i;
    else acc_q <= slot ? acc_sum - AccW'(BeatBits) : acc_sum;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_frame_q <= 1'b0;
    else if (beat_valid && slot) in_frame_q <= !beat.last;
  end

  logic cell_valid;
  logic cell_ready;
  bj_cell_row_t cell_row;

  bj_tx_reader u_reader (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .start_i          (start),
      .start_desc_i     (start_desc),
      .start_first_i    (first),
      .start_next1_i    (next1),
      .start_next2_i    (next2),
      .stage_valid_i    (stage_valid_i),
      .stage_ready_o    (),
      .stage_req_i      (stage_req),
      .stage_tag_i      (stage_tag_i),
      .stage_rsp_valid_o(),
      .stage_rsp_tag_o  (),
      .stage_rsp_row_o  (),
      .rd_valid_o       (rd_valid),
      .rd_ready_i       (rd_ready),
      .rd_req_o         (rd_req),
      .rd_rsp_valid_i   (rd_rsp_valid),
      .rd_rsp_row_i     (rd_rsp_row),
      .yield_valid_i    (1'b0),
      .yield_bank_i     ('0),
      .frame_valid_o    (),
      .frame_bank_o     (),
      .cell_valid_o     (cell_valid),
      .cell_ready_i     (cell_ready),
      .cell_row_o       (cell_row)
  );

  bj_tx_fetch u_fetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (start),
      .start_class_i('0),
      .start_entry_i(1'b0),
      .start_cells_i(cells_q),
      .start_staged_i(first),
      .stage_valid_o(stage_fetch),
      .stage_tag_o  (stage_fetch_tag),
      .stage_done_o (unused_fetch),
      .stage_grant_i(stage_fetch),
      .stage_row_i  (stage_row),
      .cell_valid_i (cell_valid),
      .cell_ready_o (cell_ready),
      .cell_row_i   (cell_row),
      .beat_valid_o (beat_valid),
      .beat_ready_i (slot),
      .beat_o       (beat),
      .beat_first_o (beat_first),
      .need_peek_i  (1'b0),
      .beat_peek_o  (),
      .head_ts_o    (),
      .head_err_o   ()
  );

  // Inside a frame every slot finds a beat
  always_comb begin
    if (rst_ni && in_frame_q && slot) assert (beat_valid);
  end

  // The frame ends
  always_comb begin
    if (rst_ni) cover (in_frame_q && beat_valid && slot && beat.last && 32'(cells_q) > Staged + 2);
  end

endmodule
