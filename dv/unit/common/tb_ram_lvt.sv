// Unit test of bj_ram_lvt against a one-read one-write reference array

module tb_ram_lvt;

  localparam int Depth = 64;
  localparam int Width = 16;
  localparam int AddrW = $clog2(Depth);
  localparam int Cycles = 200000;
  localparam int HotAddrs = 4;

  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  // Design under test
  logic we;
  logic [AddrW-1:0] waddr;
  logic [Width-1:0] wdata;
  logic re;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] rdata;

  bj_ram_lvt #(
      .DEPTH(Depth),
      .WIDTH(Width)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // Reference contents and the word the last read must return
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  bit pending = 0;
  int checks = 0;
  int errors = 0;
  int same_cycle = 0;

  function automatic logic [AddrW-1:0] pick_addr();
    // Most accesses go to a few addresses so reads and writes meet often
    if ($urandom_range(3) != 0) return AddrW'($urandom_range(HotAddrs - 1));
    return AddrW'($urandom_range(Depth - 1));
  endfunction

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));

    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;

    // Fill every word once so each read has a known answer
    for (int a = 0; a < Depth; a++) begin
      @(negedge clk);
      we = 1'b1;
      waddr = AddrW'(a);
      wdata = Width'($urandom);
      model[a] = wdata;
    end
    @(negedge clk) we = 1'b0;

    for (int c = 0; c < Cycles; c++) begin
      @(negedge clk);
      if (pending) begin
        checks++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10)
            $display("ERROR tb_ram_lvt: cycle %0d: read %h, expected %h", c, rdata, expected);
        end
      end

      re = $urandom_range(3) != 0;
      we = $urandom_range(3) != 0;
      raddr = pick_addr();
      waddr = $urandom_range(3) == 0 ? raddr : pick_addr();
      wdata = Width'($urandom);

      // A read sees the contents before a write of the same cycle
      pending = re;
      if (re) expected = model[raddr];
      if (we) model[waddr] = wdata;
      if (re && we && raddr == waddr) same_cycle++;
    end

    @(negedge clk);
    if (pending) begin
      checks++;
      if (rdata !== expected) errors++;
    end

    $display("tb_ram_lvt: %0d reads checked, %0d with a write to the same address", checks,
             same_cycle);
    if (errors == 0 && checks > Cycles / 2 && same_cycle > 1000) $display("PASS tb_ram_lvt");
    else $display("FAIL tb_ram_lvt: %0d errors", errors);
    $finish;
  end

endmodule
