// Formal harness of one bank's read counts (bj_bm_read_count). We watch row 0
// and keep its count in a shadow register: every read op on that row must
// report reached_o exactly when the shadow count plus its readers meets the
// fanout, whatever ops on row 1 come between. The count logic treats every
// row alike (one RAM, an equality compare for forwarding), so two rows stand
// for all of them and keep the state small enough to prove.

module bj_fv_read_count
  import bj_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    read_i,
    input logic [READ_COUNT_W-1:0] reads_i,
    input logic                    clear_i,
    input logic                    row_i,
    input logic [    FANOUT_W-1:0] fanout_i,
    input logic [    FANOUT_W-1:0] watch_fanout_i
);

  logic reached;

  bj_bm_read_count u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .read_i   (read_i),
      .reads_i  (reads_i),
      .clear_i  (clear_i),
      .row_i    (ROW_W'(row_i)),
      .fanout_i (fanout_i),
      .reached_o(reached)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The watched row's fanout stays fixed
  logic [FANOUT_W-1:0] watch_fanout_q;
  always_ff @(posedge clk_i) watch_fanout_q <= watch_fanout_i;

  // Shadow count of row 0, valid once the row was written
  logic on_watch;
  logic written_q;
  logic [READ_COUNT_W-1:0] shadow_q;
  logic check_q;
  logic [READ_COUNT_W-1:0] expect_total_q;
  logic [FANOUT_W-1:0] expect_fanout_q;

  assign on_watch = !row_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= 1'b0;
      shadow_q <= '0;
      check_q <= 1'b0;
      expect_total_q <= '0;
      expect_fanout_q <= '0;
    end else begin
      check_q <= read_i && on_watch;
      expect_total_q <= shadow_q + reads_i;
      expect_fanout_q <= watch_fanout_i;
      if (clear_i && on_watch) begin
        written_q <= 1'b1;
        shadow_q <= '0;
      end else if (read_i && on_watch) begin
        shadow_q <= shadow_q + reads_i;
      end
    end
  end

  // Callers: one op a cycle, readers only of written cells, never past the
  // fanout, the same fanout on every read of a cell
  always_comb begin
    assume (rst_ni == started_q);
    if (started_q) assume (watch_fanout_i == watch_fanout_q);
    assume (watch_fanout_i != '0);
    assume (!(read_i && clear_i));
    if (read_i) begin
      assume (reads_i != '0);
      assume (fanout_i != '0);
    end
    if (read_i && on_watch) begin
      assume (written_q);
      assume (fanout_i == watch_fanout_i);
      assume (32'(shadow_q) + 32'(reads_i) <= 32'(watch_fanout_i));
    end
  end

  // The op on the watched row sees every earlier count update
  always_comb begin
    if (rst_ni && check_q) begin
      assert (reached == (expect_total_q == READ_COUNT_W'(expect_fanout_q)));
    end
  end

endmodule
