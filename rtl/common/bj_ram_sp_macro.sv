// Single-port RAM built from tiles of ASAP7 fakeram macros, for synthesis.
// Deep arrays use 2048x39 tiles, shallower ones 256x256 or 64x256 tiles;
// the read mux selects the tile row from the registered address.

module bj_ram_sp_macro #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int TileDepth = DEPTH >= 2048 ? 2048 : (DEPTH >= 256 ? 256 : 64);
  localparam int TileWidth = TileDepth == 2048 ? 39 : 256;
  localparam int TileAddrW = $clog2(TileDepth);
  localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
  localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
  localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;

  logic [Cols*TileWidth-1:0] wide_wdata;
  logic [Rows-1:0][Cols*TileWidth-1:0] wide_rdata;
  logic [RowW-1:0] row_sel;
  logic [RowW-1:0] row_sel_q;

  assign wide_wdata = (Cols * TileWidth)'(wdata_i);
  assign row_sel = Rows > 1 ? RowW'(addr_i >> TileAddrW) : '0;

  always_ff @(posedge clk_i) begin
    if (req_i) row_sel_q <= row_sel;
  end

  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic ce;
    assign ce = req_i && (row_sel == RowW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (TileDepth == 2048) begin : g_2048
        fakeram7_2048x39 u_tile (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(addr_i[TileAddrW-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
        );
      end else if (TileDepth == 256) begin : g_256
        fakeram7_256x256 u_tile (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(addr_i[TileAddrW-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
        );
      end else begin : g_64
        fakeram7_64x256 u_tile (
            .clk    (clk_i),
            .ce_in  (ce),
            .we_in  (we_i),
            .addr_in(addr_i[TileAddrW-1:0]),
            .wd_in  (wide_wdata[c*TileWidth+:TileWidth]),
            .rd_out (wide_rdata[r][c*TileWidth+:TileWidth])
        );
      end
    end
  end

  assign rdata_o = WIDTH'(wide_rdata[row_sel_q]);

endmodule
