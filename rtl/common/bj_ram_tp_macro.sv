// One-read one-write RAM built from ASAP7 fakeregfile_128x64 tiles, for
// synthesis. The read mux selects the tile row from the registered address.

module bj_ram_tp_macro #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int TileDepth = 128;
  localparam int TileWidth = 64;
  localparam int TileAddrW = 7;
  localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;

  logic [Cols*TileWidth-1:0] wide_wdata;
  logic [Rows-1:0][Cols*TileWidth-1:0] wide_rdata;
  logic [RowW-1:0] wrow;
  logic [RowW-1:0] rrow;
  logic [RowW-1:0] rrow_q;
  logic [TileAddrW-1:0] waddr_tile;
  logic [TileAddrW-1:0] raddr_tile;

  assign wide_wdata = (Cols * TileWidth)'(wdata_i);
  assign wrow = Rows > 1 ? RowW'(waddr_i >> TileAddrW) : '0;
  assign rrow = Rows > 1 ? RowW'(raddr_i >> TileAddrW) : '0;
  assign waddr_tile = TileAddrW'(waddr_i);
  assign raddr_tile = TileAddrW'(raddr_i);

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
          .waddr_in (waddr_tile),
          .raddr_in (raddr_tile),
          .wdata_in (wide_wdata[c*TileWidth+:TileWidth]),
          .wmask_in ({TileWidth{1'b1}}),
          .rdata_out(wide_rdata[r][c*TileWidth+:TileWidth])
      );
    end
  end

  assign rdata_o = WIDTH'(wide_rdata[rrow_q]);

endmodule
