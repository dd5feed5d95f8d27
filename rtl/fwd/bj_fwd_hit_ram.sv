// One-read one-write RAM with a write mask, for the aging hit bits. A word
// packs the way bits of several sets, so a hit sets a single bit and a scan
// clears one set's bits without a read first. bj_ram_tp has no mask, which
// is why this wrapper places fakeregfile_128x64 tiles itself, with their
// mask pins in use. Read data appears one cycle after the read, and a read
// of the word written in the same cycle returns the old contents.

`include "bj_assert.svh"

module bj_fwd_hit_ram #(
    parameter  int DEPTH = 128,
    parameter  int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wmask_i,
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
    localparam int TileDepth = 128;
    localparam int TileWidth = 64;
    localparam int TileAddrW = 7;
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;

    logic [Cols*TileWidth-1:0] wide_wdata;
    logic [Cols*TileWidth-1:0] wide_wmask;
    logic [Rows-1:0][Cols*TileWidth-1:0] wide_rdata;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] rrow_q;

    assign wide_wdata = (Cols * TileWidth)'(wdata_i);
    assign wide_wmask = (Cols * TileWidth)'(wmask_i);
    assign wrow = Rows > 1 ? RowW'(waddr_i >> TileAddrW) : '0;
    assign rrow = Rows > 1 ? RowW'(raddr_i >> TileAddrW) : '0;

    always_ff @(posedge clk_i) begin
      if (re_i) rrow_q <= rrow;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_tile (
            .wclk     (clk_i),
            .rclk     (clk_i),
            .wen_in   (we_i && (wrow == RowW'(r))),
            .ren_in   (re_i && (rrow == RowW'(r))),
            .waddr_in (TileAddrW'(waddr_i)),
            .raddr_in (TileAddrW'(raddr_i)),
            .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
            .wmask_in (wide_wmask[c*TileWidth+:TileWidth]),
            .rdata_out(wide_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end

    assign rdata_o = WIDTH'(wide_rdata[rrow_q]);
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) mem[waddr_i] <= (mem[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      if (re_i) rdata_q <= mem[raddr_i];
    end

    assign rdata_o = rdata_q;
  end

  `BJ_ASSERT(HitRamWaddrInRange, we_i |-> 32'(waddr_i) < DEPTH)
  `BJ_ASSERT(HitRamRaddrInRange, re_i |-> 32'(raddr_i) < DEPTH)
  `BJ_ASSERT_KNOWN(HitRamWeKnown, we_i)
  `BJ_ASSERT_KNOWN(HitRamReKnown, re_i)

endmodule
