// Cell ownership in the discard engine (bj_bm_discard, four lanes). Commit
// offers frames of up to six cells whose rows chain by next2, and the harness
// plays the banks: it grants ops freely and returns the row of a read op
// three cycles after its grant. We show that each lane frees the cells of its
// own frame in order, each exactly once, and goes idle only after the last.
// Which cells a frame holds does not matter to the engine, so the harness
// keeps frames by position and needs no map of the cells.

module bj_fv_cell_discard
  import bj_pkg::*;
#(
    localparam int NumLanes = NUM_DISC_LANES,
    localparam int MaxCells = 6,
    localparam int LenW = 3
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 start_i,
    input logic       [    LenW-1:0]            length_i,
    input bj_cell_t   [MaxCells-1:0]            frame_i,
    input bj_cell_t   [         1:0]            tail_i,
    input bj_stream_t                           stream_i,
    input bj_class_t                            aclass_i,
    input logic       [NumLanes-1:0]            op_gnt_i
);

  localparam int RetLat = 3;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic disc_valid;
  logic disc_ready;
  bj_disc_req_t disc_req;
  logic [NumLanes-1:0] op_valid;
  bj_cell_t [NumLanes-1:0] op_cell;
  logic [NumLanes-1:0] op_read;
  bj_stream_t [NumLanes-1:0] op_stream;
  bj_class_t [NumLanes-1:0] op_aclass;
  logic [NumLanes-1:0] ret_valid;
  bj_cell_t [NumLanes-1:0] ret_next2;
  logic [NumLanes-1:0] ret_last;

  bj_bm_discard #(
      .NUM_LANES(NumLanes)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .disc_valid_i(disc_valid),
      .disc_ready_o(disc_ready),
      .disc_req_i  (disc_req),
      .op_valid_o  (op_valid),
      .op_cell_o   (op_cell),
      .op_read_o   (op_read),
      .op_stream_o (op_stream),
      .op_aclass_o (op_aclass),
      .op_gnt_i    (op_gnt_i),
      .ret_valid_i (ret_valid),
      .ret_next2_i (ret_next2),
      .ret_last_i  (ret_last)
  );

  // The request on offer, the frame of every lane and the cells it freed
  logic req_valid_q;
  bj_cell_t [MaxCells-1:0] req_frame_q;
  logic [LenW-1:0] req_length_q;
  bj_stream_t req_stream_q;
  bj_class_t req_aclass_q;
  bj_cell_t [NumLanes-1:0][MaxCells-1:0] frame_q;
  logic [NumLanes-1:0][LenW-1:0] length_q;
  logic [NumLanes-1:0][LenW-1:0] freed_q;

  // Rows on their way back from the banks
  logic [NumLanes-1:0][RetLat-1:0] ret_valid_q;
  bj_cell_t [NumLanes-1:0][RetLat-1:0] ret_next2_q;
  logic [NumLanes-1:0][RetLat-1:0] ret_last_q;

  logic take;
  logic [NumLanes-1:0] grant;
  bj_cell_t [NumLanes-1:0] read_next2;
  logic [NumLanes-1:0] read_last;

  always_comb begin
    disc_valid = req_valid_q;
    disc_req = '0;
    disc_req.cell0 = req_frame_q[0];
    disc_req.cell1 = req_frame_q[1];
    disc_req.cell2 = req_frame_q[2];
    disc_req.cells = FRAME_CELLS_W'(req_length_q);
    disc_req.stream = req_stream_q;
    disc_req.aclass = req_aclass_q;
    take = disc_valid && disc_ready;
    grant = op_valid & op_gnt_i;
    for (int l = 0; l < NumLanes; l++) begin
      ret_valid[l] = ret_valid_q[l][RetLat-1];
      ret_next2[l] = ret_next2_q[l][RetLat-1];
      ret_last[l]  = ret_last_q[l][RetLat-1];

      // The row of the cell at position p names the cell at p + 2; the
      // last two rows name any cell
      read_next2[l] = tail_i[0];
      read_last[l] = 32'(freed_q[l]) + 1 == 32'(length_q[l]);
      for (int p = 0; p + 2 < MaxCells; p++) begin
        if (32'(freed_q[l]) == p && p + 2 < 32'(length_q[l])) read_next2[l] = frame_q[l][p+2];
      end
      if (32'(freed_q[l]) + 1 == 32'(length_q[l])) read_next2[l] = tail_i[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_frame_q <= '0;
      req_length_q <= '0;
      req_stream_q <= '0;
      req_aclass_q <= '0;
      frame_q <= '0;
      length_q <= '0;
      freed_q <= '0;
      ret_valid_q <= '0;
      ret_next2_q <= '0;
      ret_last_q <= '0;
    end else begin
      // Commit offers a new frame once the last one is taken
      if (take) req_valid_q <= 1'b0;
      if (!req_valid_q && start_i) begin
        req_valid_q  <= 1'b1;
        req_frame_q  <= frame_i;
        req_length_q <= length_i;
        req_stream_q <= stream_i;
        req_aclass_q <= aclass_i;
      end

      for (int l = 0; l < NumLanes; l++) begin
        if (grant[l]) freed_q[l] <= freed_q[l] + 1'b1;
        if (take && u_dut.load[l]) begin
          frame_q[l]  <= req_frame_q;
          length_q[l] <= req_length_q;
          freed_q[l]  <= '0;
        end
        ret_valid_q[l] <= {ret_valid_q[l][RetLat-2:0], grant[l] && op_read[l]};
        ret_next2_q[l] <= {ret_next2_q[l][RetLat-2:0], read_next2[l]};
        ret_last_q[l] <= {ret_last_q[l][RetLat-2:0], read_last[l]};
      end
    end
  end

  // Frames of one to six cells
  always_comb begin
    assume (rst_ni == started_q);
    if (!req_valid_q && start_i) begin
      assume (length_i != '0);
      assume (32'(length_i) <= MaxCells);
    end
  end

  // Lane invariants. The queue holds the frame from the next cell to free
  // on, and every read in flight brings the next cell not yet known.
  logic [NumLanes-1:0] lane_ok;

  for (genvar l = 0; l < NumLanes; l++) begin : g_lane_inv
    always_comb begin
      int issued, known, queued, cells, pending, ahead;
      issued = 32'(u_dut.issued_q[l]);
      known = 32'(u_dut.known_q[l]);
      queued = 32'(u_dut.count_q[l]);
      pending = 32'(u_dut.pend_q[l]);
      cells = 32'(length_q[l]);
      lane_ok[l] = 1'b1;

      if (32'(u_dut.cells_q[l]) != cells || cells > MaxCells) lane_ok[l] = 1'b0;
      if (issued != 32'(freed_q[l])) lane_ok[l] = 1'b0;
      if (u_dut.stop_q[l]) lane_ok[l] = 1'b0;
      if (!(issued <= known && known <= cells)) lane_ok[l] = 1'b0;
      if (issued + queued != known || queued > 3) lane_ok[l] = 1'b0;
      if (pending != $countones(ret_valid_q[l])) lane_ok[l] = 1'b0;
      if (u_dut.busy[l] != (issued != cells || pending != 0)) lane_ok[l] = 1'b0;

      // The reads run two cells ahead of the next one to free
      if (issued == 0) begin
        if (known != (cells < 3 ? cells : 3) || pending != 0) lane_ok[l] = 1'b0;
      end else if (known + pending != (issued + 2 < cells ? issued + 2 : cells)) begin
        lane_ok[l] = 1'b0;
      end

      for (int i = 0; i < 3; i++) begin
        for (int p = 0; p < MaxCells; p++) begin
          if (i < queued && issued + i == p && u_dut.queue_q[l][i] != frame_q[l][p]) lane_ok[l] = 1'b0;
        end
      end

      // Rows in flight, oldest first
      ahead = 0;
      for (int d = RetLat - 1; d >= 0; d--) begin
        if (ret_valid_q[l][d]) begin
          if (known + ahead >= cells || ret_last_q[l][d]) lane_ok[l] = 1'b0;
          for (int p = 0; p < MaxCells; p++) begin
            if (known + ahead == p && ret_next2_q[l][d] != frame_q[l][p]) lane_ok[l] = 1'b0;
          end
          ahead++;
        end
      end
    end
  end

  logic req_ok;
  assign req_ok = !req_valid_q || (req_length_q != '0 && 32'(req_length_q) <= MaxCells);

  // Ops and idle lanes. All checks form one property, so each strengthens
  // the others in the proof.
  logic owner_ok;

  always_comb begin
    owner_ok = lane_ok == '1 && req_ok;
    for (int l = 0; l < NumLanes; l++) begin
      if (grant[l]) begin
        if (32'(freed_q[l]) >= 32'(length_q[l])) owner_ok = 1'b0;
        for (int p = 0; p < MaxCells; p++) begin
          if (32'(freed_q[l]) == p && op_cell[l] != frame_q[l][p]) owner_ok = 1'b0;
        end
      end
      if (!u_dut.busy[l] && freed_q[l] != length_q[l]) owner_ok = 1'b0;
    end
  end

  always_comb begin
    if (rst_ni) assert (owner_ok);
  end

  logic unused;
  assign unused = ^{op_stream, op_aclass};

endmodule
