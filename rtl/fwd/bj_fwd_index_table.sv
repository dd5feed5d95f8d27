// Table read by index in a fixed pipeline slot (VLAN table, multicast
// groups). Table writes go straight to the write port. A table read takes
// the read port only in a cycle when the pipeline slot is empty, and asks
// the arbiter to hold off new headers until it gets one.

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
    output logic [WIDTH-1:0] cmd_rdata_o,
    output logic             hold_o
);

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_WAIT_SLOT,
    CMD_READ_DATA
  } cmd_state_e;

  cmd_state_e state_d;
  cmd_state_e state_q;
  logic cmd_read;
  logic we;
  logic [AddrW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic re;
  logic [AddrW-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  assign cmd_read = cmd_valid_i && !cmd_write_i && state_q != CMD_READ_DATA && !lookup_i;

  always_comb begin
    state_d = state_q;
    case (state_q)
      CMD_IDLE: begin
        if (cmd_valid_i && !cmd_write_i) state_d = cmd_read ? CMD_READ_DATA : CMD_WAIT_SLOT;
      end
      CMD_WAIT_SLOT: begin
        if (cmd_read) state_d = CMD_READ_DATA;
      end
      default: state_d = CMD_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state_q <= CMD_IDLE;
    else state_q <= state_d;
  end

  // Ports
  assign we = init_i || (cmd_valid_i && cmd_write_i);
  assign waddr = init_i ? init_addr_i : cmd_addr_i;
  assign wdata = init_i ? '0 : cmd_wdata_i;
  assign re = lookup_i || cmd_read;
  assign raddr = lookup_i ? lookup_addr_i : cmd_addr_i;

  bj_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  assign lookup_data_o = rdata;
  assign cmd_rdata_o = rdata;
  assign cmd_done_o = cmd_valid_i && (cmd_write_i || state_q == CMD_READ_DATA);
  assign hold_o = cmd_valid_i && !cmd_write_i && state_q != CMD_READ_DATA;

  `BJ_ASSERT(TableNoCmdInInit, init_i |-> !cmd_valid_i && !lookup_i)
  `BJ_ASSERT(TableCmdHeld, cmd_valid_i && !cmd_done_o |=> cmd_valid_i && $stable(cmd_addr_i))
  `BJ_ASSERT(TableReadDataNext, cmd_read |=> state_q == CMD_READ_DATA && cmd_done_o)
  `BJ_ASSERT_KNOWN(TableLookupKnown, lookup_i)

endmodule
