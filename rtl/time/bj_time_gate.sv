// Time and gate engine: time counter, port gate lists and stream gate lists

`include "bj_assert.svh"

// Each network port and each stream gate has its own list unit, and their
// parameters sit in the shared parameter RAMs of bj_gate_params. This level
// decodes the register and table buses to them, answers the engine registers
// and gathers the gate outputs and events. Register reads answer two cycles
// after the request, table requests when the list has done the access.
module bj_time_gate
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  bj_time_ctl_t                      ctl_i,
    output bj_time_t                          time_o,
    input  bj_reg_req_t                       reg_req_i,
    output bj_reg_rsp_t                       reg_rsp_o,
    input  logic                              tbl_valid_i,
    output logic                              tbl_ready_o,
    input  bj_tbl_req_t                       tbl_req_i,
    output logic                              tbl_rsp_valid_o,
    output bj_tbl_rsp_t                       tbl_rsp_o,
    output bj_port_gate_t [NUM_NET_PORTS-1:0] port_gate_o,
    output bj_sgate_t     [   NUM_SGATES-1:0] sgate_o,
    output bj_gate_evt_t                      evt_o,
    output logic                              init_done_o
);

  localparam logic [AXIL_ADDR_W-1:0] PortLast = 16'h23FF;
  localparam logic [AXIL_ADDR_W-1:0] LeadAddr = 16'h2400;
  localparam logic [AXIL_ADDR_W-1:0] EngineStatusAddr = 16'h2404;
  localparam logic [AXIL_ADDR_W-1:0] StreamBase = 16'h3000;
  localparam int PortWindowW = 7;
  localparam int StreamWindowW = 6;
  localparam int LeadW = 31;
  localparam logic [LeadW-1:0] LeadReset = LeadW'(2048);
  localparam int TblReadW = 64;

  // Counter, steps and calculator
  bj_time_ctl_t counter_ctl;
  logic lin_follow;
  bj_lin_t lin_step;
  bj_lin_t lin;
  logic [INC_W-1:0] inc;
  logic lin_valid;
  logic job_req;
  bj_math_req_t job;
  logic job_gnt;
  logic job_done;
  logic [NUM_LISTS-1:0] step_done;
  logic scan_done;
  logic [LIST_W-1:0] scan_list;
  bj_math_rsp_t math_rsp;
  logic [NUM_LISTS-1:0] active;
  logic [NUM_LISTS-1:0] pending;
  logic sched_req;
  logic [LIST_W-1:0] sched_list;
  logic sched_valid;
  bj_list_sched_t sched;
  logic shift;
  bj_lin_t sched_q;
  bj_lin_t ahead;
  logic set_stop;
  logic step_armed;
  logic step_err;
  logic [LeadW-1:0] lead_q;
  logic [LeadW-1:0] lead_next;

  bj_time_counter u_counter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctl_i       (counter_ctl),
      .lin_follow_i(lin_follow),
      .lin_step_i  (lin_step),
      .time_o      (time_o),
      .lin_o       (lin),
      .lin_inc_o   (inc),
      .lin_valid_o (lin_valid)
  );

  bj_gate_step u_step (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ctl_i       (ctl_i),
      .ctl_o       (counter_ctl),
      .lin_follow_o(lin_follow),
      .lin_step_o  (lin_step),
      .lin_i       (lin),
      .lin_valid_i (lin_valid),
      .sched_time_i(sched_q),
      .lead_i      (32'(lead_q)),
      .job_req_i   (job_req),
      .job_i       (job),
      .job_gnt_o   (job_gnt),
      .job_done_o  (job_done),
      .step_done_o (step_done),
      .scan_done_o (scan_done),
      .scan_list_o (scan_list),
      .math_rsp_o  (math_rsp),
      .active_i    (active),
      .pending_i   (pending),
      .sched_req_o (sched_req),
      .sched_list_o(sched_list),
      .sched_valid_i(sched_valid),
      .sched_i     (sched),
      .shift_o     (shift),
      .set_stop_o  (set_stop),
      .armed_o     (step_armed),
      .step_err_o  (step_err)
  );

  // Schedule time runs with the counter but skips its steps, so an armed step
  // leaves every list time and comparison as it was
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sched_q <= '0;
    else sched_q <= sched_q + bj_lin_t'(inc);
  end

  assign ahead = sched_q + bj_lin_t'(inc);

  // Laps from the schedule time to a change time as it is handed to a list
  bj_lin_t to_start;
  bj_laps_t math_laps;

  assign to_start = math_rsp.start_sched - ahead;
  assign math_laps = to_start[LIN_W-1] ? '0 : to_start[LIN_W-2:NEAR_W];

  // Next-change calculators, each shared by GATE_CALC_CLIENTS walkers
  localparam int CalcClients = GATE_CALC_CLIENTS;
  localparam int NumWalkers = 2 * NUM_NET_PORTS + NUM_SGATES;
  localparam int NumCalcs = (NumWalkers + CalcClients - 1) / CalcClients;
  localparam int ClientW = $clog2(CalcClients);

  logic [NUM_LISTS-1:0][1:0] list_calc_req;
  logic [NUM_LISTS-1:0][1:0] list_calc_urgent;
  bj_calc_job_t [NUM_LISTS-1:0][1:0] list_calc_job;
  logic [NUM_LISTS-1:0][1:0] list_calc_gnt;
  logic [NUM_LISTS-1:0][1:0] list_calc_rsp_valid;
  bj_calc_rsp_t [NUM_LISTS-1:0][1:0] list_calc_rsp;
  logic [NumCalcs*CalcClients-1:0] calc_req;
  logic [NumCalcs*CalcClients-1:0] calc_urgent;
  bj_calc_job_t [NumCalcs*CalcClients-1:0] calc_job;
  logic [NumCalcs*CalcClients-1:0] calc_gnt;
  logic [NumCalcs-1:0] calc_rsp_valid;
  logic [NumCalcs-1:0][ClientW-1:0] calc_rsp_client;
  bj_calc_rsp_t [NumCalcs-1:0] calc_rsp;

  // Walkers are numbered port main walkers first, then the advance walkers,
  // then the stream gates, and walker k is client k % CalcClients of
  // calculator k / CalcClients
  function automatic int walker_slot(int list, int walker);
    if (list < NUM_NET_PORTS) return list + walker * NUM_NET_PORTS;
    return CalcClients + list - NUM_NET_PORTS;
  endfunction

  always_comb begin
    calc_req = '0;
    calc_urgent = '0;
    for (int k = 0; k < NumCalcs * CalcClients; k++) calc_job[k] = '0;
    for (int l = 0; l < NUM_LISTS; l++) begin
      for (int w = 0; w < 2; w++) begin
        if (l < NUM_NET_PORTS || w == 0) begin
          calc_req[walker_slot(l, w)] = list_calc_req[l][w];
          calc_urgent[walker_slot(l, w)] = list_calc_urgent[l][w];
          calc_job[walker_slot(l, w)] = list_calc_job[l][w];
        end
      end
    end
  end

  always_comb begin
    for (int l = 0; l < NUM_LISTS; l++) begin
      for (int w = 0; w < 2; w++) begin
        int slot;
        int calc;
        slot = walker_slot(l, w);
        calc = slot / CalcClients;
        list_calc_gnt[l][w] = calc_gnt[slot];
        list_calc_rsp_valid[l][w] = calc_rsp_valid[calc] &&
            calc_rsp_client[calc] == ClientW'(slot % CalcClients);
        list_calc_rsp[l][w] = calc_rsp[calc];
      end
    end
  end

  for (genvar k = 0; k < NumCalcs; k++) begin : g_calc
    bj_gate_calc #(
        .CLIENTS(CalcClients)
    ) u_calc (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (calc_req[k*CalcClients+:CalcClients]),
        .urgent_i    (calc_urgent[k*CalcClients+:CalcClients]),
        .job_i       (calc_job[k*CalcClients+:CalcClients]),
        .gnt_o       (calc_gnt[k*CalcClients+:CalcClients]),
        .rsp_valid_o (calc_rsp_valid[k]),
        .rsp_client_o(calc_rsp_client[k]),
        .rsp_o       (calc_rsp[k])
    );
  end

  // Register decode
  logic [AXIL_ADDR_W-1:0] reg_addr;
  logic reg_any;
  logic to_port;
  logic to_stream;
  logic [LIST_W-1:0] reg_list;
  bj_list_reg_req_t list_reg_req;
  logic [NUM_LISTS-1:0][31:0] list_rdata;
  logic [NUM_LISTS-1:0] list_err;
  bj_list_reg_req_t params_req;
  logic [31:0] params_rdata;
  logic params_err;
  logic reg_list_q;
  logic [LIST_W-1:0] reg_list_sel_q;
  logic reg_local_q;
  logic [31:0] reg_local_rdata_q;
  logic reg_local_err_q;
  bj_reg_rsp_t reg_rsp_q;

  assign reg_addr  = {reg_req_i.word, 2'b00};
  assign reg_any   = reg_req_i.wr || reg_req_i.rd;
  assign to_port   = reg_addr >= REG_GATE_BASE && reg_addr <= PortLast;
  assign to_stream = reg_addr >= StreamBase && reg_addr <= REG_GATE_LAST;

  always_comb begin
    reg_list = '0;
    list_reg_req = '0;
    list_reg_req.wdata = reg_req_i.wdata;
    list_reg_req.strb = reg_req_i.strb;
    if (to_port) begin
      reg_list = LIST_W'((reg_addr - REG_GATE_BASE) >> PortWindowW);
      list_reg_req.offset = reg_addr[PortWindowW-1:2];
    end else begin
      reg_list = LIST_W'(NUM_NET_PORTS) + LIST_W'((reg_addr - StreamBase) >> StreamWindowW);
      list_reg_req.offset = REG_OFFSET_W'(reg_addr[StreamWindowW-1:2]);
    end
  end

  // GATE_SETUP_LEAD byte lanes, the top one without bit 31
  always_comb begin
    lead_next = lead_q;
    for (int b = 0; b < 3; b++) begin
      if (reg_req_i.strb[b]) lead_next[8*b+:8] = reg_req_i.wdata[8*b+:8];
    end
    if (reg_req_i.strb[3]) lead_next[LeadW-1:24] = reg_req_i.wdata[LeadW-1:24];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q            <= LeadReset;
      reg_list_q        <= 1'b0;
      reg_list_sel_q    <= '0;
      reg_local_q       <= 1'b0;
      reg_local_rdata_q <= '0;
      reg_local_err_q   <= 1'b0;
      reg_rsp_q         <= '0;
    end else begin
      reg_list_q        <= reg_any && (to_port || to_stream);
      reg_list_sel_q    <= reg_list;
      reg_local_q       <= reg_any && !(to_port || to_stream);
      reg_local_rdata_q <= '0;
      reg_local_err_q   <= 1'b0;
      if (reg_any && reg_addr == LeadAddr) begin
        if (reg_req_i.wr) lead_q <= lead_next;
        reg_local_rdata_q <= 32'(lead_q);
      end else if (reg_any && reg_addr == EngineStatusAddr) begin
        reg_local_err_q   <= reg_req_i.wr;
        reg_local_rdata_q <= {31'd0, step_armed};
      end else if (reg_any) begin
        reg_local_err_q <= 1'b1;
      end

      reg_rsp_q <= '0;
      if (reg_list_q) begin
        reg_rsp_q.ack   <= 1'b1;
        reg_rsp_q.err   <= list_err[reg_list_sel_q] || params_err;
        reg_rsp_q.rdata <= list_rdata[reg_list_sel_q] | params_rdata;
      end else if (reg_local_q) begin
        reg_rsp_q.ack   <= 1'b1;
        reg_rsp_q.err   <= reg_local_err_q;
        reg_rsp_q.rdata <= reg_local_err_q ? '0 : reg_local_rdata_q;
      end
    end
  end

  assign reg_rsp_o = reg_rsp_q;

  // Parameter RAMs and the list controller
  logic [NUM_LISTS-1:0] oper_sel;
  logic [NUM_LISTS-1:0] change_sel;
  logic [NUM_LISTS-1:0] copy_req;
  logic [NUM_LISTS-1:0] copy_done;
  bj_gate_admin_t copy;
  logic [NUM_LISTS-1:0] cycle_we;
  logic cycle_zero;
  logic [NUM_LISTS-1:0] math_req;
  logic [NUM_LISTS-1:0] math_gnt;
  logic [NUM_LISTS-1:0] math_done;

  always_comb begin
    params_req = list_reg_req;
    params_req.wr = reg_req_i.wr && (to_port || to_stream);
    params_req.rd = reg_req_i.rd && (to_port || to_stream);
  end

  bj_gate_params u_params (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .lead_i       (32'(lead_q)),
      .reg_req_i    (params_req),
      .reg_list_i   (reg_list),
      .reg_rdata_o  (params_rdata),
      .reg_err_o    (params_err),
      .oper_sel_i   (oper_sel),
      .change_sel_i (change_sel),
      .pending_i    (pending),
      .copy_req_i   (copy_req),
      .copy_done_o  (copy_done),
      .copy_o       (copy),
      .cycle_we_o   (cycle_we),
      .cycle_zero_o (cycle_zero),
      .math_req_i   (math_req),
      .math_gnt_o   (math_gnt),
      .math_done_o  (math_done),
      .job_req_o    (job_req),
      .job_o        (job),
      .job_gnt_i    (job_gnt),
      .job_done_i   (job_done),
      .step_done_i  (scan_done),
      .step_list_i  (scan_list),
      .base_lin_i   (math_rsp.base_lin),
      .start_sec_i  (math_rsp.start_sec),
      .start_ns_i   (math_rsp.start_ns),
      .sched_req_i  (sched_req),
      .sched_list_i (sched_list),
      .sched_valid_o(sched_valid),
      .sched_o      (sched)
  );

  // Table decode
  logic tbl_mine;
  logic tbl_port;
  logic [TBL_INDEX_W-2:0] tbl_index;
  logic tbl_bad;
  logic tbl_busy_q;
  logic tbl_fail_q;
  logic tbl_send_q;
  logic [LIST_W-1:0] tbl_list_q;
  bj_list_tbl_req_t tbl_list_req_q;
  logic [NUM_LISTS-1:0] list_tbl_done;
  logic [NUM_LISTS-1:0] list_tbl_err;
  logic [NUM_LISTS-1:0][TblReadW-1:0] list_tbl_rdata;
  logic tbl_rsp_valid_q;
  bj_tbl_rsp_t tbl_rsp_q;
  logic any_tbl_done;
  logic any_tbl_err;
  logic [TblReadW-1:0] any_tbl_rdata;
  logic init_done;
  logic [NUM_LISTS-1:0] list_init_done;

  assign tbl_mine = tbl_valid_i && (tbl_req_i.target == TBL_GCL || tbl_req_i.target == TBL_SGCL);
  assign tbl_port = tbl_req_i.target == TBL_GCL;
  assign tbl_index = tbl_req_i.index[TBL_INDEX_W-2:0];
  assign tbl_ready_o = tbl_mine && !tbl_busy_q && init_done;

  always_comb begin
    tbl_bad = !(tbl_req_i.op == TBL_OP_READ || tbl_req_i.op == TBL_OP_WRITE);
    if (tbl_port) begin
      tbl_bad |= 32'(tbl_index) >= NUM_NET_PORTS * GCL_ENTRIES;
      tbl_bad |= tbl_req_i.op == TBL_OP_WRITE && tbl_req_i.wdata[PORT_ENTRY_W-1-:2] == 2'd3;
    end else begin
      tbl_bad |= 32'(tbl_index) >= NUM_SGATES * SGCL_ENTRIES;
    end
    tbl_bad |= tbl_req_i.op == TBL_OP_WRITE && tbl_req_i.index[TBL_INDEX_W-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tbl_busy_q      <= 1'b0;
      tbl_fail_q      <= 1'b0;
      tbl_send_q      <= 1'b0;
      tbl_list_q      <= '0;
      tbl_list_req_q  <= '0;
      tbl_rsp_valid_q <= 1'b0;
      tbl_rsp_q       <= '0;
    end else begin
      tbl_send_q      <= 1'b0;
      tbl_fail_q      <= 1'b0;
      tbl_rsp_valid_q <= 1'b0;
      tbl_rsp_q       <= '0;
      if (tbl_ready_o) begin
        tbl_busy_q <= 1'b1;
        tbl_fail_q <= tbl_bad;
        tbl_send_q <= !tbl_bad;
        tbl_list_q           <= tbl_port ? LIST_W'(tbl_index >> GCL_IDX_W) :
            LIST_W'(NUM_NET_PORTS) + LIST_W'(tbl_index >> SGCL_IDX_W);
        tbl_list_req_q.write <= tbl_req_i.op == TBL_OP_WRITE;
        tbl_list_req_q.oper <= tbl_req_i.index[TBL_INDEX_W-1];
        tbl_list_req_q.entry <= tbl_port ? LIST_IDX_W'(tbl_index[GCL_IDX_W-1:0]) :
            LIST_IDX_W'(tbl_index[SGCL_IDX_W-1:0]);
        tbl_list_req_q.wdata <= tbl_req_i.wdata[63:0];
      end
      if (tbl_fail_q || any_tbl_done) begin
        tbl_busy_q      <= 1'b0;
        tbl_rsp_valid_q <= 1'b1;
        tbl_rsp_q.err   <= tbl_fail_q || any_tbl_err;
        tbl_rsp_q.rdata <= TBL_DATA_W'(any_tbl_rdata);
      end
    end
  end

  always_comb begin
    any_tbl_done  = |list_tbl_done;
    any_tbl_err   = |(list_tbl_done & list_tbl_err);
    any_tbl_rdata = '0;
    for (int l = 0; l < NUM_LISTS; l++) any_tbl_rdata |= list_tbl_rdata[l];
  end

  assign tbl_rsp_valid_o = tbl_rsp_valid_q;
  assign tbl_rsp_o = tbl_rsp_q;

  // Stream gate lists share one RAM per group
  localparam int GroupLists = 16;
  localparam int NumGroups = (NUM_SGATES + GroupLists - 1) / GroupLists;
  localparam int SgateRowAddrW = SGCL_IDX_W + 1;

  logic [NUM_SGATES-1:0] sg_rd_req;
  logic [NUM_SGATES-1:0] sg_rd_urgent;
  logic [NUM_SGATES-1:0][SgateRowAddrW-1:0] sg_rd_addr;
  logic [NUM_SGATES-1:0] sg_rd_gnt;
  logic [NUM_SGATES-1:0][SGATE_ENTRY_W-1:0] sg_rdata;
  logic [NUM_SGATES-1:0] sg_wr_req;
  logic [NUM_SGATES-1:0][SgateRowAddrW-1:0] sg_wr_addr;
  logic [NUM_SGATES-1:0][SGATE_ENTRY_W-1:0] sg_wr_data;
  logic [NUM_SGATES-1:0] sg_wr_gnt;
  logic [NUM_SGATES-1:0] sg_init_done;

  for (genvar g = 0; g < NumGroups; g++) begin : g_group
    localparam int First = g * GroupLists;
    localparam int Lists = NUM_SGATES - First < GroupLists ? NUM_SGATES - First : GroupLists;

    logic [SGATE_ENTRY_W-1:0] rdata;
    logic bank_init_done;

    bj_gate_bank #(
        .LISTS  (Lists),
        .ENTRIES(SGCL_ENTRIES),
        .WIDTH  (SGATE_ENTRY_W)
    ) u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .rd_req_i   (sg_rd_req[First+:Lists]),
        .rd_urgent_i(sg_rd_urgent[First+:Lists]),
        .rd_addr_i  (sg_rd_addr[First+:Lists]),
        .rd_gnt_o   (sg_rd_gnt[First+:Lists]),
        .rdata_o    (rdata),
        .wr_req_i   (sg_wr_req[First+:Lists]),
        .wr_addr_i  (sg_wr_addr[First+:Lists]),
        .wr_data_i  (sg_wr_data[First+:Lists]),
        .wr_gnt_o   (sg_wr_gnt[First+:Lists]),
        .init_done_o(bank_init_done)
    );

    for (genvar l = First; l < First + Lists; l++) begin : g_fan
      assign sg_rdata[l]     = rdata;
      assign sg_init_done[l] = bank_init_done;
    end
  end

  // Lists
  logic [NUM_LISTS-1:0] change_done;
  logic [NUM_LISTS-1:0] config_err;
  bj_gate_evt_t evt_q;

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    localparam bit IsPort = l < NUM_NET_PORTS;
    localparam int StateW = IsPort ? NUM_CLASSES : 2 + CLASS_W;
    localparam int ExtIdxW = IsPort ? GCL_IDX_W : SGCL_IDX_W;
    localparam int ExtRowW = IsPort ? PORT_ROW_W : SGATE_ENTRY_W;

    bj_list_reg_req_t reg_req;
    bj_list_tbl_req_t tbl_req;
    logic [StateW-1:0] state;
    logic hold;
    logic [NUM_CLASSES-1:0][TTC_W-1:0] ttc;
    logic tick;
    logic ext_rd_req;
    logic ext_rd_urgent;
    logic [ExtIdxW:0] ext_rd_addr;
    logic ext_rd_gnt;
    logic [ExtRowW-1:0] ext_rdata;
    logic ext_wr_req;
    logic [ExtIdxW:0] ext_wr_addr;
    logic [ExtRowW-1:0] ext_wr_data;
    logic ext_wr_gnt;
    logic ext_init_done;

    always_comb begin
      reg_req = list_reg_req;
      reg_req.wr = reg_req_i.wr && (to_port || to_stream) && reg_list == LIST_W'(l);
      reg_req.rd = reg_req_i.rd && (to_port || to_stream) && reg_list == LIST_W'(l);
      tbl_req = tbl_list_req_q;
      tbl_req.valid = tbl_send_q && tbl_list_q == LIST_W'(l);
    end

    localparam int Walkers = IsPort ? 2 : 1;

    if (!IsPort) begin : g_one_walker
      assign list_calc_req[l][1] = 1'b0;
      assign list_calc_urgent[l][1] = 1'b0;
      assign list_calc_job[l][1] = '0;
    end

    bj_gate_list #(
        .PORT(IsPort)
    ) u_list (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ahead_i      (ahead[SLOT_W-1:0]),
        .reg_req_i    (reg_req),
        .reg_rdata_o  (list_rdata[l]),
        .reg_err_o    (list_err[l]),
        .tbl_req_i    (tbl_req),
        .tbl_done_o   (list_tbl_done[l]),
        .tbl_err_o    (list_tbl_err[l]),
        .tbl_rdata_o  (list_tbl_rdata[l]),
        .oper_sel_o   (oper_sel[l]),
        .change_sel_o (change_sel[l]),
        .copy_req_o   (copy_req[l]),
        .copy_done_i  (copy_done[l]),
        .copy_i       (copy),
        .cycle_we_i   (cycle_we[l]),
        .cycle_zero_i (cycle_zero),
        .math_req_o   (math_req[l]),
        .math_gnt_i   (math_gnt[l]),
        .math_done_i  (math_done[l]),
        .step_done_i  (step_done[l]),
        .math_rsp_i   (math_rsp),
        .math_laps_i  (math_laps),
        .active_o     (active[l]),
        .pending_o    (pending[l]),
        .calc_req_o      (list_calc_req[l][Walkers-1:0]),
        .calc_urgent_o   (list_calc_urgent[l][Walkers-1:0]),
        .calc_job_o      (list_calc_job[l][Walkers-1:0]),
        .calc_gnt_i      (list_calc_gnt[l][Walkers-1:0]),
        .calc_rsp_valid_i(list_calc_rsp_valid[l][Walkers-1:0]),
        .calc_rsp_i      (list_calc_rsp[l][Walkers-1:0]),
        .shift_i      (shift),
        .set_stop_i   (set_stop),
        .state_o      (state),
        .hold_o       (hold),
        .ttc_o        (ttc),
        .tick_o       (tick),
        .change_done_o(change_done[l]),
        .config_err_o (config_err[l]),
        .init_done_o  (list_init_done[l]),
        .ext_rd_req_o   (ext_rd_req),
        .ext_rd_urgent_o(ext_rd_urgent),
        .ext_rd_addr_o  (ext_rd_addr),
        .ext_rd_gnt_i   (ext_rd_gnt),
        .ext_rdata_i    (ext_rdata),
        .ext_wr_req_o   (ext_wr_req),
        .ext_wr_addr_o  (ext_wr_addr),
        .ext_wr_data_o  (ext_wr_data),
        .ext_wr_gnt_i   (ext_wr_gnt),
        .ext_init_done_i(ext_init_done)
    );

    if (IsPort) begin : g_port
      assign ext_rd_gnt    = 1'b0;
      assign ext_rdata     = '0;
      assign ext_wr_gnt    = 1'b0;
      assign ext_init_done = 1'b0;
      assign port_gate_o[l].open = state;
      assign port_gate_o[l].ttc  = ttc;
      assign port_gate_o[l].hold = hold;
    end else begin : g_stream
      assign sg_rd_req[l-NUM_NET_PORTS]    = ext_rd_req;
      assign sg_rd_urgent[l-NUM_NET_PORTS] = ext_rd_urgent;
      assign sg_rd_addr[l-NUM_NET_PORTS]   = ext_rd_addr;
      assign ext_rd_gnt                    = sg_rd_gnt[l-NUM_NET_PORTS];
      assign ext_rdata                     = sg_rdata[l-NUM_NET_PORTS];
      assign sg_wr_req[l-NUM_NET_PORTS]    = ext_wr_req;
      assign sg_wr_addr[l-NUM_NET_PORTS]   = ext_wr_addr;
      assign sg_wr_data[l-NUM_NET_PORTS]   = ext_wr_data;
      assign ext_wr_gnt                    = sg_wr_gnt[l-NUM_NET_PORTS];
      assign ext_init_done                 = sg_init_done[l-NUM_NET_PORTS];
      assign sgate_o[l-NUM_NET_PORTS].open      = state[0];
      assign sgate_o[l-NUM_NET_PORTS].ipv_valid = state[1];
      assign sgate_o[l-NUM_NET_PORTS].ipv       = state[4:2];
      assign sgate_o[l-NUM_NET_PORTS].tick      = tick;
    end
  end

  // Events and initialization
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q.change_done <= |change_done;
      evt_q.config_err  <= |config_err || step_err;
    end
  end

  assign evt_o = evt_q;
  assign init_done = &list_init_done;
  assign init_done_o = init_done;

  // Assertions
  `BJ_ASSERT(reg_one_at_a_time, reg_any |-> !reg_list_q && !reg_local_q && !reg_rsp_q.ack)
  `BJ_ASSERT(reg_not_both, !(reg_req_i.wr && reg_req_i.rd))
  `BJ_ASSERT(reg_ack_two_cycles, reg_any |=> ##1 reg_rsp_q.ack)
  `BJ_ASSERT(table_done_when_busy, any_tbl_done |-> tbl_busy_q)
  `BJ_ASSERT(table_one_done, $onehot0(list_tbl_done))
  `BJ_ASSERT(table_ready_only_mine, tbl_ready_o |-> tbl_mine)
  `BJ_ASSERT_KNOWN(reg_rsp_known, reg_rsp_q)
  `BJ_ASSERT_KNOWN(tbl_rsp_valid_known, tbl_rsp_valid_q)

endmodule
