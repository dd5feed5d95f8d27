// Free list of one bank. Rows never handed out since reset come from a bump
// pointer, and freed rows go through a FIFO in a two-port RAM, so the list is
// full right after reset. A four-entry skid buffer hides the RAM read latency
// and gives the allocator one row per cycle.

`include "bj_assert.svh"

module bj_bm_free_list
  import bj_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [ROW_W-1:0] push_row_i,
    output logic             out_valid_o,
    output logic [ROW_W-1:0] out_row_o,
    input  logic             out_ready_i,
    output logic [  ROW_W:0] count_o
);

  localparam int SkidDepth = 4;
  localparam int SkidCntW = $clog2(SkidDepth + 1);
  localparam int RowCntW = ROW_W + 1;

  logic [RowCntW-1:0] count_d, count_q;
  logic [RowCntW-1:0] bump_d, bump_q;
  logic [RowCntW-1:0] ram_cnt_d, ram_cnt_q;
  logic [ROW_W-1:0] wr_ptr_q, rd_ptr_q;
  logic fetch_d, fetch_q;
  logic from_bump_d, from_bump_q;
  logic [ROW_W-1:0] bump_row_q;
  logic ram_read;
  logic [ROW_W-1:0] ram_rdata;
  logic skid_in_valid;
  logic skid_in_ready;
  logic [ROW_W-1:0] skid_in_row;
  logic [SkidCntW-1:0] skid_cnt;
  logic pop;

  assign pop = out_valid_o && out_ready_i;

  // Freed rows
  bj_ram_tp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push_i),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_row_i),
      .re_i   (ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // Fetch into the skid buffer
  always_comb begin
    fetch_d = 1'b0;
    from_bump_d = 1'b0;
    ram_read = 1'b0;
    bump_d = bump_q;
    ram_cnt_d = ram_cnt_q;
    if (32'(skid_cnt) + 32'(fetch_q) < SkidDepth) begin
      if (ram_cnt_q != '0) begin
        fetch_d   = 1'b1;
        ram_read  = 1'b1;
        ram_cnt_d = ram_cnt_q - 1'b1;
      end else if (bump_q != RowCntW'(BANK_ROWS)) begin
        fetch_d = 1'b1;
        from_bump_d = 1'b1;
        bump_d = bump_q + 1'b1;
      end
    end
    if (push_i) ram_cnt_d = ram_cnt_d + 1'b1;
  end

  assign skid_in_valid = fetch_q;
  assign skid_in_row   = from_bump_q ? bump_row_q : ram_rdata;

  bj_fifo #(
      .WIDTH(ROW_W),
      .DEPTH(SkidDepth)
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (1'b0),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (skid_in_row),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_row_o),
      .count_o    (skid_cnt)
  );

  // Cells in this bank not handed to the allocator
  always_comb begin
    count_d = count_q;
    if (push_i && !pop) count_d = count_q + 1'b1;
    if (!push_i && pop) count_d = count_q - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= RowCntW'(BANK_ROWS);
      bump_q      <= '0;
      ram_cnt_q   <= '0;
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      fetch_q     <= 1'b0;
      from_bump_q <= 1'b0;
      bump_row_q  <= '0;
    end else begin
      count_q     <= count_d;
      bump_q      <= bump_d;
      ram_cnt_q   <= ram_cnt_d;
      fetch_q     <= fetch_d;
      from_bump_q <= from_bump_d;
      bump_row_q  <= bump_q[ROW_W-1:0];
      if (push_i) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (ram_read) rd_ptr_q <= rd_ptr_q + 1'b1;
    end
  end

  assign count_o = count_q;

  `BJ_ASSERT(FreeListNoOverflow, push_i |-> count_q != RowCntW'(BANK_ROWS) || pop)
  `BJ_ASSERT(FreeListRamNotFull, push_i |-> ram_cnt_q != RowCntW'(BANK_ROWS))
  `BJ_ASSERT(FreeListSkidRoom, skid_in_valid |-> skid_in_ready)
  `BJ_ASSERT(
      FreeListCountExact,
      32'(count_q) == 32'(ram_cnt_q) + BANK_ROWS - 32'(bump_q) + 32'(skid_cnt) + 32'(fetch_q))
  `BJ_ASSERT(FreeListBumpInRange, 32'(bump_q) <= BANK_ROWS)
  `BJ_ASSERT(FreeListOutStable, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_row_o))
  `BJ_ASSERT_KNOWN(FreeListPushKnown, push_i)

endmodule
