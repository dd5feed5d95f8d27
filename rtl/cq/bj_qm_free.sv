// Free entries of the descriptor pool. Entries never used yet come from a
// bump pointer and returned ones from a FIFO in RAM, so nothing needs
// initializing. A short flop FIFO in front hands out one entry per cycle.
// We also keep the free count less the entries promised to copies still to
// be linked, and check each stored enqueue against it and the express
// reserve in its handshake cycle.

`include "bj_assert.svh"

module bj_qm_free
  import bj_pkg::*;
#(
    parameter int FIRST_FREE = 0,
    parameter int COPIES_W   = 4
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // Returned entries
    input  logic                  return_i,
    input  logic [DESC_IDX_W-1:0] return_entry_i,
    // Enqueue check; copies_i counts every candidate copy and
    // express_copies_i those to express queues
    input  logic [DESC_CNT_W-1:0] reserve_i,
    input  logic [  COPIES_W-1:0] copies_i,
    input  logic [  COPIES_W-1:0] express_copies_i,
    output logic                  express_ok_o,
    output logic                  preempt_ok_o,
    input  logic                  promise_i,
    output logic [DESC_CNT_W-1:0] avail_o,
    // Entries handed out
    output logic                  alloc_valid_o,
    input  logic                  alloc_take_i,
    output logic [DESC_IDX_W-1:0] alloc_entry_o,
    // Free entries held in any stage
    output logic [DESC_CNT_W-1:0] free_o
);

  localparam int AheadDepth = 6;
  // Read latency of bj_ram_banked
  localparam int FetchLatency = 3;
  localparam int FlightW = $clog2(FetchLatency + 1);
  localparam int AheadCountW = $clog2(AheadDepth + 1);

  logic [DESC_CNT_W-1:0] bump_q;
  logic [DESC_IDX_W-1:0] write_ptr_q;
  logic [DESC_IDX_W-1:0] read_ptr_q;
  logic [DESC_CNT_W-1:0] stored_q;
  logic [FetchLatency-1:0] fetch_q;
  logic [FetchLatency-1:0] fetch_bump_q;
  logic [FetchLatency-1:0][DESC_IDX_W-1:0] fetch_entry_q;
  logic [FlightW-1:0] flight;
  logic [DESC_IDX_W-1:0] ram_entry;
  logic ram_wready;
  logic [AheadCountW-1:0] ahead_count;
  logic ahead_in_ready;
  logic bump_left;
  logic fetch;
  logic fetch_bump;
  logic fetch_ram;

  // Fetch one entry per cycle while the ahead FIFO has room
  assign bump_left = bump_q != DESC_CNT_W'(NUM_DESC);
  always_comb begin
    flight = '0;
    for (int i = 0; i < FetchLatency; i++) flight = flight + FlightW'(fetch_q[i]);
  end

  assign fetch = (32'(ahead_count) + 32'(flight) < AheadDepth) && (bump_left || stored_q != '0);
  assign fetch_bump = fetch && bump_left;
  assign fetch_ram = fetch && !bump_left;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bump_q <= DESC_CNT_W'(FIRST_FREE);
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      fetch_q <= '0;
      fetch_bump_q <= '0;
      fetch_entry_q <= '0;
    end else begin
      if (fetch_bump) bump_q <= bump_q + 1'b1;
      if (return_i) write_ptr_q <= write_ptr_q + 1'b1;
      if (fetch_ram) read_ptr_q <= read_ptr_q + 1'b1;
      stored_q <= stored_q + DESC_CNT_W'(return_i) - DESC_CNT_W'(fetch_ram);
      fetch_q <= {fetch_q[FetchLatency-2:0], fetch};
      fetch_bump_q <= {fetch_bump_q[FetchLatency-2:0], fetch_bump};
      fetch_entry_q <= {fetch_entry_q[FetchLatency-2:0], DESC_IDX_W'(bump_q)};
    end
  end

  // Returned entries; a read never meets a write of the same slot because
  // only slots written in earlier cycles are counted in stored_q. Both
  // pointers step through the banks in turn, so a write that loses its bank
  // to a read is written in the next cycle and the park never fills.
  bj_ram_banked #(
      .DEPTH(NUM_DESC),
      .WIDTH(DESC_IDX_W),
      .BANKS(8),
      .PARK (6)
  ) u_ram (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .we_i    (return_i),
      .waddr_i (write_ptr_q),
      .wdata_i (return_entry_i),
      .wready_o(ram_wready),
      .re_i    (fetch_ram),
      .raddr_i (read_ptr_q),
      .rdata_o (ram_entry)
  );

  // Entries ready to hand out
  bj_fifo #(
      .WIDTH(DESC_IDX_W),
      .DEPTH(AheadDepth)
  ) u_ahead (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (fetch_q[FetchLatency-1]),
      .in_ready_o (ahead_in_ready),
      .in_data_i  (fetch_bump_q[FetchLatency-1] ? fetch_entry_q[FetchLatency-1] : ram_entry),
      .out_valid_o(alloc_valid_o),
      .out_ready_i(alloc_take_i),
      .out_data_o (alloc_entry_o),
      .count_o    (ahead_count)
  );

  assign free_o = DESC_CNT_W'(NUM_DESC) - bump_q + stored_q + DESC_CNT_W'(ahead_count) +
      DESC_CNT_W'(flight);

  // Entries not yet promised. Express copies may take every one of them, and
  // the copies of a frame with a preemptable copy are taken only when the
  // reserve is left afterwards. Only the copy counts arrive late, so both
  // checks are single compares against flop values.
  logic [DESC_CNT_W-1:0] avail_q;
  logic [DESC_CNT_W-1:0] avail_base;
  logic [  DESC_CNT_W:0] spare;

  assign spare        = {1'b0, avail_q} - {1'b0, reserve_i};
  assign express_ok_o = DESC_CNT_W'(express_copies_i) <= avail_q;
  assign preempt_ok_o = !spare[DESC_CNT_W] && DESC_CNT_W'(copies_i) <= spare[DESC_CNT_W-1:0];
  assign avail_base   = avail_q + DESC_CNT_W'(return_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= DESC_CNT_W'(NUM_DESC - FIRST_FREE);
    end else if (promise_i && preempt_ok_o) begin
      avail_q <= avail_base - DESC_CNT_W'(copies_i);
    end else if (promise_i && express_ok_o) begin
      avail_q <= avail_base - DESC_CNT_W'(express_copies_i);
    end else begin
      avail_q <= avail_base;
    end
  end

  assign avail_o = avail_q;

  // Checks
  `BJ_ASSERT(AheadHasRoom, fetch_q[FetchLatency-1] |-> ahead_in_ready)
  `BJ_ASSERT(ReturnNeverWaits, return_i |-> ram_wready)
  `BJ_ASSERT(TakeWhenValid, alloc_take_i |-> alloc_valid_o)
  `BJ_ASSERT(BumpInRange, 32'(bump_q) <= NUM_DESC)
  `BJ_ASSERT(StoredInRange, 32'(stored_q) <= NUM_DESC)
  `BJ_ASSERT(FreeInRange, 32'(free_o) <= NUM_DESC)
  `BJ_ASSERT(AvailHeld, avail_q <= free_o)
  `BJ_ASSERT(ExpressWithinCopies, express_copies_i <= copies_i)
  `BJ_ASSERT(PreemptKeepsReserve,
             promise_i && preempt_ok_o |-> 32'(avail_q) >= 32'(copies_i) + 32'(reserve_i))
  `BJ_ASSERT(ReturnNotFromBump, return_i |-> 32'(return_entry_i) < 32'(bump_q))
  `BJ_ASSERT_KNOWN(AllocValidKnown, alloc_valid_o)

endmodule
