// Unit test of one gate list's register window at the list sizes of every build

`timescale 1ns / 1ps

module tb_gate_regs;
  import bj_pkg::*;
  import bj_gate_pkg::*;

  localparam int RegCtrl = 0;
  localparam int RegAdminLength = 2;
  localparam int RegStatus = 8;
  localparam int NumLists = 4;
  // Port lists of the full and the reduced build, and stream gate lists
  localparam bit ListPort[NumLists] = '{1'b1, 1'b1, 1'b0, 1'b0};
  localparam int ListEntries[NumLists] = '{256, 16, 32, 4};
  localparam int ListField[NumLists] = '{9, 9, 6, 6};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = ~clk;

  bj_list_reg_req_t req;
  logic [NumLists-1:0][31:0] rdata;
  logic [NumLists-1:0] err;
  logic [NumLists-1:0] request;
  logic [NumLists-1:0] request_bad;
  logic cycle_we;
  logic cycle_zero;
  logic [NumLists-1:0][31:0] model;
  int checks = 0;

  for (genvar l = 0; l < NumLists; l++) begin : g_list
    localparam int Entries = ListEntries[l];
    localparam int LenW = $clog2(Entries) + 1;
    localparam int StateW = ListPort[l] ? NUM_CLASSES : 2 + CLASS_W;

    logic enable;
    logic [StateW-1:0] admin_states;
    logic [LenW-1:0] admin_len;
    logic err_clear;

    bj_gate_regs #(
        .PORT   (ListPort[l]),
        .ENTRIES(Entries)
    ) dut (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .reg_req_i     (req),
        .reg_rdata_o   (rdata[l]),
        .reg_err_o     (err[l]),
        .locked_i      (1'b0),
        .init_done_i   (1'b1),
        .enable_o      (enable),
        .admin_states_o(admin_states),
        .admin_len_o   (admin_len),
        .cycle_we_i    (cycle_we),
        .cycle_zero_i  (cycle_zero),
        .request_o     (request[l]),
        .request_bad_o (request_bad[l]),
        .err_clear_o   (err_clear),
        .status_i      ('0),
        .oper_states_i ('0),
        .oper_len_i    ('0),
        .oper_entry_i  ('0)
    );
  end

  function automatic void check(input bit ok, input string msg);
    checks++;
    if (!ok) $fatal(1, "tb_gate_regs: %s", msg);
  endfunction

  task automatic write(input int offset, input logic [31:0] value, input logic [3:0] strb = '1);
    req = '0;
    req.wr = 1'b1;
    req.offset = REG_OFFSET_W'(offset);
    req.wdata = value;
    req.strb = strb;
    @(posedge clk);
    #0.1;
    req = '0;
    @(posedge clk);
    #0.1;
  endtask

  task automatic read_length(output logic [NumLists-1:0][31:0] value);
    req = '0;
    req.rd = 1'b1;
    req.offset = REG_OFFSET_W'(RegAdminLength);
    @(posedge clk);
    #0.1;
    req = '0;
    value = rdata;
    check(err == '0, "read of ADMIN_LIST_LENGTH answered SLVERR");
  endtask

  // A length reads back in its field and is refused exactly when it is 0 or
  // above the list's size, whatever the list holds
  task automatic length_case(input logic [31:0] value, input logic [3:0] strb = '1);
    logic [NumLists-1:0][31:0] seen;
    write(RegAdminLength, value, strb);
    read_length(seen);
    for (int l = 0; l < NumLists; l++) begin
      for (int b = 0; b < 4; b++) if (strb[b]) model[l][8*b+:8] = value[8*b+:8];
      model[l] = model[l] & ((32'd1 << ListField[l]) - 1);
      check(seen[l] == model[l], $sformatf(
            "list %0d (%0d entries): wrote 0x%0h with strobes %b, read 0x%0h, want 0x%0h", l,
            ListEntries[l], value, strb, seen[l], model[l]));
      check(request_bad[l] == (model[l] == 0 || model[l] > ListEntries[l]), $sformatf(
            "list %0d (%0d entries): length %0d %s", l, ListEntries[l], model[l],
            request_bad[l] ? "refused" : "accepted"));
    end
  endtask

  initial begin
    req = '0;
    model = '0;
    cycle_we = 1'b0;
    cycle_zero = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    #0.1;

    // A non-zero cycle time, so only the length decides
    cycle_we = 1'b1;
    @(posedge clk);
    #0.1;
    cycle_we = 1'b0;

    // Lengths around every list size, and 272 (0x110) and 280 (0x118), which
    // a 5-bit register would take as 16 and 24
    length_case(32'h0000_0000);
    length_case(32'd1);
    length_case(32'd4);
    length_case(32'd5);
    length_case(32'd16);
    length_case(32'd17);
    length_case(32'd32);
    length_case(32'd33);
    length_case(32'd256);
    length_case(32'd257);
    length_case(32'h0000_0110);
    length_case(32'h0000_0118);
    length_case(32'h0000_01FF);
    length_case(32'hFFFF_FFFF);
    for (int i = 0; i < 200; i++) length_case($urandom, 4'($urandom));

    // GATE_CTRL = 3 with a length of 272 is requested and refused on every
    // port list, and taken as 16 on a stream gate list of 32 entries
    length_case(32'h0000_0110);
    req = '0;
    req.wr = 1'b1;
    req.offset = REG_OFFSET_W'(RegCtrl);
    req.wdata = 32'd3;
    req.strb = '1;
    #0.1;
    for (int l = 0; l < NumLists; l++) begin
      check(request[l], $sformatf("list %0d: GATE_CTRL = 3 not requested", l));
      check(request_bad[l] == (ListPort[l] || ListEntries[l] < 16), $sformatf(
            "list %0d (%0d entries): a length of 272 %s", l, ListEntries[l],
            request_bad[l] ? "refused" : "accepted"));
    end
    @(posedge clk);
    #0.1;
    req = '0;

    $display("PASS tb_gate_regs: %0d checks", checks);
    $finish;
  end

  initial begin
    repeat (10000) @(posedge clk);
    $fatal(1, "tb_gate_regs: watchdog");
  end

endmodule
