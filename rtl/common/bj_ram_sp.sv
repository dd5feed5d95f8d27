// Single-port RAM wrapper. Read data appears one cycle after a read.
// Arrays over 4,096 bits map to tiles of ASAP7 fakeram macros when
// BJ_MACROS is defined; everything else is flops.

`include "bj_assert.svh"

module bj_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

`ifdef BJ_MACROS
  localparam bit UseMacro = DEPTH * WIDTH > 4096;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    bj_ram_sp_macro #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_macro (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem[addr_i] <= wdata_i;
      if (req_i && !we_i) rdata_q <= mem[addr_i];
    end

    assign rdata_o = rdata_q;
  end

  `BJ_ASSERT(RamSpAddrInRange, req_i |-> 32'(addr_i) < DEPTH)
  `BJ_ASSERT_KNOWN(RamSpReqKnown, req_i)

endmodule
