// Receive contexts of the commit stage. Each context queues its results and
// end records in order and counts the frames that have a result but are not
// yet discarded or linked. Results come in one a cycle, so the result queues of all
// contexts share one RAM, and each context keeps only the fields that
// policing needs of its head result in flops, where the arbiter sees every
// head at once. The whole result stays in its slot until the frame has left
// the frame register, which reads it back from a second RAM. End records of
// several contexts can arrive in one cycle and stay in flop FIFOs.

`include "bj_assert.svh"

module bj_commit_context
  import bj_pkg::*;
#(
    localparam int SLOT_ADDR_W = $clog2(NUM_STREAMS * COMMIT_DEPTH)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            res_valid_i,
    input  bj_fwd_res_t                                     res_i,
    input  logic        [NUM_STREAMS-1:0]                   end_valid_i,
    input  bj_end_t     [NUM_STREAMS-1:0]                   end_i,
    output logic        [NUM_STREAMS-1:0]                   ready_o,
    // Heads of the selected context and the slot of its result
    input  logic        [NUM_STREAMS-1:0]                   select_i,
    output bj_commit_head_t                                 head_o,
    output bj_end_t                                         end_o,
    output logic        [  SLOT_ADDR_W-1:0]                 slot_o,
    input  logic        [NUM_STREAMS-1:0]                   take_i,
    // Whole result of the frame register's frame, a cycle after its load
    input  logic                                            frame_load_i,
    input  logic        [  SLOT_ADDR_W-1:0]                 frame_slot_i,
    output bj_fwd_res_t                                     frame_res_o,
    input  logic        [NUM_STREAMS-1:0]                   settle_i,
    input  logic        [NUM_STREAMS-1:0]                   linked_i,
    output logic        [NUM_STREAMS-1:0][COMMIT_CNT_W-1:0] pending_o
);

  localparam int FifoCountW = $clog2(COMMIT_DEPTH + 1);
  localparam int SlotW = $clog2(COMMIT_DEPTH);
  localparam int RamDepth = NUM_STREAMS * COMMIT_DEPTH;
  localparam int RamAddrW = SLOT_ADDR_W;

  function automatic logic [RamAddrW-1:0] slot_addr(input int stream, input logic [SlotW-1:0] slot);
    return RamAddrW'(stream * COMMIT_DEPTH) + RamAddrW'(slot);
  endfunction

  function automatic logic [SlotW-1:0] bump(input logic [SlotW-1:0] slot);
    return slot == SlotW'(COMMIT_DEPTH - 1) ? '0 : slot + 1'b1;
  endfunction

  logic [NUM_STREAMS-1:0] push;
  logic [NUM_STREAMS-1:0] more;
  logic [NUM_STREAMS-1:0] load_in;
  logic [NUM_STREAMS-1:0] load_ram;
  logic [NUM_STREAMS-1:0] fetch_d, fetch_q;
  logic [NUM_STREAMS-1:0][FifoCountW-1:0] count_q;
  logic [NUM_STREAMS-1:0][SlotW-1:0] rd_slot_q, wr_slot_q;
  bj_commit_head_t [NUM_STREAMS-1:0] head_q;
  bj_commit_head_t head_in;

  logic ram_we;
  logic [RamAddrW-1:0] ram_waddr;
  logic ram_re;
  logic [RamAddrW-1:0] ram_raddr;
  bj_commit_head_t ram_rdata;
  logic [RamAddrW-1:0] frame_slot_q;
  logic [RamAddrW-1:0] frame_raddr;

  // Result queues. Every result is written to its slot in both RAMs. Its
  // head fields are also loaded into the head flops when the queue is empty
  // after this cycle's take, and a take that leaves results behind reads the
  // next head from the RAM, which is the head in the next cycle.
  always_comb begin
    ram_waddr = '0;
    ram_re    = 1'b0;
    ram_raddr = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      push[s]     = res_valid_i && res_i.stream == bj_stream_t'(s);
      more[s]     = count_q[s] > FifoCountW'(take_i[s]);
      load_in[s]  = push[s] && !more[s];
      load_ram[s] = fetch_q[s] && !take_i[s];
      fetch_d[s]  = take_i[s] && more[s];
      if (push[s]) ram_waddr = slot_addr(s, wr_slot_q[s]);
      if (fetch_d[s]) begin
        ram_re    = 1'b1;
        ram_raddr = slot_addr(s, bump(rd_slot_q[s]));
      end
    end
  end

  assign ram_we  = res_valid_i;

  always_comb begin
    head_in.psfp     = res_i.psfp;
    head_in.filter   = res_i.filter;
    head_in.sgate    = res_i.sgate;
    head_in.meter_en = res_i.meter_en;
    head_in.meter    = res_i.meter;
    head_in.max_sdu  = res_i.max_sdu;
    head_in.dei      = res_i.dei;
    head_in.drop     = res_i.drop;
    head_in.dest     = res_i.dest;
  end

  bj_ram_tp #(
      .DEPTH(RamDepth),
      .WIDTH($bits(bj_commit_head_t))
  ) u_head_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(head_in),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Whole results, read every cycle for the frame in the frame register. A
  // slot is written again only after its frame has retired, because the
  // receive credit bounds a context's frames from result to retire.
  assign frame_raddr = frame_load_i ? frame_slot_i : frame_slot_q;

  bj_ram_tp #(
      .DEPTH(RamDepth),
      .WIDTH($bits(bj_fwd_res_t))
  ) u_res_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(res_i),
      .re_i   (1'b1),
      .raddr_i(frame_raddr),
      .rdata_o(frame_res_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frame_slot_q <= '0;
    end else begin
      frame_slot_q <= frame_raddr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      rd_slot_q <= '0;
      wr_slot_q <= '0;
      fetch_q   <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        count_q[s] <= count_q[s] + FifoCountW'(push[s]) - FifoCountW'(take_i[s]);
        if (take_i[s]) rd_slot_q[s] <= bump(rd_slot_q[s]);
        if (push[s]) wr_slot_q[s] <= bump(wr_slot_q[s]);
      end
      fetch_q <= fetch_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (load_in[s]) head_q[s] <= head_in;
      else if (load_ram[s]) head_q[s] <= ram_rdata;
    end
  end

  // End records
  logic [NUM_STREAMS-1:0] end_in_ready;
  logic [NUM_STREAMS-1:0] end_out_valid;
  logic [NUM_STREAMS-1:0][FifoCountW-1:0] end_count;
  bj_end_t [NUM_STREAMS-1:0] end_head;

  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_end
    bj_fifo #(
        .WIDTH($bits(bj_end_t)),
        .DEPTH(COMMIT_DEPTH)
    ) u_end_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .clear_i    (1'b0),
        .in_valid_i (end_valid_i[s]),
        .in_ready_o (end_in_ready[s]),
        .in_data_i  (end_i[s]),
        .out_valid_o(end_out_valid[s]),
        .out_ready_i(take_i[s]),
        .out_data_o (end_head[s]),
        .count_o    (end_count[s])
    );
  end

  // Heads of the selected context; a head being fetched is still in the RAM
  always_comb begin
    head_o = '0;
    end_o    = '0;
    slot_o   = '0;
    for (int s = 0; s < NUM_STREAMS; s++) begin
      ready_o[s] = count_q[s] != '0 && end_out_valid[s];
      if (select_i[s] && !fetch_q[s]) head_o = head_o | head_q[s];
      if (select_i[s]) begin
        end_o  = end_o | end_head[s];
        slot_o = slot_o | slot_addr(s, rd_slot_q[s]);
      end
    end
    if ((select_i & fetch_q) != '0) head_o = head_o | ram_rdata;
  end

  // Frames awaiting commit
  logic [NUM_STREAMS-1:0][COMMIT_CNT_W-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        pending_q[s] <= pending_q[s] + COMMIT_CNT_W'(push[s]) - COMMIT_CNT_W'(settle_i[s]) -
            COMMIT_CNT_W'(linked_i[s]);
      end
    end
  end

  assign pending_o = pending_q;

  // The receive adapter's credit keeps both queues from overflowing
  for (genvar s = 0; s < NUM_STREAMS; s++) begin : g_checks
    `BJ_ASSERT(ResQueueNoOverflow, push[s] |-> 32'(count_q[s]) < COMMIT_DEPTH)
    `BJ_ASSERT(EndFifoNoOverflow, end_valid_i[s] |-> end_in_ready[s])
    `BJ_ASSERT(EndNotAheadOfFrames, 32'(end_count[s]) <= COMMIT_DEPTH)
    `BJ_ASSERT(ResCountedPending, COMMIT_CNT_W'(count_q[s]) <= pending_q[s])
    // The receive credit returns at the answer, and the linker holds one
    // frame while the next one's answer comes, so two more can be pending
    `BJ_ASSERT(PendingBound, 32'(pending_q[s]) <= COMMIT_DEPTH + 2)
    `BJ_ASSERT(SettleHasPending, settle_i[s] |-> pending_q[s] != '0 || push[s])
    `BJ_ASSERT(LinkedHasPending, linked_i[s] |-> pending_q[s] != '0)
    `BJ_ASSERT(TwoLeaveTwoPending, settle_i[s] && linked_i[s] |-> 32'(pending_q[s]) >= 2)
    `BJ_ASSERT(TakeWhenReady, take_i[s] |-> ready_o[s])
    `BJ_ASSERT(FetchOnlyQueued, fetch_q[s] |-> count_q[s] != '0)
  end
  `BJ_ASSERT(OneFetch, $onehot0(fetch_q))
  `BJ_ASSERT(OneTake, $onehot0(take_i))
  `BJ_ASSERT(OneSelect, $onehot0(select_i))
  `BJ_ASSERT_KNOWN(ReadyKnown, ready_o)

endmodule
