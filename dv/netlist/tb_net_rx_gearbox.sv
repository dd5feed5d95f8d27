// Reset of the management receive gearbox netlist in Icarus, from X

`timescale 1ns / 1ps

module tb_net_rx_gearbox;

  localparam int ResetCycles = 4;
  localparam int CheckCycles = 48;
  localparam int InitCycle = 8;
  localparam int FrameCycle = 16;

  // Port widths come from the netlist (W_<port>, set by run.sh)
  logic                       clk_i = 1'b0;
  logic                       rst_ni;
  logic                       init_done_i;
  logic [       `W_cfg_i-1:0] cfg_i;
  logic                       mgmt_tvalid_i;
  logic                       mgmt_tready_o;
  logic [`W_mgmt_tdata_i-1:0] mgmt_tdata_i;
  logic [`W_mgmt_tkeep_i-1:0] mgmt_tkeep_i;
  logic                       mgmt_tlast_i;
  logic                       mgmt_tuser_i;
  logic [   `W_mgmt_sb_i-1:0] mgmt_sb_i;
  logic [  `W_rx_valid_o-1:0] rx_valid_o;
  logic [  `W_rx_ready_i-1:0] rx_ready_i;
  logic [   `W_rx_beat_o-1:0] rx_beat_o;
  logic [   `W_rx_host_o-1:0] rx_host_o;

  bj_rx_gearbox u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .cfg_i        (cfg_i),
      .mgmt_tvalid_i(mgmt_tvalid_i),
      .mgmt_tready_o(mgmt_tready_o),
      .mgmt_tdata_i (mgmt_tdata_i),
      .mgmt_tkeep_i (mgmt_tkeep_i),
      .mgmt_tlast_i (mgmt_tlast_i),
      .mgmt_tuser_i (mgmt_tuser_i),
      .mgmt_sb_i    (mgmt_sb_i),
      .rx_valid_o   (rx_valid_o),
      .rx_ready_i   (rx_ready_i),
      .rx_beat_o    (rx_beat_o),
      .rx_host_o    (rx_host_o)
  );

  always #1 clk_i = !clk_i;

  // Control outputs: the ready towards the management port and the valid of
  // each side towards port 8's receive contexts
  wire [`W_mgmt_tready_o + `W_rx_valid_o - 1:0] control = {mgmt_tready_o, rx_valid_o};

  int errors = 0;
  int beats_out = 0;
  logic accepted = 1'b0;

  task automatic drive_random();
    cfg_i = '0;
    for (int i = 0; i < `W_cfg_i; i += 32) cfg_i = (cfg_i << 32) | $urandom;
    mgmt_tdata_i = {$urandom, $urandom};
    mgmt_tkeep_i = $urandom;
    mgmt_tuser_i = 1'b0;
    mgmt_sb_i = $urandom;
    rx_ready_i = $urandom;
  endtask

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(control)) begin
      $display("netlist: %s cycle %0d: mgmt_tready_o %b rx_valid_o %b", phase, cycle,
               mgmt_tready_o, rx_valid_o);
      errors++;
    end
  endtask

  initial begin
    rst_ni = 1'bx;
    init_done_i = 1'b0;
    mgmt_tvalid_i = 1'b0;
    mgmt_tlast_i = 1'b0;
    drive_random();

    // The flops must start unknown, or the check below proves nothing
    repeat (2) @(negedge clk_i);
    if (!$isunknown(rx_valid_o)) begin
      $display("netlist: rx_valid_o is %b before reset, expected X", rx_valid_o);
      errors++;
    end

    // Assert reset asynchronously, release it away from the clock edge
    rst_ni = 1'b0;
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk_i);
      check_known("in reset", cycle);
    end
    rst_ni = 1'b1;

    // One two-beat frame after initialization, with the receive side's
    // ready toggling at random
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(posedge clk_i);
      #0.1;
      if (accepted) begin
        if (mgmt_tlast_i) mgmt_tvalid_i = 1'b0;
        else mgmt_tlast_i = 1'b1;
      end
      if (cycle == InitCycle) init_done_i = 1'b1;
      if (cycle == FrameCycle) mgmt_tvalid_i = 1'b1;
      rx_ready_i = $urandom;

      @(negedge clk_i);
      check_known("after reset", cycle);
      accepted = mgmt_tvalid_i && mgmt_tready_o;
      if (|(rx_valid_o & rx_ready_i)) beats_out++;
    end

    if (beats_out != 1) begin
      $display("netlist: %0d beats left the gearbox, expected 1", beats_out);
      errors++;
    end
    if (errors == 0) $display("PASS reset_bj_rx_gearbox");
    else $display("FAIL reset_bj_rx_gearbox (%0d errors)", errors);
    $finish;
  end

endmodule
