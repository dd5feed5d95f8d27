// Harness signals seen by the test program

interface bj_tb_if;
  logic clk;
  logic tb_rst_n = 1'b0;
  logic dut_rst_n;
  logic irq;
endinterface
