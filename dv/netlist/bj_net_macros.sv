// Behavioural models of the ASAP7 memory macros for netlist simulation

`timescale 1ns / 1ps

// Single-port macro: a write when ce and we, a read into the output register
// when ce alone, and the output held otherwise
module bj_net_ram_sp #(
    parameter int DEPTH = 2048,
    parameter int WIDTH = 39,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [WIDTH-1:0] wd_in,
    output logic [WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always @(posedge clk) begin
    if (ce_in && we_in) mem[addr_in] <= wd_in;
    if (ce_in && !we_in) rdata_q <= mem[addr_in];
  end

  assign rd_out = rdata_q;

endmodule

// Register file macro: a masked write on wen and a read into the output
// register on ren. A read of the address written at the same edge returns
// the old word.
module bj_net_regfile #(
    parameter int DEPTH = 128,
    parameter int WIDTH = 64,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             wclk,
    input  logic             rclk,
    input  logic             wen_in,
    input  logic             ren_in,
    input  logic [AddrW-1:0] waddr_in,
    input  logic [AddrW-1:0] raddr_in,
    input  logic [WIDTH-1:0] wdata_in,
    input  logic [WIDTH-1:0] wmask_in,
    output logic [WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_q <= mem[raddr_in];
  end

  assign rdata_out = rdata_q;

endmodule

// Macros under the names and pins of their Liberty files
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
  bj_net_ram_sp #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_ram (
      .*
  );
endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  bj_net_ram_sp #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_ram (
      .*
  );
endmodule

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  bj_net_ram_sp #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_ram (
      .*
  );
endmodule

module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        rclk,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 6:0] waddr_in,
    input  logic [ 6:0] raddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);
  bj_net_regfile #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_regfile (
      .*
  );
endmodule
