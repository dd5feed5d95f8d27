// Formal harness of one bank's free list (bj_bm_free_list) at 4 rows a bank,
// 32 cells in all. We keep which rows the allocator owns: a row handed out
// must be free, software frees only owned rows, the free count always equals
// the rows not owned, and a free row is offered within a few cycles.

module bj_fv_free_list
  import bj_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             push_i,
    input logic [ROW_W-1:0] push_row_i,
    input logic             out_ready_i
);

  localparam int OfferBound = 3;

  logic out_valid;
  logic [ROW_W-1:0] out_row;
  logic [ROW_W:0] count;
  logic pop;

  bj_bm_free_list u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (push_i),
      .push_row_i (push_row_i),
      .out_valid_o(out_valid),
      .out_row_o  (out_row),
      .out_ready_i(out_ready_i),
      .count_o    (count)
  );

  assign pop = out_valid && out_ready_i;

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Rows owned by the allocator and the frames that hold them
  logic [BANK_ROWS-1:0] owned_q;
  logic [BANK_ROWS-1:0] owned_d;
  logic [2:0] starve_q;

  always_comb begin
    owned_d = owned_q;
    if (push_i) owned_d[push_row_i] = 1'b0;
    if (pop) owned_d[out_row] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
      starve_q <= '0;
    end else begin
      owned_q <= owned_d;
      starve_q <= owned_q != '1 && !out_valid ? starve_q + 1'b1 : '0;
    end
  end

  // Only owned rows are freed, one at a time
  always_comb begin
    assume (rst_ni == started_q);
    if (push_i) assume (owned_q[push_row_i]);
    if (push_i && pop) assume (push_row_i != out_row);
  end

  always_comb begin
    if (rst_ni) begin
      if (pop) assert (!owned_q[out_row]);
      assert (32'(count) == BANK_ROWS - $countones(owned_q));
      assert (32'(starve_q) <= OfferBound);
    end
  end

endmodule
