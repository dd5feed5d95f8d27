// Unit test of the management unit and its time counter

`timescale 1ns / 1ps

module tb_mgmt;
  import bj_pkg::*;
  import bj_mgmt_pkg::*;

  localparam int WatchdogCycles = 1_000_000;
  localparam logic [1:0] Okay = 2'b00;
  localparam logic [1:0] SlvErr = 2'b10;
  localparam longint NsPerSec = 64'd1_000_000_000;
  localparam longint SecMask = (64'd1 << SEC_W) - 1;
  // Filter and gate counter reads, AR handshake to R: the free path plus the
  // longest wait for a cycle without an outcome
  localparam int PsfpReadMax = 6 + PSFP_GAP_WAIT + PSFP_GAP_DELAY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint cyc = 0;
  int checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cyc = cyc + 1;
    if (cyc > WatchdogCycles) $fatal(1, "watchdog: run did not end");
  end

  // DUT signals
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic awready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready = 1'b0;
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic irq;
  bj_cfg_t cfg;
  logic tbl_valid;
  logic tbl_ready = 1'b0;
  bj_tbl_req_t tbl_req;
  logic tbl_rsp_valid = 1'b0;
  bj_tbl_rsp_t tbl_rsp = '0;
  bj_time_ctl_t time_ctl;
  bj_time_t time_now;
  bj_rx_stat_t [NUM_STREAMS-1:0] rx_stat = '0;
  bj_tx_stat_t [NUM_STREAMS-1:0] tx_stat = '0;
  bj_psfp_stat_t psfp_stat = '0;
  logic psfp_gap;

  // Commit and policing: a gap request holds commit for one cycle, which
  // leaves that cycle without an outcome when it leaves policing
  bit psfp_hole[longint];
  int psfp_gaps = 0;

  always @(negedge clk) begin
    if (rst_n && psfp_gap) begin
      psfp_hole[cyc+POLICE_LAT] = 1;
      psfp_gaps++;
    end
  end
  bj_fdb_evt_t fdb_evt = '0;
  bj_gate_evt_t gate_evt = '0;
  bj_ts_evt_t [NUM_NET_PORTS-1:0] ts_evt = '0;
  bj_reg_req_t gate_reg_req;
  bj_reg_rsp_t gate_reg_rsp = '0;
  bj_reg_req_t psfp_reg_req;
  bj_reg_rsp_t psfp_reg_rsp = '0;
  logic [NUM_TBL_TARGETS-1:0] tbl_present = 8'b0000_0111;
  bj_commit_stat_t commit_stat = '0;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] tail_drop = '0;
  logic [CELL_CNT_W-1:0] free_cells = '0;
  logic [DESC_CNT_W-1:0] free_desc = '0;
  logic ct_late = 1'b0;
  int ct_late_count = 0;
  logic [NUM_STREAMS-1:0][CELL_CNT_W-1:0] ctx_used = '0;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][CELL_CNT_W-1:0] class_used = '0;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][DESC_CNT_W-1:0] queue_frames = '0;

  bj_mgmt dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_i     (init_done),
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
      .cfg_o           (cfg),
      .tbl_present_i   (tbl_present),
      .tbl_valid_o     (tbl_valid),
      .tbl_ready_i     (tbl_ready),
      .tbl_req_o       (tbl_req),
      .tbl_rsp_valid_i (tbl_rsp_valid),
      .tbl_rsp_i       (tbl_rsp),
      .gate_reg_req_o  (gate_reg_req),
      .gate_reg_rsp_i  (gate_reg_rsp),
      .psfp_reg_req_o  (psfp_reg_req),
      .psfp_reg_rsp_i  (psfp_reg_rsp),
      .time_ctl_o      (time_ctl),
      .time_i          (time_now),
      .rx_stat_i       (rx_stat),
      .tx_stat_i       (tx_stat),
      .commit_stat_i   (commit_stat),
      .tail_drop_i     (tail_drop),
      .psfp_stat_i     (psfp_stat),
      .psfp_gap_o      (psfp_gap),
      .fdb_evt_i       (fdb_evt),
      .gate_evt_i      (gate_evt),
      .ts_evt_i        (ts_evt),
      .free_cells_i    (free_cells),
      .free_desc_i     (free_desc),
      .ct_late_i       (ct_late),
      .ctx_used_i      (ctx_used),
      .class_used_i    (class_used),
      .queue_frames_i  (queue_frames)
  );

  bj_time_gate u_time (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctl_i          (time_ctl),
      .time_o         (time_now),
      .reg_req_i      ('0),
      .reg_rsp_o      (),
      .tbl_valid_i    (1'b0),
      .tbl_ready_o    (),
      .tbl_req_i      ('0),
      .tbl_rsp_valid_o(),
      .tbl_rsp_o      (),
      .port_gate_o    (),
      .sgate_o        (),
      .evt_o          (),
      .init_done_o    ()
  );

  // Per-cycle history, sampled mid-cycle; index k is the cycle after posedge k
  bj_time_t time_hist[longint];
  bj_cfg_t  cfg_hist [longint];

  always @(negedge clk) begin
    time_hist[cyc] = time_now;
    cfg_hist[cyc]  = cfg;
  end

  // Time commands to the counter. A TIME_CTRL write with its handshake edge
  // at hs takes effect in the cycle after the handshake, so its set or step
  // request is in cycle hs, and no other cycle may carry one, reset included.
  // We judge each cycle PulseLag cycles late, so that the write tasks have
  // entered every handshake of that cycle in the model.
  localparam int PulseLag = 16;
  bit set_hist[longint];
  bit step_hist[longint];
  bit set_due[longint];
  bit step_due[longint];
  longint pulse_checked = 0;
  int steps_seen = 0;
  int sets_seen = 0;

  task automatic check_time_pulses(input longint upto);
    while (pulse_checked < upto) begin
      pulse_checked++;
      check(set_hist[pulse_checked] == set_due.exists(pulse_checked), $sformatf(
            "time set request %0d in cycle %0d, expected %0d", set_hist[pulse_checked],
            pulse_checked, set_due.exists(pulse_checked)));
      check(step_hist[pulse_checked] == step_due.exists(pulse_checked), $sformatf(
            "time step request %0d in cycle %0d, expected %0d", step_hist[pulse_checked],
            pulse_checked, step_due.exists(pulse_checked)));
      sets_seen += int'(set_hist[pulse_checked]);
      steps_seen += int'(step_hist[pulse_checked]);
      set_hist.delete(pulse_checked);
      step_hist.delete(pulse_checked);
    end
  endtask

  always @(negedge clk) begin
    set_hist[cyc]  = time_ctl.set;
    step_hist[cyc] = time_ctl.step;
    check_time_pulses(cyc - PulseLag);
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) $fatal(1, "cycle %0d: %s", cyc, what);
  endtask

  // ---------------------------------------------------------------------------
  // AXI4-Lite master. Signals change at the falling edge, and a handshake is
  // judged from valid and ready just after that edge.

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int aw_delay, input int w_delay, input int b_delay,
                           output logic [1:0] resp, output longint hs_cycle,
                           output longint b_cycle);
    bit aw_done = 0;
    bit w_done = 0;
    bit aw_now;
    bit w_now;
    int b_wait = b_delay;
    @(negedge clk);
    while (!(aw_done && w_done)) begin
      if (!aw_done && aw_delay == 0) begin
        awvalid = 1'b1;
        awaddr  = addr;
      end else if (!aw_done) begin
        aw_delay--;
      end
      if (!w_done && w_delay == 0) begin
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
      end else if (!w_done) begin
        w_delay--;
      end
      #1;
      aw_now = awvalid && awready;
      w_now  = wvalid && wready;
      @(negedge clk);
      if (aw_now) begin
        aw_done  = 1;
        awvalid  = 1'b0;
        awaddr   = 16'($urandom);
        hs_cycle = cyc;
      end
      if (w_now) begin
        w_done = 1;
        wvalid = 1'b0;
        wdata = $urandom;
        wstrb = 4'($urandom);
        hs_cycle = cyc;
      end
    end
    if (addr == at("TIME_CTRL") && strb[0]) begin
      if (data[1]) set_due[hs_cycle] = 1;
      else if (data[2]) step_due[hs_cycle] = 1;
    end
    forever begin
      bready = b_wait == 0;
      #1;
      if (bvalid && bready) begin
        resp = bresp;
        @(negedge clk);
        b_cycle = cyc;
        bready  = 1'b0;
        break;
      end
      if (b_wait > 0) b_wait--;
      @(negedge clk);
    end
  endtask

  task automatic axi_read(input logic [15:0] addr, input int ar_delay, input int r_delay,
                          output logic [31:0] data, output logic [1:0] resp,
                          output longint hs_cycle);
    int r_wait = r_delay;
    @(negedge clk);
    repeat (ar_delay) @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    forever begin
      #1;
      if (arready) break;
      @(negedge clk);
    end
    @(negedge clk);
    hs_cycle = cyc;
    arvalid  = 1'b0;
    araddr   = 16'($urandom);
    forever begin
      rready = r_wait == 0;
      #1;
      if (rvalid && rready) begin
        data = rdata;
        resp = rresp;
        @(negedge clk);
        rready = 1'b0;
        break;
      end
      if (r_wait > 0) r_wait--;
      @(negedge clk);
    end
  endtask

  // Shorthands with random channel timing
  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                    output logic [1:0] resp);
    longint hs;
    longint bc;
    axi_write(addr, data, strb, $urandom_range(0, 2), $urandom_range(0, 2), $urandom_range(0, 2),
              resp, hs, bc);
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
    longint hs;
    axi_read(addr, $urandom_range(0, 1), $urandom_range(0, 2), data, resp, hs);
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Register map from the C header

  typedef struct {
    string name;
    logic [15:0] addr;
    logic [31:0] reset;
    string access;
    logic [31:0] mask;
  } reg_info_t;

  reg_info_t regs[$];
  int reg_of_addr[logic [15:0]];
  logic [15:0] addr_of[string];
  logic [31:0] model[logic [15:0]];

  task automatic load_header();
    string dir;
    string cmd;
    string file;
    int fd;
    int n;
    int status;
    reg_info_t r;
    if (!$value$plusargs("dump_dir=%s", dir)) dir = "build/unit/tb_mgmt";
`ifdef BJ_REDUCED
    cmd = $sformatf(
        "mkdir -p %s && cc -DBJ_REDUCED -o %s/regs_dump sw/regs_dump.c && %s/regs_dump > %s/regs_dump.txt",
        dir,
        dir,
        dir,
        dir
    );
