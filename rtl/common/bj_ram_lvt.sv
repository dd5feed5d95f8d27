// One-read one-write RAM built from two single-port copies, for arrays that
// would take too many register-file tiles. A live-value table of one flop
// per address says which copy holds the newest word. A read goes to that
// copy and a write in the same cycle goes to the other one, so neither port
// ever waits and the timing matches bj_ram_tp: read data one cycle after the
// read, and a read of the address written in the same cycle gets the old
// contents.

`include "bj_assert.svh"

module bj_ram_lvt #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 64,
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

  localparam int Copies = 2;

  // Live-value table
  logic [DEPTH-1:0] live_q;
  logic read_copy;
  logic write_copy;
  logic read_copy_q;

  assign read_copy = live_q[raddr_i];
  assign write_copy = re_i ? !read_copy : 1'b0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (we_i) begin
      live_q[waddr_i] <= write_copy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_copy_q <= 1'b0;
    end else if (re_i) begin
      read_copy_q <= read_copy;
    end
  end

  // Copies
  logic [Copies-1:0][WIDTH-1:0] copy_rdata;

  for (genvar c = 0; c < Copies; c++) begin : g_copy
    logic read_here;
    logic write_here;

    assign read_here = re_i && read_copy == c[0];
    assign write_here = we_i && write_copy == c[0];

    bj_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (read_here || write_here),
        .we_i   (write_here),
        .addr_i (read_here ? raddr_i : waddr_i),
        .wdata_i(wdata_i),
        .rdata_o(copy_rdata[c])
    );

    `BJ_ASSERT(LvtCopyOneAccess, !(read_here && write_here))
  end

  assign rdata_o = copy_rdata[read_copy_q];

  `BJ_ASSERT(LvtWaddrInRange, we_i |-> 32'(waddr_i) < DEPTH)
  `BJ_ASSERT(LvtRaddrInRange, re_i |-> 32'(raddr_i) < DEPTH)
  `BJ_ASSERT_KNOWN(LvtWeKnown, we_i)
  `BJ_ASSERT_KNOWN(LvtReKnown, re_i)

endmodule
