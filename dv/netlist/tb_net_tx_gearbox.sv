// Reset of the management transmit gearbox netlist in Icarus, from X

`timescale 1ns / 1ps

module tb_net_tx_gearbox;

  localparam int ResetCycles = 4;
  localparam int CheckCycles = 48;
  localparam int InitCycle = 8;
  localparam int FrameCycle = 16;
  localparam int HalvesPerBeat = 2;

  // Port widths come from the netlist (W_<port>, set by run.sh)
  logic                       clk_i = 1'b0;
  logic                       rst_ni;
  logic                       init_done_i;
  logic [  `W_tx_valid_i-1:0] tx_valid_i;
  logic [  `W_tx_ready_o-1:0] tx_ready_o;
  logic [   `W_tx_beat_i-1:0] tx_beat_i;
  logic [   `W_tx_host_i-1:0] tx_host_i;
  logic                       mgmt_tvalid_o;
  logic                       mgmt_tready_i;
  logic [`W_mgmt_tdata_o-1:0] mgmt_tdata_o;
  logic [`W_mgmt_tkeep_o-1:0] mgmt_tkeep_o;
  logic                       mgmt_tlast_o;
  logic                       mgmt_tuser_o;
  logic [   `W_mgmt_sb_o-1:0] mgmt_sb_o;

  bj_tx_gearbox u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (init_done_i),
      .tx_valid_i   (tx_valid_i),
      .tx_ready_o   (tx_ready_o),
      .tx_beat_i    (tx_beat_i),
      .tx_host_i    (tx_host_i),
      .mgmt_tvalid_o(mgmt_tvalid_o),
      .mgmt_tready_i(mgmt_tready_i),
      .mgmt_tdata_o (mgmt_tdata_o),
      .mgmt_tkeep_o (mgmt_tkeep_o),
      .mgmt_tlast_o (mgmt_tlast_o),
      .mgmt_tuser_o (mgmt_tuser_o),
      .mgmt_sb_o    (mgmt_sb_o)
  );

  always #1 clk_i = !clk_i;

  // Control outputs: the ready of each transmit side, and the valid and last
  // towards the management port
  wire [`W_tx_ready_o + 1:0] control = {tx_ready_o, mgmt_tvalid_o, mgmt_tlast_o};

  int errors = 0;
  int halves_out = 0;
  int lasts_out = 0;
  logic taken = 1'b0;

  task automatic check_known(input string phase, input int cycle);
    if ($isunknown(control)) begin
      $display("netlist: %s cycle %0d: tx_ready_o %b mgmt_tvalid_o %b mgmt_tlast_o %b", phase,
               cycle, tx_ready_o, mgmt_tvalid_o, mgmt_tlast_o);
      errors++;
    end
  endtask

  initial begin
    // One express beat with both halves, last and error set, waits from the
    // start, so the side choice comes from the unknown lock flop
    rst_ni = 1'bx;
    init_done_i = 1'b1;
    tx_valid_i = 2'b01;
    tx_beat_i = '1;
    tx_host_i = '0;
    mgmt_tready_i = 1'b1;

    // The flops must start unknown, or the check below proves nothing
    repeat (2) @(negedge clk_i);
    if (!$isunknown(mgmt_tvalid_o)) begin
      $display("netlist: mgmt_tvalid_o is %b before reset, expected X", mgmt_tvalid_o);
      errors++;
    end

    // Assert reset asynchronously, release it away from the clock edge
    rst_ni = 1'b0;
    init_done_i = 1'b0;
    tx_valid_i = '0;
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk_i);
      check_known("in reset", cycle);
    end
    rst_ni = 1'b1;

    // The beat is offered again after initialization, with the management
    // port's ready toggling at random
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(posedge clk_i);
      #0.1;
      if (taken) tx_valid_i = '0;
      if (cycle == InitCycle) init_done_i = 1'b1;
      if (cycle == FrameCycle) tx_valid_i = 2'b01;
      mgmt_tready_i = $urandom;

      @(negedge clk_i);
      check_known("after reset", cycle);
      taken = tx_valid_i[0] && tx_ready_o[0];
      if (mgmt_tvalid_o && mgmt_tready_i) begin
        halves_out++;
        if (mgmt_tlast_o) lasts_out++;
      end
    end

    if (halves_out != HalvesPerBeat || lasts_out != 1) begin
      $display("netlist: %0d halves and %0d last halves left the gearbox, expected %0d and 1",
               halves_out, lasts_out, HalvesPerBeat);
      errors++;
    end
    if (errors == 0) $display("PASS reset_bj_tx_gearbox");
    else $display("FAIL reset_bj_tx_gearbox (%0d errors)", errors);
    $finish;
  end

endmodule
