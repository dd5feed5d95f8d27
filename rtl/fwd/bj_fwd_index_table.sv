// Table read by index in a fixed pipeline slot (VLAN table, multicast
// groups, stream filters). The table is kept in two copies that take every
// write in the same cycle. The lookup copy serves only the pipeline and the
// command copy only table reads, so a table read never takes a lookup slot
// and answers one cycle after it starts. Deep tables sit on single-port
// macros, so there a write waits for a cycle without a lookup, and the
// caller must leave such a cycle free while a write command is held.

`include "bj_assert.svh"

module bj_fwd_index_table #(
    parameter  int DEPTH = 512,
    parameter  int WIDTH = 9,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Clearing after reset
    input  logic             init_i,
    input  logic [AddrW-1:0] init_addr_i,
    // Pipeline lookup, data one cycle later
    input  logic             lookup_i,
    input  logic [AddrW-1:0] lookup_addr_i,
    output logic [WIDTH-1:0] lookup_data_o,
    // Table command, held until done
    input  logic             cmd_valid_i,
    input  logic             cmd_write_i,
    input  logic [AddrW-1:0] cmd_addr_i,
    input  logic [WIDTH-1:0] cmd_wdata_i,
    output logic             cmd_done_o,
    output logic [WIDTH-1:0] cmd_rdata_o
);

  // Deep tables go on single-port 2048x39 macros. Shallow ones stay on
  // register-file tiles, since the single-port wrapper would put them on
  // 256-bit-wide macros.
  localparam bit SinglePort = DEPTH >= 2048;

  logic read_started_q;
  logic cmd_read;
  logic we;
  logic [AddrW-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  // A read starts in the command's first cycle and answers in its second
  assign cmd_read = cmd_valid_i && !cmd_write_i && !read_started_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_started_q <= 1'b0;
    else read_started_q <= cmd_read;
  end

  // Shared write port of both copies
  assign we = init_i || (cmd_valid_i && cmd_write_i && !(SinglePort && lookup_i));
  assign waddr = init_i ? init_addr_i : cmd_addr_i;
  assign wdata = init_i ? '0 : cmd_wdata_i;

  if (SinglePort) begin : g_single_port
    bj_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_lookup_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (lookup_i || we),
        .we_i   (we),
        .addr_i (lookup_i ? lookup_addr_i : waddr),
        .wdata_i(wdata),
        .rdata_o(lookup_data_o)
    );

    bj_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_cmd_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (cmd_read || we),
        .we_i   (we),
        .addr_i (waddr),
        .wdata_i(wdata),
        .rdata_o(cmd_rdata_o)
    );

    `BJ_ASSERT(TableLookupCopyOneAccess, lookup_i |-> !we)
  end else begin : g_two_port
    bj_ram_tp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_lookup_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (lookup_i),
        .raddr_i(lookup_addr_i),
        .rdata_o(lookup_data_o)
    );

    bj_ram_tp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_cmd_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (cmd_read),
        .raddr_i(cmd_addr_i),
        .rdata_o(cmd_rdata_o)
    );
  end

  assign cmd_done_o = cmd_valid_i && ((cmd_write_i && we) || read_started_q);

  `BJ_ASSERT(TableNoCmdInInit, init_i |-> !cmd_valid_i && !lookup_i)
  `BJ_ASSERT(TableCmdHeld, cmd_valid_i && !cmd_done_o |=> cmd_valid_i && $stable(cmd_addr_i))
  `BJ_ASSERT(TableReadDataNext, cmd_read |=> cmd_done_o)
  `BJ_ASSERT(TableReadEndsCommand, read_started_q |-> cmd_valid_i)
  `BJ_ASSERT(TableReadNotInWrite, cmd_read |-> !we)
  `BJ_ASSERT_KNOWN(TableLookupKnown, lookup_i)

endmodule
