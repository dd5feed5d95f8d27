// Cell reader of one transmit side. It reads cells 2 and up of the frame in
// progress from the next-two pointers, two reads at a time: one in the main
// request register on the side's own stream, which also carries staging
// reads, and one in a second register that the adapter puts on the other
// side's stream. Rows that come back out of order wait in one held row, and
// the stream is urgent while the frame has reads left and fewer than three
// of its rows in hand.

`include "bj_assert.svh"

module bj_tx_reader
  import bj_pkg::*;
#(
    localparam int TagW = CLASS_W + 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Frame start
    input  logic                    start_i,
    input  bj_desc_t                start_desc_i,
    input  bj_cell_t                start_next1_i,
    input  bj_cell_t                start_next2_i,
    // Staging reads
    input  logic                    stage_valid_i,
    output logic                    stage_ready_o,
    input  bj_rd_req_t              stage_req_i,
    input  logic         [TagW-1:0] stage_tag_i,
    output logic                    stage_rsp_valid_o,
    output logic         [TagW-1:0] stage_rsp_tag_o,
    output bj_cell_row_t            stage_rsp_row_o,
    // Buffer manager, own stream
    output logic                    rd_valid_o,
    input  logic                    rd_ready_i,
    output bj_rd_req_t              rd_req_o,
    output logic                    rd_urgent_o,
    input  logic                    rd_rsp_valid_i,
    input  bj_cell_row_t            rd_rsp_row_i,
    // Second frame read, on the stream the adapter lends it
    output logic                    rd2_valid_o,
    input  logic                    rd2_ready_i,
    output bj_rd_req_t              rd2_req_o,
    input  logic                    rd2_rsp_valid_i,
    input  bj_cell_row_t            rd2_rsp_row_i,
    // Rows of the frame in progress, cell 2 onwards
    output logic                    cell_valid_o,
    input  logic                    cell_ready_i,
    output bj_cell_row_t            cell_row_o
);

  localparam int CellDepth = 8;
  localparam int CellCountW = $clog2(CellDepth + 1);
  localparam int InFlight = 2;
  localparam int PendW = $clog2(InFlight + 1);
  // With a lead of two rows a 25 Gb/s side runs dry when every read waits
  // its full bound, because the rows that returned early were already taken
  // by the fetcher
  localparam int UrgentLead = 3;
  localparam int RoomW = CellCountW + 1;

  typedef struct packed {
    logic            valid;
    logic            stage;
    logic            parity;
    logic [TagW-1:0] tag;
  } flight_t;

  typedef struct packed {
    logic valid;
    logic parity;
  } flight2_t;

  // Frame state
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [FRAME_CELLS_W-1:0] return_index_q;
  logic [FRAME_CELLS_W-1:0] issue_index_q;
  bj_rd_req_t frame_req_q;
  bj_cell_t [1:0] addr_q;
  logic [1:0] addr_count_q;
  logic [PendW-1:0] pend_q;
  logic [FRAME_CELLS_W-1:0] granted_q;
  logic urgent_q;

  // Main request register, and a staging read parked by a frame start
  logic slot_valid_q;
  logic slot_stage_q;
  logic slot_parity_q;
  logic [TagW-1:0] slot_tag_q;
  bj_rd_req_t slot_req_q;
  logic park_valid_q;
  logic [TagW-1:0] park_tag_q;
  bj_rd_req_t park_req_q;

  // Second request register
  logic second_valid_q;
  logic second_parity_q;
  bj_rd_req_t second_req_q;

  // Row that came back ahead of its turn
  logic held_valid_q;
  logic held_parity_q;
  bj_cell_row_t held_row_q;

  flight_t [RD_LAT-1:0] flight_q;
  flight_t flight_out;
  flight2_t [RD_LAT-1:0] flight2_q;
  flight2_t flight2_out;

  logic slot_free;
  logic slot_open;
  logic slot_fire;
  logic second_free;
  logic second_fire;
  logic displace;
  logic start_read;
  logic main_rsp;
  logic main_turn;
  logic second_turn;
  logic release_held;
  logic hold_row;
  logic frame_rsp;
  bj_cell_row_t frame_row;
  logic push_addr;
  bj_cell_t [2:0] cand;
  logic [1:0] cand_count;
  logic [1:0] read_room;
  logic [1:0] avail;
  logic load_frame;
  logic load_second;
  logic [1:0] loads;
  bj_cell_t second_addr;
  bj_rd_req_t base_req;
  bj_rd_req_t main_req;
  logic load_park;
  logic load_stage;
  logic [CellCountW-1:0] cell_count;
  logic cell_in_ready;
  logic unused_desc;
  logic [PendW-1:0] pend_d;
  logic [1:0] slot_frame_d;
  logic [FRAME_CELLS_W-1:0] cells_d;
  logic [FRAME_CELLS_W-1:0] granted_d;
  logic [CellCountW:0] hand_d;
  logic urgent_d;

  assign slot_fire = slot_valid_q && rd_ready_i;
  assign slot_free = !slot_valid_q || rd_ready_i;
  assign second_fire = second_valid_q && rd2_ready_i;
  assign second_free = !second_valid_q || rd2_ready_i;
  assign flight_out = flight_q[RD_LAT-1];
  assign flight2_out = flight2_q[RD_LAT-1];
  assign stage_rsp_valid_o = rd_rsp_valid_i && flight_out.stage;
  assign stage_rsp_tag_o = flight_out.tag;
  assign stage_rsp_row_o = rd_rsp_row_i;

  // Frame rows in cell order, by the parity of their cell index
  assign main_rsp = rd_rsp_valid_i && !flight_out.stage;
  assign main_turn = main_rsp && flight_out.parity == return_index_q[0];
  assign second_turn = rd2_rsp_valid_i && flight2_out.parity == return_index_q[0];
  assign release_held = held_valid_q && held_parity_q == return_index_q[0] && !main_turn
      && !second_turn;
  assign hold_row = main_rsp && !main_turn || rd2_rsp_valid_i && !second_turn;
  assign frame_rsp = main_turn || second_turn || release_held;

  always_comb begin
    frame_row = held_row_q;
    if (main_turn) frame_row = rd_rsp_row_i;
    else if (second_turn) frame_row = rd2_rsp_row_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q  <= 1'b0;
      held_parity_q <= 1'b0;
    end else if (hold_row) begin
      held_valid_q  <= 1'b1;
      held_parity_q <= main_rsp && !main_turn ? flight_out.parity : flight2_out.parity;
    end else if (release_held) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_row) held_row_q <= main_rsp && !main_turn ? rd_rsp_row_i : rd2_rsp_row_i;
  end

  // A returned row points two cells ahead
  assign push_addr = frame_rsp && 32'(return_index_q) + 2 < 32'(cells_q);

  // Known addresses in cell order: cells 2 and 3 at the start, else the
  // queued ones and then the one in the row just put in order
  always_comb begin
    cand = '0;
    cand_count = '0;
    if (start_i) begin
      cand[0] = start_next1_i;
      cand[1] = start_next2_i;
      if (start_desc_i.cells > FRAME_CELLS_W'(3)) cand_count = 2'd2;
      else if (start_desc_i.cells == FRAME_CELLS_W'(3)) cand_count = 2'd1;
    end else begin
      cand[0] = addr_q[0];
      cand[1] = addr_q[1];
      cand_count = addr_count_q;
      if (push_addr) begin
        cand[addr_count_q] = frame_row.next2;
        cand_count = addr_count_q + 1'b1;
      end
    end
  end

  // Reads allowed now, by reads in flight and by room in the cell FIFO
  always_comb begin
    logic [PendW-1:0] pend_left;
    logic [RoomW-1:0] cell_room;
    pend_left = start_i ? '0 : pend_q - PendW'(frame_rsp);
    cell_room = RoomW'(CellDepth) - RoomW'(cell_count) - RoomW'(start_i ? '0 : pend_q);
    read_room = 2'(PendW'(InFlight) - pend_left);
    if (cell_room < RoomW'(read_room)) read_room = 2'(cell_room);
    avail = cand_count < read_room ? cand_count : read_room;
  end

  // Frame reads take a free register, the main one first. A staging read
  // still waiting in the main register steps aside into the parked register
  // when a frame read finds no free register, so a frame read never waits
  // behind one.
  assign start_read = start_i && avail != '0;
  assign displace = slot_valid_q && slot_stage_q && !rd_ready_i && !park_valid_q
      && (second_free ? avail == 2'd2 : avail != '0);
  assign slot_open = slot_free || displace;

  assign load_frame = slot_open && avail != '0;
  assign load_second = second_free && (load_frame ? avail == 2'd2 : avail != '0);
  assign loads = 2'(load_frame) + 2'(load_second);
  assign second_addr = load_frame ? cand[1] : cand[0];
  assign load_park = slot_open && !load_frame && park_valid_q;
  assign load_stage = slot_open && !load_frame && !park_valid_q && stage_valid_i;
  assign stage_ready_o = load_stage;

  always_comb begin
    base_req = frame_req_q;
    if (start_i) begin
      base_req = '0;
      base_req.fanout = start_desc_i.fanout;
      base_req.stream = start_desc_i.stream;
      base_req.aclass = start_desc_i.aclass;
    end
    main_req = base_req;
    main_req.addr = cand[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q  <= 1'b0;
      slot_stage_q  <= 1'b0;
      slot_parity_q <= 1'b0;
      slot_tag_q    <= '0;
      slot_req_q    <= '0;
    end else if (slot_open) begin
      slot_valid_q  <= load_frame || load_park || load_stage;
      slot_stage_q  <= !load_frame;
      slot_parity_q <= start_i ? 1'b0 : issue_index_q[0];
      if (load_frame) slot_req_q <= main_req;
      else if (load_park) slot_req_q <= park_req_q;
      else slot_req_q <= stage_req_i;
      slot_tag_q <= load_park ? park_tag_q : stage_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_valid_q  <= 1'b0;
      second_parity_q <= 1'b0;
      second_req_q    <= '0;
    end else if (second_free) begin
      second_valid_q <= load_second;
      second_parity_q <= start_i ? load_frame : issue_index_q[0] ^ load_frame;
      second_req_q <= base_req;
      second_req_q.addr <= second_addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= 1'b0;
      park_tag_q   <= '0;
      park_req_q   <= '0;
    end else if (displace) begin
      park_valid_q <= 1'b1;
      park_tag_q   <= slot_tag_q;
      park_req_q   <= slot_req_q;
    end else if (load_park) begin
      park_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q  <= '0;
      flight2_q <= '0;
    end else begin
      flight_q[0].valid   <= slot_fire;
      flight_q[0].stage   <= slot_stage_q;
      flight_q[0].parity  <= slot_parity_q;
      flight_q[0].tag     <= slot_tag_q;
      flight2_q[0].valid  <= second_fire;
      flight2_q[0].parity <= second_parity_q;
      for (int i = 1; i < RD_LAT; i++) begin
        flight_q[i]  <= flight_q[i-1];
        flight2_q[i] <= flight2_q[i-1];
      end
    end
  end

  assign pend_d = start_i ? PendW'(loads) : pend_q + PendW'(loads) - PendW'(frame_rsp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q        <= '0;
      return_index_q <= '0;
      issue_index_q  <= '0;
      frame_req_q    <= '0;
      addr_q         <= '0;
      addr_count_q   <= '0;
      pend_q         <= '0;
    end else begin
      pend_q <= pend_d;
      if (start_i) begin
        cells_q          <= start_desc_i.cells;
        return_index_q   <= FRAME_CELLS_W'(2);
        issue_index_q    <= FRAME_CELLS_W'(2) + FRAME_CELLS_W'(loads);
        frame_req_q      <= base_req;
        frame_req_q.addr <= '0;
      end else begin
        if (frame_rsp) return_index_q <= return_index_q + 1'b1;
        issue_index_q <= issue_index_q + FRAME_CELLS_W'(loads);
      end

      // The addresses not loaded stay queued in order
      addr_count_q <= cand_count - loads;
      if (loads == 2'd0) begin
        addr_q[0] <= cand[0];
        addr_q[1] <= cand[1];
      end else if (loads == 2'd1) begin
        addr_q[0] <= cand[1];
        addr_q[1] <= cand[2];
      end else begin
        addr_q[0] <= cand[2];
      end
    end
  end

  // Urgency of the read stream, from the state of the next cycle
  assign slot_frame_d = 2'(slot_open ? load_frame : slot_valid_q && !slot_stage_q)
      + 2'(second_free ? load_second : 1'b1);
  assign cells_d = start_i ? start_desc_i.cells : cells_q;
  assign granted_d = start_i ? '0 : granted_q + FRAME_CELLS_W'(slot_fire && !slot_stage_q)
      + FRAME_CELLS_W'(second_fire);
  assign hand_d = (CellCountW + 1)'(cell_count) + (CellCountW + 1)'(frame_rsp)
      - (CellCountW + 1)'(cell_valid_o && cell_ready_i) + (CellCountW + 1)'(pend_d)
      - (CellCountW + 1)'(slot_frame_d);
  assign urgent_d = 32'(granted_d) + 2 < 32'(cells_d) && 32'(hand_d) < UrgentLead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      urgent_q  <= 1'b0;
    end else begin
      granted_q <= granted_d;
      urgent_q  <= urgent_d;
    end
  end

  bj_tx_row_fifo #(
      .WIDTH($bits(bj_cell_row_t)),
      .DEPTH(CellDepth)
  ) u_cell_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (frame_rsp),
      .in_ready_o (cell_in_ready),
      .in_data_i  (frame_row),
      .out_valid_o(cell_valid_o),
      .out_ready_i(cell_ready_i),
      .out_data_o (cell_row_o),
      .count_o    (cell_count)
  );

  assign unused_desc = ^{start_desc_i.head, start_desc_i.second, start_desc_i.len, start_desc_i.tag,
                        start_desc_i.qclass, start_desc_i.edit, start_desc_i.vid, start_desc_i.pcp,
                        start_desc_i.reason, start_desc_i.cut, start_desc_i.ts_req,
                        start_desc_i.ts_tag, start_desc_i.yellow};

  assign rd_valid_o = slot_valid_q;
  assign rd_req_o = slot_req_q;
  assign rd_urgent_o = urgent_q;
  assign rd2_valid_o = second_valid_q;
  assign rd2_req_o = second_req_q;

  `BJ_ASSERT(ReaderReqHeld, rd_valid_o && !rd_ready_i |=> rd_valid_o)
  `BJ_ASSERT(ReaderReqStable, rd_valid_o && !rd_ready_i && !displace |=> $stable(rd_req_o))
  `BJ_ASSERT(ReaderSecondHeld, rd2_valid_o && !rd2_ready_i |=> rd2_valid_o && $stable(rd2_req_o))
  `BJ_ASSERT(ReaderRspExpected, rd_rsp_valid_i == flight_out.valid)
  `BJ_ASSERT(ReaderSecondRspExpected, rd2_rsp_valid_i == flight2_out.valid)
  `BJ_ASSERT(ReaderOneInTurn, !(main_turn && second_turn))
  `BJ_ASSERT(ReaderOneHeld, hold_row |-> !held_valid_q && !(main_rsp && !main_turn
                                                           && rd2_rsp_valid_i && !second_turn))
  `BJ_ASSERT(ReaderHeldLeaves, held_valid_q && held_parity_q == return_index_q[0]
                               |-> release_held)
  `BJ_ASSERT(ReaderCellRoom, frame_rsp |-> cell_in_ready)
  `BJ_ASSERT(ReaderInFlightBound, pend_q <= PendW'(InFlight))
  `BJ_ASSERT(ReaderAddrBound, 32'(addr_count_q) + 32'(pend_q) <= InFlight)
  `BJ_ASSERT(ReaderQueueFits, 32'(cand_count) - 32'(loads) <= 2)
  `BJ_ASSERT(ReaderStartIdle, start_i |-> pend_q == '0 && addr_count_q == '0 && !held_valid_q
                              && !second_valid_q)
  `BJ_ASSERT(ReaderLastAtEnd, frame_rsp |-> frame_row.last == (return_index_q + 1'b1 == cells_q))
  `BJ_ASSERT(ReaderGrantedBound, 32'(granted_q) + 2 <= 32'(cells_q) || cells_q < FRAME_CELLS_W'(3))
  `BJ_ASSERT(ReaderStartRead, start_read |-> loads != '0)
  `BJ_ASSERT(ReaderParkOnlyStage, displace |-> slot_stage_q)
  `BJ_ASSERT(
      ReaderFrameHeld,
      slot_valid_q && !slot_stage_q && !rd_ready_i |=> slot_valid_q && !slot_stage_q && $stable
      (slot_req_q))
  `BJ_ASSERT_KNOWN(ReaderValidKnown, rd_valid_o)
  `BJ_ASSERT_KNOWN(ReaderSecondValidKnown, rd2_valid_o)
  `BJ_ASSERT_KNOWN(ReaderUrgentKnown, rd_urgent_o)

endmodule
