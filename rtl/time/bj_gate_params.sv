// Parameters of every gate list and the controller that serves them

`include "bj_assert.svh"

// The admin parameters, the two banks of latched parameters and the change
// times of all 72 lists sit in RAMs indexed by list, and this unit is their
// only user. A register access reads its list's rows in its first cycle and
// answers, merges a write or copies the admin row into the pending bank in the
// second. Config change jobs for the calculator and the step scan read the
// bank rows in the cycles that no register access needs.
module bj_gate_params
  import bj_pkg::*;
  import bj_gate_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic             [         31:0] lead_i,
    // Register access decoded to one list
    input  bj_list_reg_req_t                 reg_req_i,
    input  logic             [   LIST_W-1:0] reg_list_i,
    output logic             [         31:0] reg_rdata_o,
    output logic                             reg_err_o,
    // Lists
    input  logic             [NUM_LISTS-1:0] oper_sel_i,
    input  logic             [NUM_LISTS-1:0] change_sel_i,
    input  logic             [NUM_LISTS-1:0] pending_i,
    input  logic             [NUM_LISTS-1:0] copy_req_i,
    output logic             [NUM_LISTS-1:0] copy_done_o,
    output bj_gate_admin_t                   copy_o,
    output logic             [NUM_LISTS-1:0] cycle_we_o,
    output logic                             cycle_zero_o,
    input  logic             [NUM_LISTS-1:0] math_req_i,
    output logic             [NUM_LISTS-1:0] math_gnt_o,
    output logic             [NUM_LISTS-1:0] math_done_o,
    // Calculator and step scan
    output logic                             job_req_o,
    output bj_math_req_t                     job_o,
    input  logic                             job_gnt_i,
    input  logic                             job_done_i,
    input  logic                             step_done_i,
    input  logic             [   LIST_W-1:0] step_list_i,
    input  bj_lin_t                          base_lin_i,
    input  logic             [    SEC_W-1:0] start_sec_i,
    input  logic             [     NS_W-1:0] start_ns_i,
    input  logic                             sched_req_i,
    input  logic             [   LIST_W-1:0] sched_list_i,
    output logic                             sched_valid_o,
    output bj_list_sched_t                   sched_o
);

  localparam int RowW = $bits(bj_gate_admin_t);
  localparam int ChangeW = SEC_W + NS_W;
  localparam int BankRows = 2 * NUM_LISTS;
  localparam int BankAddrW = $clog2(BankRows);
  localparam int ListSpan = 1 << LIST_W;
  localparam int BankSpan = 1 << BankAddrW;

  localparam int RegCtrl = 0;
  localparam int RegAdminCycle = 3;
  localparam int RegAdminExt = 4;
  localparam int RegAdminBaseNs = 5;
  localparam int RegAdminBaseSecLo = 6;
  localparam int RegAdminBaseSecHi = 7;
  localparam int RegOperCycle = 11;
  localparam int RegChangeNs = 12;
  localparam int RegChangeSecLo = 13;
  localparam int RegChangeSecHi = 14;
  localparam int RegHoldAdvance = 15;
  localparam int RegOperExt = 16;
  localparam int RegOperBaseNs = 17;
  localparam int RegOperBaseSecLo = 18;
  localparam int RegOperBaseSecHi = 19;

  typedef enum logic [1:0] {
    JobIdle,
    JobRead,
    JobData,
    JobOffer
  } job_state_e;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) value[8*b+:8] = strb[b] ? wdata[8*b+:8] : old[8*b+:8];
    return value;
  endfunction

  function automatic logic [BankAddrW-1:0] bank_addr(input logic [LIST_W-1:0] list,
                                                     input logic bank);
    return BankAddrW'({list, bank});
  endfunction

  // A row reads as zero until it is first written, as the flops it replaces
  // did after reset, so the RAMs need no clearing pass
  logic [ListSpan-1:0] admin_valid_q;
  logic [BankSpan-1:0] bank_valid_q;
  logic [BankSpan-1:0] change_valid_q;

  // Per-list inputs padded to the span of a list index, so that every
  // select stays in range
  logic [ListSpan-1:0] oper_sel;
  logic [ListSpan-1:0] change_sel;
  logic [ListSpan-1:0] pending;
  logic [ListSpan-1:0] math_req;

  assign oper_sel   = ListSpan'(oper_sel_i);
  assign change_sel = ListSpan'(change_sel_i);
  assign pending    = ListSpan'(pending_i);
  assign math_req   = ListSpan'(math_req_i);

  // Register access, second cycle
  logic reg_any;
  logic acc_q;
  logic acc_wr_q;
  logic [LIST_W-1:0] acc_list_q;
  logic [REG_OFFSET_W-1:0] acc_offset_q;
  logic [31:0] acc_wdata_q;
  logic [3:0] acc_strb_q;
  logic acc_admin_valid_q;
  logic acc_oper_valid_q;
  logic acc_change_valid_q;
  logic copy_q;

  // RAM ports
  logic admin_we;
  logic [LIST_W-1:0] admin_waddr;
  bj_gate_admin_t admin_wdata;
  logic admin_re;
  bj_gate_admin_t admin_rdata;
  logic bank_we;
  logic [BankAddrW-1:0] bank_waddr;
  logic bank_re;
  logic [BankAddrW-1:0] bank_raddr;
  bj_gate_admin_t bank_rdata;
  logic lin_we;
  logic [BankAddrW-1:0] lin_waddr;
  logic lin_re;
  bj_lin_t lin_rdata;
  logic change_we;
  logic [BankAddrW-1:0] change_waddr;
  logic [ChangeW-1:0] change_wdata;
  logic change_re;
  logic [ChangeW-1:0] change_rdata;

  bj_gate_admin_t admin_row;
  logic [31:0] oper_cycle;
  logic [31:0] oper_ext;
  logic [NS_W-1:0] oper_base_ns;
  logic [SEC_W-1:0] oper_base_sec;
  logic [SEC_W-1:0] change_sec;
  logic [NS_W-1:0] change_ns;

  assign reg_any = reg_req_i.wr || reg_req_i.rd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_q              <= 1'b0;
      acc_wr_q           <= 1'b0;
      acc_list_q         <= '0;
      acc_offset_q       <= '0;
      acc_wdata_q        <= '0;
      acc_strb_q         <= '0;
      acc_admin_valid_q  <= 1'b0;
      acc_oper_valid_q   <= 1'b0;
      acc_change_valid_q <= 1'b0;
      copy_q             <= 1'b0;
    end else begin
      acc_q   <= reg_any;
      copy_q  <= |copy_req_i;
      if (reg_any) begin
        acc_wr_q           <= reg_req_i.wr;
        acc_list_q         <= reg_list_i;
        acc_offset_q       <= reg_req_i.offset;
        acc_wdata_q        <= reg_req_i.wdata;
        acc_strb_q         <= reg_req_i.strb;
        acc_admin_valid_q  <= admin_valid_q[reg_list_i];
        acc_oper_valid_q   <= bank_valid_q[bank_addr(reg_list_i, oper_sel[reg_list_i])];
        acc_change_valid_q <= change_valid_q[bank_addr(reg_list_i, change_sel[reg_list_i])];
      end
    end
  end

  assign admin_row  = acc_admin_valid_q ? admin_rdata : '0;
  assign oper_cycle    = acc_oper_valid_q ? bank_rdata.cycle : '0;
  assign oper_ext      = acc_oper_valid_q ? bank_rdata.ext : '0;
  assign oper_base_ns  = acc_oper_valid_q ? bank_rdata.base_ns : '0;
  assign oper_base_sec = acc_oper_valid_q ? bank_rdata.base_sec : '0;
  assign change_sec = acc_change_valid_q ? change_rdata[ChangeW-1:NS_W] : '0;
  assign change_ns  = acc_change_valid_q ? change_rdata[NS_W-1:0] : '0;

  // Read answer
  always_comb begin
    reg_rdata_o = '0;
    if (acc_q && !acc_wr_q) begin
      unique case (32'(acc_offset_q))
        RegAdminCycle:     reg_rdata_o = admin_row.cycle;
        RegAdminExt:       reg_rdata_o = admin_row.ext;
        RegAdminBaseNs:    reg_rdata_o = admin_row.base_ns;
        RegAdminBaseSecLo: reg_rdata_o = admin_row.base_sec[31:0];
        RegAdminBaseSecHi: reg_rdata_o = 32'(admin_row.base_sec[SEC_W-1:32]);
        RegHoldAdvance:    reg_rdata_o = 32'(admin_row.advance);
        RegOperCycle:      reg_rdata_o = oper_cycle;
        RegOperExt:        reg_rdata_o = oper_ext;
        RegOperBaseNs:     reg_rdata_o = oper_base_ns;
        RegOperBaseSecLo:  reg_rdata_o = oper_base_sec[31:0];
        RegOperBaseSecHi:  reg_rdata_o = 32'(oper_base_sec[SEC_W-1:32]);
        RegChangeNs:       reg_rdata_o = change_ns;
        RegChangeSecLo:    reg_rdata_o = change_sec[31:0];
        RegChangeSecHi:    reg_rdata_o = 32'(change_sec[SEC_W-1:32]);
        default:           reg_rdata_o = '0;
      endcase
    end
  end

  // Admin writes merge the new bytes into the row read in the first cycle
  logic admin_field;
  logic [31:0] base_ns_new;

  assign base_ns_new = merge(admin_row.base_ns, acc_wdata_q, acc_strb_q);
  assign reg_err_o = acc_q && acc_wr_q && 32'(acc_offset_q) == RegAdminBaseNs &&
      base_ns_new >= NS_PER_SEC;

  always_comb begin
    admin_field = 1'b1;
    admin_wdata = admin_row;
    unique case (32'(acc_offset_q))
      RegAdminCycle: admin_wdata.cycle = merge(admin_row.cycle, acc_wdata_q, acc_strb_q);
      RegAdminExt: admin_wdata.ext = merge(admin_row.ext, acc_wdata_q, acc_strb_q);
      RegAdminBaseNs: admin_wdata.base_ns = base_ns_new;
      RegAdminBaseSecLo: begin
        admin_wdata.base_sec[31:0] = merge(admin_row.base_sec[31:0], acc_wdata_q, acc_strb_q);
      end
      RegAdminBaseSecHi: begin
        admin_wdata.base_sec[SEC_W-1:32] =
            16'(merge(32'(admin_row.base_sec[SEC_W-1:32]), acc_wdata_q, acc_strb_q));
      end
      RegHoldAdvance: begin
        admin_wdata.advance = 31'(merge(32'(admin_row.advance), acc_wdata_q, acc_strb_q));
        admin_field = 32'(acc_list_q) < NUM_NET_PORTS;
      end
      default: admin_field = 1'b0;
    endcase
  end

  assign admin_we    = acc_q && acc_wr_q && admin_field && !reg_err_o;
  assign admin_waddr = acc_list_q;
  assign admin_re    = reg_any;

  assign cycle_zero_o = admin_wdata.cycle == '0;
  always_comb begin
    cycle_we_o = '0;
    cycle_we_o[acc_list_q] = acc_q && acc_wr_q && 32'(acc_offset_q) == RegAdminCycle;
  end

  // Config change copy into the pending bank, in the second cycle of the
  // CONFIG_CHANGE write
  assign copy_o = admin_row;
  always_comb begin
    copy_done_o = '0;
    copy_done_o[acc_list_q] = copy_q;
  end

  assign bank_we    = copy_q;
  assign bank_waddr = bank_addr(acc_list_q, !oper_sel[acc_list_q]);

  // Calculator jobs, one list at a time. The next job is read and offered
  // while the one before runs, so the calculator waits for no RAM read.
  job_state_e job_state_q;
  logic [LIST_W-1:0] job_list_q;
  logic run_q;
  logic [LIST_W-1:0] run_list_q;
  logic [LIST_W-1:0] job_pick;
  logic job_any;
  logic job_take;
  logic [31:0] job_cycle_q;
  logic [NS_W-1:0] job_base_ns_q;
  logic [SEC_W-1:0] job_base_sec_q;
  logic [30:0] job_advance_q;
  logic job_valid_q;
  logic sched_want_q;
  logic [LIST_W-1:0] sched_list_q;
  logic sched_rd_q;
  logic job_rd;
  logic sched_rd;

  bj_rr_arb #(
      .N(NUM_LISTS)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (math_req_i),
      .take_i (job_take),
      .gnt_o  (),
      .idx_o  (job_pick),
      .valid_o(job_any)
  );

  assign job_take = job_state_q == JobIdle && job_any;

  // Register accesses own every port in their first cycle, and the step scan
  // goes ahead of config changes
  assign sched_rd = sched_want_q && !reg_any;
  assign job_rd   = job_state_q == JobRead && !reg_any && !sched_want_q;
  assign bank_re  = reg_any || sched_rd || job_rd;
  assign lin_re   = sched_rd;
  always_comb begin
    if (reg_any) bank_raddr = bank_addr(reg_list_i, oper_sel[reg_list_i]);
    else if (sched_rd) begin
      bank_raddr = bank_addr(sched_list_q, oper_sel[sched_list_q] ^ pending[sched_list_q]);
    end else bank_raddr = bank_addr(job_list_q, !oper_sel[job_list_q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_state_q  <= JobIdle;
      job_list_q   <= '0;
      run_q        <= 1'b0;
      run_list_q   <= '0;
      job_cycle_q    <= '0;
      job_base_ns_q  <= '0;
      job_base_sec_q <= '0;
      job_advance_q  <= '0;
      job_valid_q  <= 1'b0;
      sched_want_q <= 1'b0;
      sched_list_q <= '0;
      sched_rd_q   <= 1'b0;
    end else begin
      unique case (job_state_q)
        JobIdle: begin
          if (job_any) begin
            job_list_q  <= job_pick;
            job_state_q <= JobRead;
          end
        end
        JobRead: begin
          if (job_rd) begin
            job_valid_q <= bank_valid_q[bank_addr(job_list_q, !oper_sel[job_list_q])];
            job_state_q <= JobData;
          end
        end
        JobData: begin
          job_cycle_q    <= job_valid_q ? bank_rdata.cycle : '0;
          job_base_ns_q  <= job_valid_q ? bank_rdata.base_ns : '0;
          job_base_sec_q <= job_valid_q ? bank_rdata.base_sec : '0;
          job_advance_q  <= job_valid_q ? bank_rdata.advance : '0;
          job_state_q <= JobOffer;
        end
        JobOffer: if (!math_req[job_list_q] || job_gnt_i) job_state_q <= JobIdle;
        default:  job_state_q <= JobIdle;
      endcase
      if (job_done_i) run_q <= 1'b0;
      if (job_req_o && job_gnt_i) begin
        run_q      <= 1'b1;
        run_list_q <= job_list_q;
      end

      sched_rd_q <= sched_rd;
      if (sched_rd) sched_want_q <= 1'b0;
      if (sched_req_i) begin
        sched_want_q <= 1'b1;
        sched_list_q <= sched_list_i;
      end
    end
  end

  always_comb begin
    job_o          = '0;
    job_o.conv     = 1'b1;
    job_o.roll     = 1'b1;
    job_o.secns    = 1'b1;
    job_o.ref_now  = 1'b1;
    job_o.base_sec = job_base_sec_q;
    job_o.base_ns  = job_base_ns_q;
    job_o.cycle    = job_cycle_q;
    job_o.offset   = bj_lin_t'(lead_i) + bj_lin_t'(job_advance_q);
  end

  assign job_req_o = job_state_q == JobOffer && math_req[job_list_q];

  always_comb begin
    math_gnt_o  = '0;
    math_done_o = '0;
    math_gnt_o[job_list_q]  = job_req_o && job_gnt_i;
    math_done_o[run_list_q] = run_q && job_done_i;
  end

  // Step scan reads, answered in the next cycle
  assign sched_valid_o     = sched_rd_q;
  assign sched_o.base_sec  = bank_rdata.base_sec;
  assign sched_o.base_ns   = bank_rdata.base_ns;
  assign sched_o.base_lin  = lin_rdata;
  assign sched_o.cycle     = bank_rdata.cycle;
  assign sched_o.advance   = 32'(bank_rdata.advance);

  // Results: the base in linear time goes to the pending bank, and the change
  // time to the list's unseen change row, which the list shows from the next
  // cycle (math) or from the step (step scan)
  logic job_done;
  logic [LIST_W-1:0] done_list;

  assign job_done     = run_q && job_done_i;
  assign done_list    = step_done_i ? step_list_i : run_list_q;
  assign lin_we       = job_done;
  assign lin_waddr    = bank_addr(run_list_q, !oper_sel[run_list_q]);
  assign change_we    = job_done || step_done_i;
  assign change_waddr = bank_addr(done_list, !change_sel[done_list]);
  assign change_wdata = {start_sec_i, start_ns_i};
  assign change_re    = reg_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admin_valid_q  <= '0;
      bank_valid_q   <= '0;
      change_valid_q <= '0;
    end else begin
      if (admin_we) admin_valid_q[admin_waddr] <= 1'b1;
      if (bank_we) bank_valid_q[bank_waddr] <= 1'b1;
      if (change_we) change_valid_q[change_waddr] <= 1'b1;
    end
  end

  // RAMs
  bj_ram_tp #(
      .DEPTH(NUM_LISTS),
      .WIDTH(RowW)
  ) u_admin (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (admin_we),
      .waddr_i(admin_waddr),
      .wdata_i(admin_wdata),
      .re_i   (admin_re),
      .raddr_i(reg_list_i),
      .rdata_o(admin_rdata)
  );

  bj_ram_tp #(
      .DEPTH(BankRows),
      .WIDTH(RowW)
  ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (bank_we),
      .waddr_i(bank_waddr),
      .wdata_i(admin_row),
      .re_i   (bank_re),
      .raddr_i(bank_raddr),
      .rdata_o(bank_rdata)
  );

  bj_ram_tp #(
      .DEPTH(BankRows),
      .WIDTH(LIN_W)
  ) u_lin (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (lin_we),
      .waddr_i(lin_waddr),
      .wdata_i(base_lin_i),
      .re_i   (lin_re),
      .raddr_i(bank_raddr),
      .rdata_o(lin_rdata)
  );

  bj_ram_tp #(
      .DEPTH(BankRows),
      .WIDTH(ChangeW)
  ) u_change (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (change_we),
      .waddr_i(change_waddr),
      .wdata_i(change_wdata),
      .re_i   (change_re),
      .raddr_i(bank_addr(reg_list_i, change_sel[reg_list_i])),
      .rdata_o(change_rdata)
  );

  // Assertions
  `BJ_ASSERT(copy_after_ctrl_write, copy_q |-> acc_q && acc_wr_q &&
                                               32'(acc_offset_q) == RegCtrl)
  `BJ_ASSERT(one_copy, $onehot0(copy_req_i))
  `BJ_ASSERT(job_and_step_apart, !(job_done && step_done_i))
  `BJ_ASSERT(job_done_when_run, job_done_i |-> run_q)
  `BJ_ASSERT(sched_not_lost, sched_req_i |-> !sched_want_q)
  `BJ_ASSERT_KNOWN(job_state_known, job_state_q)

endmodule
