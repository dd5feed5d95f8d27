// Formal harness of a bank's slot arbiter (bj_bm_arbiter) at full size: 9
// express readers, 9 preemptable readers and 21 writers and discard lanes.
// Every requester holds its request until granted, as the bank's clients
// do, the slots alternate from either phase, and the urgent flags are free
// except that the two sides of a port are never urgent together.
// We count the wait of one requester per group, picked freely at reset and
// then fixed, so the proof covers every requester while the solver only
// carries three wait counters. With a counter for each of the 39 and the
// steal gap counter, PDR found no proof in over an hour. BJ_FV_URGENT selects
// the urgent bound with a full steal budget, which gets a job of its own.

module bj_fv_bank_arbiter (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        phase_i,
    input logic [ 3:0] exp_sel_i,
    input logic [ 3:0] pre_sel_i,
    input logic [ 4:0] write_sel_i,
    input logic [ 8:0] exp_req_i,
    input logic [ 8:0] exp_urgent_i,
    input logic [ 8:0] pre_req_i,
    input logic [ 8:0] pre_urgent_i,
    input logic [20:0] write_req_i
);

  localparam int NumExp = 9;
  localparam int NumPre = 9;
  localparam int NumWrite = 21;
  localparam int ExpSelW = 4;
  localparam int PreSelW = 4;
  localparam int WriteSelW = 5;
  localparam int WaitW = 6;
  localparam int WriteBound = 49;
  localparam int ReadBound = 35;
  localparam int ExpNoPreBound = 17;
  localparam int ExpAloneBound = 8;
  localparam int UrgentBound = 17;
  localparam int UrgentRichBound = 9;
  localparam int StealWindow = 50;

  logic write_slot_q;
  logic [NumExp-1:0] exp_gnt;
  logic [NumPre-1:0] pre_gnt;
  logic [NumWrite-1:0] write_gnt;

  bj_bm_arbiter #(
      .NUM_EXP  (NumExp),
      .NUM_PRE  (NumPre),
      .NUM_WRITE(NumWrite)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_slot_i(write_slot_q),
      .exp_req_i   (exp_req_i),
      .exp_urgent_i(exp_urgent_i),
      .pre_req_i   (pre_req_i),
      .pre_urgent_i(pre_urgent_i),
      .write_req_i (write_req_i),
      .exp_gnt_o   (exp_gnt),
      .pre_gnt_o   (pre_gnt),
      .write_gnt_o (write_gnt)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Slot phase and tracked requesters, taken at reset
  logic [ExpSelW-1:0] exp_sel_q;
  logic [PreSelW-1:0] pre_sel_q;
  logic [WriteSelW-1:0] write_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= phase_i;
      exp_sel_q <= exp_sel_i;
      pre_sel_q <= pre_sel_i;
      write_sel_q <= write_sel_i;
    end else begin
      write_slot_q <= !write_slot_q;
    end
  end

  // Requests held until granted
  logic [NumExp-1:0] exp_held_q;
  logic [NumPre-1:0] pre_held_q;
  logic [NumWrite-1:0] write_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_held_q <= '0;
      pre_held_q <= '0;
      write_held_q <= '0;
    end else begin
      exp_held_q <= exp_req_i & ~exp_gnt;
      pre_held_q <= pre_req_i & ~pre_gnt;
      write_held_q <= write_req_i & ~write_gnt;
    end
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume (exp_sel_i < ExpSelW'(NumExp));
    assume (pre_sel_i < PreSelW'(NumPre));
    assume (write_sel_i < WriteSelW'(NumWrite));
    assume ((exp_req_i & exp_held_q) == exp_held_q);
    assume ((pre_req_i & pre_held_q) == pre_held_q);
    assume ((write_req_i & write_held_q) == write_held_q);
    assume (((exp_req_i & exp_urgent_i) & (pre_req_i & pre_urgent_i)) == '0);
  end

  // Cycles since the last stolen write slot, saturated at the window
  logic stolen;
  logic [WaitW-1:0] since_steal_q;
  logic steal_rich;

  assign stolen = write_slot_q && write_req_i != '0 && write_gnt == '0;
  assign steal_rich = since_steal_q >= WaitW'(StealWindow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) since_steal_q <= WaitW'(StealWindow);
    else if (stolen) since_steal_q <= WaitW'(1);
    else if (!steal_rich) since_steal_q <= since_steal_q + 1'b1;
  end

  // Cycles waited by each tracked request, and whether since it was raised
  // the read stayed urgent, found every steal of the window unused, saw no
  // urgent read anywhere, saw no preemptable read, or saw neither
  // preemptable reads nor writes
  logic any_urgent;
  logic pre_any;
  logic write_any;
  logic exp_waits;
  logic pre_waits;
  logic write_waits;
  logic [WaitW-1:0] exp_wait_q;
  logic [WaitW-1:0] pre_wait_q;
  logic [WaitW-1:0] write_wait_q;
  logic exp_urgent_q;
  logic pre_urgent_q;
  logic exp_rich_q;
  logic pre_rich_q;
  logic exp_rich;
  logic pre_rich;
  logic exp_calm_q;
  logic pre_calm_q;
  logic exp_no_pre_q;
  logic exp_alone_q;

  assign any_urgent = ((exp_req_i & exp_urgent_i) | (pre_req_i & pre_urgent_i)) != '0;
  assign pre_any = pre_req_i != '0;
  assign write_any = write_req_i != '0;
  assign exp_waits = exp_req_i[exp_sel_q] && !exp_gnt[exp_sel_q];
  assign pre_waits = pre_req_i[pre_sel_q] && !pre_gnt[pre_sel_q];
  assign write_waits = write_req_i[write_sel_q] && !write_gnt[write_sel_q];
  assign exp_rich = exp_wait_q == '0 ? steal_rich : exp_rich_q;
  assign pre_rich = pre_wait_q == '0 ? steal_rich : pre_rich_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_wait_q <= '0;
      pre_wait_q <= '0;
      write_wait_q <= '0;
      exp_urgent_q <= 1'b1;
      pre_urgent_q <= 1'b1;
      exp_rich_q <= 1'b1;
      pre_rich_q <= 1'b1;
      exp_calm_q <= 1'b1;
      pre_calm_q <= 1'b1;
      exp_no_pre_q <= 1'b1;
      exp_alone_q <= 1'b1;
    end else begin
      exp_wait_q <= exp_waits ? exp_wait_q + 1'b1 : '0;
      pre_wait_q <= pre_waits ? pre_wait_q + 1'b1 : '0;
      write_wait_q <= write_waits ? write_wait_q + 1'b1 : '0;
      exp_urgent_q <= !exp_waits || exp_urgent_q && exp_urgent_i[exp_sel_q];
      pre_urgent_q <= !pre_waits || pre_urgent_q && pre_urgent_i[pre_sel_q];
      exp_rich_q <= exp_rich;
      pre_rich_q <= pre_rich;
      exp_calm_q <= !exp_waits || exp_calm_q && !any_urgent;
      pre_calm_q <= !pre_waits || pre_calm_q && !any_urgent;
      exp_no_pre_q <= !exp_waits || exp_no_pre_q && !pre_any;
      exp_alone_q <= !exp_waits || exp_alone_q && !pre_any && !write_any;
    end
  end

  // Wait bounds
  logic exp_bounded;
  logic pre_bounded;
  logic exp_no_pre;
  logic exp_alone;
  logic exp_urgent;
  logic pre_urgent;

  assign exp_urgent = exp_urgent_q && exp_urgent_i[exp_sel_q];
  assign pre_urgent = pre_urgent_q && pre_urgent_i[pre_sel_q];
  assign exp_bounded = exp_calm_q && !any_urgent;
  assign pre_bounded = pre_calm_q && !any_urgent;
  assign exp_no_pre = exp_bounded && exp_no_pre_q && !pre_any;
  assign exp_alone = exp_no_pre && exp_alone_q && !write_any;

  always_comb begin
    if (rst_ni) begin
`ifdef BJ_FV_URGENT
      if (exp_urgent && exp_rich) assert (exp_wait_q <= WaitW'(UrgentRichBound));
      if (pre_urgent && pre_rich) assert (pre_wait_q <= WaitW'(UrgentRichBound));
`else
      assert (write_wait_q <= WaitW'(WriteBound));
      if (exp_bounded) assert (exp_wait_q <= WaitW'(ReadBound));
      if (pre_bounded) assert (pre_wait_q <= WaitW'(ReadBound));
      if (exp_no_pre) assert (exp_wait_q <= WaitW'(ExpNoPreBound));
      if (exp_alone) assert (exp_wait_q <= WaitW'(ExpAloneBound));
      if (exp_urgent) assert (exp_wait_q <= WaitW'(UrgentBound));
      if (pre_urgent) assert (pre_wait_q <= WaitW'(UrgentBound));
`endif
    end
  end

endmodule
