// One-read one-write RAM built from single-port banks, for arrays too deep
// for the register-file tiles. The low address bits pick the bank. Requests
// are registered before they reach the banks, and a read always gets its
// bank. A write that meets the read in its bank waits in a small park and is
// written in a later cycle, and a read of a parked address is answered from
// the park. Read data is registered again behind the bank mux, so it appears
// three cycles after the read. A write is visible to every read issued in a
// later cycle. wready_o is low while the park could not take two more writes.

`include "bj_assert.svh"

module bj_ram_banked #(
    parameter int DEPTH = 16384,
    parameter int WIDTH = 32,
    parameter int BANKS = 8,
    parameter int PARK = 4,
    localparam int AddrW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic             wready_o,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  localparam int BankW = $clog2(BANKS);
  localparam int RowDepth = DEPTH / BANKS;
  localparam int RowW = AddrW - BankW;
  localparam int ParkIdxW = PARK > 1 ? $clog2(PARK) : 1;
  localparam int ParkCountW = $clog2(PARK + 1);

  // Request stage
  logic we_q;
  logic [AddrW-1:0] waddr_q;
  logic [WIDTH-1:0] wdata_q;
  logic re_q;
  logic [AddrW-1:0] raddr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
      re_q <= 1'b0;
    end else begin
      we_q <= we_i;
      re_q <= re_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      waddr_q <= waddr_i;
      wdata_q <= wdata_i;
    end
    if (re_i) raddr_q <= raddr_i;
  end

  // Park of writes that lost their bank to a read
  logic [PARK-1:0] park_valid_q;
  logic [PARK-1:0][AddrW-1:0] park_addr_q;
  logic [PARK-1:0][WIDTH-1:0] park_data_q;
  logic [ParkIdxW-1:0] park_head_q;
  logic [ParkIdxW-1:0] park_tail_q;
  logic [ParkCountW-1:0] park_count_q;

  logic [BankW-1:0] read_bank;
  logic [BankW-1:0] write_bank;
  logic [BankW-1:0] drain_bank;
  logic drain;
  logic direct;
  logic park_push;
  logic [PARK-1:0] park_hit;
  logic forward;
  logic [WIDTH-1:0] forward_data;

  assign read_bank = BankW'(raddr_q);
  assign write_bank = BankW'(waddr_q);
  assign drain_bank = BankW'(park_addr_q[park_head_q]);

  // The oldest parked write goes first, then the new one if its bank is free
  assign drain = park_count_q != '0 && !(re_q && drain_bank == read_bank);
  assign direct = we_q && !(re_q && write_bank == read_bank) && !(drain && write_bank == drain_bank);
  assign park_push = we_q && !direct;

  always_comb begin
    for (int i = 0; i < PARK; i++) begin
      park_hit[i] = park_valid_q[i] && park_addr_q[i] == raddr_q;
    end
    forward = re_q && park_hit != '0;
    forward_data = '0;
    for (int i = 0; i < PARK; i++) begin
      if (park_hit[i]) forward_data = park_data_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q <= '0;
      park_head_q  <= '0;
      park_tail_q  <= '0;
      park_count_q <= '0;
    end else begin
      if (drain) begin
        park_valid_q[park_head_q] <= 1'b0;
        park_head_q <= 32'(park_head_q) == PARK - 1 ? '0 : park_head_q + 1'b1;
      end
      if (park_push) begin
        park_valid_q[park_tail_q] <= 1'b1;
        park_tail_q <= 32'(park_tail_q) == PARK - 1 ? '0 : park_tail_q + 1'b1;
      end
      park_count_q <= park_count_q + ParkCountW'(park_push) - ParkCountW'(drain);
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_push) begin
      park_addr_q[park_tail_q] <= waddr_q;
      park_data_q[park_tail_q] <= wdata_q;
    end
  end

  // Two new writes may still be parked before the park is seen again
  assign wready_o = 32'(park_count_q) + 32'(we_q) + 1 < PARK;

  // Banks
  logic [BANKS-1:0][WIDTH-1:0] bank_rdata;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic read_here;
    logic direct_here;
    logic drain_here;
    logic [RowW-1:0] row;
    logic [WIDTH-1:0] data;

    assign read_here = re_q && read_bank == BankW'(b);
    assign direct_here = direct && write_bank == BankW'(b);
    assign drain_here = drain && drain_bank == BankW'(b);

    always_comb begin
      row  = RowW'(waddr_q >> BankW);
      data = wdata_q;
      if (read_here) begin
        row = RowW'(raddr_q >> BankW);
      end else if (drain_here) begin
        row  = RowW'(park_addr_q[park_head_q] >> BankW);
        data = park_data_q[park_head_q];
      end
    end

    bj_ram_sp #(
        .DEPTH(RowDepth),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (read_here || direct_here || drain_here),
        .we_i   (!read_here),
        .addr_i (row),
        .wdata_i(data),
        .rdata_o(bank_rdata[b])
    );

    `BJ_ASSERT(BankOneWrite, !(direct_here && drain_here))
  end

  // Read data
  logic forward_q;
  logic [WIDTH-1:0] forward_data_q;
  logic [BankW-1:0] read_bank_q;
  logic [WIDTH-1:0] rdata_q;
  logic read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= re_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_q) begin
      forward_q <= forward;
      forward_data_q <= forward_data;
      read_bank_q <= read_bank;
    end
    if (read_q) rdata_q <= forward_q ? forward_data_q : bank_rdata[read_bank_q];
  end

  assign rdata_o = rdata_q;

  `BJ_ASSERT(BankedWriteRoom, we_i |-> wready_o)
  `BJ_ASSERT(BankedParkRoom, park_push |-> 32'(park_count_q) < PARK || drain)
  `BJ_ASSERT(BankedParkOneHit, $onehot0(park_hit))
  `BJ_ASSERT(BankedWaddrInRange, we_i |-> 32'(waddr_i) < DEPTH)
  `BJ_ASSERT(BankedRaddrInRange, re_i |-> 32'(raddr_i) < DEPTH)
  `BJ_ASSERT(BankedNoSameCycle, re_q && we_q |-> raddr_q != waddr_q)
  `BJ_ASSERT_KNOWN(BankedWeKnown, we_i)
  `BJ_ASSERT_KNOWN(BankedReKnown, re_i)

endmodule
