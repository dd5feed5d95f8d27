// Formal harness of the staging block (bj_tx_stage) with BJ_FORMAL (2
// classes). The readers answer every staging read exactly once, in any order
// and after any delay, and each side fetches the rows of a started frame at
// times of its own choosing. The speed, and with it the staging depth, is
// fixed after reset. No row write reaches an entry while a side is still
// fetching it, so the rows a fetch reads are those written before the start.

module bj_fv_tx_stage
  import bj_pkg::*;
#(
    localparam int TagW = TX_STAGE_TAG_W,
    localparam int IdxW = TX_CELL_IDX_W
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                init_done_i,
    input bj_speed_e                           speed_i,
    input logic         [NUM_CLASSES-1:0]      preempt_i,
    input logic         [NUM_CLASSES-1:0]      head_valid_i,
    input bj_desc_t     [NUM_CLASSES-1:0]      head_desc_i,
    input logic         [  NUM_SIDES-1:0]      start_i,
    input bj_class_t    [  NUM_SIDES-1:0]      start_class_i,
    input logic         [  NUM_SIDES-1:0]      req_ready_i,
    input logic         [  NUM_SIDES-1:0]      rsp_valid_i,
    input logic         [  NUM_SIDES-1:0]      rsp_pick_i,
    input bj_cell_row_t [  NUM_SIDES-1:0]      rsp_row_i,
    input logic         [  NUM_SIDES-1:0]      fetch_go_i
);

  logic [NUM_CLASSES-1:0] pop;
  logic [NUM_SIDES-1:0] req_valid;
  bj_rd_req_t [NUM_SIDES-1:0] req;
  logic [NUM_SIDES-1:0][TagW-1:0] req_tag;
  logic [NUM_SIDES-1:0] rsp_valid;
  logic [NUM_SIDES-1:0][TagW-1:0] rsp_tag;
  logic [NUM_SIDES-1:0] fetch_valid;
  logic [NUM_SIDES-1:0][TagW-1:0] fetch_tag;
  logic [NUM_SIDES-1:0] fetch_done;
  logic [NUM_SIDES-1:0] fetch_grant;
  bj_cell_row_t [NUM_SIDES-1:0] fetch_row;
  logic [NUM_CLASSES-1:0] staged;
  logic [NUM_CLASSES-1:0] held;
  logic [NUM_CLASSES-1:0] front;
  bj_desc_t [NUM_CLASSES-1:0] front_desc;
  logic [NUM_CLASSES-1:0][FRAME_CELLS_W-1:0] front_staged;
  bj_cell_t [NUM_CLASSES-1:0] front_next1;
  bj_cell_t [NUM_CLASSES-1:0] front_next2;

  bj_tx_stage u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .speed_i      (speed_i),
      .preempt_i    (preempt_i),
      .head_valid_i (head_valid_i),
      .head_desc_i  (head_desc_i),
      .pop_o        (pop),
      .start_i      (start_i),
      .start_class_i(start_class_i),
      .req_valid_o  (req_valid),
      .req_ready_i  (req_ready_i),
      .req_o        (req),
      .req_tag_o    (req_tag),
      .rsp_valid_i  (rsp_valid),
      .rsp_tag_i    (rsp_tag),
      .rsp_row_i    (rsp_row_i),
      .fetch_valid_i(fetch_valid),
      .fetch_tag_i  (fetch_tag),
      .fetch_done_i (fetch_done),
      .fetch_grant_o(fetch_grant),
      .fetch_row_o  (fetch_row),
      .staged_o     (staged),
      .held_o       (held),
      .front_o      (front),
      .front_desc_o (front_desc),
      .front_staged_o(front_staged),
      .front_next1_o(front_next1),
      .front_next2_o(front_next2)
  );

  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb assume (rst_ni == started_q);

  bj_speed_e speed_q;
  always_ff @(posedge clk_i) speed_q <= speed_i;
  always_comb if (rst_ni) assume (speed_i == speed_q);

  // Staging reads in flight, two at most per side
  logic [NUM_SIDES-1:0][1:0] out_valid_q;
  logic [NUM_SIDES-1:0][1:0][TagW-1:0] out_tag_q;
  logic [NUM_SIDES-1:0] req_fire;
  logic [NUM_SIDES-1:0] put;

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_side
    assign req_fire[s] = req_valid[s] && req_ready_i[s];
    assign put[s] = out_valid_q[s][0];
    assign rsp_valid[s] = rsp_valid_i[s] && out_valid_q[s][rsp_pick_i[s]];
    assign rsp_tag[s] = out_tag_q[s][rsp_pick_i[s]];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[s] <= '0;
        out_tag_q[s] <= '0;
      end else begin
        if (rsp_valid[s]) out_valid_q[s][rsp_pick_i[s]] <= 1'b0;
        if (req_fire[s]) begin
          out_valid_q[s][put[s]] <= 1'b1;
          out_tag_q[s][put[s]] <= req_tag[s];
        end
      end
    end
  end

  // Fetches of each side, from the start cycle on
  logic [NUM_SIDES-1:0] fetch_active_q;
  bj_class_t [NUM_SIDES-1:0] fetch_class_q;
  logic [NUM_SIDES-1:0] fetch_entry_q;
  logic [NUM_SIDES-1:0][IdxW-1:0] fetch_cell_q;
  logic [NUM_SIDES-1:0][FRAME_CELLS_W-1:0] fetch_count_q;
  logic [NUM_SIDES-1:0] fetch_on;
  bj_class_t [NUM_SIDES-1:0] fetch_class;
  logic [NUM_SIDES-1:0] fetch_entry;
  logic [NUM_SIDES-1:0][IdxW-1:0] fetch_cell;
  logic [NUM_SIDES-1:0][FRAME_CELLS_W-1:0] fetch_count;
  logic [NUM_SIDES-1:0] start_stored;

  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_fetch
    assign start_stored[s] = start_i[s] && !front_desc[start_class_i[s]].cut;
    assign fetch_on[s] = fetch_active_q[s] || start_stored[s];
    assign fetch_class[s] = fetch_active_q[s] ? fetch_class_q[s] : start_class_i[s];
    assign fetch_entry[s] = fetch_active_q[s] ? fetch_entry_q[s] : front[start_class_i[s]];
    assign fetch_cell[s] = fetch_active_q[s] ? fetch_cell_q[s] : '0;
    assign fetch_count[s] = fetch_active_q[s] ? fetch_count_q[s] : front_staged[start_class_i[s]];
    assign fetch_valid[s] = fetch_on[s] && fetch_go_i[s];
    assign fetch_tag[s] = {fetch_class[s], fetch_entry[s], fetch_cell[s]};
    assign fetch_done[s] = FRAME_CELLS_W'(fetch_cell[s]) + 1'b1 == fetch_count[s];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        fetch_active_q[s] <= 1'b0;
        fetch_class_q[s] <= '0;
        fetch_entry_q[s] <= 1'b0;
        fetch_cell_q[s] <= '0;
        fetch_count_q[s] <= '0;
      end else begin
        fetch_active_q[s] <= fetch_on[s] && !(fetch_valid[s] && fetch_done[s]);
        fetch_class_q[s] <= fetch_class[s];
        fetch_entry_q[s] <= fetch_entry[s];
        fetch_count_q[s] <= fetch_count[s];
        fetch_cell_q[s] <= fetch_valid[s] ? fetch_cell[s] + 1'b1 : fetch_cell[s];
      end
    end
  end

  // Starts as selection makes them: staged, on the class's own side, one
  // class per side, and only once the side has fetched its last frame
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (start_i[s]) begin
          assume (init_done_i && staged[start_class_i[s]]);
          assume (32'(preempt_i[start_class_i[s]]) == s);
          assume (32'(start_class_i[s]) < NUM_CLASSES);
          assume (!fetch_active_q[s]);
        end
      end
      assume (!(start_i[SIDE_EXP] && start_i[SIDE_PRE]
                && start_class_i[SIDE_EXP] == start_class_i[SIDE_PRE]));
    end
  end

  // Rows stay put while a side fetches them
  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        if (fetch_on[s]) begin
          assert (!(u_dut.ram_we && u_dut.write_class == fetch_class[s]
                    && u_dut.write_entry == fetch_entry[s]));
          assert (fetch_grant[s] == fetch_valid[s]);
        end
      end
    end
  end

  // Rows in flight per entry, in the harness or in a side's write FIFO. The
  // invariants below hold in every reachable state and let k-induction close.
  localparam int FifoW = TagW + $bits(bj_cell_row_t);

  logic [NUM_CLASSES-1:0][1:0][2:0] flying;
  logic [NUM_SIDES-1:0][2:0] side_flying;
  logic [NUM_SIDES-1:0][1:0] fifo_count;
  logic [NUM_SIDES-1:0][1:0][TagW-1:0] fifo_tag;

  // Write FIFO contents, oldest first
  for (genvar s = 0; s < NUM_SIDES; s++) begin : g_view
    logic read_ptr;
    assign read_ptr = u_dut.g_write[s].u_write_fifo.rd_ptr_q;
    always_comb begin
      if (rst_ni) begin
        assert (u_dut.g_write[s].u_write_fifo.wr_ptr_q
                == (read_ptr ^ u_dut.g_write[s].u_write_fifo.count_q[0]));
      end
    end
    assign fifo_count[s] = u_dut.g_write[s].u_write_fifo.count_q;
    assign fifo_tag[s][0] = u_dut.g_write[s].u_write_fifo.slot_q[read_ptr][FifoW-1-:TagW];
    assign fifo_tag[s][1] = u_dut.g_write[s].u_write_fifo.slot_q[!read_ptr][FifoW-1-:TagW];
  end

  always_comb begin
    flying = '0;
    side_flying = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
      for (int k = 0; k < 2; k++) begin
        if (out_valid_q[s][k]) begin
          flying[out_tag_q[s][k][TagW-1:IdxW+1]][out_tag_q[s][k][IdxW]] += 3'd1;
          side_flying[s] += 3'd1;
        end
        if (32'(fifo_count[s]) > k) begin
          flying[fifo_tag[s][k][TagW-1:IdxW+1]]
                [fifo_tag[s][k][IdxW]] += 3'd1;
          side_flying[s] += 3'd1;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        assert (3'(u_dut.inflight_q[s]) == side_flying[s]);
        assert (32'(fifo_count[s]) <= 2);
        for (int k = 0; k < 2; k++) begin
          if (out_valid_q[s][k]) assert (32'(out_tag_q[s][k][TagW-1:IdxW+1]) < NUM_CLASSES);
          if (32'(fifo_count[s]) > k) begin
            assert (32'(fifo_tag[s][k][TagW-1:IdxW+1]) < NUM_CLASSES);
          end
        end
        if (fetch_active_q[s]) begin
          assert (32'(fetch_class_q[s]) < NUM_CLASSES);
          assert (u_dut.lock_q[fetch_class_q[s]][fetch_entry_q[s]]);
          assert (!(fetch_active_q[1-s] && fetch_class_q[1-s] == fetch_class_q[s]
                    && fetch_entry_q[1-s] == fetch_entry_q[s]));
          assert (FRAME_CELLS_W'(fetch_cell_q[s]) < fetch_count_q[s]);
          assert (32'(fetch_count_q[s]) <= TX_STAGE_MAX);
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int e = 0; e < 2; e++) begin
          assert (3'(u_dut.issued_q[c][e]) == 3'(u_dut.written_q[c][e]) + flying[c][e]);
          assert (!(u_dut.lock_q[c][e] && u_dut.valid_q[c][e]));
          assert (32'(u_dut.issued_q[c][e]) <= TX_STAGE_MAX);
          if (u_dut.valid_q[c][e]) assert (u_dut.issued_q[c][e] <= u_dut.need[c][e]);
          if (!u_dut.valid_q[c][e]) assert (flying[c][e] == '0);
          if (u_dut.lock_q[c][e]) begin
            assert (fetch_active_q[SIDE_EXP] && fetch_class_q[SIDE_EXP] == CLASS_W'(c)
                    && fetch_entry_q[SIDE_EXP] == 1'(e)
                    || fetch_active_q[SIDE_PRE] && fetch_class_q[SIDE_PRE] == CLASS_W'(c)
                    && fetch_entry_q[SIDE_PRE] == 1'(e));
          end
        end
      end
    end
  end

endmodule
