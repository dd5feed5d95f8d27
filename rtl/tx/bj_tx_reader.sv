// Burst cell reader of one transmit side. It reads the cells of the frame in
// progress that staging did not hold, in bank order, from one request flop on
// the side's read stream. After every grant the next known cell is loaded at
// once, so the reader takes each visit of the port's read lane while its cell
// FIFO has room. Staging reads share the flop but step aside into a parked
// register whenever a frame read is ready.

`include "bj_assert.svh"

module bj_tx_reader
  import bj_pkg::*;
#(
    parameter  int CELL_DEPTH = TX_READ_CELLS,
    localparam int TagW       = TX_STAGE_TAG_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Frame start
    input  logic                             start_i,
    input  bj_desc_t                         start_desc_i,
    input  logic         [FRAME_CELLS_W-1:0] start_first_i,
    input  bj_cell_t                         start_next1_i,
    input  bj_cell_t                         start_next2_i,
    // Staging reads
    input  logic                             stage_valid_i,
    output logic                             stage_ready_o,
    input  bj_rd_req_t                       stage_req_i,
    input  logic         [         TagW-1:0] stage_tag_i,
    output logic                             stage_rsp_valid_o,
    output logic         [         TagW-1:0] stage_rsp_tag_o,
    output bj_cell_row_t                     stage_rsp_row_o,
    // Buffer manager
    output logic                             rd_valid_o,
    input  logic                             rd_ready_i,
    output bj_rd_req_t                       rd_req_o,
    input  logic                             rd_rsp_valid_i,
    input  bj_cell_row_t                     rd_rsp_row_i,
    // Frame read of the other side, and our own, by the bank they need
    input  logic                             yield_valid_i,
    input  logic         [       BANK_W-1:0] yield_bank_i,
    output logic                             frame_valid_o,
    output logic         [       BANK_W-1:0] frame_bank_o,
    // Rows of the frame in progress, from the first unstaged cell on
    output logic                             cell_valid_o,
    input  logic                             cell_ready_i,
    output bj_cell_row_t                     cell_row_o
);

  localparam int CellCountW = $clog2(CELL_DEPTH + 1);
  localparam int Ahead = 2;
  localparam int PendW = $clog2(Ahead + 1);
  localparam int RoomW = CellCountW + 1;

  typedef struct packed {
    logic            valid;
    logic            stage;
    logic [TagW-1:0] tag;
  } flight_t;

  // Frame state
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [FRAME_CELLS_W-1:0] return_index_q;
  bj_rd_req_t frame_req_q;
  bj_cell_t [Ahead-1:0] addr_q;
  logic [PendW-1:0] addr_count_q;
  logic [PendW-1:0] pend_q;

  // Request flop, and a staging read parked by a frame read
  logic slot_valid_q;
  logic slot_stage_q;
  logic [TagW-1:0] slot_tag_q;
  bj_rd_req_t slot_req_q;
  logic park_valid_q;
  logic [TagW-1:0] park_tag_q;
  bj_rd_req_t park_req_q;

  flight_t [RD_LAT-1:0] flight_q;
  flight_t flight_out;

  logic slot_free;
  logic slot_open;
  logic slot_fire;
  logic displace;
  logic frame_rsp;
  logic push_addr;
  bj_cell_t [Ahead:0] cand;
  logic [PendW-1:0] cand_count;
  logic [FRAME_CELLS_W-1:0] start_left;
  logic room;
  logic want_frame;
  logic load_frame;
  logic load_park;
  logic load_stage;
  bj_rd_req_t base_req;
  bj_rd_req_t frame_req;
  logic [CellCountW-1:0] cell_count;
  logic cell_in_ready;
  logic unused_desc;

  assign slot_fire = rd_valid_o && rd_ready_i;
  assign slot_free = !slot_valid_q || slot_fire;
  assign flight_out = flight_q[RD_LAT-1];
  assign stage_rsp_valid_o = rd_rsp_valid_i && flight_out.stage;
  assign stage_rsp_tag_o = flight_out.tag;
  assign stage_rsp_row_o = rd_rsp_row_i;

  // One stream with a fixed latency, so frame rows return in cell order
  assign frame_rsp = rd_rsp_valid_i && !flight_out.stage;
  assign push_addr = frame_rsp && 32'(return_index_q) + 2 < 32'(cells_q);

  // Known addresses in cell order
  assign start_left = start_desc_i.cells - start_first_i;

  always_comb begin
    cand = '0;
    cand_count = '0;
    if (start_i) begin
      cand[0] = start_next1_i;
      cand[1] = start_next2_i;
      if (start_desc_i.cells > start_first_i + FRAME_CELLS_W'(1)) cand_count = PendW'(2);
      else if (start_left == FRAME_CELLS_W'(1)) cand_count = PendW'(1);
    end else begin
      cand[0] = addr_q[0];
      cand[1] = addr_q[1];
      cand_count = addr_count_q;
      if (push_addr) begin
        cand[addr_count_q] = rd_rsp_row_i.next2;
        cand_count = addr_count_q + 1'b1;
      end
    end
  end

  // Room in the cell FIFO for the reads loaded or in flight
  always_comb begin
    logic [RoomW-1:0] used;
    used = RoomW'(cell_count) + RoomW'(start_i ? '0 : pend_q);
    room = used < RoomW'(CELL_DEPTH);
  end

  // The frame read goes first. A staging read still waiting in the flop is
  // parked, so a frame never misses a visit behind one.
  assign want_frame = cand_count != '0 && room;
  assign displace = slot_valid_q && slot_stage_q && !slot_fire && want_frame;
  assign slot_open = slot_free || displace;

  assign load_frame = slot_open && want_frame;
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
    frame_req = base_req;
    frame_req.addr = cand[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_stage_q <= 1'b0;
      slot_tag_q   <= '0;
      slot_req_q   <= '0;
    end else if (slot_open) begin
      slot_valid_q <= load_frame || load_park || load_stage;
      slot_stage_q <= !load_frame;
      if (load_frame) slot_req_q <= frame_req;
      else if (load_park) slot_req_q <= park_req_q;
      else slot_req_q <= stage_req_i;
      slot_tag_q <= load_park ? park_tag_q : stage_tag_i;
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
      flight_q <= '0;
    end else begin
      flight_q[0].valid <= slot_fire;
      flight_q[0].stage <= slot_stage_q;
      flight_q[0].tag   <= slot_tag_q;
      for (int i = 1; i < RD_LAT; i++) flight_q[i] <= flight_q[i-1];
    end
  end

  // Frame state. A frame read counts as pending from its load to its row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q        <= '0;
      return_index_q <= '0;
      frame_req_q    <= '0;
      addr_q         <= '0;
      addr_count_q   <= '0;
      pend_q         <= '0;
    end else begin
      if (start_i) begin
        cells_q          <= start_desc_i.cells;
        return_index_q   <= start_first_i;
        frame_req_q      <= base_req;
        frame_req_q.addr <= '0;
        pend_q           <= PendW'(load_frame);
      end else begin
        if (frame_rsp) return_index_q <= return_index_q + 1'b1;
        pend_q <= pend_q + PendW'(load_frame) - PendW'(frame_rsp);
      end

      addr_count_q <= cand_count - PendW'(load_frame);
      if (load_frame) begin
        addr_q[0] <= cand[1];
        addr_q[1] <= cand[2];
      end else begin
        addr_q[0] <= cand[0];
        addr_q[1] <= cand[1];
      end
    end
  end

  // The RAM is rounded up to a power of two, the depths the macros come in
  bj_tx_row_fifo #(
      .WIDTH    ($bits(bj_cell_row_t)),
      .DEPTH    (CELL_DEPTH),
      .RAM_DEPTH(2 ** $clog2(CELL_DEPTH))
  ) u_cell_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (frame_rsp),
      .in_ready_o (cell_in_ready),
      .in_data_i  (rd_rsp_row_i),
      .out_valid_o(cell_valid_o),
      .out_ready_i(cell_ready_i),
      .out_data_o (cell_row_o),
      .count_o    (cell_count)
  );

  assign unused_desc = ^{start_desc_i.head, start_desc_i.second, start_desc_i.len, start_desc_i.tag,
                        start_desc_i.qclass, start_desc_i.edit, start_desc_i.vid, start_desc_i.pcp,
                        start_desc_i.reason, start_desc_i.cut, start_desc_i.ts_req,
                        start_desc_i.ts_tag, start_desc_i.yellow};

  // The express side goes first at every visit, so its staging read stands
  // back from a bank that the preemptable side's frame needs. Otherwise each
  // of these reads could cost that frame a whole turn.
  assign rd_valid_o = slot_valid_q
      && !(slot_stage_q && yield_valid_i && slot_req_q.addr[BANK_W-1:0] == yield_bank_i);
  assign rd_req_o = slot_req_q;
  assign frame_valid_o = slot_valid_q && !slot_stage_q;
  assign frame_bank_o = slot_req_q.addr[BANK_W-1:0];

  `BJ_ASSERT(ReaderReqHeld, slot_valid_q && !slot_fire |=> slot_valid_q)
  `BJ_ASSERT(ReaderReqStable, slot_valid_q && !slot_fire && !displace |=> $stable(rd_req_o))
  `BJ_ASSERT(ReaderFrameShown, frame_valid_o |-> rd_valid_o)
  `BJ_ASSERT(ReaderRspExpected, rd_rsp_valid_i == flight_out.valid)
  `BJ_ASSERT(ReaderCellRoom, frame_rsp |-> cell_in_ready)
  `BJ_ASSERT(ReaderAheadBound, 32'(addr_count_q) + 32'(pend_q) <= Ahead)
  `BJ_ASSERT(ReaderRoomBound, 32'(cell_count) + 32'(pend_q) <= CELL_DEPTH)
  `BJ_ASSERT(ReaderStartIdle, start_i |-> pend_q == '0 && addr_count_q == '0 && cell_count == '0)
  `BJ_ASSERT(ReaderStartInFrame,
             start_i |-> start_first_i != '0 && start_first_i <= start_desc_i.cells)
  `BJ_ASSERT(ReaderLastAtEnd, frame_rsp |-> rd_rsp_row_i.last == (return_index_q + 1'b1 == cells_q))
  `BJ_ASSERT(ReaderParkFree, slot_valid_q && slot_stage_q |-> !park_valid_q)
  `BJ_ASSERT(ReaderParkOnlyStage, displace |-> slot_stage_q)
  `BJ_ASSERT(ReaderNextAfterGrant,
             slot_fire && !slot_stage_q && want_frame |=> rd_valid_o && !slot_stage_q)
  `BJ_ASSERT(ReaderFrameHeld, frame_valid_o && !rd_ready_i |=> frame_valid_o && $stable(slot_req_q))
  `BJ_ASSERT_KNOWN(ReaderValidKnown, rd_valid_o)

endmodule
