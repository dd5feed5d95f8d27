// Cell reader of one transmit side. It reads cells 2 and up of the frame in
// progress, keeping two reads in flight from the next-two pointers, and fills
// the gaps with staging reads. A read is only issued when the cell FIFO has
// room for its row, because the bank returns rows without a ready. The read
// stream is flagged urgent while the frame still has reads to grant and fewer
// than two of its rows are in the FIFO or on their way back.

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

  // Request register
  logic slot_valid_q;
  logic slot_stage_q;
  logic [TagW-1:0] slot_tag_q;
  bj_rd_req_t slot_req_q;

  flight_t [RD_LAT-1:0] flight_q;
  flight_t flight_out;

  logic slot_free;
  logic slot_fire;
  logic load_frame;
  logic load_stage;
  logic frame_rsp;
  logic push_addr;
  logic [CellCountW-1:0] cell_count;
  logic cell_in_ready;
  logic unused_desc;
  logic frame_fire;
  logic reads_remain;
  logic [PendW-1:0] returning;

  assign slot_fire = slot_valid_q && rd_ready_i;
  assign slot_free = !slot_valid_q || rd_ready_i;
  assign flight_out = flight_q[RD_LAT-1];
  assign frame_rsp = rd_rsp_valid_i && !flight_out.stage;
  assign stage_rsp_valid_o = rd_rsp_valid_i && flight_out.stage;
  assign stage_rsp_tag_o = flight_out.tag;
  assign stage_rsp_row_o = rd_rsp_row_i;

  // Frame reads go ahead of staging reads
  assign load_frame = slot_free && addr_count_q != '0 && pend_q < PendW'(InFlight)
      && 32'(cell_count) + 32'(pend_q) < CellDepth;
  // No staging read in a start cycle, so cell 2 finds the slot free next cycle
  assign load_stage = slot_free && !load_frame && stage_valid_i && !start_i;
  assign stage_ready_o = load_stage;

  // A returned row points two cells ahead
  assign push_addr = frame_rsp && 32'(return_index_q) + 2 < 32'(cells_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= 1'b0;
      slot_stage_q <= 1'b0;
      slot_tag_q   <= '0;
      slot_req_q   <= '0;
    end else if (slot_free) begin
      slot_valid_q <= load_frame || load_stage;
      slot_stage_q <= load_stage;
      slot_tag_q   <= stage_tag_i;
      if (load_frame) begin
        slot_req_q      <= frame_req_q;
        slot_req_q.addr <= addr_q[0];
      end else begin
        slot_req_q <= stage_req_i;
      end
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_q        <= '0;
      return_index_q <= '0;
      frame_req_q    <= '0;
      addr_q         <= '0;
      addr_count_q   <= '0;
      pend_q         <= '0;
    end else if (start_i) begin
      cells_q            <= start_desc_i.cells;
      return_index_q     <= FRAME_CELLS_W'(2);
      frame_req_q.addr   <= '0;
      frame_req_q.fanout <= start_desc_i.fanout;
      frame_req_q.stream <= start_desc_i.stream;
      frame_req_q.aclass <= start_desc_i.aclass;
      addr_q[0]          <= start_next1_i;
      addr_q[1]          <= start_next2_i;
      if (start_desc_i.cells > FRAME_CELLS_W'(3)) addr_count_q <= 2'd2;
      else if (start_desc_i.cells == FRAME_CELLS_W'(3)) addr_count_q <= 2'd1;
      else addr_count_q <= 2'd0;
    end else begin
      pend_q <= pend_q + PendW'(load_frame) - PendW'(frame_rsp);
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
        // One address left, so the new one takes its place
        2'b11:   addr_q[0] <= rd_rsp_row_i.next2;
        default: ;
      endcase
    end
  end

  // Urgency of the read stream
  assign frame_fire = slot_fire && !slot_stage_q;
  assign reads_remain = 32'(granted_q) + 2 < 32'(cells_q);
  assign returning = pend_q - PendW'(slot_valid_q && !slot_stage_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      urgent_q  <= 1'b0;
    end else begin
      if (start_i) granted_q <= '0;
      else if (frame_fire) granted_q <= granted_q + 1'b1;
      urgent_q <= !start_i && reads_remain && 32'(cell_count) + 32'(returning) < UrgentLead;
    end
  end

  bj_fifo #(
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

  `BJ_ASSERT(ReaderReqStable, rd_valid_o && !rd_ready_i |=> rd_valid_o && $stable(rd_req_o))
  `BJ_ASSERT(ReaderRspExpected, rd_rsp_valid_i == flight_out.valid)
  `BJ_ASSERT(ReaderCellRoom, frame_rsp |-> cell_in_ready)
  `BJ_ASSERT(ReaderInFlightBound, pend_q <= PendW'(InFlight))
  `BJ_ASSERT(ReaderAddrBound, 32'(addr_count_q) + 32'(pend_q) <= InFlight)
  `BJ_ASSERT(ReaderStartIdle, start_i |-> pend_q == '0 && addr_count_q == '0)
  `BJ_ASSERT(ReaderLastAtEnd, frame_rsp |-> rd_rsp_row_i.last == (return_index_q + 1'b1 == cells_q))
  `BJ_ASSERT(ReaderGrantedBound, 32'(granted_q) + 2 <= 32'(cells_q) || cells_q < FRAME_CELLS_W'(3))
  `BJ_ASSERT(ReaderNoStageAtStart, start_i |-> !stage_ready_o)
  `BJ_ASSERT_KNOWN(ReaderValidKnown, rd_valid_o)
  `BJ_ASSERT_KNOWN(ReaderUrgentKnown, rd_urgent_o)

endmodule
