// Cell reader of one transmit side. It reads cells 2 and up of the frame in
// progress, keeping two reads in flight from the next-two pointers, and fills
// the gaps with staging reads. A read is only issued when the cell FIFO has
// room for its row, because the bank returns rows without a ready. The first
// frame read is issued in the start cycle and each later one in the cycle the
// row naming it returns, and the stream is flagged urgent while the frame has
// reads left and fewer than two of its rows in hand.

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
    // Buffer manager
    output logic                    rd_valid_o,
    input  logic                    rd_ready_i,
    output bj_rd_req_t              rd_req_o,
    output logic                    rd_urgent_o,
    input  logic                    rd_rsp_valid_i,
    input  bj_cell_row_t            rd_rsp_row_i,
    // Rows of the frame in progress, cell 2 onwards
    output logic                    cell_valid_o,
    input  logic                    cell_ready_i,
    output bj_cell_row_t            cell_row_o
);

  localparam int CellDepth = 8;
  localparam int CellCountW = $clog2(CellDepth + 1);
  localparam int InFlight = 2;
  localparam int PendW = $clog2(InFlight + 1);
  localparam int UrgentLead = 2;

  typedef struct packed {
    logic            valid;
    logic            stage;
    logic [TagW-1:0] tag;
  } flight_t;

  // Frame state
  logic [FRAME_CELLS_W-1:0] cells_q;
  logic [FRAME_CELLS_W-1:0] return_index_q;
  bj_rd_req_t frame_req_q;
  bj_cell_t [1:0] addr_q;
  logic [1:0] addr_count_q;
  logic [PendW-1:0] pend_q;
  logic [FRAME_CELLS_W-1:0] granted_q;
  logic urgent_q;

  // Request register, and a staging read parked by a frame start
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
  logic start_read;
  logic addr_avail;
  bj_cell_t load_addr;
  bj_rd_req_t load_req;
  logic load_frame;
  logic load_park;
  logic load_stage;
  logic frame_rsp;
  logic push_addr;
  logic [CellCountW-1:0] cell_count;
  logic cell_in_ready;
  logic unused_desc;
  logic frame_fire;
  logic [PendW-1:0] pend_d;
  logic slot_frame_d;
  logic [FRAME_CELLS_W-1:0] cells_d;
  logic [FRAME_CELLS_W-1:0] granted_d;
  logic [CellCountW:0] hand_d;
  logic urgent_d;

  assign slot_fire = slot_valid_q && rd_ready_i;
  assign slot_free = !slot_valid_q || rd_ready_i;
  assign flight_out = flight_q[RD_LAT-1];
  assign frame_rsp = rd_rsp_valid_i && !flight_out.stage;
  assign stage_rsp_valid_o = rd_rsp_valid_i && flight_out.stage;
  assign stage_rsp_tag_o = flight_out.tag;
  assign stage_rsp_row_o = rd_rsp_row_i;

  // A returned row points two cells ahead
  assign push_addr = frame_rsp && 32'(return_index_q) + 2 < 32'(cells_q);

  // Next frame address: cell 2 at the start, then the oldest known address, or
  // the one in the row returning now
  assign start_read = start_i && start_desc_i.cells > FRAME_CELLS_W'(2)
      && 32'(cell_count) < CellDepth;
  always_comb begin
    addr_avail = 1'b0;
    load_addr  = addr_q[0];
    if (start_i) begin
      addr_avail = start_read;
      load_addr  = start_next1_i;
    end else if (addr_count_q != '0) begin
      addr_avail = pend_q - PendW'(frame_rsp) < PendW'(InFlight)
          && 32'(cell_count) + 32'(pend_q) < CellDepth;
    end else if (push_addr) begin
      addr_avail = 32'(cell_count) + 32'(pend_q) < CellDepth;
      load_addr  = rd_rsp_row_i.next2;
    end
  end

  // A staging read still waiting at a frame start steps aside for cell 2, so
  // the start never waits for two grants in a row
  assign displace = start_read && slot_valid_q && slot_stage_q && !rd_ready_i && !park_valid_q;
  assign slot_open = slot_free || displace;

  // Frame reads go ahead of the parked read, and that one ahead of new staging reads
  assign load_frame = slot_open && addr_avail;
  assign load_park = slot_open && !load_frame && park_valid_q;
  assign load_stage = slot_open && !load_frame && !park_valid_q && stage_valid_i;
  assign stage_ready_o = load_stage;

  always_comb begin
    load_req = frame_req_q;
    if (start_i) begin
      load_req = '0;
      load_req.fanout = start_desc_i.fanout;
      load_req.stream = start_desc_i.stream;
      load_req.aclass = start_desc_i.aclass;
    end
    load_req.addr = load_addr;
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
      if (load_frame) slot_req_q <= load_req;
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

  assign pend_d = start_i ? PendW'(load_frame) : pend_q + PendW'(load_frame) - PendW'(frame_rsp);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q        <= '0;
      return_index_q <= '0;
      frame_req_q    <= '0;
      addr_q         <= '0;
      addr_count_q   <= '0;
      pend_q         <= '0;
    end else begin
      pend_q <= pend_d;
      if (start_i) begin
        cells_q          <= start_desc_i.cells;
        return_index_q   <= FRAME_CELLS_W'(2);
        frame_req_q      <= load_req;
        frame_req_q.addr <= '0;
        addr_q[0]        <= load_frame ? start_next2_i : start_next1_i;
        addr_q[1]        <= start_next2_i;
        if (start_desc_i.cells > FRAME_CELLS_W'(3)) addr_count_q <= load_frame ? 2'd1 : 2'd2;
        else if (start_desc_i.cells == FRAME_CELLS_W'(3)) addr_count_q <= load_frame ? 2'd0 : 2'd1;
        else addr_count_q <= 2'd0;
      end else begin
        if (frame_rsp) return_index_q <= return_index_q + 1'b1;

        case ({
          load_frame, push_addr
        })
          2'b10: begin
            addr_q[0]    <= addr_q[1];
            addr_count_q <= addr_count_q - 1'b1;
          end
          2'b01: begin
            addr_q[addr_count_q[0]] <= rd_rsp_row_i.next2;
            addr_count_q <= addr_count_q + 1'b1;
          end
          // The new address replaces the one taken, or goes straight out
          2'b11:   if (addr_count_q != '0) addr_q[0] <= rd_rsp_row_i.next2;
          default: ;
        endcase
      end
    end
  end

  // Urgency of the read stream, from the state of the next cycle
  assign frame_fire = slot_fire && !slot_stage_q;
  assign slot_frame_d = slot_open ? load_frame : slot_valid_q && !slot_stage_q;
  assign cells_d = start_i ? start_desc_i.cells : cells_q;
  assign granted_d = start_i ? '0 : granted_q + FRAME_CELLS_W'(frame_fire);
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

  assign rd_valid_o = slot_valid_q;
  assign rd_req_o = slot_req_q;
  assign rd_urgent_o = urgent_q;

  `BJ_ASSERT(ReaderReqHeld, rd_valid_o && !rd_ready_i |=> rd_valid_o)
  `BJ_ASSERT(ReaderReqStable, rd_valid_o && !rd_ready_i && !displace |=> $stable(rd_req_o))
  `BJ_ASSERT(ReaderRspExpected, rd_rsp_valid_i == flight_out.valid)
  `BJ_ASSERT(ReaderCellRoom, frame_rsp |-> cell_in_ready)
  `BJ_ASSERT(ReaderInFlightBound, pend_q <= PendW'(InFlight))
  `BJ_ASSERT(ReaderAddrBound, 32'(addr_count_q) + 32'(pend_q) <= InFlight)
  `BJ_ASSERT(ReaderStartIdle, start_i |-> pend_q == '0 && addr_count_q == '0)
  `BJ_ASSERT(ReaderLastAtEnd, frame_rsp |-> rd_rsp_row_i.last == (return_index_q + 1'b1 == cells_q))
  `BJ_ASSERT(ReaderGrantedBound, 32'(granted_q) + 2 <= 32'(cells_q) || cells_q < FRAME_CELLS_W'(3))
  `BJ_ASSERT(ReaderStartRead, start_read && !park_valid_q |-> load_frame)
  `BJ_ASSERT(ReaderParkOnlyStage, displace |-> slot_stage_q)
  `BJ_ASSERT(
      ReaderFrameHeld,
      slot_valid_q && !slot_stage_q && !rd_ready_i |=> slot_valid_q && !slot_stage_q && $stable
      (slot_req_q))
  `BJ_ASSERT_KNOWN(ReaderValidKnown, rd_valid_o)
  `BJ_ASSERT_KNOWN(ReaderUrgentKnown, rd_urgent_o)

endmodule
