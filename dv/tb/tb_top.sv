// Top-level testbench of the switch

module tb_top;
  import bj_pkg::*;
  import bj_tb_pkg::*;
  import bj_tb_test_pkg::*;

  localparam longint DEFAULT_BUDGET = 3_000_000;

  logic clk;
  logic tb_rst_n;
  logic [1:0] rst_sync_q;
  logic dut_rst_n;

  // Clock and reset synchronizer
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always_ff @(posedge clk or negedge tb_rst_n) begin
    if (!tb_rst_n) rst_sync_q <= '0;
    else rst_sync_q <= {rst_sync_q[0], 1'b1};
  end

  // The input term keeps the core in reset from time zero, before the first clock edge
  assign dut_rst_n = rst_sync_q[1] && tb_rst_n;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT signals
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tvalid;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tready;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][DATA_W-1:0] rx_tdata;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][KEEP_W-1:0] rx_tkeep;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tlast;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             rx_tuser;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tvalid;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tready;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][DATA_W-1:0] tx_tdata;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0][KEEP_W-1:0] tx_tkeep;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tlast;
  logic           [NUM_NET_PORTS-1:0][NUM_SIDES-1:0]             tx_tuser;
  logic           [NUM_NET_PORTS-1:0]                            hold_req;
  logic           [NUM_NET_PORTS-1:0]                            preempt_active_q;
  logic                                                          mgmt_rx_tvalid;
  logic                                                          mgmt_rx_tready;
  logic           [  MGMT_DATA_W-1:0]                            mgmt_rx_tdata;
  logic           [  MGMT_KEEP_W-1:0]                            mgmt_rx_tkeep;
  logic                                                          mgmt_rx_tlast;
  logic                                                          mgmt_rx_tuser;
  bj_host_rx_sb_t                                                mgmt_rx_sb;
  logic                                                          mgmt_tx_tvalid;
  logic                                                          mgmt_tx_tready;
  logic           [  MGMT_DATA_W-1:0]                            mgmt_tx_tdata;
  logic           [  MGMT_KEEP_W-1:0]                            mgmt_tx_tkeep;
  logic                                                          mgmt_tx_tlast;
  logic                                                          mgmt_tx_tuser;
  bj_host_tx_sb_t                                                mgmt_tx_sb;
  logic           [  AXIL_ADDR_W-1:0]                            awaddr;
  logic                                                          awvalid;
  logic                                                          awready;
  logic           [             31:0]                            wdata;
  logic           [              3:0]                            wstrb;
  logic                                                          wvalid;
  logic                                                          wready;
  logic           [              1:0]                            bresp;
  logic                                                          bvalid;
  logic                                                          bready;
  logic           [  AXIL_ADDR_W-1:0]                            araddr;
  logic                                                          arvalid;
  logic                                                          arready;
  logic           [             31:0]                            rdata;
  logic           [              1:0]                            rresp;
  logic                                                          rvalid;
  logic                                                          rready;
  logic                                                          irq;
  logic           [NUM_NET_PORTS-1:0]                            exp_eligible;

  bj_tsn_switch u_dut (
      .clk_i           (clk),
      .rst_ni          (dut_rst_n),
      .rx_tvalid_i     (rx_tvalid),
      .rx_tready_o     (rx_tready),
      .rx_tdata_i      (rx_tdata),
      .rx_tkeep_i      (rx_tkeep),
      .rx_tlast_i      (rx_tlast),
      .rx_tuser_i      (rx_tuser),
      .tx_tvalid_o     (tx_tvalid),
      .tx_tready_i     (tx_tready),
      .tx_tdata_o      (tx_tdata),
      .tx_tkeep_o      (tx_tkeep),
      .tx_tlast_o      (tx_tlast),
      .tx_tuser_o      (tx_tuser),
      .hold_req_o      (hold_req),
      .preempt_active_i(preempt_active_q),
      .mgmt_rx_tvalid_i(mgmt_rx_tvalid),
      .mgmt_rx_tready_o(mgmt_rx_tready),
      .mgmt_rx_tdata_i (mgmt_rx_tdata),
      .mgmt_rx_tkeep_i (mgmt_rx_tkeep),
      .mgmt_rx_tlast_i (mgmt_rx_tlast),
      .mgmt_rx_tuser_i (mgmt_rx_tuser),
      .mgmt_rx_sb_i    (mgmt_rx_sb),
      .mgmt_tx_tvalid_o(mgmt_tx_tvalid),
      .mgmt_tx_tready_i(mgmt_tx_tready),
      .mgmt_tx_tdata_o (mgmt_tx_tdata),
      .mgmt_tx_tkeep_o (mgmt_tx_tkeep),
      .mgmt_tx_tlast_o (mgmt_tx_tlast),
      .mgmt_tx_tuser_o (mgmt_tx_tuser),
      .mgmt_tx_sb_o    (mgmt_tx_sb),
      .s_axil_awaddr_i (awaddr),
      .s_axil_awvalid_i(awvalid),
      .s_axil_awready_o(awready),
      .s_axil_wdata_i  (wdata),
      .s_axil_wstrb_i  (wstrb),
      .s_axil_wvalid_i (wvalid),
      .s_axil_wready_o (wready),
      .s_axil_bresp_o  (bresp),
      .s_axil_bvalid_o (bvalid),
      .s_axil_bready_i (bready),
      .s_axil_araddr_i (araddr),
      .s_axil_arvalid_i(arvalid),
      .s_axil_arready_o(arready),
      .s_axil_rdata_o  (rdata),
      .s_axil_rresp_o  (rresp),
      .s_axil_rvalid_o (rvalid),
      .s_axil_rready_i (rready),
      .irq_o           (irq),
      .exp_eligible_o  (exp_eligible)
  );

  // Bus functional models
  for (genvar p = 0; p < NUM_NET_PORTS; p++) begin : g_port
    bj_tb_rx_mac #(
        .PORT(p)
    ) u_rx_mac (
        .clk_i   (clk),
        .rst_ni  (dut_rst_n),
        .tvalid_o(rx_tvalid[p]),
        .tready_i(rx_tready[p]),
        .tdata_o (rx_tdata[p]),
        .tkeep_o (rx_tkeep[p]),
        .tlast_o (rx_tlast[p]),
        .tuser_o (rx_tuser[p])
    );

    bj_tb_tx_mac #(
        .PORT(p)
    ) u_tx_mac (
        .clk_i     (clk),
        .rst_ni    (dut_rst_n),
        .tvalid_i  (tx_tvalid[p]),
        .tready_o  (tx_tready[p]),
        .tdata_i   (tx_tdata[p]),
        .tkeep_i   (tx_tkeep[p]),
        .tlast_i   (tx_tlast[p]),
        .tuser_i   (tx_tuser[p]),
        .hold_req_i(hold_req[p]),
        .preempt_active_i(preempt_active_q[p])
    );
  end

  bj_tb_mgmt_bfm u_mgmt (
      .clk_i      (clk),
      .rst_ni     (dut_rst_n),
      .rx_tvalid_o(mgmt_rx_tvalid),
      .rx_tready_i(mgmt_rx_tready),
      .rx_tdata_o (mgmt_rx_tdata),
      .rx_tkeep_o (mgmt_rx_tkeep),
      .rx_tlast_o (mgmt_rx_tlast),
      .rx_tuser_o (mgmt_rx_tuser),
      .rx_sb_o    (mgmt_rx_sb),
      .tx_tvalid_i(mgmt_tx_tvalid),
      .tx_tready_o(mgmt_tx_tready),
      .tx_tdata_i (mgmt_tx_tdata),
      .tx_tkeep_i (mgmt_tx_tkeep),
      .tx_tlast_i (mgmt_tx_tlast),
      .tx_tuser_i (mgmt_tx_tuser),
      .tx_sb_i    (mgmt_tx_sb)
  );

  bj_tb_axil_master u_axil (
      .clk_i    (clk),
      .rst_ni   (dut_rst_n),
      .issue_i  (rst_sync_q[0]),
      .awaddr_o (awaddr),
      .awvalid_o(awvalid),
      .awready_i(awready),
      .wdata_o  (wdata),
      .wstrb_o  (wstrb),
      .wvalid_o (wvalid),
      .wready_i (wready),
      .bresp_i  (bresp),
      .bvalid_i (bvalid),
      .bready_o (bready),
      .araddr_o (araddr),
      .arvalid_o(arvalid),
      .arready_i(arready),
      .rdata_i  (rdata),
      .rresp_i  (rresp),
      .rvalid_i (rvalid),
      .rready_o (rready)
  );

  always @(posedge clk) begin
    for (int p = 0; p < NUM_NET_PORTS; p++) preempt_active_q[p] <= preempt_active[p];
  end

  // Monitors
  longint budget = DEFAULT_BUDGET;
  longint eligible_since[NUM_NET_PORTS];

  always @(posedge clk) begin
    if (cycle > budget) $fatal(1, "FAIL %s: watchdog at cycle %0d", test_name, cycle);

    if (!dut_rst_n) begin
      release_cycle = -1;
      first_active_cycle = -1;
      init_done = 0;
      foreach (tx_in_frame[p, s]) tx_in_frame[p][s] = 0;
      foreach (eligible_since[p]) eligible_since[p] = -1;
    end else begin
      if (release_cycle < 0) release_cycle = cycle;
      if (first_active_cycle < 0 && (|rx_tready || |tx_tvalid || mgmt_rx_tready || mgmt_tx_tvalid))
        first_active_cycle = cycle;

      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        hold_history[p][cycle[7:0]] = {7'b0, hold_req[p]};
        if (hold_tracked[p] && !(gates != null && gates.watched[p]))
          check(hold_req[p] == hold_value[p], $sformatf(
                "port %0d hold_req_o is %0d, SW_HOLD is %0d", p, hold_req[p], hold_value[p]));

        // Frame starts on both sides
        for (int s = 0; s < NUM_SIDES; s++) begin
          if (tx_tvalid[p][s] && !tx_in_frame[p][s]) begin
            tx_in_frame[p][s] = 1;
            if (s == SIDE_PRE) begin
              check(!hold_req[p], $sformatf(
                    "port %0d preemptable frame started while hold_req_o was high", p));
              hold_starts_checked++;
            end else if (eligible_since[p] >= 0) begin
              longint delay;
              delay = cycle - eligible_since[p];
              exp_eligible_start[p][cycle] = eligible_since[p];
              express_delay_count++;
              if (delay > express_delay_max) express_delay_max = delay;
              eligible_since[p] = -1;
            end
          end
          if (tx_tvalid[p][s] && tx_tready[p][s] && tx_tlast[p][s]) tx_in_frame[p][s] = 0;
        end
        if (exp_eligible[p] && eligible_since[p] < 0 && !tx_in_frame[p][SIDE_EXP])
          eligible_since[p] = cycle;
      end
    end
  end

  always @(posedge clk) if (gates != null && dut_rst_n && init_done) gates.sample(hold_req, preempt_active_q);

  // Test program
  bj_tb_if u_if ();

  assign u_if.clk = clk;
  assign u_if.dut_rst_n = dut_rst_n;
  assign u_if.irq = irq;
  assign tb_rst_n = u_if.tb_rst_n;

  initial begin
    string name;
    int seed;
    bj_test_env env;
    u_if.tb_rst_n = 1'b0;
    if (!$value$plusargs("TEST=%s", name)) $fatal(1, "no +TEST=<name> given");
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CYCLES=%d", budget)) budget = DEFAULT_BUDGET;
    test_name = name;
    rnd_seed(seed);
    env_init();
    void'($value$plusargs("TX_FIFO=%d", tx_fifo_octets));
    if ($test$plusargs("UNDERRUN_COUNT")) tx_underrun_fatal = 0;
    env = new(u_if);
    void'($value$plusargs("CASES=%s", env.case_dir));
    env.run_test(name);
    $display("FIGURE rx_fifo_peak %0d octets", rx_fifo_peak);
    $display("FIGURE rx_fifo_peak_25g %0d octets at line rate, under %0d required", rx_fifo_peak_fast,
             rx_fifo_octets_fast);
    $display("FIGURE tx_underruns %0d cycles", tx_underruns);
    $display("FIGURE rx_tready_low_max %0d cycles", rx_tready_low_peak);
    $display("FIGURE one_tx_starts %0d frames", one_tx_starts_checked);
    $display("FIGURE cycles %0d cycles", cycle);
    $display("PASS %s: %0d checks", name, checks);
    $finish;
  end

endmodule
