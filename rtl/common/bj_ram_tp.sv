// Two-port (one read, one write) RAM wrapper. Read data appears one cycle
// after a read. A read of the address written in the same cycle returns the
// old contents, so callers forward same-address updates themselves.

`include "bj_assert.svh"

module bj_ram_tp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef BJ_MACROS
  localparam bit UseMacro = DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    bj_ram_tp_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= wdata_i;
      if (re_i) rdata_q <= mem[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  `BJ_ASSERT(RamTpWaddrInRange, we_i |-> 32'(waddr_i) < DEPTH)
  `BJ_ASSERT(RamTpRaddrInRange, re_i |-> 32'(raddr_i) < DEPTH)
  `BJ_ASSERT_KNOWN(RamTpWeKnown, we_i)
  `BJ_ASSERT_KNOWN(RamTpReKnown, re_i)

endmodule
