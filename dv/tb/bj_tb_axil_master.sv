// AXI4-Lite master, one read and one write in flight

module bj_tb_axil_master
  import bj_pkg::*;
  import bj_tb_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   issue_i,
    output logic [AXIL_ADDR_W-1:0] awaddr_o,
    output logic                   awvalid_o,
    input  logic                   awready_i,
    output logic [           31:0] wdata_o,
    output logic [            3:0] wstrb_o,
    output logic                   wvalid_o,
    input  logic                   wready_i,
    input  logic [            1:0] bresp_i,
    input  logic                   bvalid_i,
    output logic                   bready_o,
    output logic [AXIL_ADDR_W-1:0] araddr_o,
    output logic                   arvalid_o,
    input  logic                   arready_i,
    input  logic [           31:0] rdata_i,
    input  logic [            1:0] rresp_i,
    input  logic                   rvalid_i,
    output logic                   rready_o
);

  bj_axil_cmd write_cmd;
  bj_axil_cmd read_cmd;
  bit         aw_done;
  bit         w_done;

  initial begin
    awaddr_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  always @(posedge clk_i) begin
    // An access cut by a reset completes with response 3
    if (!rst_ni) begin
      if (write_cmd != null) begin
        write_cmd.resp = 2'b11;
        write_cmd.done = 1;
        write_cmd = null;
      end
      if (read_cmd != null) begin
        read_cmd.resp = 2'b11;
        read_cmd.done = 1;
        read_cmd = null;
      end
      awvalid_o <= 1'b0;
      wvalid_o  <= 1'b0;
      bready_o  <= 1'b0;
      arvalid_o <= 1'b0;
      rready_o  <= 1'b0;
    end

    // Write
    if (write_cmd != null) begin
      if (awvalid_o && awready_i) begin
        aw_done = 1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1;
        wvalid_o <= 1'b0;
      end
      if (aw_done && w_done && write_cmd.t_handshake < 0) begin
        write_cmd.t_handshake = cycle;
        bready_o <= 1'b1;
      end
      if (bready_o && bvalid_i) begin
        check(aw_done && w_done, "write response before both handshakes");
        write_cmd.resp = bresp_i;
        write_cmd.t_done = cycle;
        write_cmd.done = 1;
        write_cmd = null;
        bready_o <= 1'b0;
      end
    end
    if (issue_i && write_cmd == null && axil_write_q.size() != 0) begin
      write_cmd = axil_write_q.pop_front();
      write_cmd.t_issue = cycle;
      write_cmd.t_handshake = -1;
      aw_done = 0;
      w_done = 0;
      awaddr_o  <= AXIL_ADDR_W'(write_cmd.addr);
      awvalid_o <= 1'b1;
      wdata_o   <= write_cmd.data;
      wstrb_o   <= write_cmd.strb;
      wvalid_o  <= 1'b1;
    end

    // Read
    if (read_cmd != null) begin
      if (arvalid_o && arready_i) begin
        read_cmd.t_handshake = cycle;
        arvalid_o <= 1'b0;
        rready_o  <= 1'b1;
      end
      if (rready_o && rvalid_i) begin
        read_cmd.data = rdata_i;
        read_cmd.resp = rresp_i;
        read_cmd.t_done = cycle;
        read_cmd.done = 1;
        read_cmd = null;
        rready_o <= 1'b0;
      end
    end
    if (issue_i && read_cmd == null && axil_read_q.size() != 0) begin
      read_cmd = axil_read_q.pop_front();
      read_cmd.t_issue = cycle;
      read_cmd.t_handshake = -1;
      araddr_o  <= AXIL_ADDR_W'(read_cmd.addr);
      arvalid_o <= 1'b1;
    end
  end

endmodule
