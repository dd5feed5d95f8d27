// Admin and operational copies of one gate control list

`include "bj_assert.svh"

// A port list keeps its two copies in its own pair of RAMs, each with one
// read a cycle. A stream gate list keeps them in a RAM shared by a group of
// lists (SHARED), so it presents one read and one write at a time to the
// group's arbiters and waits for their grants. Walker reads are marked
// urgent there. The unit also runs the copy-back after a swap and the
// table reads and writes.
module bj_gate_store
  import bj_pkg::*;
  import bj_gate_pkg::*;
#(
    parameter int ENTRIES = GCL_ENTRIES,
    parameter int WIDTH = PORT_ROW_W,
    parameter int ENTRY_W = PORT_ENTRY_W,
    parameter bit SHARED = 1'b0,
    parameter int NUM_READERS = 4,
    localparam int IdxW = $clog2(ENTRIES),
    localparam int LenW = IdxW + 1
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     oper_sel_i,
    input  logic                                     locked_i,
    // Readers in priority order, the first ones urgent
    input  logic             [NUM_READERS-1:0]       rd_req_i,
    input  logic             [NUM_READERS-1:0]       rd_bank_i,
    input  logic             [NUM_READERS-1:0][IdxW-1:0] rd_idx_i,
    output logic             [NUM_READERS-1:0]       rd_gnt_o,
    output logic             [            1:0][WIDTH-1:0] rdata_o,
    // Close offset pass writes into the admin copy
    input  logic                                     pass_we_i,
    input  logic             [       IdxW-1:0]       pass_widx_i,
    input  logic             [      WIDTH-1:0]       pass_wdata_i,
    // Copy-back after a swap
    input  logic                                     copy_start_i,
    output logic                                     copy_busy_o,
    // Table
    input  bj_list_tbl_req_t                         tbl_req_i,
    output logic                                     tbl_done_o,
    output logic                                     tbl_err_o,
    output logic             [               63:0]   tbl_rdata_o,
    // Shared RAM of the group
    output logic                                     ext_rd_req_o,
    output logic                                     ext_rd_urgent_o,
    output logic             [         IdxW:0]       ext_rd_addr_o,
    input  logic                                     ext_rd_gnt_i,
    input  logic             [      WIDTH-1:0]       ext_rdata_i,
    output logic                                     ext_wr_req_o,
    output logic             [         IdxW:0]       ext_wr_addr_o,
    output logic             [      WIDTH-1:0]       ext_wr_data_o,
    input  logic                                     ext_wr_gnt_i,
    input  logic                                     ext_init_done_i,
    output logic                                     init_done_o
);

  localparam int NumUrgent = 2;
  localparam int AllReaders = NUM_READERS + 2;
  localparam int RdCopy = NUM_READERS;
  localparam int RdTable = NUM_READERS + 1;

  logic [AllReaders-1:0] req;
  logic [AllReaders-1:0] bank;
  logic [AllReaders-1:0][IdxW-1:0] idx;
  logic [AllReaders-1:0] gnt;
  logic [1:0][WIDTH-1:0] rdata;

  // Copy-back
  logic copy_q;
  logic [LenW-1:0] copy_idx_q;
  logic copy_data_q;
  logic copy_wr_q;
  logic [IdxW-1:0] copy_widx_q;
  logic [WIDTH-1:0] copy_row_q;
  logic copy_we;
  logic [WIDTH-1:0] copy_wdata;

  // Table
  logic tbl_rd_q;
  logic tbl_rd_bank_q;
  logic [IdxW-1:0] tbl_rd_idx_q;
  logic tbl_data_q;
  logic tbl_done_q;
  logic tbl_err_q;
  logic [63:0] tbl_rdata_q;
  logic tbl_wr_q;
  logic tbl_wr_bank_q;
  logic [IdxW-1:0] tbl_wr_idx_q;
  logic [WIDTH-1:0] tbl_wr_row_q;
  logic tbl_we;
  logic tbl_write_now;

  // Writes
  logic wr_req;
  logic [IdxW-1:0] wr_idx;
  logic [WIDTH-1:0] wr_row;
  logic wr_bank;
  logic wr_gnt;

  assign req[NUM_READERS-1:0]  = rd_req_i;
  assign bank[NUM_READERS-1:0] = rd_bank_i;
  assign idx[NUM_READERS-1:0]  = rd_idx_i;
  assign rd_gnt_o              = gnt[NUM_READERS-1:0];
  assign rdata_o               = rdata;

  // A shared list reads one row at a time, so the next copy read waits for
  // the write of the row before
  assign req[RdCopy]  = copy_q && 32'(copy_idx_q) < ENTRIES && !(SHARED && (copy_data_q || copy_wr_q));
  assign bank[RdCopy] = oper_sel_i;
  assign idx[RdCopy]  = copy_idx_q[IdxW-1:0];
  assign req[RdTable]  = tbl_rd_q;
  assign bank[RdTable] = tbl_rd_bank_q;
  assign idx[RdTable]  = tbl_rd_idx_q;

  // Read arbitration, fixed priority. A shared list offers its first request
  // to the group and takes the group's grant for it.
  logic [AllReaders-1:0] first;

  always_comb begin
    logic any;
    any = 1'b0;
    first = '0;
    ext_rd_req_o = 1'b0;
    ext_rd_urgent_o = 1'b0;
    ext_rd_addr_o = '0;
    for (int r = 0; r < AllReaders; r++) begin
      if (req[r] && !any) begin
        any = 1'b1;
        first[r] = 1'b1;
        ext_rd_req_o = SHARED;
        ext_rd_urgent_o = SHARED && r < NumUrgent;
        ext_rd_addr_o = {bank[r], idx[r]};
      end
    end
  end

  always_comb begin
    logic [1:0] taken;
    taken = '0;
    gnt = '0;
    for (int r = 0; r < AllReaders; r++) begin
      if (SHARED) begin
        gnt[r] = first[r] && ext_rd_gnt_i;
      end else if (req[r] && !taken[bank[r]]) begin
        taken[bank[r]] = 1'b1;
        gnt[r] = 1'b1;
      end
    end
  end

  // Copy-back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q      <= 1'b0;
      copy_idx_q  <= '0;
      copy_data_q <= 1'b0;
      copy_wr_q   <= 1'b0;
      copy_widx_q <= '0;
      copy_row_q  <= '0;
    end else begin
      copy_data_q <= gnt[RdCopy];
      if (gnt[RdCopy]) begin
        copy_widx_q <= copy_idx_q[IdxW-1:0];
        copy_idx_q  <= copy_idx_q + 1'b1;
      end
      if (SHARED && copy_data_q) begin
        copy_wr_q  <= 1'b1;
        copy_row_q <= rdata[oper_sel_i];
      end
      if (copy_wr_q && wr_gnt && !tbl_wr_q) copy_wr_q <= 1'b0;
      if (copy_q && 32'(copy_idx_q) == ENTRIES && !copy_data_q && !copy_wr_q) copy_q <= 1'b0;
      if (copy_start_i) begin
        copy_q     <= 1'b1;
        copy_idx_q <= '0;
      end
    end
  end

  assign copy_we     = SHARED ? copy_wr_q : copy_data_q;
  assign copy_wdata  = SHARED ? copy_row_q : rdata[oper_sel_i];
  assign copy_busy_o = copy_q;

  // Table access
  assign tbl_write_now = tbl_req_i.valid && tbl_req_i.write && !locked_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_rd_q      <= 1'b0;
      tbl_rd_bank_q <= 1'b0;
      tbl_rd_idx_q  <= '0;
      tbl_data_q    <= 1'b0;
      tbl_done_q    <= 1'b0;
      tbl_err_q     <= 1'b0;
      tbl_rdata_q   <= '0;
      tbl_wr_q      <= 1'b0;
      tbl_wr_bank_q <= 1'b0;
      tbl_wr_idx_q  <= '0;
      tbl_wr_row_q  <= '0;
    end else begin
      tbl_done_q <= 1'b0;
      tbl_err_q  <= 1'b0;
      tbl_data_q <= gnt[RdTable];
      if (tbl_req_i.valid) begin
        if (tbl_req_i.write) begin
          if (SHARED && tbl_write_now) begin
            tbl_wr_q      <= 1'b1;
            tbl_wr_bank_q <= !oper_sel_i;
            tbl_wr_idx_q  <= tbl_req_i.entry[IdxW-1:0];
            tbl_wr_row_q  <= WIDTH'(tbl_req_i.wdata[ENTRY_W-1:0]);
          end else begin
            tbl_done_q  <= 1'b1;
            tbl_err_q   <= locked_i;
            tbl_rdata_q <= '0;
          end
        end else begin
          tbl_rd_q      <= 1'b1;
          tbl_rd_bank_q <= tbl_req_i.oper ? oper_sel_i : !oper_sel_i;
          tbl_rd_idx_q  <= tbl_req_i.entry[IdxW-1:0];
        end
      end
      if (tbl_wr_q && wr_gnt) begin
        tbl_wr_q    <= 1'b0;
        tbl_done_q  <= 1'b1;
        tbl_rdata_q <= '0;
      end
      if (gnt[RdTable]) tbl_rd_q <= 1'b0;
      if (tbl_data_q) begin
        tbl_done_q  <= 1'b1;
        tbl_rdata_q <= 64'(rdata[tbl_rd_bank_q][ENTRY_W-1:0]);
      end
    end
  end

  assign tbl_we      = SHARED ? tbl_wr_q : tbl_write_now;
  assign tbl_done_o  = tbl_done_q;
  assign tbl_err_o   = tbl_err_q;
  assign tbl_rdata_o = tbl_done_q ? tbl_rdata_q : '0;

  // Write sources: table, close offset passes and copy-back never overlap
  always_comb begin
    wr_req = 1'b0;
    wr_bank = !oper_sel_i;
    wr_idx = '0;
    wr_row = '0;
    if (tbl_we) begin
      wr_req = 1'b1;
      wr_bank = SHARED ? tbl_wr_bank_q : !oper_sel_i;
      wr_idx = SHARED ? tbl_wr_idx_q : tbl_req_i.entry[IdxW-1:0];
      wr_row = SHARED ? tbl_wr_row_q : WIDTH'(tbl_req_i.wdata[ENTRY_W-1:0]);
    end else if (pass_we_i) begin
      wr_req = 1'b1;
      wr_idx = pass_widx_i;
      wr_row = pass_wdata_i;
    end else if (copy_we) begin
      wr_req = 1'b1;
      wr_idx = copy_widx_q;
      wr_row = copy_wdata;
    end
  end

  if (SHARED) begin : g_shared
    assign ext_wr_req_o  = wr_req;
    assign ext_wr_addr_o = {wr_bank, wr_idx};
    assign ext_wr_data_o = wr_row;
    assign wr_gnt        = ext_wr_gnt_i;
    assign rdata         = {ext_rdata_i, ext_rdata_i};
    assign init_done_o   = ext_init_done_i;

    `BJ_ASSERT(StoreOneRead, $onehot0(gnt))
    `BJ_ASSERT(StoreNoPass, !pass_we_i)
  end else begin : g_local
    logic init_done_q;
    logic [LenW-1:0] init_idx_q;
    logic [1:0] ram_we;
    logic [1:0][IdxW-1:0] ram_waddr;
    logic [1:0][WIDTH-1:0] ram_wdata;
    logic [1:0] ram_re;
    logic [1:0][IdxW-1:0] ram_raddr;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        init_done_q <= 1'b0;
        init_idx_q  <= '0;
      end else if (!init_done_q) begin
        init_idx_q <= init_idx_q + 1'b1;
        if (32'(init_idx_q) == ENTRIES - 1) init_done_q <= 1'b1;
      end
    end

    always_comb begin
      ram_re = '0;
      ram_raddr = '0;
      for (int r = 0; r < AllReaders; r++) begin
        if (gnt[r]) begin
          ram_re[bank[r]] = 1'b1;
          ram_raddr[bank[r]] = idx[r];
        end
      end
      for (int b = 0; b < 2; b++) begin
        ram_we[b] = 1'b0;
        ram_waddr[b] = '0;
        ram_wdata[b] = '0;
        if (!init_done_q) begin
          ram_we[b] = 1'b1;
          ram_waddr[b] = init_idx_q[IdxW-1:0];
        end else if (wr_req && wr_bank == b[0]) begin
          ram_we[b] = 1'b1;
          ram_waddr[b] = wr_idx;
          ram_wdata[b] = wr_row;
        end
      end
    end

    for (genvar b = 0; b < 2; b++) begin : g_bank
      bj_ram_tp #(
          .DEPTH(ENTRIES),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .we_i   (ram_we[b]),
          .waddr_i(ram_waddr[b]),
          .wdata_i(ram_wdata[b]),
          .re_i   (ram_re[b]),
          .raddr_i(ram_raddr[b]),
          .rdata_o(rdata[b])
      );
    end

    assign wr_gnt        = wr_req;
    assign ext_wr_req_o  = 1'b0;
    assign ext_wr_addr_o = '0;
    assign ext_wr_data_o = '0;
    assign init_done_o   = init_done_q;

    `BJ_ASSERT(StoreOneReadPerBank, $countones(gnt) <= 2)
  end

  // Assertions
  `BJ_ASSERT(StoreTableWriteNotOper, tbl_req_i.valid && tbl_req_i.write |-> !tbl_req_i.oper)
  `BJ_ASSERT(StoreOneTableRequest, tbl_req_i.valid |-> !tbl_rd_q && !tbl_data_q && !tbl_wr_q)
  `BJ_ASSERT(StoreOneWriteSource, $onehot0({tbl_we, pass_we_i, copy_we}))
  `BJ_ASSERT(StoreErrWithAnswer, tbl_err_o |-> tbl_done_o)
  `BJ_ASSERT_KNOWN(StoreGntKnown, gnt)

endmodule
