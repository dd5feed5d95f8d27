// Every phase of the buffer manager testbench with the wait for a
// pre-allocated cell checked against its bound

module tb_bm_cell_wait;
  tb_buffer_manager #(
      .CELL_WAIT_CHECK(1'b1),
      .NAME           ("tb_bm_cell_wait")
  ) u_tb ();
endmodule
