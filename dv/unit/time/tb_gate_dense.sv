// Dense case of the gate engine testbench as a test of its own

`timescale 1ns / 1ps

module tb_gate_dense;
  tb_time_gate #(.DENSE_ONLY(1'b1)) u_tb ();
endmodule
