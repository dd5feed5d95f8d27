// Reset synchronizer: asserts asynchronously, releases on the clock

module bj_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[0], 1'b1};
  end

  assign rst_no = sync_q[1];

endmodule
