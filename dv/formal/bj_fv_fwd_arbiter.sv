// Formal harness of the header arbiter (bj_fwd_arbiter) with all 18 contexts.
// A context holds its header until ready, as the receive contexts do, and
// we prove that no header waits more than HeaderBound cycles for ready.

module bj_fv_fwd_arbiter
  import bj_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic [NUM_STREAMS-1:0] valid_i
);

  localparam int WaitW = 5;
  localparam int HeaderBound = 18;

  logic [NUM_STREAMS-1:0] ready;
  bj_stream_t stream;

  bj_fwd_arbiter u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(1'b1),
      .valid_i (valid_i),
      .ready_o (ready),
      .stream_o(stream)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Headers held until taken
  logic [NUM_STREAMS-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) held_q <= '0;
    else held_q <= valid_i & ~ready;
  end

  always_comb begin
    assume (rst_ni == started_q);
    assume ((valid_i & held_q) == held_q);
  end

  // Cycles each header has waited
  logic [NUM_STREAMS-1:0][WaitW-1:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int s = 0; s < NUM_STREAMS; s++) begin
        wait_q[s] <= valid_i[s] && !ready[s] ? wait_q[s] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int s = 0; s < NUM_STREAMS; s++) assert (wait_q[s] <= WaitW'(HeaderBound));
    end
  end

  logic unused_stream;
  assign unused_stream = ^stream;

endmodule
