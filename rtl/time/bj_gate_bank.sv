// RAM shared by a group of stream gate lists

`include "bj_assert.svh"

// Each list owns 2 x ENTRIES rows ({list, copy, entry}). Reads and writes are
// granted one a cycle each, round robin. Urgent reads (walkers and swaps) go
// ahead of copy-back and table reads, so a walker waits at most one read of
// every other list of the group, which keeps 32-cycle intervals running with
// 16 lists. Every row is cleared after reset.
module bj_gate_bank
  import bj_pkg::*;
#(
    parameter int LISTS = 16,
    parameter int ENTRIES = SGCL_ENTRIES,
    parameter int WIDTH = 32,
    localparam int ListW = LISTS > 1 ? $clog2(LISTS) : 1,
    localparam int RowAddrW = $clog2(ENTRIES) + 1,
    localparam int Depth = LISTS * 2 * ENTRIES,
    localparam int AddrW = $clog2(Depth)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [LISTS-1:0]                 rd_req_i,
    input  logic [LISTS-1:0]                 rd_urgent_i,
    input  logic [LISTS-1:0][RowAddrW-1:0]   rd_addr_i,
    output logic [LISTS-1:0]                 rd_gnt_o,
    output logic [WIDTH-1:0]                 rdata_o,
    input  logic [LISTS-1:0]                 wr_req_i,
    input  logic [LISTS-1:0][RowAddrW-1:0]   wr_addr_i,
    input  logic [LISTS-1:0][   WIDTH-1:0]   wr_data_i,
    output logic [LISTS-1:0]                 wr_gnt_o,
    output logic                             init_done_o
);

  logic [ListW-1:0] rd_last_q;
  logic [ListW-1:0] wr_last_q;
  logic init_done_q;
  logic [AddrW-1:0] init_idx_q;

  logic [LISTS-1:0] rd_urgent_req;
  logic [LISTS-1:0] rd_pick;
  logic [LISTS-1:0] wr_pick;
  logic [ListW-1:0] rd_winner;
  logic [ListW-1:0] wr_winner;
  logic rd_any;
  logic wr_any;

  logic ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [WIDTH-1:0] ram_wdata;
  logic ram_re;
  logic [AddrW-1:0] ram_raddr;

  // First requester after the last winner
  function automatic logic [LISTS-1:0] round_robin(input logic [LISTS-1:0] request,
                                                   input logic [ListW-1:0] last);
    logic [LISTS-1:0] pick;
    logic found;
    pick = '0;
    found = 1'b0;
    for (int l = 0; l < LISTS; l++) begin
      if (request[l] && l > int'(last) && !found) begin
        pick[l] = 1'b1;
        found = 1'b1;
      end
    end
    for (int l = 0; l < LISTS; l++) begin
      if (request[l] && !found) begin
        pick[l] = 1'b1;
        found = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [ListW-1:0] index_of(input logic [LISTS-1:0] onehot);
    logic [ListW-1:0] index;
    index = '0;
    for (int l = 0; l < LISTS; l++) if (onehot[l]) index = ListW'(l);
    return index;
  endfunction

  // Arbitration
  assign rd_urgent_req = rd_req_i & rd_urgent_i;
  assign rd_pick = round_robin(rd_urgent_req != '0 ? rd_urgent_req : rd_req_i, rd_last_q);
  assign wr_pick = round_robin(wr_req_i, wr_last_q);
  assign rd_winner = index_of(rd_pick);
  assign wr_winner = index_of(wr_pick);
  assign rd_any = rd_req_i != '0 && init_done_q;
  assign wr_any = wr_req_i != '0 && init_done_q;
  assign rd_gnt_o = init_done_q ? rd_pick : '0;
  assign wr_gnt_o = init_done_q ? wr_pick : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_last_q   <= '0;
      wr_last_q   <= '0;
      init_done_q <= 1'b0;
      init_idx_q  <= '0;
    end else begin
      if (rd_any) rd_last_q <= rd_winner;
      if (wr_any) wr_last_q <= wr_winner;
      if (!init_done_q) begin
        init_idx_q <= init_idx_q + 1'b1;
        if (32'(init_idx_q) == Depth - 1) init_done_q <= 1'b1;
      end
    end
  end

  // RAM
  always_comb begin
    ram_re    = rd_any;
    ram_raddr = AddrW'({rd_winner, rd_addr_i[rd_winner]});
    ram_we    = wr_any || !init_done_q;
    ram_waddr = init_done_q ? AddrW'({wr_winner, wr_addr_i[wr_winner]}) : init_idx_q;
    ram_wdata = init_done_q ? wr_data_i[wr_winner] : '0;
  end

  bj_ram_tp #(
      .DEPTH(Depth),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(rdata_o)
  );

  assign init_done_o = init_done_q;

  `BJ_ASSERT(BankOneRead, $onehot0(rd_gnt_o))
  `BJ_ASSERT(BankOneWrite, $onehot0(wr_gnt_o))
  `BJ_ASSERT(BankReadGranted, rd_gnt_o == '0 || (rd_gnt_o & rd_req_i) != '0)
  `BJ_ASSERT(BankUrgentFirst, (rd_req_i & rd_urgent_i) != '0 && init_done_q |->
                              (rd_gnt_o & rd_urgent_i) != '0)
  `BJ_ASSERT_KNOWN(BankReadKnown, rd_gnt_o)

endmodule
