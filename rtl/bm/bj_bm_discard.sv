// Discard engine. Each lane takes one frame and frees its cells through the
// banks on its own wheel lane, or on a spare visit. Cells 0 to 2 come with the
// request, and a freed cell k from 1 on is also read whenever the frame has a
// cell k+2, whose address is the row's next2. Cells of a frame sit in
// consecutive banks and the row comes back four cycles before the lane's visit
// to the bank of cell k+2, so a lane frees a long frame at every visit.

`include "bj_assert.svh"

module bj_bm_discard
  import bj_pkg::*;
#(
    parameter int NUM_LANES = NUM_DISC_LANES
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         disc_valid_i,
    output logic                         disc_ready_o,
    input  bj_disc_req_t                 disc_req_i,
    // Ops towards the banks
    output logic         [NUM_LANES-1:0] op_valid_o,
    output bj_cell_t     [NUM_LANES-1:0] op_cell_o,
    output logic         [NUM_LANES-1:0] op_read_o,
    output bj_stream_t   [NUM_LANES-1:0] op_stream_o,
    output bj_class_t    [NUM_LANES-1:0] op_aclass_o,
    input  logic         [NUM_LANES-1:0] op_gnt_i,
    // Rows read for the chain
    input  logic         [NUM_LANES-1:0] ret_valid_i,
    input  bj_cell_t     [NUM_LANES-1:0] ret_next2_i,
    input  logic         [NUM_LANES-1:0] ret_last_i
);

  localparam int QueueDepth = 3;
  localparam int QueueCntW = $clog2(QueueDepth + 1);
  localparam int PendW = 2;

  typedef logic [FRAME_CELLS_W-1:0] index_t;

  logic [NUM_LANES-1:0] busy;
  logic [NUM_LANES-1:0] load;
  logic [NUM_LANES-1:0] idle_pick;

  bj_cell_t [NUM_LANES-1:0][QueueDepth-1:0] queue_d, queue_q;
  logic [NUM_LANES-1:0][QueueCntW-1:0] count_d, count_q;
  index_t [NUM_LANES-1:0] cells_d, cells_q;
  index_t [NUM_LANES-1:0] issued_d, issued_q;
  index_t [NUM_LANES-1:0] known_d, known_q;
  logic [NUM_LANES-1:0][PendW-1:0] pend_d, pend_q;
  logic [NUM_LANES-1:0] stop_d, stop_q;
  bj_stream_t [NUM_LANES-1:0] stream_q;
  bj_class_t  [NUM_LANES-1:0] aclass_q;

  // Lane selection, lowest idle lane first
  always_comb begin
    idle_pick = '0;
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      busy[l] = count_q[l] != '0 || pend_q[l] != '0 || (known_q[l] != cells_q[l] && !stop_q[l]);
    end
    for (int l = NUM_LANES - 1; l >= 0; l--) begin
      if (!busy[l]) idle_pick = NUM_LANES'(1) << l;
    end
  end

  assign disc_ready_o = idle_pick != '0;
  assign load = disc_valid_i ? idle_pick : '0;

  // Ops from the queue heads
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      op_valid_o[l]  = count_q[l] != '0;
      op_cell_o[l]   = queue_q[l][0];
      op_read_o[l]   = issued_q[l] != '0 && 32'(issued_q[l]) + 2 < 32'(cells_q[l]);
      op_stream_o[l] = stream_q[l];
      op_aclass_o[l] = aclass_q[l];
    end
  end

  // Queue, counters and chain returns
  always_comb begin
    for (int l = 0; l < NUM_LANES; l++) begin
      logic [QueueCntW-1:0] count_pop;
      count_pop   = count_q[l];
      queue_d[l]  = queue_q[l];
      count_d[l]  = count_q[l];
      cells_d[l]  = cells_q[l];
      issued_d[l] = issued_q[l];
      known_d[l]  = known_q[l];
      pend_d[l]   = pend_q[l];
      stop_d[l]   = stop_q[l];

      if (load[l]) begin
        queue_d[l][0] = disc_req_i.cell0;
        queue_d[l][1] = disc_req_i.cell1;
        queue_d[l][2] = disc_req_i.cell2;
        cells_d[l] = disc_req_i.cells;
        issued_d[l] = '0;
        known_d[l] = disc_req_i.cells > index_t'(3) ? index_t'(3) : disc_req_i.cells;
        count_d[l] = QueueCntW'(known_d[l]);
        stop_d[l] = 1'b0;
      end else begin
        if (op_valid_o[l] && op_gnt_i[l]) begin
          for (int e = 0; e < QueueDepth - 1; e++) queue_d[l][e] = queue_q[l][e+1];
          count_pop   = count_q[l] - 1'b1;
          issued_d[l] = issued_q[l] + 1'b1;
          if (op_read_o[l]) pend_d[l] = pend_d[l] + 1'b1;
        end
        count_d[l] = count_pop;
        if (ret_valid_i[l]) begin
          pend_d[l] = pend_d[l] - 1'b1;
          // A last flag ahead of the cell count ends the chain there
          if (ret_last_i[l]) stop_d[l] = 1'b1;
          if (!ret_last_i[l] && !stop_q[l]) begin
            queue_d[l][count_pop] = ret_next2_i[l];
            count_d[l] = count_pop + 1'b1;
            known_d[l] = known_q[l] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q  <= '0;
      cells_q  <= '0;
      issued_q <= '0;
      known_q  <= '0;
      pend_q   <= '0;
      stop_q   <= '0;
      stream_q <= '0;
      aclass_q <= '0;
    end else begin
      count_q  <= count_d;
      cells_q  <= cells_d;
      issued_q <= issued_d;
      known_q  <= known_d;
      pend_q   <= pend_d;
      stop_q   <= stop_d;
      for (int l = 0; l < NUM_LANES; l++) begin
        if (load[l]) begin
          stream_q[l] <= disc_req_i.stream;
          aclass_q[l] <= disc_req_i.aclass;
        end
      end
    end
  end

  // Cell addresses need no reset
  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  `BJ_ASSERT(DiscReqStable, disc_valid_i && !disc_ready_o |=> disc_valid_i && $stable(disc_req_i))
  `BJ_ASSERT(DiscReqHasCells, disc_valid_i |-> disc_req_i.cells != '0)
  `BJ_ASSERT(DiscOneLoad, $onehot0(load))
  `BJ_ASSERT_KNOWN(DiscValidKnown, disc_valid_i)
  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane_checks
    `BJ_ASSERT(DiscQueueInRange, 32'(count_q[l]) <= QueueDepth)
    `BJ_ASSERT(DiscPendInRange, 32'(pend_q[l]) <= 2)
    `BJ_ASSERT(DiscReturnExpected, ret_valid_i[l] |-> pend_q[l] != '0)
    `BJ_ASSERT(DiscNoLoadWhileBusy, load[l] |-> !busy[l])
    `BJ_ASSERT(DiscIssuedInRange, issued_q[l] <= cells_q[l])
    `BJ_ASSERT(DiscOpStable,
               op_valid_o[l] && !op_gnt_i[l] |=> op_valid_o[l] && $stable(op_cell_o[l]))
    // The last flag is only seen early when an end record and its chain disagree
    `BJ_ASSERT(DiscLastAtEnd, ret_valid_i[l] |-> !ret_last_i[l])
  end

endmodule
