// Formal harness of a bank's slot arbiter (bj_bm_arbiter) at full size: 9
// express readers, 9 preemptable readers and 21 writers and discard lanes.
// Every requester holds its request until granted, as the bank's clients
// do, the slots alternate from either phase, and the urgent flags are free.
// We count the cycles each request waits and prove the bounds the
// specification states: every write and discard op, every read that stays
// urgent while it waits, and every read while no read is urgent.

module bj_fv_bank_arbiter (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        phase_i,
    input logic [ 8:0] exp_req_i,
    input logic [ 8:0] exp_urgent_i,
    input logic [ 8:0] pre_req_i,
    input logic [ 8:0] pre_urgent_i,
    input logic [20:0] write_req_i
);

  localparam int NumExp = 9;
  localparam int NumPre = 9;
  localparam int NumWrite = 21;
  localparam int WaitW = 6;
  localparam int ReadBound = 35;
  localparam int WriteBound = 47;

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

  // Slots alternate from the phase taken at reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) write_slot_q <= phase_i;
    else write_slot_q <= !write_slot_q;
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
    assume ((exp_req_i & exp_held_q) == exp_held_q);
    assume ((pre_req_i & pre_held_q) == pre_held_q);
    assume ((write_req_i & write_held_q) == write_held_q);
  end

  // Cycles waited by the request of each requester, and whether the read
  // stayed urgent, or saw no urgent read anywhere, since it was raised
  logic any_urgent;
  logic [NumExp-1:0][WaitW-1:0] exp_wait_q;
  logic [NumPre-1:0][WaitW-1:0] pre_wait_q;
  logic [NumWrite-1:0][WaitW-1:0] write_wait_q;
  logic [NumExp-1:0] exp_urgent_q;
  logic [NumPre-1:0] pre_urgent_q;
  logic [NumExp-1:0] exp_calm_q;
  logic [NumPre-1:0] pre_calm_q;

  assign any_urgent = ((exp_req_i & exp_urgent_i) | (pre_req_i & pre_urgent_i)) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_wait_q <= '0;
      pre_wait_q <= '0;
      write_wait_q <= '0;
      exp_urgent_q <= '1;
      pre_urgent_q <= '1;
      exp_calm_q <= '1;
      pre_calm_q <= '1;
    end else begin
      for (int i = 0; i < NumExp; i++) begin
        if (exp_req_i[i] && !exp_gnt[i]) begin
          exp_wait_q[i] <= exp_wait_q[i] + 1'b1;
          exp_urgent_q[i] <= exp_urgent_q[i] && exp_urgent_i[i];
          exp_calm_q[i] <= exp_calm_q[i] && !any_urgent;
        end else begin
          exp_wait_q[i] <= '0;
          exp_urgent_q[i] <= 1'b1;
          exp_calm_q[i] <= 1'b1;
        end
      end
      for (int i = 0; i < NumPre; i++) begin
        if (pre_req_i[i] && !pre_gnt[i]) begin
          pre_wait_q[i] <= pre_wait_q[i] + 1'b1;
          pre_urgent_q[i] <= pre_urgent_q[i] && pre_urgent_i[i];
          pre_calm_q[i] <= pre_calm_q[i] && !any_urgent;
        end else begin
          pre_wait_q[i] <= '0;
          pre_urgent_q[i] <= 1'b1;
          pre_calm_q[i] <= 1'b1;
        end
      end
      for (int i = 0; i < NumWrite; i++) begin
        write_wait_q[i] <= write_req_i[i] && !write_gnt[i] ? write_wait_q[i] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int i = 0; i < NumExp; i++) begin
        if (exp_urgent_q[i] && exp_urgent_i[i] || exp_calm_q[i] && !any_urgent) begin
          assert (exp_wait_q[i] <= WaitW'(ReadBound));
        end
      end
      for (int i = 0; i < NumPre; i++) begin
        if (pre_urgent_q[i] && pre_urgent_i[i] || pre_calm_q[i] && !any_urgent) begin
          assert (pre_wait_q[i] <= WaitW'(ReadBound));
        end
      end
      for (int i = 0; i < NumWrite; i++) assert (write_wait_q[i] <= WaitW'(WriteBound));
    end
  end

endmodule