`else
    cmd = $sformatf(
        "mkdir -p %s && cc -o %s/regs_dump sw/regs_dump.c && %s/regs_dump > %s/regs_dump.txt",
        dir,
        dir,
        dir,
        dir
    );
`endif
    status = $system(cmd);
    if (status != 0) $fatal(1, "building or running sw/regs_dump.c failed: %s", cmd);
    file = {dir, "/regs_dump.txt"};
    fd   = $fopen(file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", file);
    while (!$feof(
        fd
    )) begin
      n = $fscanf(fd, "%s %h %h %s %h\n", r.name, r.addr, r.reset, r.access, r.mask);
      if (n != 5) break;
      if (reg_of_addr.exists(r.addr)) $fatal(1, "header maps 0x%04h twice", r.addr);
      reg_of_addr[r.addr] = regs.size();
      addr_of[r.name] = r.addr;
      regs.push_back(r);
      model[r.addr] = r.reset;
    end
    $fclose(fd);
    if (regs.size() < 400) $fatal(1, "only %0d registers in %s", regs.size(), file);
    $display("header: %0d registers", regs.size());
  endtask

  function automatic logic [15:0] at(input string name);
    if (!addr_of.exists(name)) $fatal(1, "register %s not in the header", name);
    return addr_of[name];
  endfunction

  // Status values follow the inputs
  function automatic logic [31:0] live_value(input logic [15:0] addr);
    int p;
    int k;
    if (addr == at("FREE_CELLS")) return 32'(free_cells);
    if (addr == at("FREE_DESC")) return 32'(free_desc);
    if (addr == at("CT_LATE_COUNT")) return 32'(ct_late_count);
    for (int s = 0; s < NUM_STREAMS; s++) begin
      if (addr == at($sformatf("CTX_USED_%0d", s))) return 32'(ctx_used[s]);
    end
    p = (int'(addr) - 'h1000) / 'h100;
    k = (int'(addr) & 'hFF);
    if (p >= 0 && p < NUM_PORTS && k >= 'h20 && k < 'h40) return 32'(class_used[p][(k-'h20)/4]);
    if (p >= 0 && p < NUM_PORTS && k >= 'h40 && k < 'h60) return 32'(queue_frames[p][(k-'h40)/4]);
    $fatal(1, "no status input behind 0x%04h", addr);
    return '0;
  endfunction

  function automatic logic [31:0] expected_read(input reg_info_t r);
    if (r.access == "LIVE") return live_value(r.addr);
    if (r.access == "WO") return '0;
    return model[r.addr];
  endfunction

  task automatic check_read(input reg_info_t r);
    logic [31:0] data;
    logic [ 1:0] resp;
    rd(r.addr, data, resp);
    check(resp == Okay, $sformatf("%s: read response %0d", r.name, resp));
    check(data == expected_read(r), $sformatf(
          "%s (0x%04h): read 0x%08h, expected 0x%08h", r.name, r.addr, data, expected_read(r)));
    // TBL_CMD also shows its read-only BUSY and ERR bits
    if (r.name != "TBL_CMD")
      check((data & ~r.mask) == 0, $sformatf(
            "%s: bits outside 0x%08h set in 0x%08h", r.name, r.mask, data));
  endtask

  // Expected response of a write to a register and the model update
  function automatic logic [1:0] model_write(input reg_info_t r, input logic [31:0] data,
                                             input logic [3:0] strb);
    logic [31:0] merged;
    int p;
    if (r.access == "RO" || r.access == "LIVE") return SlvErr;
    if (r.access == "WO") return Okay;
    merged = merge(model[r.addr], data, strb);
    if (r.access == "W1C") begin
      model[r.addr] = model[r.addr] & ~(merge('0, data, strb) & r.mask);
      return Okay;
    end
    if ((r.name == "TIME_SET_NS" || r.name == "TIME_STEP_NS") && merged >= NsPerSec) return SlvErr;
    if (r.name.substr(
            0, 3
        ) == "PORT" && r.name.substr(
            r.name.len() - 5, r.name.len() - 1
        ) == "_CTRL") begin
      p = r.name.substr(4, 4).atoi();
      if (p >= NUM_FAST_PORTS && merged[2:1] == 2'd3) return SlvErr;
    end
    model[r.addr] = merged & r.mask;
    return Okay;
  endfunction

  // ---------------------------------------------------------------------------
  // Table bus responder with random ready and latency

  int rsp_lat_min = 0;
  int rsp_lat_max = 6;
  int ready_pct = 60;
  bit tbl_outstanding = 0;
  int rsp_countdown = -1;
  bj_tbl_rsp_t pending_rsp;
  bj_tbl_req_t expected_req[$];
  int requests = 0;
  int responses = 0;
  longint rsp_cycle = 0;
  bj_tbl_rsp_t last_rsp;
  bit rsp_err[int];

  function automatic bj_tbl_rsp_t table_answer(input bj_tbl_req_t req);
    bj_tbl_rsp_t rsp;
    rsp.rdata = {
      req.wdata[31:0] ^ 32'h5A5A_0F0F,
      req.wdata[95:64] + 32'(req.index),
      req.wdata[63:32] ^ {27'(req.index), req.target, req.op}
    };
    rsp.err = 1'($urandom_range(0, 3) == 0);
    return rsp;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      tbl_ready = 1'b0;
      tbl_rsp_valid = 1'b0;
      tbl_outstanding = 0;
      rsp_countdown = -1;
    end else begin
      tbl_rsp_valid = 1'b0;
      tbl_rsp = {1'($urandom), $urandom, $urandom, $urandom};
      if (rsp_countdown > 0) rsp_countdown--;
      if (rsp_countdown == 0) begin
        tbl_rsp_valid = 1'b1;
        tbl_rsp = pending_rsp;
        rsp_countdown = -1;
        tbl_outstanding = 0;
        rsp_cycle = cyc + 1;
        last_rsp = pending_rsp;
        rsp_err[responses] = pending_rsp.err;
        responses++;
      end
      tbl_ready = $urandom_range(0, 99) < ready_pct;
      if (tbl_valid && !init_done) $fatal(1, "table request before init_done");
      if (tbl_valid && tbl_ready) begin
        if (tbl_outstanding) $fatal(1, "second table request while one is open");
        if (expected_req.size() == 0) $fatal(1, "unexpected table request %p", tbl_req);
        checks++;
        if (tbl_req != expected_req[0]) begin
          $fatal(1, "table request %p, expected %p", tbl_req, expected_req[0]);
        end
        void'(expected_req.pop_front());
        requests++;
        pending_rsp = table_answer(tbl_req);
        tbl_outstanding = 1;
        rsp_countdown = $urandom_range(rsp_lat_min, rsp_lat_max);
        if (rsp_countdown == 0) begin
          tbl_rsp_valid = 1'b1;
          tbl_rsp = pending_rsp;
          rsp_countdown = -1;
          tbl_outstanding = 0;
          rsp_cycle = cyc + 1;
          last_rsp = pending_rsp;
          rsp_err[responses] = pending_rsp.err;
          responses++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tests

  // Access in the first cycle after reset
  task automatic first_cycle_access();
    logic [ 1:0] resp;
    logic [31:0] data;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    awvalid = 1'b1;
    awaddr  = at("IRQ_ENABLE");
    wvalid  = 1'b1;
    wdata   = 32'h3;
    wstrb   = 4'hF;
    arvalid = 1'b1;
    araddr  = at("ID");
    #1;
    check(awready && wready && arready, "not ready in the first cycle after reset");
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    #1;
    check(bvalid && bresp == Okay, "first write not answered at once");
    check(rvalid && rresp == Okay && rdata == 32'h424A_5453, "first read not answered at once");
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    model[at("IRQ_ENABLE")] = 32'h3;
    rd(at("IRQ_ENABLE"), data, resp);
    check(data == 32'h3 && resp == Okay, "first write lost");
  endtask

  // Reset value and access type of every register in the header
  task automatic register_pass();
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    logic [ 1:0] expected;
    foreach (regs[i]) begin
      check_read(regs[i]);
    end
    foreach (regs[i]) begin
      reg_info_t r = regs[i];
      if (r.name == "TBL_CMD") continue;
      data = $urandom;
      strb = 4'($urandom);
      if (r.access == "WO") data = '0;
      if ($urandom_range(0, 3) == 0) strb = 4'hF;
      if ((r.name == "TIME_SET_NS" || r.name == "TIME_STEP_NS") && $urandom_range(0, 1) == 0)
        data = $urandom_range(0, 999_999_999);
      expected = model_write(r, data, strb);
      wr(r.addr, data, strb, resp);
      check(resp == expected, $sformatf(
            "%s: write 0x%08h strobe %b got response %0d, expected %0d",
            r.name,
            data,
            strb,
            resp,
            expected
            ));
      check_read(r);
    end
  endtask

  task automatic unmapped_pass();
    logic [31:0] data;
    logic [1:0] resp;
    logic [15:0] addr;
    logic [15:0] fixed[$] = '{
        16'h0014,
        16'h001C,
        16'h003C,
        16'h00A0 + 16'(4 * NUM_STREAMS),
        16'h00FC,
        16'h0100 + 16'(4 * NUM_DROP_CAUSES),
        16'h01FC,
        16'h0234,
        16'h0308,
        16'h030C,
        16'h0310,
        16'h031C,
        16'h032C,
        16'h0380,
        16'h0414,
        16'h04FC,
        16'h0500,
        16'h1018,
        16'h101C,
        16'h10E0,
        16'h10B4,
        16'h10FC,
        16'h1000 + 16'(NUM_PORTS * 'h100),
        16'h8000 + 16'(8 * NUM_RX_COUNTERS),
        16'h8900,
        16'hB000 + 16'(8 * NUM_SW_COUNTERS),
        16'hBC00,
        16'hC028,
        16'hFFFC
    };
    for (int i = 0; i < 300; i++) begin
      if (i < fixed.size()) addr = fixed[i];
      else addr = {$urandom_range(0, 1) == 0 ? 4'h1 : 4'($urandom), 10'($urandom), 2'b00};
      if (reg_of_addr.exists(addr)) continue;
      // The statistics block and the forwarded regions have tests of their own
      if (i >= fixed.size() && addr >= 16'h2000) continue;
      rd(addr, data, resp);
      check(resp == SlvErr && data == 0, $sformatf(
            "unmapped read 0x%04h gave %0d 0x%08h", addr, resp, data));
      wr(addr, $urandom, 4'hF, resp);
      check(resp == SlvErr, $sformatf("unmapped write 0x%04h gave %0d", addr, resp));
    end
  endtask

  task automatic final_pass();
    foreach (regs[i]) check_read(regs[i]);
  endtask

  // Refused writes keep the old value whole
  task automatic refusal_cases();
    logic [ 1:0] resp;
    logic [31:0] data;
    for (int p = 0; p < NUM_PORTS; p++) begin
      reg_info_t r = regs[reg_of_addr[at($sformatf("PORT%0d_CTRL", p))]];
      data = 32'h0000_0107;
      wr(r.addr, data, 4'hF, resp);
      check(resp == (p < NUM_FAST_PORTS ? Okay : SlvErr), $sformatf("SPEED 3 on port %0d", p));
      void'(model_write(r, data, 4'hF));
      check_read(r);
      data = 32'h0000_0005;
      wr(r.addr, data, 4'hF, resp);
      check(resp == Okay, $sformatf("SPEED 2 on port %0d refused", p));
      void'(model_write(r, data, 4'hF));
      data = 32'h0000_0006;
      wr(r.addr, data, 4'h2, resp);
      check(resp == Okay, "write with SPEED outside its strobe refused");
      void'(model_write(r, data, 4'h2));
      check_read(r);
    end
    foreach (regs[i]) begin
      reg_info_t r = regs[i];
      if (r.name != "TIME_SET_NS" && r.name != "TIME_STEP_NS") continue;
      wr(r.addr, 32'd999_999_999, 4'hF, resp);
      check(resp == Okay, {r.name, " refused 999999999"});
      void'(model_write(r, 32'd999_999_999, 4'hF));
      wr(r.addr, 32'd1_000_000_000, 4'hF, resp);
      check(resp == SlvErr, {r.name, " took 1000000000"});
      wr(r.addr, 32'hFFFF_FFFF, 4'hF, resp);
      check(resp == SlvErr, {r.name, " took 0xFFFFFFFF"});
      wr(r.addr, 32'h0000_0000, 4'h1, resp);
      check(resp == Okay, {r.name, " refused a low byte write"});
      void'(model_write(r, 32'h0, 4'h1));
      wr(r.addr, 32'h4000_0000, 4'h8, resp);
      check(resp == SlvErr, {r.name, " took a high byte beyond 1e9"});
      check_read(r);
    end
  endtask

  // A write shows in cfg_o in the cycle after its handshake
  task automatic cfg_timing();
    logic [1:0] resp;
    longint hs;
    longint bc;
    for (int n = 0; n < 20; n++) begin
      int p = $urandom_range(0, NUM_PORTS - 1);
      logic [7:0] value = 8'($urandom);
      logic [7:0] old = model[at($sformatf("PORT%0d_PREEMPT", p))][7:0];
      if (value == old) value = ~old;
      axi_write(at($sformatf("PORT%0d_PREEMPT", p)), 32'(value), 4'hF, $urandom_range(0, 3),
                $urandom_range(0, 3), $urandom_range(0, 3), resp, hs, bc);
      model[at($sformatf("PORT%0d_PREEMPT", p))] = 32'(value);
      check(resp == Okay, "PORT_PREEMPT write refused");
      check(cfg_hist[hs-1].port[p].preempt == old, "cfg_o changed before the write handshake");
      check(cfg_hist[hs].port[p].preempt == value,
            "cfg_o not updated in the cycle after the write");
    end
  endtask

  task automatic check_cfg();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [31:0] ctrl = model[at($sformatf("PORT%0d_CTRL", p))];
      logic [31:0] vlan = model[at($sformatf("PORT%0d_VLAN", p))];
      check(
          cfg.port[p].enable == ctrl[0] && cfg.port[p].speed == bj_speed_e'(ctrl[2:1]) &&
            cfg.port[p].ingress_filter == ctrl[3] && cfg.port[p].accept == bj_accept_e'(ctrl[5:4])
            && cfg.port[p].sw_hold == ctrl[8],
          $sformatf("cfg port %0d control fields", p));
      check(cfg.port[p].preempt == model[at($sformatf("PORT%0d_PREEMPT", p))][7:0], "cfg preempt");
      check(cfg.port[p].prio_map == model[at($sformatf("PORT%0d_PRIO_MAP", p))][23:0],
            "cfg prio_map");
      check(cfg.port[p].pvid == vlan[11:0] && cfg.port[p].default_pcp == vlan[14:12], "cfg pvid");
      check(cfg.port[p].ct_enable == ctrl[9] && cfg.port[p].learn_enable == ctrl[10],
            "cfg cut-through and learning enables");
      check(32'(cfg.port[p].cbs_enable) == model[at($sformatf("PORT%0d_CBS_ENABLE", p))],
            "cfg cbs_enable");
      for (int c = 0; c < NUM_CLASSES; c++) begin
        check(cfg.port[p].idle_slope[c] == model[at($sformatf("PORT%0d_IDLE_SLOPE_%0d", p, c))],
              "cfg idle_slope");
      end
      check(32'(cfg.port[p].adm_threshold) == model[at($sformatf("PORT%0d_ADM_THRESHOLD", p))],
            "cfg adm_threshold");
    end
    check(32'(cfg.reserve_exp) == model[at("ADM_RESERVE_EXP")], "cfg reserve_exp");
    check(cfg.age_period == model[at("AGE_PERIOD")], "cfg age_period");
    check(32'(cfg.reserve_pre) == model[at("ADM_RESERVE_PRE")], "cfg reserve_pre");
    check(32'(cfg.adm_headroom) == model[at("ADM_HEADROOM")], "cfg adm_headroom");
    check(32'(cfg.desc_reserve) == model[at("DESC_RESERVE")], "cfg desc_reserve");
    for (int c = 0; c < NUM_CLASSES; c++) begin
      check(32'(cfg.class_threshold[c]) == model[at($sformatf("CLASS_THRESHOLD_%0d", c))],
            "cfg class_threshold");
      check(32'(cfg.queue_cell_threshold[c]) == model[at($sformatf("QUEUE_CELL_THRESHOLD_%0d", c))],
            "cfg queue_cell_threshold");
      check(32'(cfg.queue_frame_threshold[c]) == model[at($sformatf("QUEUE_FRAME_THRESHOLD_%0d", c)
            )], "cfg queue_frame_threshold");
    end
  endtask

  // A read and a write to one address in the same cycle
  task automatic read_write_collision();
    for (int n = 0; n < 10; n++) begin
      logic [15:0] addr = at($sformatf("PORT%0d_PRIO_MAP", n % NUM_PORTS));
      logic [31:0] old = model[addr];
      logic [31:0] value = $urandom & 32'h00FF_FFFF;
      logic [31:0] data;
      logic [1:0] wresp;
      logic [1:0] rresp_seen;
      longint whs;
      longint rhs;
      longint bc;
      if (value == old) value = ~old & 32'h00FF_FFFF;
      fork
        axi_write(addr, value, 4'hF, 0, 0, 0, wresp, whs, bc);
        axi_read(addr, 0, 0, data, rresp_seen, rhs);
      join
      check(whs == rhs, "read and write did not meet in one cycle");
      check(data == old, $sformatf("read beside a write gave 0x%08h, old 0x%08h", data, old));
      model[addr] = value;
      check_read(regs[reg_of_addr[addr]]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Table commands

  function automatic bj_tbl_req_t make_req(input int target, input int op, input logic [15:0] index,
                                           input logic [TBL_DATA_W-1:0] data);
    bj_tbl_req_t req;
    req.target = bj_tbl_e'(target);
    req.op = bj_tbl_op_e'(op);
    req.index = index;
    req.wdata = data;
    return req;
  endfunction

  task automatic program_command(input logic [15:0] index, input logic [TBL_DATA_W-1:0] data);
    logic [1:0] resp;
    wr(at("TBL_INDEX"), 32'(index), 4'hF, resp);
    check(resp == Okay, "TBL_INDEX write");
    model[at("TBL_INDEX")] = 32'(index);
    for (int i = 0; i < TBL_DATA_W / 32; i++) begin
      wr(at($sformatf("TBL_WDATA_%0d", i)), data[32*i+:32], 4'hF, resp);
      check(resp == Okay, "TBL_WDATA write");
      model[at($sformatf("TBL_WDATA_%0d", i))] = data[32*i+:32];
    end
  endtask

  // Poll TBL_CMD until the command is done; BUSY must match the response time
  task automatic wait_command(input int responses_prior, input bit expect_bus);
    logic [31:0] data;
    logic [1:0] resp;
    longint hs;
    bit delivered;
    for (int polls = 0; polls < 1000; polls++) begin
      axi_read(at("TBL_CMD"), 0, $urandom_range(0, 1), data, resp, hs);
      check(resp == Okay, "TBL_CMD read");
      if (expect_bus) begin
        delivered = responses > responses_prior && rsp_cycle < hs;
        check(data[8] == !delivered, $sformatf(
              "BUSY %0d, response delivered %0d", data[8], delivered));
      end
      if (!data[8]) return;
    end
    $fatal(1, "table command never finished");
  endtask

  task automatic finish_command(input int target, input int op, input bit bus_err,
                                input logic [TBL_DATA_W-1:0] result);
    logic [31:0] irq_status;
    irq_status = model[at("IRQ_STATUS")] | 32'h1 | (bus_err ? 32'h2 : 32'h0);
    model[at("IRQ_STATUS")] = irq_status;
    model[at("TBL_CMD")] = 32'(target) | (32'(op) << 4) | (bus_err ? 32'h200 : 32'h0);
    for (int i = 0; i < TBL_DATA_W / 32; i++)
      model[at($sformatf("TBL_RDATA_%0d", i))] = result[32*i+:32];
    check_read(regs[reg_of_addr[at("TBL_CMD")]]);
    for (int i = 0; i < TBL_DATA_W / 32; i++)
      check_read(regs[reg_of_addr[at($sformatf("TBL_RDATA_%0d", i))]]);
    check_read(regs[reg_of_addr[at("IRQ_STATUS")]]);
    check(irq == |(model[at("IRQ_STATUS")] & model[at("IRQ_ENABLE")]), "irq_o level");
  endtask

  task automatic run_command(input int target, input int op);
    logic [15:0] index = 16'($urandom);
    logic [TBL_DATA_W-1:0] data = {
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    };
    logic [1:0] resp;
    int prior;
    bj_tbl_req_t req;
    program_command(index, data);
    req = make_req(target, op, index, data);
    expected_req.push_back(req);
    prior = responses;
    wr(at("TBL_CMD"), 32'(target) | (32'(op) << 4), 4'hF, resp);
    check(resp == Okay, "TBL_CMD write refused");
    wait_command(prior, 1);
    check(responses == prior + 1, "no response consumed");
    finish_command(target, op, last_rsp.err, last_rsp.rdata);
  endtask

  task automatic clear_irq();
    logic [1:0] resp;
    wr(at("IRQ_STATUS"), 32'h1, 4'h1, resp);
    check(resp == Okay, "IRQ_STATUS clear");
    model[at("IRQ_STATUS")] &= ~32'h1;
    check_read(regs[reg_of_addr[at("IRQ_STATUS")]]);
    wr(at("IRQ_STATUS"), 32'h3, 4'hF, resp);
    model[at("IRQ_STATUS")] = 0;
    check_read(regs[reg_of_addr[at("IRQ_STATUS")]]);
    check(!irq, "irq_o with no status");
  endtask

  // A command written prior init_done waits, holding a copy of its data
  task automatic command_before_init();
    logic [15:0] index = 16'h0ABC;
    logic [TBL_DATA_W-1:0] data = {160'h0, 32'h0102_0304, 32'h0506_0708, 32'h090A_0B0C};
    logic [1:0] resp;
    logic [31:0] value;
    bj_tbl_req_t req;
    int prior;
    program_command(index, data);
    req = make_req(TBL_FDB, TBL_OP_WRITE, index, data);
    expected_req.push_back(req);
    prior = responses;
    wr(at("TBL_CMD"), 32'h12, 4'hF, resp);
    check(resp == Okay, "TBL_CMD before init_done refused");
    program_command(16'h1111, {8{32'hDEAD_BEEF}});
    repeat (50) begin
      rd(at("TBL_CMD"), value, resp);
      check(value[8], "BUSY clear before init_done");
    end
    check(requests == 0, "request sent before init_done");
    rd(at("STATUS"), value, resp);
    check(value == 0, "STATUS.INIT_DONE before init_done");
    @(negedge clk);
    init_done = 1'b1;
    rd(at("STATUS"), value, resp);
    check(value == 1, "STATUS.INIT_DONE after init_done");
    model[at("STATUS")] = 1;
    wait_command(prior, 1);
    finish_command(TBL_FDB, TBL_OP_WRITE, last_rsp.err, last_rsp.rdata);
  endtask

  // A TBL_CMD write while BUSY holds its response until the command is done
  task automatic command_while_busy();
    logic [1:0] resp1;
    logic [1:0] resp2;
    longint hs1;
    longint bc1;
    longint hs2;
    longint bc2;
    int prior;
    logic [TBL_DATA_W-1:0] data = {8{$urandom}};
    rsp_lat_min = 20;
    rsp_lat_max = 40;
    program_command(16'h0042, data);
    expected_req.push_back(make_req(TBL_VLAN, TBL_OP_READ, 16'h0042, data));
    expected_req.push_back(make_req(TBL_MCAST, TBL_OP_WRITE, 16'h0042, data));
    prior = responses;
    axi_write(at("TBL_CMD"), 32'h00, 4'hF, 0, 0, 0, resp1, hs1, bc1);
    axi_write(at("TBL_CMD"), 32'h11, 4'hF, 0, 0, 0, resp2, hs2, bc2);
    check(resp1 == Okay && resp2 == Okay, "TBL_CMD writes refused");
    check(responses > prior, "second TBL_CMD answered before the first command finished");
    check(bc2 > rsp_cycle, "second TBL_CMD response not held");
    // The first command sets its own TBL_DONE and TBL_ERR
    model[at("IRQ_STATUS")] |= 32'h1 | (rsp_err[prior] ? 32'h2 : 32'h0);
    rsp_lat_min = 0;
    rsp_lat_max = 6;
    wait_command(prior + 1, 1);
    check(responses == prior + 2, "second command lost");
    finish_command(TBL_MCAST, TBL_OP_WRITE, last_rsp.err, last_rsp.rdata);
  endtask

  // Target or operation unknown to the bus: ERR without a request
  task automatic illegal_command();
    logic [1:0] resp;
    int prior = requests;
    wr(at("TBL_CMD"), 32'h03, 4'hF, resp);
    check(resp == Okay, "TBL_CMD with target 3");
    wait_command(responses, 0);
    finish_command(3, 0, 1, '0);
    wr(at("TBL_CMD"), 32'h31, 4'hF, resp);
    wait_command(responses, 0);
    finish_command(1, 3, 1, '0);
    wr(at("TBL_CMD"), 32'h08, 4'hF, resp);
    wait_command(responses, 0);
    finish_command(8, 0, 1, '0);
    wr(at("TBL_CMD"), 32'h1F, 4'hF, resp);
    wait_command(responses, 0);
    finish_command(15, 1, 1, '0);
    wr(at("TBL_CMD"), 32'h36, 4'hF, resp);
    wait_command(responses, 0);
    finish_command(6, 3, 1, '0);
    check(requests == prior, "illegal command reached the bus");

    // A table that is present answers on the bus, and so does an FDB flush
    tbl_present = 8'hFF;
    run_command(TBL_METER, TBL_OP_WRITE);
    run_command(TBL_GCL, TBL_OP_READ);
    run_command(TBL_FDB, TBL_OP_FLUSH);
    tbl_present = 8'b0000_0111;
  endtask

  // ---------------------------------------------------------------------------
  // Counters

  task automatic counter_run(input int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        rx_stat[s] = $urandom_range(0, 3) == 0 ? bj_rx_stat_t'(10'($urandom)) : '0;
        tx_stat[s] = '0;
        tx_stat[s].frame = 1'($urandom);
      end
      for (int p = 0; p < NUM_PORTS; p++) tail_drop[p] = 8'($urandom) & 8'($urandom);
      commit_stat = '0;
      if ($urandom_range(0, 1) == 0) begin
        commit_stat.valid = 1'b1;
        commit_stat.enqueued = 1'($urandom);
        commit_stat.drop = commit_stat.enqueued ? DROP_NONE :
            bj_drop_e'($urandom_range(1, NUM_DROP_CAUSES - 1));
      end
      if (n == cycles - 1) begin
        rx_stat = '0;
        tx_stat = '0;
        tail_drop = '0;
        commit_stat = '0;
      end
      // These values are counted at the next rising edge
      for (int p = 0; p < NUM_PORTS; p++) begin
        bj_rx_stat_t e = rx_stat[2*p];
        bj_rx_stat_t f = rx_stat[2*p+1];
        logic [15:0] base = 16'h1000 + 16'(p * 'h100);
        model[base+'h80] += 32'(e.frame);
        model[base+'h84] += 32'(f.frame);
        model[base+'h88] += 32'(tx_stat[2*p].frame);
        model[base+'h8C] += 32'(tx_stat[2*p+1].frame);
        model[base+'h90] += 32'(e.drop_admission) + 32'(f.drop_admission);
        model[base+'h94] += 32'(e.drop_commit_full) + 32'(f.drop_commit_full);
        model[base+'h98] += 32'(e.drop_port_down) + 32'(f.drop_port_down);
        model[base+'h9C] += 32'(e.drop_short) + 32'(f.drop_short);
        model[base+'hA0] += 32'(e.err_tuser) + 32'(f.err_tuser);
        model[base+'hA4] += 32'(e.err_fcs) + 32'(f.err_fcs);
        model[base+'hA8] += 32'(e.err_runt) + 32'(f.err_runt);
        model[base+'hAC] += 32'(e.err_oversize) + 32'(f.err_oversize);
        model[base+'hB0] += 32'(e.err_trunc) + 32'(f.err_trunc);
        if ({e.err_tuser, e.err_fcs, e.err_runt, e.err_oversize, e.err_trunc, f.err_tuser,
             f.err_fcs, f.err_runt, f.err_oversize, f.err_trunc} != 0)
          model[at("IRQ_STATUS")] |= 32'(1 << IRQ_RX_ERR);
        if ({e.drop_admission, e.drop_commit_full, e.drop_port_down, e.drop_short,
             f.drop_admission, f.drop_commit_full, f.drop_port_down, f.drop_short} != 0)
          model[at("IRQ_STATUS")] |= 32'(1 << IRQ_RX_DROP);
        for (int c = 0; c < NUM_CLASSES; c++) model[base+'h60+16'(4*c)] += 32'(tail_drop[p][c]);
      end
      if (commit_stat.valid) begin
        int d = commit_stat.enqueued ? 0 : int'(commit_stat.drop);
        model[16'h0100+16'(4*d)] += 1;
      end
    end
    repeat (40) @(negedge clk);
  endtask

  task automatic new_status();
    // Late cut-through refusals, counted from the first cycle after reset
    repeat (2) begin
      @(negedge clk);
      ct_late = 1'b1;
      @(negedge clk);
      ct_late = 1'b0;
      ct_late_count++;
    end
    free_cells = CELL_CNT_W'($urandom);
    free_desc  = DESC_CNT_W'($urandom);
    for (int s = 0; s < NUM_STREAMS; s++) ctx_used[s] = CELL_CNT_W'($urandom);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_used[p][c]   = CELL_CNT_W'($urandom);
        queue_frames[p][c] = DESC_CNT_W'($urandom);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Time control through the registers

  task automatic time_add(inout bj_time_t t, input longint add_ns, input longint add_frac,
                          input longint add_sec, input bit negative);
    longint frac = longint'(t.frac) + add_frac;
    longint ns = longint'(t.ns) + frac / 65536;
    longint sec = longint'(t.sec);
    frac = frac % 65536;
    if (negative) begin
      ns -= add_ns;
      sec -= add_sec;
    end else begin
      ns += add_ns;
      sec += add_sec;
    end
    while (ns < 0) begin
      ns += NsPerSec;
      sec -= 1;
    end
    sec += ns / NsPerSec;
    ns = ns % NsPerSec;
    t.sec = SEC_W'(sec & SecMask);
    t.ns = NS_W'(ns);
    t.frac = FRAC_W'(frac);
  endtask

  task automatic write_ok(input string name, input logic [31:0] value);
    logic [1:0] resp;
    wr(at(name), value, 4'hF, resp);
    check(resp == Okay, {name, " write refused"});
    void'(model_write(regs[reg_of_addr[at(name)]], value, 4'hF));
  endtask

  task automatic time_control(input logic [2:0] ctrl);
    logic [1:0] resp;
    longint hs;
    longint bc;
    bj_time_t prior;
    bj_time_t expected;
    longint incr_ns = longint'(model[at("TIME_INCR")][23:16]);
    longint incr_frac = longint'(model[at("TIME_INCR")][15:0]);
    axi_write(at("TIME_CTRL"), 32'(ctrl), 4'hF, $urandom_range(0, 2), $urandom_range(0, 2), 0, resp,
              hs, bc);
    check(resp == Okay, "TIME_CTRL write refused");
    repeat (4) @(negedge clk);
    // The handshake edge is hs; the command acts in cycle hs + 1
    prior = time_hist[hs+1];
    expected = prior;
    if (ctrl[1]) begin
      expected.frac = model[at("TIME_SET_FRAC")][15:0];
      expected.ns   = model[at("TIME_SET_NS")];
      expected.sec  = {model[at("TIME_SET_SEC_HI")][15:0], model[at("TIME_SET_SEC_LO")]};
    end else begin
      time_add(expected, incr_ns, incr_frac, 0, 0);
      if (ctrl[2]) begin
        time_add(expected, longint'(model[at("TIME_STEP_NS")]), 0, longint'({
                 model[at("TIME_STEP_SEC_HI")][15:0], model[at("TIME_STEP_SEC_LO")]}), model[at(
                 "TIME_STEP_SEC_HI")][31]);
      end
    end
    check(time_hist[hs+2] == expected, $sformatf(
          "TIME_CTRL %b: time %p, expected %p", ctrl, time_hist[hs+2], expected));
    if (ctrl[0]) begin
      model[at("TIME_CAP_FRAC")] = 32'(prior.frac);
      model[at("TIME_CAP_NS")] = prior.ns;
      model[at("TIME_CAP_SEC_LO")] = prior.sec[31:0];
      model[at("TIME_CAP_SEC_HI")] = 32'(prior.sec[47:32]);
      for (int i = 0; i < 4; i++) begin
        check_read(regs[reg_of_addr[at("TIME_CAP_FRAC")]+i]);
      end
    end
  endtask

  task automatic time_tests();
    logic [1:0] resp;
    longint hs;
    longint bc;
    bj_time_t a;
    bj_time_t b;
    // Increment change shows two cycles after its handshake
    for (int n = 0; n < 4; n++) begin
      logic [31:0] incr = n == 3 ? 32'h0003_2000 : $urandom & 32'h00FF_FFFF;
      logic [31:0] old = model[at("TIME_INCR")];
      axi_write(at("TIME_INCR"), incr, 4'hF, 0, 0, 0, resp, hs, bc);
      model[at("TIME_INCR")] = incr;
      repeat (4) @(negedge clk);
      for (int k = 0; k < 3; k++) begin
        a = time_hist[hs+k];
        b = a;
        time_add(b, longint'(k < 1 ? old[23:16] : incr[23:16]),
                 longint'(k < 1 ? old[15:0] : incr[15:0]), 0, 0);
        check(time_hist[hs+k+1] == b, $sformatf("time step %0d after TIME_INCR write", k));
      end
    end

    for (int n = 0; n < 60; n++) begin
      logic [2:0] ctrl;
      write_ok("TIME_SET_SEC_HI", $urandom_range(0, 1) ? 32'h0000_FFFF : 32'($urandom_range(0, 3)));
      write_ok("TIME_SET_SEC_LO", $urandom_range(0, 1) ? 32'hFFFF_FFFF : $urandom);
      write_ok("TIME_SET_NS", 32'(999_999_999 - $urandom_range(0, 400)));
      write_ok("TIME_SET_FRAC", 32'($urandom_range(0, 65535)));
      write_ok("TIME_STEP_NS", n % 3 == 0 ? 32'(999_999_999 - $urandom_range(0, 400
               )) : 32'($urandom_range(0, 999_999_999)));
      write_ok("TIME_STEP_SEC_LO", 32'($urandom_range(0, 2)));
      write_ok("TIME_STEP_SEC_HI", $urandom_range(0, 1) ? 32'h8000_0000 : 32'h0);
      ctrl = 3'($urandom_range(1, 7));
      if (n < 8) ctrl = 3'b011;
      time_control(ctrl);
      time_control(3'b100);
      time_control(3'b001);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Statistics RAMs

  longint unsigned rx_m[NUM_PORTS][NUM_RX_COUNTERS];
  longint unsigned tx_m[NUM_PORTS][NUM_TX_COUNTERS];
  longint unsigned class_m[NUM_PORTS][NUM_CLASS_COUNTERS];
  longint unsigned sw_m[NUM_SW_COUNTERS];
  longint unsigned filter_m[NUM_FILTERS][NUM_FILTER_COUNTERS];
  longint unsigned sgate_m[NUM_SGATES][NUM_SGATE_COUNTERS];

  function automatic int bucket_of(input int len);
    if (len < 64) return -1;
    if (len == 64) return 0;
    if (len <= 127) return 1;
    if (len <= 255) return 2;
    if (len <= 511) return 3;
    if (len <= 1023) return 4;
    if (len <= 1518) return 5;
    return 6;
  endfunction

  // Legacy counter registers follow the low words of the new counters
  task automatic sync_legacy_model();
    for (int p = 0; p < NUM_PORTS; p++) begin
      logic [15:0] base = 16'h1000 + 16'(p * 'h100);
      model[base+'h80] = 32'(rx_m[p][RX_FRAMES_EXP]);
      model[base+'h84] = 32'(rx_m[p][RX_FRAMES_PRE]);
      model[base+'h88] = 32'(tx_m[p][TX_FRAMES_EXP]);
      model[base+'h8C] = 32'(tx_m[p][TX_FRAMES_PRE]);
      for (int k = 0; k < 9; k++) model[base+'h90+16'(4*k)] = 32'(rx_m[p][RX_DROP_ADMISSION+k]);
      for (int c = 0; c < NUM_CLASSES; c++)
      model[base+'h60+16'(4*c)] = 32'(class_m[p][CLASS_TAIL_DROP+c]);
    end
    for (int d = 0; d < NUM_DROP_CAUSES; d++) model[16'h0100+16'(4*d)] = 32'(sw_m[d]);
  endtask

  // Every source fires in every cycle with random content; filtering uses few
  // rows so that one row is hit back to back
  task automatic stat_burst(input int cycles, input int psfp_pct, input int filter_rows);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int s = 0; s < NUM_STREAMS; s++) begin
        int p = s / 2;
        int side = s % 2;
        bj_rx_stat_t r;
        bj_tx_stat_t t;
        r = '0;
        r.frame = 1'($urandom_range(0, 3) != 0);
        r.len =
            LEN_W'($urandom_range(0, 3) == 0 ? $urandom_range(40, 9300) : $urandom_range(60, 200));
        r.cast = bj_cast_e'($urandom_range(0, 2));
        {r.drop_admission, r.drop_commit_full, r.drop_port_down, r.drop_short, r.err_tuser,
         r.err_fcs, r.err_runt, r.err_oversize, r.err_trunc} = 9'($urandom) & 9'($urandom);
        rx_stat[s] = r;
        t = '0;
        t.frame = 1'($urandom_range(0, 3) != 0);
        t.len = LEN_W'($urandom_range(60, 9216));
        t.cast = bj_cast_e'($urandom_range(0, 2));
        t.tclass = bj_class_t'($urandom);
        t.err = 1'($urandom_range(0, 7) == 0);
        tx_stat[s] = t;

        if (r.frame) begin
          rx_m[p][RX_FRAMES_EXP+side]++;
          rx_m[p][RX_OCTETS] += r.len;
          rx_m[p][RX_UNICAST+int'(r.cast)]++;
          if (bucket_of(r.len) >= 0) rx_m[p][RX_SIZE_64+bucket_of(r.len)]++;
        end
        rx_m[p][RX_DROP_ADMISSION] += r.drop_admission;
        rx_m[p][RX_DROP_COMMIT_FULL] += r.drop_commit_full;
        rx_m[p][RX_DROP_PORT_DOWN] += r.drop_port_down;
        rx_m[p][RX_DROP_SHORT] += r.drop_short;
        rx_m[p][RX_ERR_TUSER] += r.err_tuser;
        rx_m[p][RX_ERR_FCS] += r.err_fcs;
        rx_m[p][RX_ERR_RUNT] += r.err_runt;
        rx_m[p][RX_ERR_OVERSIZE] += r.err_oversize;
        rx_m[p][RX_ERR_TRUNC] += r.err_trunc;
        if (t.frame) begin
          tx_m[p][TX_FRAMES_EXP+side]++;
          tx_m[p][TX_OCTETS] += t.len;
          tx_m[p][TX_UNICAST+int'(t.cast)]++;
          if (bucket_of(t.len) >= 0) tx_m[p][TX_SIZE_64+bucket_of(t.len)]++;
          tx_m[p][TX_ERR] += t.err;
          class_m[p][CLASS_FRAMES+int'(t.tclass)]++;
          class_m[p][CLASS_OCTETS+int'(t.tclass)] += t.len;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        tail_drop[p] = 8'($urandom);
        for (int c = 0; c < NUM_CLASSES; c++) class_m[p][CLASS_TAIL_DROP+c] += tail_drop[p][c];
      end
      commit_stat = '0;
      commit_stat.valid = 1'b1;
      commit_stat.enqueued = $urandom_range(0, 3) == 0;
      commit_stat.drop = commit_stat.enqueued ? DROP_NONE :
          bj_drop_e'($urandom_range(0, 1) ? 5 : $urandom_range(1, NUM_DROP_CAUSES - 1));
      sw_m[commit_stat.enqueued?0 : int'(commit_stat.drop)]++;
      fdb_evt = bj_fdb_evt_t'($urandom);
      sw_m[SW_FDB_LEARNED] += fdb_evt.learned;
      sw_m[SW_FDB_MOVED] += fdb_evt.moved;
      sw_m[SW_FDB_AGED] += fdb_evt.aged;
      sw_m[SW_FDB_DROP_FULL] += fdb_evt.learn_drop_full;
      sw_m[SW_FDB_DROP_FIFO] += fdb_evt.learn_drop_fifo;
      psfp_stat = '0;
      if ($urandom_range(0, 99) < psfp_pct && !psfp_hole.exists(cyc)) begin
        psfp_stat.valid  = 1'b1;
        psfp_stat.filter = FILTER_W'($urandom_range(0, filter_rows - 1) * 37);
        psfp_stat.sgate  = SGATE_W'($urandom_range(0, filter_rows - 1) * 5);
        psfp_stat.result = bj_psfp_res_e'($urandom_range(0, 4));
        filter_m[psfp_stat.filter][FILTER_MATCHING]++;
        unique case (psfp_stat.result)
          PSFP_PASS: begin
            filter_m[psfp_stat.filter][FILTER_PASSING]++;
            sgate_m[psfp_stat.sgate][SGATE_PASSED]++;
          end
          PSFP_DROP_GATE: begin
            filter_m[psfp_stat.filter][FILTER_DISCARD_GATE]++;
            sgate_m[psfp_stat.sgate][SGATE_DISCARDED]++;
          end
          PSFP_DROP_SDU: filter_m[psfp_stat.filter][FILTER_DISCARD_SDU]++;
          PSFP_DROP_RED: begin
            filter_m[psfp_stat.filter][FILTER_RED]++;
            sgate_m[psfp_stat.sgate][SGATE_PASSED]++;
          end
          default: ;
        endcase
      end
    end
    @(negedge clk);
    rx_stat = '0;
    tx_stat = '0;
    tail_drop = '0;
    commit_stat = '0;
    fdb_evt = '0;
    psfp_stat = '0;
    // Every event is visible 32 cycles later
    repeat (32) @(negedge clk);
  endtask

  task automatic read64(input logic [15:0] addr, output longint unsigned value);
    logic [31:0] lo;
    logic [31:0] hi;
    logic [ 1:0] resp;
    rd(addr, lo, resp);
    check(resp == Okay, $sformatf("counter 0x%04h low word response %0d", addr, resp));
    rd(addr + 16'h4, hi, resp);
    check(resp == Okay, $sformatf("counter 0x%04h high word response %0d", addr, resp));
    value = {hi, lo};
  endtask

  task automatic expect64(input logic [15:0] addr, input longint unsigned expected,
                          input string what);
    longint unsigned value;
    read64(addr, value);
    check(value == expected, $sformatf(
          "%s at 0x%04h: read %0d, expected %0d", what, addr, value, expected));
  endtask

  task automatic check_all_counters(input int filter_rows);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int i = 0; i < NUM_RX_COUNTERS; i++)
      expect64(16'h8000 + 16'(p * 'h100 + 8 * i), rx_m[p][i], $sformatf("RX port %0d #%0d", p, i));
      for (int i = 0; i < NUM_TX_COUNTERS; i++)
      expect64(16'h9000 + 16'(p * 'h100 + 8 * i), tx_m[p][i], $sformatf("TX port %0d #%0d", p, i));
      for (int i = 0; i < NUM_CLASS_COUNTERS; i++)
      expect64(16'hA000 + 16'(p * 'h100 + 8 * i), class_m[p][i], $sformatf(
               "class port %0d #%0d", p, i));
    end
    for (int i = 0; i < NUM_SW_COUNTERS; i++)
      expect64(16'hB000 + 16'(8 * i), sw_m[i], $sformatf("switch #%0d", i));
    for (int r = 0; r < filter_rows; r++) begin
      int f = (r * 37) % NUM_FILTERS;
      int g = (r * 5) % NUM_SGATES;
      for (int i = 0; i < NUM_FILTER_COUNTERS; i++)
      expect64(16'hC000 + 16'(f * 'h40 + 8 * i), filter_m[f][i], $sformatf("filter %0d #%0d", f, i
               ));
      for (int i = 0; i < NUM_SGATE_COUNTERS; i++)
      expect64(16'hB800 + 16'(g * 'h10 + 8 * i), sgate_m[g][i], $sformatf("gate %0d #%0d", g, i));
    end
    // A row never touched reads zero
    expect64(16'hC000 + 16'(255 * 'h40), filter_m[255][0], "untouched filter");
  endtask

  // The high word of a counter read after its low word belongs to the same value
  task automatic snapshot_test();
    logic [15:0] addr = 16'h8000 + 16'(3 * 'h100 + 8 * RX_OCTETS);
    longint unsigned base = 64'h0000_0000_FFFF_0000;
    longint unsigned prior = 0;
    int reads = 0;
    int carries = 0;
    logic [31:0] data;
    logic [1:0] resp;
    // Touch the row so it is no longer stale, then place a value near the carry
    rd(addr, data, resp);
    repeat (10) @(negedge clk);
    dut.u_stats.u_rx_ram.u_ram.g_flops.mem[3][RX_OCTETS*STAT_W+:STAT_W] = base;
    rx_m[3][RX_OCTETS] = base;
    fork
      begin
        for (int n = 0; n < 400; n++) begin
          @(negedge clk);
          rx_stat[6] = '0;
          rx_stat[6].frame = 1'b1;
          rx_stat[6].len = LEN_W'(1000);
          rx_m[3][RX_OCTETS] += 1000;
          rx_m[3][RX_FRAMES_EXP]++;
          rx_m[3][RX_UNICAST]++;
          rx_m[3][RX_SIZE_512_1023]++;
        end
        @(negedge clk);
        rx_stat[6] = '0;
      end
      begin
        repeat (40) begin
          longint unsigned value;
          read64(addr, value);
          reads++;
          check((value - base) % 1000 == 0 && value >= prior, $sformatf(
                "torn 64-bit read 0x%016h after 0x%016h", value, prior));
          if (value[32] && !prior[32]) carries++;
          prior = value;
        end
      end
    join
    repeat (40) @(negedge clk);
    expect64(addr, rx_m[3][RX_OCTETS], "octets after the carry");
    check(carries == 1, "the reads did not see the carry into the high word");
    $display("snapshot: %0d reads across the carry", reads);
  endtask

  // Filter and gate reads while an outcome arrives in every cycle that commit
  // is not held
  task automatic psfp_read_bound_test();
    int latency_max = 0;
    int reads = 0;
    int gaps_before = psfp_gaps;
    fork
      stat_burst(3000, 100, 8);
      begin
        repeat (20) @(negedge clk);
        for (int n = 0; n < 120; n++) begin
          logic [31:0] data;
          logic [1:0] resp;
          longint rhs;
          int r = n % 8;
          logic [15:0] addr;
          addr = n % 2 == 0 ? 16'hC000 + 16'(((r * 37) % NUM_FILTERS) * 'h40 + 8 * (n % 5)) :
              16'hB800 + 16'(((r * 5) % NUM_SGATES) * 'h10 + 8 * ((n / 2) % 2));
          axi_read(addr, 0, 0, data, resp, rhs);
          check(resp == Okay, $sformatf("counter 0x%04h response %0d", addr, resp));
          if (int'(cyc - rhs) > latency_max) latency_max = int'(cyc - rhs);
          reads++;
        end
      end
    join
    check_all_counters(8);
    check(psfp_gaps > gaps_before, "no gap request under a full outcome stream");
    check(latency_max <= PsfpReadMax, $sformatf(
          "filter or gate counter read took %0d cycles", latency_max));
    $display("FIGURE psfp_counter_read_latency %0d cycles (%0d reads, %0d gap requests)",
             latency_max, reads, psfp_gaps - gaps_before);
  endtask

  // Clear races, driven cycle by cycle
  localparam int RaceRow = 3;

  task automatic race_event(input bit rx_group, input bit on);
    rx_stat   = '0;
    psfp_stat = '0;
    if (on && rx_group) begin
      rx_stat[2*RaceRow].frame = 1'b1;
      rx_stat[2*RaceRow].len = LEN_W'(100);
      rx_stat[2*RaceRow].cast = CAST_UNICAST;
    end else if (on) begin
      psfp_stat.valid  = 1'b1;
      psfp_stat.filter = FILTER_W'(RaceRow);
      psfp_stat.result = PSFP_DROP_SDU;
    end
  endtask

  // Cycle 0 holds a STATS_CLEAR handshake. An event reaches the group's RAM
  // pipeline one cycle later in the filter group and two cycles later in the
  // receive group, behind its accumulator. With early set, the row's
  // update enters the pipeline in cycle -1 and the read is issued in cycle 2.
  // Otherwise the update enters right after the clear and a second clear
  // comes in the cycle that the read is issued, one cycle after the read's
  // handshake. Either way the read must not return the count from before
  // the first clear.
  task automatic clear_race(input bit rx_group, input bit early);
    int latency = rx_group ? 2 : 1;
    int group = rx_group ? int'(STAT_RX) : int'(STAT_FILTER);
    int event_at = early ? -1 - latency : 0;
    int update_at = event_at + latency;
    int read_at = early ? 2 : latency + 1;
    int second_at = early ? -100 : latency + 1;
    int first = event_at - 1;
    int last = read_at + 1;
    logic [15:0] addr;
    logic [31:0] value;
    bit got = 0;
    bit seen_clear[int];
    bit seen_update[int];
    bit seen_read[int];
    string what;

    addr = rx_group ? 16'h8000 + 16'(RaceRow * 'h100 + 8 * RX_FRAMES_EXP) :
        16'hC000 + 16'(RaceRow * 'h40 + 8 * FILTER_MATCHING);
    what = rx_group ? "receive group" : "filter group";
    what = {what, early ? ", update before the clear" : ", update after the clear"};

    // A count from before the clear, written back to the RAM
    for (int n = 0; n < 5; n++) begin
      @(negedge clk);
      race_event(rx_group, 1'b1);
      @(negedge clk);
      race_event(rx_group, 1'b0);
    end
    repeat (40) @(negedge clk);
    expect64(addr, 5, {what, ", count before the race"});

    @(negedge clk);
    bready = 1'b1;
    rready = 1'b1;
    for (int k = first; !got; k++) begin
      if (k != first) @(negedge clk);
      race_event(rx_group, k == event_at);
      awvalid = k == 0 || k == second_at;
      wvalid  = awvalid;
      awaddr  = at("STATS_CLEAR");
      wdata   = 32'(1 << group);
      wstrb   = 4'hF;
      arvalid = k == read_at - 1;
      araddr  = addr;
      #1;
      check(!awvalid || (awready && wready), {what, ", STATS_CLEAR not taken in its cycle"});
      check(!arvalid || arready, {what, ", read not taken in its cycle"});
      if (k <= last) begin
        bit ram_clear = rx_group ? dut.u_stats.u_rx_ram.clear_i : dut.u_stats.u_filter_ram.clear_i;
        bit ram_op = rx_group ?
            dut.u_stats.u_rx_ram.op_valid_i && int'(dut.u_stats.u_rx_ram.op_row_i) == RaceRow :
            dut.u_stats.u_filter_ram.op_valid_i && int'(dut.u_stats.u_filter_ram.op_row_i) == RaceRow;
        bit ram_read = rx_group ? dut.u_stats.u_rx_ram.op_read_i : dut.u_stats.u_filter_ram.op_read_i;
        seen_clear[k]  = ram_clear;
        seen_update[k] = ram_op && !ram_read;
        seen_read[k]   = ram_op && ram_read;
      end
      if (rvalid) begin
        value = rdata;
        got   = 1;
        check(rresp == Okay, {what, ", read refused"});
      end
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    race_event(rx_group, 1'b0);
    while (bvalid) @(negedge clk);
    bready = 1'b0;

    // The race must have happened as planned
    for (int k = first; k <= last; k++) begin
      check(seen_clear[k] == (k == 0 || k == second_at), $sformatf(
            "%s: clear %0d in cycle %0d", what, seen_clear[k], k));
      check(seen_update[k] == (k == update_at), $sformatf(
            "%s: update %0d in cycle %0d", what, seen_update[k], k));
      check(seen_read[k] == (k == read_at), $sformatf(
            "%s: read %0d in cycle %0d", what, seen_read[k], k));
    end

    // The read's handshake comes after the first clear. Without a second
    // clear the update is from before the first one, so the read sees 0,
    // and the update right after the first clear may or may not be counted.
    if (early) check(value == 0, $sformatf("%s: read %0d, expected 0", what, value));
    else
      check(value <= 1, $sformatf("%s: read %0d, expected 0 or 1", what, value));
    repeat (40) @(negedge clk);
    expect64(addr, 0, {what, ", count after the race"});
    if (rx_group) foreach (rx_m[p, i]) rx_m[p][i] = 0;
    else foreach (filter_m[f, i]) filter_m[f][i] = 0;
    $display("clear race, %s: read %0d", what, value);
  endtask

  task automatic stats_tests();
    logic [31:0] data;
    logic [1:0] resp;
    longint hs;
    longint bc;
    int latency_max = 0;

    // Counts of the earlier tests are cleared, and the block takes no writes
    axi_write(at("STATS_CLEAR"), 32'h3F, 4'hF, 0, 0, 0, resp, hs, bc);
    check(resp == Okay, "STATS_CLEAR refused");
    check_all_counters(8);
    wr(16'h8000, 32'h1, 4'hF, resp);
    check(resp == SlvErr, "write to a counter accepted");

    // Line-rate bursts, with reads of a single filtering row in between
    for (int k = 0; k < 3; k++) begin
      stat_burst(2000, k == 0 ? 100 : 70, k == 0 ? 1 : 8);
      check_all_counters(k == 0 ? 1 : 8);
    end
    rd(at("IRQ_STATUS"), data, resp);
    check(
        data[IRQ_RX_ERR] && data[IRQ_RX_DROP] && data[IRQ_TX_ERR] && data[IRQ_LEARN_DROP] &&
          data[IRQ_FDB_SET_FULL],
        "event interrupts not set by the bursts");
    wr(at("IRQ_STATUS"), 32'h7FF, 4'hF, resp);
    model[at("IRQ_STATUS")] = 0;
    sync_legacy_model();
    final_pass();

    // Read latency of a counter
    for (int n = 0; n < 20; n++) begin
      longint rhs;
      axi_read(16'h8000 + 16'(8 * n), 0, 0, data, resp, rhs);
      if (int'(cyc - rhs) > latency_max) latency_max = int'(cyc - rhs);
    end
    check(latency_max <= 8, $sformatf("counter read took %0d cycles", latency_max));
    $display("FIGURE counter_read_latency %0d cycles", latency_max);

    snapshot_test();
    psfp_read_bound_test();

    // Clear one group at a time
    axi_write(at("STATS_CLEAR"), 32'(1 << STAT_TX), 4'hF, 0, 0, 0, resp, hs, bc);
    check(resp == Okay, "STATS_CLEAR refused");
    foreach (tx_m[p, i]) tx_m[p][i] = 0;
    check_all_counters(8);
    axi_write(at("STATS_CLEAR"), 32'h3F, 4'hF, 0, 0, 0, resp, hs, bc);
    foreach (rx_m[p, i]) rx_m[p][i] = 0;
    foreach (class_m[p, i]) class_m[p][i] = 0;
    foreach (sw_m[i]) sw_m[i] = 0;
    foreach (filter_m[f, i]) filter_m[f][i] = 0;
    foreach (sgate_m[g, i]) sgate_m[g][i] = 0;
    check_all_counters(8);

    // A clear in the middle of traffic: counts after it start from zero
    fork
      stat_burst(300, 60, 8);
      begin
        repeat (150) @(negedge clk);
        axi_write(at("STATS_CLEAR"), 32'h3F, 4'hF, 0, 0, 0, resp, hs, bc);
      end
    join
    stat_burst(200, 60, 8);
    for (int p = 0; p < NUM_PORTS; p++) begin
      longint unsigned value;
      read64(16'h8000 + 16'(p * 'h100 + 8 * RX_OCTETS), value);
      check(value < rx_m[p][RX_OCTETS], "clear in traffic had no effect");
      check(value > 0, "no octets after a clear in traffic");
    end
    // Clear boundary: an event in the handshake cycle of STATS_CLEAR counts, one
    // in the cycle before does not
    for (int n = 0; n < 6; n++) begin
      longint event_cycles[$];
      int expected = 0;
      longint unsigned value;
      fork
        begin
          repeat (30) begin
            @(negedge clk);
            fdb_evt = '0;
            fdb_evt.learned = 1'b1;
            event_cycles.push_back(cyc);
          end
          @(negedge clk);
          fdb_evt = '0;
        end
        begin
          repeat (8 + n) @(negedge clk);
          axi_write(at("STATS_CLEAR"), 32'(1 << STAT_SWITCH), 4'hF, n % 3, n % 2, 0, resp, hs, bc);
        end
      join
      repeat (40) @(negedge clk);
      foreach (event_cycles[i]) if (event_cycles[i] >= hs - 1) expected++;
      read64(16'hB000 + 16'(8 * SW_FDB_LEARNED), value);
      check(value == longint'(expected), $sformatf(
            "FDB_LEARNED %0d after a clear in the middle of events, expected %0d", value, expected
            ));
    end

    axi_write(at("STATS_CLEAR"), 32'h3F, 4'hF, 0, 0, 0, resp, hs, bc);
    foreach (rx_m[p, i]) rx_m[p][i] = 0;
    foreach (tx_m[p, i]) tx_m[p][i] = 0;
    foreach (class_m[p, i]) class_m[p][i] = 0;
    foreach (sw_m[i]) sw_m[i] = 0;
    foreach (filter_m[f, i]) filter_m[f][i] = 0;
    foreach (sgate_m[g, i]) sgate_m[g][i] = 0;
    wr(at("IRQ_STATUS"), 32'h7FF, 4'hF, resp);

    // Clears racing an update and a read of one row
    for (int n = 0; n < 4; n++) clear_race(n[1], n[0]);
    $display("stats: checked");
  endtask

  // ---------------------------------------------------------------------------
  // Interrupts

  task automatic irq_pulse(input int bit_index);
    @(negedge clk);
    unique case (bit_index)
      IRQ_LEARN_DROP: begin
        fdb_evt.learn_drop_fifo = 1'b1;
        sw_m[SW_FDB_DROP_FIFO]++;
      end
      IRQ_FDB_SET_FULL: begin
        fdb_evt.learn_drop_full = 1'b1;
        sw_m[SW_FDB_DROP_FULL]++;
      end
      IRQ_TS_AVAIL: ts_evt[2].valid = 1'b1;
      IRQ_GATE_CHANGE_DONE: gate_evt.change_done = 1'b1;
      IRQ_GATE_CONFIG_ERR: gate_evt.config_err = 1'b1;
      IRQ_RX_ERR: begin
        rx_stat[5].err_fcs = 1'b1;
        rx_m[2][RX_ERR_FCS]++;
      end
      IRQ_RX_DROP: begin
        rx_stat[11].drop_short = 1'b1;
        rx_m[5][RX_DROP_SHORT]++;
      end
      IRQ_TX_ERR: begin
        tx_stat[3].frame = 1'b1;
        tx_stat[3].err   = 1'b1;
        tx_m[1][TX_FRAMES_PRE]++;
        tx_m[1][TX_UNICAST]++;
        tx_m[1][TX_ERR]++;
        class_m[1][CLASS_FRAMES]++;
      end
      default: ;
    endcase
    @(negedge clk);
    fdb_evt  = '0;
    ts_evt   = '0;
    gate_evt = '0;
    rx_stat  = '0;
    tx_stat  = '0;
    check(!irq, "irq_o one cycle after its event");
    @(negedge clk);
  endtask

  task automatic irq_tests();
    logic [31:0] data;
    logic [ 1:0] resp;
    write_ok("IRQ_ENABLE", 32'h7FF);
    write_ok("IRQ_STATUS", 32'h7FF);
    check(!irq, "irq_o with a clear status");
    for (int b = IRQ_LEARN_DROP; b < NUM_IRQ; b++) begin
      if (b == IRQ_TS_OVERFLOW) continue;
      irq_pulse(b);
      // Set two cycles after the pulse cycle
      check(irq, $sformatf("irq_o after event %0d", b));
      rd(at("IRQ_STATUS"), data, resp);
      check(data == 32'(1 << b) | (b == IRQ_TS_AVAIL ? 0 : 0), $sformatf(
            "IRQ_STATUS 0x%03h after event %0d", data, b));
      write_ok("IRQ_ENABLE", 32'h7FF & ~(32'(1 << b)));
      check(!irq, "irq_o with its bit disabled");
      write_ok("IRQ_ENABLE", 32'h7FF);
      wr(at("IRQ_STATUS"), 32'(1 << b), 4'hF, resp);
      rd(at("IRQ_STATUS"), data, resp);
      check(data == 0, $sformatf("IRQ_STATUS bit %0d not cleared", b));
      check(!irq, "irq_o after the clear");
    end
    model[at("IRQ_STATUS")] = 0;
    model[at("IRQ_ENABLE")] = 32'h7FF;
    // The timestamp pushed above is still there
    rd(at("TS_SEC_HI_2"), data, resp);
    write_ok("IRQ_ENABLE", 32'h3);
    $display("irq: checked");
  endtask

  // ---------------------------------------------------------------------------
  // Egress timestamp FIFOs

  task automatic ts_tests();
    logic [31:0] data;
    logic [1:0] resp;
    bj_ts_evt_t expected[NUM_NET_PORTS][$];
    // Fill every FIFO past its depth from random ports
    for (int n = 0; n < 20 * TS_DEPTH; n++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_NET_PORTS; p++) begin
        ts_evt[p] = '0;
        if ($urandom_range(0, 3) == 0) begin
          ts_evt[p].valid = 1'b1;
          ts_evt[p].tag = TAG_W'($urandom);
          ts_evt[p].ts = {16'($urandom), $urandom, $urandom};
          if (expected[p].size() < TS_DEPTH) expected[p].push_back(ts_evt[p]);
        end
      end
    end
    @(negedge clk);
    ts_evt = '0;
    repeat (2) @(negedge clk);
    rd(at("IRQ_STATUS"), data, resp);
    check(data[IRQ_TS_AVAIL] && data[IRQ_TS_OVERFLOW], "timestamp interrupts not set");
    wr(at("IRQ_STATUS"), 32'h30, 4'hF, resp);
    for (int p = 0; p < NUM_NET_PORTS; p++) begin
      rd(at($sformatf("TS_STATUS_%0d", p)), data, resp);
      check(data == (32'h100 | TS_DEPTH), $sformatf("TS_STATUS of port %0d 0x%08h", p, data));
      wr(at($sformatf("TS_STATUS_%0d", p)), 32'h100, 4'h2, resp);
      check(resp == Okay, "OVERFLOW clear refused");
      wr(at($sformatf("TS_TAG_%0d", p)), 32'h1, 4'hF, resp);
      check(resp == SlvErr, "write to TS_TAG accepted");
      rd(at($sformatf("TS_STATUS_%0d", p)), data, resp);
      check(data == TS_DEPTH, "OVERFLOW not cleared");
      while (expected[p].size() > 0) begin
        bj_ts_evt_t e = expected[p].pop_front();
        rd(at($sformatf("TS_TAG_%0d", p)), data, resp);
        check(data == (32'h8000_0000 | 32'(e.tag)), $sformatf("TS_TAG port %0d 0x%08h", p, data));
        rd(at($sformatf("TS_NS_%0d", p)), data, resp);
        check(data == e.ts[31:0], "TS_NS");
        rd(at($sformatf("TS_SEC_LO_%0d", p)), data, resp);
        check(data == e.ts[63:32], "TS_SEC_LO");
        rd(at($sformatf("TS_SEC_HI_%0d", p)), data, resp);
        check(data == 32'(e.ts[79:64]), "TS_SEC_HI");
        rd(at($sformatf("TS_STATUS_%0d", p)), data, resp);
        check(data == 32'(expected[p].size()), "TS_STATUS count after a pop");
      end
      rd(at($sformatf("TS_TAG_%0d", p)), data, resp);
      check(data == 0, "empty FIFO shows an entry");
      rd(at($sformatf("TS_SEC_HI_%0d", p)), data, resp);
      rd(at($sformatf("TS_STATUS_%0d", p)), data, resp);
      check(data == 0, "pop of an empty FIFO changed it");
    end
    model[at("IRQ_STATUS")] = 0;
    $display("ts: checked");
  endtask

  // ---------------------------------------------------------------------------
  // Register bus to the gate and filtering regions

  int fwd_latency[2] = '{0, 0};
  bit fwd_answer[2] = '{0, 0};
  logic [31:0] fwd_mem[2][logic [13:0]];
  int fwd_requests = 0;

  task automatic fwd_responder(input int unit);
    bj_reg_req_t req;
    forever begin
      @(posedge clk);
      #1;
      req = unit == 0 ? gate_reg_req : psfp_reg_req;
      if (req.wr || req.rd) begin
        bj_reg_rsp_t rsp;
        int lat = fwd_latency[unit] > 0 ? fwd_latency[unit] : $urandom_range(1, REG_ACK_MAX);
        fwd_requests++;
        rsp = '0;
        rsp.ack = 1'b1;
        if (req.wr) begin
          logic [31:0] old = fwd_mem[unit].exists(req.word) ? fwd_mem[unit][req.word] : '0;
          fwd_mem[unit][req.word] = merge(old, req.wdata, req.strb);
          rsp.err = req.word[4];
        end else begin
          rsp.rdata = fwd_mem[unit].exists(req.word) ? fwd_mem[unit][req.word] :
              32'hBAD0_0000 | 32'(req.word);
        end
        if (fwd_answer[unit]) begin
          // The ack is high in the cycle lat cycles after the request pulse
          repeat (lat) @(posedge clk);
          #1;
          if (unit == 0) gate_reg_rsp = rsp;
          else psfp_reg_rsp = rsp;
          @(posedge clk);
          #1;
          if (unit == 0) gate_reg_rsp = '0;
          else psfp_reg_rsp = '0;
        end
      end
    end
  endtask

  task automatic fwd_tests();
    logic [31:0] data;
    logic [1:0] resp;
    longint hs;
    longint bc;
    fork
      fwd_responder(0);
      fwd_responder(1);
    join_none
    fwd_answer = '{1, 1};
    for (int n = 0; n < 60; n++) begin
      int unit = n % 2;
      logic [15:0] addr = unit == 0 ? 16'h2000 + 16'($urandom_range(
          0, 'h7FF
      ) * 4) : 16'h4000 + 16'($urandom_range(
          0, 'h3FF
      ) * 4);
      logic [31:0] value = $urandom;
      logic [13:0] word = addr[15:2];
      axi_write(addr, value, 4'hF, 0, 0, 0, resp, hs, bc);
      check(resp == (addr[4] ? SlvErr : Okay), $sformatf("forwarded write 0x%04h response", addr));
      check(fwd_mem[unit][word] == value, "forwarded write data");
      rd(addr, data, resp);
      check(resp == Okay && data == value, $sformatf(
            "forwarded read 0x%04h gave 0x%08h response %0d", addr, data, resp));
    end

    // Reads and writes to both regions at once
    for (int n = 0; n < 20; n++) begin
      logic [31:0] rdata_seen;
      logic [1:0] rresp_seen;
      longint rhs;
      fork
        axi_write(16'h2100, 32'(n), 4'hF, 0, 0, 0, resp, hs, bc);
        axi_read(16'h2100, 0, 0, rdata_seen, rresp_seen, rhs);
      join
      check(resp == Okay && rresp_seen == Okay, "concurrent forwarded accesses");
      check(rdata_seen == 32'(n) || rdata_seen == 32'(n - 1) || n == 0, "concurrent read data");
    end

    // A unit that never answers gives SLVERR after REG_ACK_MAX cycles
    fwd_answer = '{0, 0};
    for (int n = 0; n < 4; n++) begin
      longint rhs;
      axi_read(n % 2 ? 16'h4010 : 16'h3FFC, 0, 0, data, resp, rhs);
      check(resp == SlvErr && data == 0, "read of a silent region");
      check(cyc - rhs <= REG_ACK_MAX + 4, $sformatf("silent read took %0d cycles", cyc - rhs));
      axi_write(n % 2 ? 16'h4010 : 16'h3FFC, 32'h1, 4'hF, 0, 0, 0, resp, hs, bc);
      check(resp == SlvErr, "write to a silent region");
    end
    fwd_answer  = '{1, 1};
    fwd_latency = '{REG_ACK_MAX, 1};
    axi_read(16'h2000, 0, 0, data, resp, hs);
    check(resp == Okay, "ack in the last allowed cycle refused");
    $display("register bus: %0d requests", fwd_requests);
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 32'h4D67;
    void'($urandom(seed));
    load_header();

    first_cycle_access();
    new_status();
    register_pass();
    unmapped_pass();
    refusal_cases();
    cfg_timing();
    check_cfg();
    read_write_collision();

    // Table commands
    write_ok("IRQ_ENABLE", 32'h3);
    command_before_init();
    clear_irq();
    for (int n = 0; n < 60; n++) begin
      // Assigned, not initialized, because the initial block's variables are
      // static and an initializer would run only once
      int target;
      int op;
      target = $urandom_range(0, 2);
      op = target == TBL_FDB ? $urandom_range(0, 3) : $urandom_range(0, 2);
      if (n == 20) write_ok("IRQ_ENABLE", 32'h2);
      if (n == 40) write_ok("IRQ_ENABLE", 32'h1);
      run_command(target, op);
      if (n % 4 == 3) clear_irq();
    end
    command_while_busy();
    illegal_command();
    check(expected_req.size() == 0, "expected table requests left over");

    // Counters and status
    for (int n = 0; n < 5; n++) begin
      counter_run(500 + 300 * n);
      new_status();
      final_pass();
    end

    time_tests();
    check_cfg();

    // Statistics, interrupts, timestamps and the register bus
    stats_tests();
    irq_tests();
    ts_tests();
    fwd_tests();
    repeat (40) @(negedge clk);
    check_all_counters(8);
    sync_legacy_model();
    final_pass();
    repeat (PulseLag) @(negedge clk);
    check_time_pulses(cyc - 1);
    check(steps_seen > 0 && sets_seen > 0, "no time step or set requested");

    $display("PASS tb_mgmt: %0d checks", checks);
    $finish;
  end

endmodule
