// Descriptor ownership on the free side of the queue manager. The harness
// plays the enqueue check, the linker and the queues: it promises copies
// with a free reserve and a free split into express and preemptable copies,
// takes an entry only for a promised copy and when one is offered, and
// returns only entries it holds. We show that every entry handed out is one
// the harness does not hold, that the free count is exact, that promised
// copies never outnumber the free entries, and that a frame with a
// preemptable copy is taken only when it leaves the reserve free. The
// queue_order job assumes the first two of the unit's free list.

module bj_fv_queue_free
  import bj_pkg::*;
#(
    parameter int CopiesW = $clog2(NUM_PORTS + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  return_i,
    input logic [DESC_IDX_W-1:0] return_entry_i,
    input logic                  take_i,
    input logic                  promise_i,
    input logic [  CopiesW-1:0]  copies_i,
    input logic [  CopiesW-1:0]  express_copies_i,
    input logic [DESC_CNT_W-1:0] reserve_i
);

  localparam int Pool = NUM_DESC - NUM_QUEUES;
  localparam int Banks = 8;
  localparam int BankW = 3;
  localparam int Rows = NUM_DESC / Banks;
  localparam int FreePark = 6;
  localparam int AheadDepth = 6;
  localparam int FetchLatency = 3;
  localparam int FreeSlots = Pool + 2 * FetchLatency + AheadDepth;

  logic alloc_valid;
  logic [DESC_IDX_W-1:0] alloc_entry;
  logic [DESC_CNT_W-1:0] free_count;
  logic alloc_take;
  logic express_ok;
  logic preempt_ok;
  logic [DESC_CNT_W-1:0] avail;
  logic [DESC_CNT_W-1:0] promised_q;

  assign alloc_take = take_i && alloc_valid && promised_q != '0;

  bj_qm_free #(
      .FIRST_FREE(NUM_QUEUES),
      .COPIES_W  (CopiesW)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .return_i        (return_i),
      .return_entry_i  (return_entry_i),
      .reserve_i       (reserve_i),
      .copies_i        (copies_i),
      .express_copies_i(express_copies_i),
      .express_ok_o    (express_ok),
      .preempt_ok_o    (preempt_ok),
      .promise_i       (promise_i),
      .avail_o         (avail),
      .alloc_valid_o   (alloc_valid),
      .alloc_take_i    (alloc_take),
      .alloc_entry_o   (alloc_entry),
      .free_o          (free_count)
  );

  // Copies taken by the rule: express copies while they fit the unpromised
  // free entries, and all copies of a frame with a preemptable copy only
  // when they leave the reserve
  logic express_fit;
  logic all_fit;
  logic preempt_taken;
  logic [CopiesW-1:0] taken;

  assign express_fit = 32'(express_copies_i) <= 32'(avail);
  assign all_fit = 32'(copies_i) + 32'(reserve_i) <= 32'(avail);
  assign preempt_taken = promise_i && all_fit && copies_i != express_copies_i;
  assign taken = !promise_i ? '0 : all_fit ? copies_i : express_fit ? express_copies_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      promised_q <= '0;
    end else begin
      promised_q <= promised_q + DESC_CNT_W'(taken) - DESC_CNT_W'(alloc_take);
    end
  end

  // History for the reserve check
  logic preempt_taken_q;
  logic [DESC_CNT_W-1:0] reserve_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      preempt_taken_q <= 1'b0;
      reserve_q <= '0;
    end else begin
      preempt_taken_q <= preempt_taken;
      reserve_q <= reserve_i;
    end
  end

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Entries held outside the free list, the queue tails at reset
  logic [NUM_DESC-1:0] held_d, held_q;

  always_comb begin
    held_d = held_q;
    if (return_i) held_d[return_entry_i] = 1'b0;
    if (alloc_take) held_d[alloc_entry] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NUM_DESC; e++) held_q[e] <= e < NUM_QUEUES;
    end else begin
      held_q <= held_d;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    if (return_i) assume (held_q[return_entry_i]);
    assume (express_copies_i <= copies_i);
    assume (32'(copies_i) <= NUM_PORTS);
  end

  // Free list RAM as a read would see it
  logic [NUM_DESC-1:0][DESC_IDX_W-1:0] free_store;
  logic [NUM_DESC-1:0][DESC_IDX_W-1:0] free_row;
  logic [Banks-1:0][DESC_IDX_W-1:0] free_bank_out;

  for (genvar b = 0; b < Banks; b++) begin : g_free_bank
    for (genvar r = 0; r < Rows; r++) begin : g_row
      assign free_store[r*Banks+b] = u_dut.u_ram.g_bank[b].u_ram.g_flops.mem[r];
    end
    assign free_bank_out[b] = u_dut.u_ram.g_bank[b].u_ram.g_flops.rdata_q;
  end

  always_comb begin
    for (int a = 0; a < NUM_DESC; a++) begin
      free_row[a] = free_store[a];
      for (int i = 0; i < FreePark; i++) begin
        if (u_dut.u_ram.park_valid_q[i] && 32'(u_dut.u_ram.park_addr_q[i]) == a) begin
          free_row[a] = u_dut.u_ram.park_data_q[i];
        end
      end
      if (u_dut.u_ram.we_q && 32'(u_dut.u_ram.waddr_q) == a) free_row[a] = u_dut.u_ram.wdata_q;
    end
  end

  // Pointers and stages
  logic [15:0] stage_ok;
  logic [FetchLatency-1:0] fetch_ram;
  logic [DESC_IDX_W-1:0] write_ptr;
  logic [DESC_IDX_W-1:0] read_ptr;
  logic [DESC_CNT_W-1:0] bump;
  logic [DESC_CNT_W-1:0] stored;
  logic [DESC_IDX_W-1:0] park_addr;
  logic [$clog2(AheadDepth+1)-1:0] ahead_count;

  assign fetch_ram = u_dut.fetch_q & ~u_dut.fetch_bump_q;
  assign write_ptr = u_dut.write_ptr_q;
  assign read_ptr = u_dut.read_ptr_q;
  assign bump = u_dut.bump_q;
  assign stored = u_dut.stored_q;
  assign park_addr = u_dut.u_ram.park_addr_q[u_dut.u_ram.park_head_q];
  assign ahead_count = u_dut.u_ahead.count_q;

  always_comb begin
    int flight;
    int park_head;
    int park_count;
    stage_ok = '1;
    flight = 0;
    for (int k = 0; k < FetchLatency; k++) flight = flight + 32'(u_dut.fetch_q[k]);
    park_head = 32'(u_dut.u_ram.park_head_q);
    park_count = 32'(u_dut.u_ram.park_count_q);

    if (32'(bump) > NUM_DESC || 32'(bump) < NUM_QUEUES) stage_ok[0] = 1'b0;
    if (32'(stored) > Pool) stage_ok[1] = 1'b0;
    if (write_ptr != read_ptr + DESC_IDX_W'(stored)) stage_ok[2] = 1'b0;
    if ((u_dut.fetch_bump_q & ~u_dut.fetch_q) != '0) stage_ok[3] = 1'b0;
    if (32'(ahead_count) + flight > AheadDepth) stage_ok[4] = 1'b0;
    if (32'(u_dut.u_ahead.wr_ptr_q) != (32'(u_dut.u_ahead.rd_ptr_q) + 32'(ahead_count)) % AheadDepth) begin
      stage_ok[5] = 1'b0;
    end
    if (32'(u_dut.u_ahead.rd_ptr_q) >= AheadDepth) stage_ok[6] = 1'b0;

    // Return RAM
    if (u_dut.u_ram.we_q && (u_dut.u_ram.waddr_q != write_ptr - 1'b1 || stored == '0)) begin
      stage_ok[7] = 1'b0;
    end
    if (u_dut.u_ram.re_q != fetch_ram[0]) stage_ok[8] = 1'b0;
    if (u_dut.u_ram.re_q && u_dut.u_ram.raddr_q != read_ptr - 1'b1) stage_ok[9] = 1'b0;
    if (u_dut.u_ram.read_q != fetch_ram[1]) stage_ok[10] = 1'b0;

    // At most one parked return, the one before the newest, and its bank
    // is never read in the next cycle because reads step through the banks
    if (park_count > 1 || park_head >= FreePark) stage_ok[11] = 1'b0;
    if (32'(u_dut.u_ram.park_tail_q) != (park_head + park_count) % FreePark) stage_ok[12] = 1'b0;
    for (int i = 0; i < FreePark; i++) begin
      if (u_dut.u_ram.park_valid_q[i] != (park_count == 1 && i == park_head)) stage_ok[13] = 1'b0;
    end
    if (park_count == 1) begin
      if (park_addr != write_ptr - 1'b1 - DESC_IDX_W'(u_dut.u_ram.we_q)) stage_ok[14] = 1'b0;
      if (u_dut.u_ram.re_q && BankW'(u_dut.u_ram.raddr_q) == BankW'(park_addr)) stage_ok[15] = 1'b0;
    end
  end

  // Every free entry in exactly one place, never held and never one the
  // bump pointer has still to hand out
  logic [FreeSlots-1:0] slot_valid;
  logic [FreeSlots-1:0][DESC_IDX_W-1:0] slot_entry;
  logic [3:0] slots_ok;
  int free_total;

  always_comb begin
    for (int i = 0; i < Pool; i++) begin
      slot_valid[i] = 32'(stored) > i;
      slot_entry[i] = free_row[read_ptr+DESC_IDX_W'(i)];
    end
    slot_valid[Pool] = fetch_ram[0];
    slot_entry[Pool] = free_row[u_dut.u_ram.raddr_q];
    slot_valid[Pool+1] = fetch_ram[1];
    slot_entry[Pool+1] = u_dut.u_ram.forward_q ? u_dut.u_ram.forward_data_q :
        free_bank_out[u_dut.u_ram.read_bank_q];
    slot_valid[Pool+2] = fetch_ram[2];
    slot_entry[Pool+2] = u_dut.u_ram.rdata_q;
    for (int k = 0; k < FetchLatency; k++) begin
      slot_valid[Pool+FetchLatency+k] = u_dut.fetch_bump_q[k];
      slot_entry[Pool+FetchLatency+k] = u_dut.fetch_entry_q[k];
    end
    for (int i = 0; i < AheadDepth; i++) begin
      slot_valid[Pool+2*FetchLatency+i] = 32'(ahead_count) > i;
      slot_entry[Pool+2*FetchLatency+i] =
          u_dut.u_ahead.slot_q[(32'(u_dut.u_ahead.rd_ptr_q)+i)%AheadDepth];
    end

    slots_ok = '1;
    for (int i = 0; i < FreeSlots; i++) begin
      if (slot_valid[i]) begin
        if (held_q[slot_entry[i]]) slots_ok[0] = 1'b0;
        if (32'(slot_entry[i]) >= 32'(bump)) slots_ok[1] = 1'b0;
        for (int j = i + 1; j < FreeSlots; j++) begin
          if (slot_valid[j] && slot_entry[i] == slot_entry[j]) slots_ok[2] = 1'b0;
        end
      end
    end
    for (int e = 0; e < NUM_DESC; e++) begin
      if (e >= 32'(bump) && held_q[e]) slots_ok[3] = 1'b0;
    end

    free_total = 0;
    for (int e = 0; e < NUM_DESC; e++) free_total = free_total + 32'(!held_q[e]);
  end

  always_comb begin
    if (rst_ni) begin
      assert (!alloc_valid || !held_q[alloc_entry]);
      assert (32'(free_count) == free_total);
      assert (32'(avail) + 32'(promised_q) == free_total);
      assert (express_ok == express_fit);
      assert (preempt_ok == all_fit);
      assert (!preempt_taken_q || avail >= reserve_q);
      assert (!return_i || u_dut.ram_wready);
      assert (stage_ok == '1);
      assert (slots_ok == '1);
    end
  end

endmodule
